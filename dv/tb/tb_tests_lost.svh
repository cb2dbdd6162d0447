  // words lost beyond their own codes: a symbol write and both of its address words, a context C row
  // and its second code

  // jobs that timing recovery has taken and has not yet answered, at the buffer's ports
  bit     lost_tr_open[int];
  longint lost_tr_result_at = 0;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      lost_tr_open.delete();
    end else begin
      if (u_dut.tr_job.valid === 1'b1 && u_dut.tr_job_ready === 1'b1) lost_tr_open[int'(u_dut.tr_job.job)] = 1'b1;
      if (u_dut.tr_rsp.valid === 1'b1) begin
        lost_tr_open.delete(int'(u_dut.tr_rsp.job));
        lost_tr_result_at = cycle;
      end
    end
  end

  // two address bits of the next symbol write entry and of its key word, after skipping as many
  // entries, taken only while the job of the entry is the one job in timing recovery and the last
  // timing result is long merged, so the rule that marks every job in timing recovery names one burst
  task automatic lost_plant_write(input int skip, input longint limit, output int job, output int word);
    string  addr_path;
    string  key_path;
    int     seen;
    longint start;
    addr_path = hang_path('{"u_port.u_wq_addr.u_fifo.mem"});
    key_path  = hang_path('{"u_port.u_wq_key.u_fifo.mem"});
    job  = -1;
    word = -1;
    seen = 0;
    if (addr_path == "" || key_path == "") return;
    void'(tb_snap_memory(addr_path, qdata_depth(addr_path)));
    void'(tb_snap_memory(key_path, qdata_depth(key_path)));
    start = cycle;
    while (word < 0 && cycle - start < limit) begin
      int w;
      int k;
      @(negedge clk);
      w = tb_changed_word(addr_path, 0);
      k = tb_changed_word(key_path, 0);
      if (w < 0 || k != w) continue;
      if (lost_tr_open.num() != 1 || !lost_tr_open.exists(queue_wr_job) || cycle - lost_tr_result_at < 500) continue;
      if (seen++ < skip) continue;
      flip_mem_bit(addr_path, w, 0);
      flip_mem_bit(addr_path, w, 1);
      flip_mem_bit(key_path, w, 0);
      flip_mem_bit(key_path, w, 1);
      job  = queue_wr_job;
      word = w;
      $display("  symbol write of job %0d (burst %0d) lost with its key word: entry %0d at cycle %0d", job,
               queue_job_burst[job], w, cycle);
    end
  endtask

  // a symbol write whose address and key word both have a double-bit error during the multi_carrier
  // case: the word is not written, so its burst is decoded from the page's earlier contents and must
  // carry dbe. The C model is not told, because it cannot know those contents, so the hit burst is held
  // to the specification here and to its plan fields by the model; every other record is compared with
  // the model and carries no flag
  task automatic test_qdata_wr_lost();
    int          job;
    int          word;
    int          victim;
    int          seen[int];
    int          n_flagged;
    hdr_fields_t h[$];
    logic [31:0] dbe;
    logic [31:0] fatal;
    logic [31:0] sbe;
    logic [31:0] dropped;
    logic [31:0] irq_status;
    job    = -1;
    word   = -1;
    victim = -1;
    u_sb.model_mem_flags = 1'b0;
    fork
      test_traffic("multi_carrier", 1'b0);
      begin
        wait (u_chan.playing === 1'b1);
        find_memories();
        guard_relax();
        lost_plant_write(2, 400_000, job, word);
        if (job >= 0) victim = queue_job_burst[job];
      end
    join
    check(word >= 0, "no symbol write planted");
    check(u_sb.outstanding() == 0, $sformatf("%0d headers missing", u_sb.outstanding()));

    qdata_headers(h);
    check(h.size() == 8, $sformatf("%0d headers, expected 8", h.size()));
    n_flagged = 0;
    foreach (h[k]) begin
      int id;
      id = 1000 + int'(h[k].carrier) * 100;
      if (seen.exists(int'(h[k].carrier))) id += seen[int'(h[k].carrier)];
      seen[int'(h[k].carrier)] = id % 100 + 1;
      if (id == victim) begin
        check(h[k].status != ST_DROPPED && h[k].dbe === 1'b1 && h[k].sbe === 1'b0 && h[k].lost === 1'b0,
              $sformatf("burst %0d, whose symbol write was lost: status %0d dbe %b sbe %b lost %b", id,
                        h[k].status, h[k].dbe, h[k].sbe, h[k].lost));
      end else begin
        check(h[k].status == ST_DECODED && h[k].dbe === 1'b0 && h[k].sbe === 1'b0,
              $sformatf("burst %0d: status %0d dbe %b sbe %b, expected decoded without a flag", id, h[k].status,
                        h[k].dbe, h[k].sbe));
      end
      if (h[k].dbe === 1'b1) n_flagged++;
    end
    check(n_flagged == 1, $sformatf("%0d headers with dbe, expected 1", n_flagged));

    // the address and the key word count as words of their own, and the drop is fatal
    u_apb.read(A_CNT_DBE, dbe);
    u_apb.read(A_CNT_FATAL, fatal);
    u_apb.read(A_CNT_SBE, sbe);
    u_apb.read(A_CNT_DROPPED, dropped);
    u_apb.read(A_IRQ_STATUS, irq_status);
    check(dbe == 32'd2 && fatal == 32'd1 && sbe == 32'd0 && dropped == 32'd0,
          $sformatf("CNT_DBE %0d, CNT_FATAL %0d, CNT_SBE %0d, CNT_DROPPED %0d, expected 2, 1, 0 and 0", dbe, fatal,
                    sbe, dropped));
    check(irq_status[IRQ_DBE] === 1'b1 && irq_status[IRQ_FATAL] === 1'b1,
          $sformatf("IRQ_STATUS 0x%03h without DBE and FATAL", irq_status));
    wait_cycles(4000);
    order_check_free("qdata_wr_lost");
    $display("  burst %0d flagged, CNT_DBE %0d, CNT_FATAL %0d", victim, dbe, fatal);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "qdata_wr_lost") begin
      test_claimed = 1'b1;
      test_qdata_wr_lost();
      test_done = 1'b1;
    end
  end

  // both codes of carrier 18's context C row in the middle of its last capture, with the switch stalled
  // until well after the error: the ownership bits come from their triplicated copy, so the capture
  // closes its own job. The C model is not told of the error and trains the carrier's gain on the hit
  // capture (see top-ctx_c_dbe), so the hit is the carrier's last burst and is held to the
  // specification here
  task automatic test_ctx_c_both();
    string       path;
    int          bits[$];
    int          k_victim;
    int          tries;
    bit          counted;
    int          held;
    hdr_fields_t h[$];
    int          err_records;
    int          n_dropped;
    int          order[int];
    logic [31:0] irq_status;
    guard_counts_t want;
    bits     = '{12, 40, 56, 60};
    counted  = 1'b0;
    tries    = 0;
    held     = -1;
    k_victim = -1;
    u_sb.model_mem_flags = 1'b0;
    fork
      test_traffic("multi_carrier", 1'b0);
      begin
        fault_note_tick();
        find_memories();
        guard_relax();
        u_switch.stall = 1'b1;
        k_victim = fault_last_burst(GUARD_CTX_CARRIER);
        path = guard_find("u_sequencer.u_ctx_c");
        u_sb.skip_burst(GUARD_CTX_CARRIER, plan_list[k_victim].plan_idx, 0);
        fault_wait_mid_capture(k_victim);

        // a visit in flight writes back the row it read before the flips, so they are repeated until
        // a read counts them
        while (!counted && tries < 20 && path != "") begin
          logic [31:0] count0;
          logic [31:0] count1;
          u_apb.read(A_CNT_DBE, count0);
          @(negedge clk);
          foreach (bits[b]) flip_mem_bit(path, GUARD_CTX_CARRIER, bits[b]);
          tries++;
          wait_cycles(200);
          u_apb.read(A_CNT_DBE, count1);
          counted = count1 != count0;
        end
        $display("  both codes of context C of carrier %0d, bits %p, counted after %0d flips at cycle %0d",
                 GUARD_CTX_CARRIER, bits, tries, cycle);
        wait_cycles(20_000);
        held = u_switch.beats.size();
        u_switch.stall = 1'b0;
      end
    join
    check(k_victim >= 0 && counted, $sformatf("ctx_c_both: no read counted the error in %0d tries", tries));
    check(held == 0, $sformatf("ctx_c_both: %0d beats passed the stalled switch", held));
    check(u_sb.outstanding() == 0, $sformatf("ctx_c_both: %0d headers missing", u_sb.outstanding()));

    // one drop for the hit burst, and every other burst decoded without a flag, each carrier in plan order
    fault_headers(h, err_records);
    check(h.size() == 8, $sformatf("ctx_c_both: %0d headers, expected 8", h.size()));
    n_dropped = 0;
    foreach (h[k]) begin
      bit hit;
      hit = int'(h[k].carrier) == GUARD_CTX_CARRIER && int'(h[k].plan_idx) == plan_list[k_victim].plan_idx;
      if (order.exists(int'(h[k].carrier)))
        check(int'(h[k].plan_idx) > order[int'(h[k].carrier)],
              $sformatf("ctx_c_both: carrier %0d plan %0d after plan %0d", h[k].carrier, h[k].plan_idx,
                        order[int'(h[k].carrier)]));
      order[int'(h[k].carrier)] = int'(h[k].plan_idx);
      if (h[k].status == ST_DROPPED) n_dropped++;
      if (hit)
        check(h[k].status == ST_DROPPED && h[k].cause == CAUSE_CTRL_MEM && h[k].dbe === 1'b1 && h[k].sbe === 1'b0 &&
              h[k].lost === 1'b0 && h[k].timing_offset == 0 && h[k].freq_offset == 0 && h[k].esn0 == 0 &&
              h[k].payload_bytes == 0,
              $sformatf("ctx_c_both: hit burst status %0d cause %0d dbe %b sbe %b lost %b toff %0d payload %0d",
                        h[k].status, h[k].cause, h[k].dbe, h[k].sbe, h[k].lost, $signed(h[k].timing_offset),
                        h[k].payload_bytes));
      else
        check(h[k].status == ST_DECODED && h[k].dbe === 1'b0 && h[k].sbe === 1'b0,
              $sformatf("ctx_c_both: carrier %0d plan %0d status %0d sbe %b dbe %b, expected decoded without a flag",
                        h[k].carrier, h[k].plan_idx, h[k].status, h[k].sbe, h[k].dbe));
    end
    check(n_dropped == 1, $sformatf("ctx_c_both: %0d dropped headers, expected 1", n_dropped));
    check(err_records == 0, $sformatf("ctx_c_both: %0d records with the error bit", err_records));

    // the row and its second code count as words of their own, the row alone as fatal
    want = '{sbe: 0, dbe: 2, fatal: 1, dropped: 1, cause6: 1};
    guard_expect_counts("ctx_c_both", want);
    u_apb.read(A_IRQ_STATUS, irq_status);
    check(irq_status[IRQ_FATAL] === 1'b1, $sformatf("ctx_c_both: IRQ_STATUS 0x%03h without FATAL", irq_status));
    wait_cycles(4000);
    order_check_free("ctx_c_both");
  endtask

  initial begin
    wait (test_started);
    if (test_name == "ctx_c_both") begin
      test_claimed = 1'b1;
      test_ctx_c_both();
      test_done = 1'b1;
    end
  end
