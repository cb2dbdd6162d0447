  // a symbol write lost with both of its address words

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
