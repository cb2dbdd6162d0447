  // protection outcomes and exact error counts under traffic

  // counters after a run
  typedef struct {
    int sbe;
    int dbe;
    int fatal;
    int dropped;
    int cause6;
  } guard_counts_t;

  task automatic guard_expect_counts(input string what, input guard_counts_t want);
    logic [31:0] sbe;
    logic [31:0] dbe;
    logic [31:0] fatal;
    logic [31:0] dropped;
    logic [31:0] cause6;
    u_apb.read(A_CNT_SBE, sbe);
    u_apb.read(A_CNT_DBE, dbe);
    u_apb.read(A_CNT_FATAL, fatal);
    u_apb.read(A_CNT_DROPPED, dropped);
    u_apb.read(A_CNT_CAUSE1 + 16'(4 * (CAUSE_CTRL_MEM - 1)), cause6);
    check(sbe == 32'(want.sbe) && dbe == 32'(want.dbe) && fatal == 32'(want.fatal),
          $sformatf("%s: CNT_SBE %0d, CNT_DBE %0d, CNT_FATAL %0d, expected %0d, %0d and %0d", what, sbe, dbe,
                    fatal, want.sbe, want.dbe, want.fatal));
    check(dropped == 32'(want.dropped) && cause6 == 32'(want.cause6),
          $sformatf("%s: CNT_DROPPED %0d, CNT_CAUSE6 %0d, expected %0d and %0d", what, dropped, cause6,
                    want.dropped, want.cause6));
    u_apb.expect_read(A_CNT_CAUSE1, 32'h0, '1, 1'b0, {what, ": no buffer-full drop"});
    u_apb.expect_read(A_CNT_LOST, 32'h0, '1, 1'b0, {what, ": no lost header"});
    $display("  %s: CNT_SBE %0d, CNT_DBE %0d, CNT_FATAL %0d, CNT_DROPPED %0d, CNT_CAUSE6 %0d", what, sbe, dbe,
             fatal, dropped, cause6);
  endtask

  // every expectation of the case left open, so that the test checks the victims itself
  function automatic void guard_relax();
    for (int c = 0; c < N_CARRIERS; c++)
      for (int k = 0; k < u_sb.exp_q[c].size(); k++) begin
        u_sb.exp_q[c][k].status_ok = 4'b1111;
        u_sb.exp_q[c][k].cause     = -1;
        u_sb.exp_q[c][k].sbe       = -1;
        u_sb.exp_q[c][k].dbe       = -1;
        u_sb.exp_q[c][k].lost      = -1;
      end
  endfunction

  function automatic string guard_find(input string part);
    foreach (memories[k]) if (has_text(memories[k], part)) return memories[k];
    error($sformatf("no ram model array %s", part));
    return "";
  endfunction

  // the scrubber's visit of one word of one memory, from its request to its end
  task automatic guard_wait_visit(input int which, input int addr, input longint limit, output bit seen);
    longint start;
    start = cycle;
    seen  = 1'b0;
    while (cycle - start < limit) begin
      @(posedge clk);
      if (u_dut.scrub[which].valid === 1'b1 && int'(u_dut.scrub[which].addr) == addr) begin
        seen = 1'b1;
        break;
      end
    end
    if (!seen) return;
    do @(posedge clk);
    while (u_dut.scrub[which].valid === 1'b1 && int'(u_dut.scrub[which].addr) == addr && cycle - start < limit);
    wait_cycles(8);
  endtask

  // UW correlator request queue at its deepest

  bit     guard_det_watch = 1'b0;
  int     guard_depth_max;
  longint guard_result_at[$];
  int     guard_lost_carrier[$];
  int     guard_not_detected;

  always @(posedge clk) begin
    if (guard_det_watch && rst_n === 1'b1) begin
      int depth;
      depth = int'(u_dut.u_burst_detector.u_uw_correlator.u_queue.u_fifo.count_r);
      if (depth > guard_depth_max) guard_depth_max = depth;
      if (u_dut.det.valid === 1'b1) begin
        guard_result_at.push_back(cycle);
        if (u_dut.det.lost === 1'b1) guard_lost_carrier.push_back(int'(u_dut.det.carrier));
        else if (u_dut.det.detected !== 1'b1) guard_not_detected++;
      end
    end
  end

  // the 32 aligned captures send their requests in 32 consecutive cycles and the first is taken at
  // once, so 31 wait. A 33rd needs a second capture of one carrier, at least 162 samples later
  // (2 x 65 + 32 for the shortest burst), while the correlator answers one request in about 100
  // cycles. The errors go into the deepest requests: a double-bit error in the data bits of the
  // newest request word, one in the tag word before it, and single-bit errors in both words of the
  // request before that, which the correlator finds in one cycle.
  task automatic test_uw_queue_deep();
    string       req_path;
    string       tag_path;
    int          head;
    int          count;
    int          tag_head;
    int          tag_count;
    int          data_bits;
    int          planted_depth;
    int          results_at_plant;
    int          results_ahead;
    int          victim;
    hdr_fields_t h[$];
    int          n_dropped;
    logic [31:0] irq_status;
    longint      gap_sum;
    int          gap_n;
    guard_counts_t want;

    guard_depth_max    = 0;
    guard_not_detected = 0;
    guard_result_at.delete();
    guard_lost_carrier.delete();
    planted_depth = -1;
    victim = -1;
    results_ahead = -1;
    u_sb.model_mem_flags = 1'b0;
    fork
      test_traffic("aligned_captures", 1'b0);
      begin
        longint start;
        int     last;
        int     still;
        wait (u_chan.playing === 1'b1);
        guard_det_watch = 1'b1;
        find_memories();
        guard_relax();
        req_path = guard_find("u_uw_correlator.u_queue.u_fifo.mem");
        tag_path = guard_find("u_uw_correlator.u_tag.u_fifo.mem");

        // the queue stops growing once every carrier has sent its request
        start = cycle;
        last  = 0;
        still = 0;
        while (cycle - start < 400_000 && !(last >= 16 && still >= 8)) begin
          @(negedge clk);
          count = int'(u_dut.u_burst_detector.u_uw_correlator.u_queue.u_fifo.count_r);
          still = (count > last) ? 0 : still + 1;
          if (count > last) last = count;
        end
        head      = int'(u_dut.u_burst_detector.u_uw_correlator.u_queue.u_fifo.rd_ptr_r);
        count     = int'(u_dut.u_burst_detector.u_uw_correlator.u_queue.u_fifo.count_r);
        tag_head  = int'(u_dut.u_burst_detector.u_uw_correlator.u_tag.u_fifo.rd_ptr_r);
        tag_count = int'(u_dut.u_burst_detector.u_uw_correlator.u_tag.u_fifo.count_r);
        check(count >= 3 && tag_count >= 3, $sformatf("request queue holds %0d, tag queue %0d", count, tag_count));
        if (count >= 3 && tag_count >= 3 && req_path != "" && tag_path != "") begin
          data_bits = queue_data_bits(tb_word_bits(req_path, 0));
          flip_mem_bit(req_path, (head + count - 1) % N_CARRIERS, data_bits - 1);
          flip_mem_bit(req_path, (head + count - 1) % N_CARRIERS, data_bits - 2);
          flip_mem_bit(tag_path, (tag_head + tag_count - 2) % N_CARRIERS, 0);
          flip_mem_bit(tag_path, (tag_head + tag_count - 2) % N_CARRIERS, 1);
          flip_mem_bit(req_path, (head + count - 3) % N_CARRIERS, 2);
          flip_mem_bit(tag_path, (tag_head + tag_count - 3) % N_CARRIERS, 2);
          planted_depth    = count;
          results_at_plant = guard_result_at.size();
          $display("  %0d requests waiting: double-bit error in request word %0d (bits %0d, %0d), tag word %0d, single-bit errors in both words %0d",
                   count, (head + count - 1) % N_CARRIERS, data_bits - 1, data_bits - 2,
                   (tag_head + tag_count - 2) % N_CARRIERS, (head + count - 3) % N_CARRIERS);
        end

        // the lost answer names the victim, whose record the model cannot know
        start = cycle;
        while (guard_lost_carrier.size() == 0 && cycle - start < 100_000) @(posedge clk);
        if (guard_lost_carrier.size() > 0) begin
          victim = guard_lost_carrier[0];
          results_ahead = guard_result_at.size() - 1 - results_at_plant;
          u_sb.skip_burst(victim, u_sb.grant_plan[victim], u_sb.grant_bank[victim]);
        end
      end
    join
    guard_det_watch = 1'b0;

    check(planted_depth >= 0, "no request planted");
    check(guard_depth_max >= N_CARRIERS - 1,
          $sformatf("deepest request queue %0d, the aligned captures reach %0d", guard_depth_max, N_CARRIERS - 1));
    check(guard_lost_carrier.size() == 1, $sformatf("%0d lost detection results, expected 1", guard_lost_carrier.size()));
    check(guard_not_detected == 0, $sformatf("%0d results not detected (spilled or missed)", guard_not_detected));
    check(results_ahead >= planted_depth - 1,
          $sformatf("lost answer after %0d results, %0d requests were ahead of it", results_ahead, planted_depth - 1));

    // the victim dropped once with cause 6, every other burst decoded without a flag
    qdata_headers(h);
    check(h.size() == 64, $sformatf("%0d headers for 64 bursts", h.size()));
    n_dropped = 0;
    foreach (h[k]) begin
      if (h[k].status == ST_DROPPED) begin
        n_dropped++;
        check(int'(h[k].carrier) == victim && h[k].cause == CAUSE_CTRL_MEM && h[k].dbe === 1'b1 &&
              h[k].lost === 1'b0 && h[k].sbe === 1'b0,
              $sformatf("carrier %0d plan %0d dropped with cause %0d dbe %b sbe %b lost %b, victim carrier %0d",
                        h[k].carrier, h[k].plan_idx, h[k].cause, h[k].dbe, h[k].sbe, h[k].lost, victim));
        check(h[k].timing_offset == 0 && h[k].freq_offset == 0 && h[k].esn0 == 0,
              $sformatf("carrier %0d plan %0d dropped with figures", h[k].carrier, h[k].plan_idx));
      end else begin
        check(h[k].status == ST_DECODED && h[k].dbe === 1'b0 && h[k].sbe === 1'b0,
              $sformatf("carrier %0d plan %0d status %0d sbe %b dbe %b, expected decoded without a flag",
                        h[k].carrier, h[k].plan_idx, h[k].status, h[k].sbe, h[k].dbe));
      end
    end
    check(n_dropped == 1, $sformatf("%0d dropped headers, expected 1", n_dropped));

    want = '{sbe: 2, dbe: 2, fatal: 1, dropped: 1, cause6: 1};
    guard_expect_counts("uw_queue_deep", want);
    u_apb.expect_read(A_CNT_DECODED, 32'd63, '1, 1'b0, "63 bursts decoded");
    u_apb.read(A_IRQ_STATUS, irq_status);
    check(irq_status[IRQ_SBE] && irq_status[IRQ_DBE] && irq_status[IRQ_FATAL] && irq_status[IRQ_DROPPED],
          $sformatf("IRQ_STATUS 0x%03h, expected SBE, DBE, FATAL and DROPPED", irq_status));
    wait_cycles(4000);
    order_check_free("uw_queue_deep");

    // answer spacing while requests were waiting
    gap_sum = 0;
    gap_n   = 0;
    for (int k = results_at_plant + 1; k < guard_result_at.size() && k <= results_at_plant + 20; k++) begin
      gap_sum += guard_result_at[k] - guard_result_at[k-1];
      gap_n++;
    end
    $display("  deepest queue %0d, victim carrier %0d after %0d results, %0d cycles a result under backlog",
             guard_depth_max, victim, results_ahead, gap_n > 0 ? gap_sum / gap_n : 0);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "uw_queue_deep") begin
      test_claimed = 1'b1;
      test_uw_queue_deep();
      test_done = 1'b1;
    end
  end

  // words the next reader has not read yet

  bit     guard_track = 1'b0;
  bit     guard_link_live[N_PAGES];
  longint guard_link_at[N_PAGES];
  bit     guard_tr_done[N_JOBS];
  longint guard_tr_at[N_JOBS];
  bit     guard_llr_live[2][1 << TILE_ADDR_W];
  longint guard_llr_at[2][1 << TILE_ADDR_W];
  bit     guard_hd_prev[1 << TILE_ADDR_W];
  bit     guard_hd_cur[1 << TILE_ADDR_W];
  int     guard_hd_codewords;
  longint guard_cr_read_at;
  longint guard_cr_job_at;
  longint guard_llr_read_at;
  longint guard_hd_read_at;

  function automatic void guard_track_reset();
    foreach (guard_link_live[p]) guard_link_live[p] = 1'b0;
    foreach (guard_tr_done[j]) guard_tr_done[j] = 1'b0;
    foreach (guard_llr_live[h, a]) guard_llr_live[h][a] = 1'b0;
    foreach (guard_hd_prev[a]) begin
      guard_hd_prev[a] = 1'b0;
      guard_hd_cur[a]  = 1'b0;
    end
    guard_hd_codewords = 0;
    guard_cr_read_at   = cycle;
    guard_cr_job_at    = cycle;
    guard_llr_read_at  = cycle;
    guard_hd_read_at   = cycle;
  endfunction

  always @(posedge clk) begin
    if (guard_track && rst_n === 1'b1) begin
      if (u_dut.tr_link_wr.valid === 1'b1) begin
        guard_link_live[int'(u_dut.tr_link_wr.page)] = 1'b1;
        guard_link_at[int'(u_dut.tr_link_wr.page)]   = cycle;
      end
      if (u_dut.cr_rd.valid === 1'b1 && u_dut.cr_rd_ready === 1'b1) begin
        guard_cr_read_at = cycle;
        if (u_dut.cr_rd.link === 1'b1) guard_link_live[int'(u_dut.cr_rd.addr) % N_PAGES] = 1'b0;
      end
      if (u_dut.tr_rsp.valid === 1'b1) begin
        guard_tr_done[int'(u_dut.tr_rsp.job)] = 1'b1;
        guard_tr_at[int'(u_dut.tr_rsp.job)]   = cycle;
      end
      if (u_dut.cr_job.valid === 1'b1 && u_dut.cr_job_ready === 1'b1) begin
        guard_tr_done[int'(u_dut.cr_job.job)] = 1'b0;
        guard_cr_job_at = cycle;
      end
      if (u_dut.u_cw_assembly.u_llr_mem.wr_en === 1'b1) begin
        guard_llr_live[int'(u_dut.u_cw_assembly.u_llr_mem.wr_half)][int'(u_dut.u_cw_assembly.u_llr_mem.wr_addr)] = 1'b1;
        guard_llr_at[int'(u_dut.u_cw_assembly.u_llr_mem.wr_half)][int'(u_dut.u_cw_assembly.u_llr_mem.wr_addr)] = cycle;
      end
      if (u_dut.llr_rd_en === 1'b1) begin
        guard_llr_live[int'(u_dut.llr_rd_half)][int'(u_dut.llr_rd_addr)] = 1'b0;
        guard_llr_read_at = cycle;
      end
      if (u_dut.dec_done.valid === 1'b1 && u_dut.dec_done_ready === 1'b1) begin
        guard_hd_prev = guard_hd_cur;
        foreach (guard_hd_cur[a]) guard_hd_cur[a] = 1'b0;
        guard_hd_codewords++;
      end
      if (u_dut.hd_rd_en === 1'b1) begin
        guard_hd_cur[int'(u_dut.hd_rd_addr)] = 1'b1;
        guard_hd_read_at = cycle;
      end
    end
  end

  // memory under test, its scrubber index, and the outcome the reader must give
  typedef struct {
    int  scrub;
    bit  control;
    bit  pretick;
  } guard_mem_t;

  function automatic guard_mem_t guard_mem(input string mem);
    guard_mem_t m;
    m = '{scrub: SC_BUFFER, control: 1'b0, pretick: 1'b0};
    case (mem)
      "link":    m = '{scrub: SC_LINK, control: 1'b1, pretick: 1'b0};
      "ccfg":    m = '{scrub: SC_CCFG, control: 1'b1, pretick: 1'b1};
      "job":     m = '{scrub: SC_JOB, control: 1'b1, pretick: 1'b0};
      "plan":    m = '{scrub: SC_PLAN, control: 1'b1, pretick: 1'b1};
      "xw":      m = '{scrub: SC_XW, control: 1'b0, pretick: 1'b0};
      "payload": m = '{scrub: SC_PAYLOAD, control: 1'b0, pretick: 1'b0};
      "llr":     m = '{scrub: SC_LLR, control: 1'b0, pretick: 1'b0};
      default:   ;
    endcase
    return m;
  endfunction

  // with the switch stalled, a word that the reader behind the stall reads later: its scrubber
  // address, or -1 when none is found in time
  task automatic guard_pick_stalled(input string mem, input longint limit, output int addr);
    longint start;
    start = cycle;
    addr  = -1;
    while (addr < 0 && cycle - start < limit) begin
      wait_cycles(100);
      case (mem)
        // carrier recovery starts a burst with its unique word, entries 0 to 31 of the chain in
        // word 0 of the head page, so the job offered to it and refused since its reads stopped
        // is the one that reads that word next
        "buffer", "pattern":
          if (cycle - guard_cr_read_at > 3000 && u_dut.cr_job.valid === 1'b1 && u_dut.cr_job_ready !== 1'b1)
            addr = 2 * int'(u_dut.cr_job.head);
        "link":
          if (cycle - guard_cr_read_at > 3000)
            foreach (guard_link_live[p])
              if (addr < 0 && guard_link_live[p] && cycle - guard_link_at[p] > 1000) addr = p;
        "job":
          if (cycle - guard_cr_job_at > 3000)
            foreach (guard_tr_done[j])
              if (addr < 0 && guard_tr_done[j] && cycle - guard_tr_at[j] > 1000) addr = j;
        "llr":
          if (cycle - guard_llr_read_at > 3000)
            foreach (guard_llr_live[h, a])
              if (addr < 0 && guard_llr_live[h][a] && cycle - guard_llr_at[h][a] > 1000) addr = 256 * h + a;
        // a decoded codeword that egress has not taken yet holds every word egress read for the
        // last one of the same code, else egress stopped inside a codeword
        "xw":
          if (cycle - guard_hd_read_at > 3000 && guard_hd_codewords >= 1) begin
            if (u_dut.dec_done.valid === 1'b1 && u_dut.dec_done_ready !== 1'b1) begin
              foreach (guard_hd_cur[a]) if (addr < 0 && a >= 64 && guard_hd_cur[a]) addr = a;
            end else begin
              foreach (guard_hd_prev[a]) if (addr < 0 && guard_hd_prev[a] && !guard_hd_cur[a]) addr = a;
            end
          end
        "payload": begin
          int live;
          live = int'(u_dut.u_egress.u_fifo.wr_q - u_dut.u_egress.u_fifo.rd_q);
          // the look-ahead buffer can still take four beats, so the word sits past them
          if (live >= 12) addr = int'(u_dut.u_egress.u_fifo.rd_q[6:0] + 7'd8);
        end
        default: ;
      endcase
    end
  endtask

  // n_bits errors in the word a reader meets later: two data bits for the buffer word, the
  // link, the job row, the plan entry and the configuration word, and two check bits where the
  // data must stay right for the burst to decode (llr, extrinsic and payload words); the pattern
  // case inverts the two low check bits of a buffer word, as the port once marked a broken write
  function automatic void guard_flip(input string mem, input int addr, input int n_bits);
    scrub_ram_t r;
    for (int b = 0; b < n_bits; b++) begin
      case (mem)
        "buffer": flip_buffer_bit(addr, b);
        "pattern": flip_mem_bit(macro_path("u_port.u_check_ram", addr / 512, 0), addr % 512, b);
        "link":   flip_link_bit(addr, b);
        "ccfg":   flip_ccfg_bit(addr / N_CARRIERS, addr % N_CARRIERS, 1 + b);
        "job": begin
          r = scrub_ram("job", 0);
          scrub_flip(r, addr, 7 + b);
        end
        "plan": begin
          r = scrub_ram("plan", addr / 256);
          scrub_flip(r, addr % 256, 30 + b);
        end
        "xw": begin
          r = scrub_ram("xw", 0);
          scrub_flip(r, addr, tnd_tpc_pkg::XW_DATA_W + b);
        end
        "llr": begin
          r = scrub_ram("llr", addr / 256);
          scrub_flip(r, addr % 256, TILE_W + b);
        end
        default: begin
          r = scrub_ram("payload", 0);
          scrub_flip(r, addr, AXO_W + 1 + b);
        end
      endcase
    end
  endfunction

  // double-bit errors the scrubber found in the memory under test: its own events where the
  // unit reports them apart (a visit of a busy word can end without a check), else the visits
  // of the planted word while it held the error
  bit guard_count_on = 1'b0;
  int guard_found;
  int guard_visit_which;
  int guard_visit_addr;
  bit guard_visit_match;
  bit guard_visit_by_addr;

  always @(posedge clk) begin
    bit match;
    match = guard_visit_addr >= 0 && u_dut.scrub[guard_visit_which].valid === 1'b1 &&
            int'(u_dut.scrub[guard_visit_which].addr) == guard_visit_addr;
    if (guard_count_on && rst_n === 1'b1) begin
      if (guard_visit_by_addr) begin
        if (match && !guard_visit_match) guard_found++;
      end else if ((u_dut.scrub_job_evt.dbe | u_dut.scrub_plan_evt.dbe | u_dut.scrub_xw_evt.dbe |
                    u_dut.scrub_payload_evt.dbe | u_dut.scrub_llr_evt.dbe) === 1'b1) begin
        guard_found++;
      end
    end
    guard_visit_match = match;
  end

  function automatic void guard_count_start(input string mem, input int addr);
    guard_mem_t m;
    m = guard_mem(mem);
    guard_found         = 0;
    guard_visit_which   = m.scrub;
    guard_visit_addr    = addr;
    guard_visit_match   = 1'b0;
    guard_visit_by_addr = mem == "buffer" || mem == "pattern" || mem == "link";
    guard_count_on      = 1'b1;
  endfunction

  // the stored word as the injector sees it, to tell whether a writer has replaced it
  function automatic logic [255:0] guard_image(input string mem, input int addr);
    logic [255:0] w;
    w = '0;
    case (mem)
      "buffer":
        for (int b = 0; b < 256; b++)
          w[b] = 1'(tb_get_bit(macro_path("u_port.u_data_ram", addr / 256, 0), addr % 256, b));
      "pattern":
        for (int b = 0; b < 8; b++)
          w[b] = 1'(tb_get_bit(macro_path("u_port.u_check_ram", addr / 512, 0), addr % 512, b));
      "link":
        for (int b = 0; b < 16; b++)
          w[b] = 1'(tb_get_bit(macro_path("u_link_ram", addr / 512, b / 8), addr % 512, b % 8));
      "plan": w = scrub_word(scrub_ram("plan", addr / 256), addr % 256);
      "xw":   w = scrub_word(scrub_ram("xw", 0), addr);
      "llr":  w = scrub_word(scrub_ram("llr", addr / 256), addr % 256);
      default: ;
    endcase
    return w;
  endfunction

  // once the reader has read the word it is restored, unless a writer or the scrubber's mark has
  // replaced it meanwhile, so no later burst meets it
  function automatic void guard_restore(input string mem, input int addr, input int n_bits,
                                        input logic [255:0] planted);
    guard_count_on = 1'b0;
    if (guard_image(mem, addr) === planted) guard_flip(mem, addr, n_bits);
    else $display("  %s word %0d rewritten before the restore", mem, addr);
  endfunction

  // the reader's read of the planted word, and the cycles its data take to leave the ram
  task automatic guard_wait_reader(input string mem, input int addr, input longint limit, output bit seen);
    longint start;
    start = cycle;
    seen  = 1'b0;
    while (!seen && cycle - start < limit) begin
      @(posedge clk);
      case (mem)
        "buffer", "pattern":
          seen = u_dut.cr_rd.valid === 1'b1 && u_dut.cr_rd_ready === 1'b1 && u_dut.cr_rd.link === 1'b0 &&
                 int'(u_dut.cr_rd.addr) == addr;
        "link":   seen = u_dut.cr_rd.valid === 1'b1 && u_dut.cr_rd_ready === 1'b1 && u_dut.cr_rd.link === 1'b1 &&
                         int'(u_dut.cr_rd.addr) == addr;
        "xw":     seen = u_dut.hd_rd_en === 1'b1 && int'(u_dut.hd_rd_addr) == addr;
        "llr":    seen = u_dut.llr_rd_en === 1'b1 && 256 * int'(u_dut.llr_rd_half) + int'(u_dut.llr_rd_addr) == addr;
        default:  seen = 1'b1;
      endcase
    end
    wait_cycles((mem == "buffer" || mem == "pattern" || mem == "link") ? 30 : 3);
  endtask

  // the multi-carrier case with the error planted in the shadow plan or configuration bank after
  // the commit and before the beat file's tick makes it active; a tick after the last header
  // lets the sweep drop the entries of a carrier that took no sample
  task automatic guard_pretick_traffic(input string mem, input int n_bits, input bit scrub_on,
                                       input int addr, output bit planted);
    string    root;
    string    cmd;
    string    dir;
    bit       ok;
    bit       seen;
    longint   n_lines;
    longint   start;
    exp_burst e;
    logic [SLOT_W-1:0] slot;
    logic [31:0] dbe0;
    logic [31:0] fatal0;
    logic [31:0] sbe0;
    logic [31:0] value;
    logic [255:0] planted_image;
    guard_mem_t  m;
    m = guard_mem(mem);
    planted = 1'b0;
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    u_sb.model_compare = 1'b1;
    u_sb.model_max_resource_drops = 0;
    if (!$value$plusargs("root=%s", root)) root = "../..";
    dir = {case_dir, "/multi_carrier"};
    cmd = $sformatf("python3 %s/dv/py/terminal.py --out %s multi_carrier > multi_carrier.log 2>&1", root, case_dir);
    if ($system(cmd) != 0) begin
      error($sformatf("terminal model failed: %s", cmd));
      return;
    end
    reset_and_init();
    load_plan({dir, "/plan.txt"}, ok);
    if (!ok) begin
      error("plan file incomplete");
      return;
    end
    program_plan();
    for (int c = 0; c < N_CARRIERS; c++) tbl_write(T_PLAN_INDEX, c, 64'h0);
    reg_write(A_CTRL, CTRL_RUN | (scrub_on ? CTRL_SCRUB_ON : 32'h0));
    tb_loop_settings();
    commit_and_tick();
    program_plan();
    commit();

    slot = u_timing.next_slot;
    foreach (plan_list[k]) begin
      e = new();
      e.carrier      = plan_list[k].carrier;
      e.bank         = 0;
      e.plan_idx     = plan_list[k].plan_idx;
      e.slot         = slot;
      e.modulation   = plan_list[k].modulation;
      e.code         = plan_list[k].code;
      e.uw           = plan_list[k].uw;
      e.have_payload = 1'b1;
      e.payload      = plan_list[k].payload;
      e.name         = "multi_carrier";
      u_sb.expect_burst(e);
    end
    guard_relax();

    // the scrubber finds the error in the shadow bank first
    find_memories();
    u_apb.read(A_CNT_SBE, sbe0);
    u_apb.read(A_CNT_DBE, dbe0);
    u_apb.read(A_CNT_FATAL, fatal0);
    @(negedge clk);
    guard_flip(mem, addr, n_bits);
    u_model_mon.note_fault(mem == "plan" ? 0 : 1, addr, n_bits);
    planted = 1'b1;
    planted_image = guard_image(mem, addr);
    guard_count_start(mem, addr);
    if (scrub_on && mem == "ccfg") begin
      // control scrubs the configuration inside the unit, so its find is seen in CNT_DBE alone;
      // the beats start at once, far ahead of the word's visit in the next pass
      guard_count_on = 1'b0;
      start = cycle;
      do begin
        wait_cycles(20);
        u_apb.read(A_CNT_DBE, value);
      end while (value == dbe0 && cycle - start < 200_000);
      guard_found = int'(value - dbe0);
      check(guard_found == 1, $sformatf("ccfg: the scrubber found word %0d %0d times", addr, guard_found));
    end else if (scrub_on) begin
      guard_wait_visit(m.scrub, addr, 200_000, seen);
      check(seen, $sformatf("%s: the scrubber did not visit word %0d", mem, addr));
      u_apb.read(n_bits == 1 ? A_CNT_SBE : A_CNT_DBE, value);
      check(value == (n_bits == 1 ? sbe0 : dbe0) + 32'd1,
            $sformatf("%s: the scrub visit of word %0d counted %0d", mem, addr, value - (n_bits == 1 ? sbe0 : dbe0)));
      u_apb.read(A_CNT_FATAL, value);
      check(value == fatal0 + 32'(m.control && n_bits == 2),
            $sformatf("%s: CNT_FATAL %0d after the scrub visit", mem, value));
    end

    // the configuration word is rewritten by the front end's first read after the tick, and the
    // plan entry is restored once its header is out, unless the scrubber has marked it
    fork
      if (mem != "ccfg") begin
        int left;
        left = u_sb.exp_q[plan_list[addr % 256].carrier].size();
        while (u_sb.exp_q[plan_list[addr % 256].carrier].size() == left) @(posedge clk);
        guard_restore(mem, addr, n_bits, planted_image);
      end
    join_none

    u_switch.ready_percent = 60;
    u_chan.play_file({dir, "/beats.hex"}, n_lines);
    check(n_lines > 0, "empty beat file");
    start = cycle;
    while (u_sb.outstanding() > (mem == "ccfg" ? 2 : 0) && cycle - start < 600_000) wait_cycles(100);
    if (mem == "ccfg") begin
      u_timing.tick();
      start = cycle;
      while (u_sb.outstanding() > 0 && cycle - start < 100_000) wait_cycles(100);
    end
    wait_cycles(2000);
    check(u_sb.outstanding() == 0, $sformatf("%s: %0d headers missing", mem, u_sb.outstanding()));
  endtask

  // a double-bit error (n_bits 2, scrubber on) that the scrubber finds before a burst reads the
  // word, or a single-bit error (n_bits 1, scrubber off) in a word read more than once
  task automatic test_guard_read(input string mem, input int n_bits, input bit scrub_on);
    guard_mem_t    m;
    int            addr;
    bit            planted;
    hdr_fields_t   h[$];
    int            err_records;
    int            n_flagged;
    int            n_dropped;
    int            victim_carrier;
    logic [31:0]   value;
    guard_counts_t want;
    string         what;
    what = $sformatf("%s %0d-bit", mem, n_bits);
    m = guard_mem(mem);
    addr = -1;
    planted = 1'b0;
    victim_carrier = -1;
    traffic_ctrl_extra = scrub_on ? CTRL_SCRUB_ON : 32'h0;
    u_sb.model_mem_flags = 1'b0;
    u_sb.expect_err_bit  = (mem == "payload" && n_bits == 2);

    if (m.pretick) begin
      // carrier 7's first entry, or carrier 18's configuration word, both in bank 0
      addr = (mem == "plan") ? 2 : 18;
      victim_carrier = (mem == "plan") ? 7 : 18;
      guard_pretick_traffic(mem, n_bits, scrub_on, addr, planted);
    end else begin
      fork
        test_traffic("multi_carrier", 1'b0);
        begin
          logic [31:0] sbe0;
          logic [31:0] dbe0;
          logic [31:0] fatal0;
          logic [255:0] image;
          bit          seen;
          wait (u_chan.playing === 1'b1);
          find_memories();
          guard_relax();
          guard_track_reset();
          guard_track = 1'b1;
          u_switch.stall = 1'b1;
          guard_pick_stalled(mem, 400_000, addr);
          check(addr >= 0, $sformatf("%s: no word waiting for its reader behind the stalled switch", what));
          if (addr >= 0) begin
            u_apb.read(A_CNT_SBE, sbe0);
            u_apb.read(A_CNT_DBE, dbe0);
            u_apb.read(A_CNT_FATAL, fatal0);
            @(negedge clk);
            guard_flip(mem, addr, n_bits);
            planted = 1'b1;
            image = guard_image(mem, addr);
            guard_count_start(mem, addr);
            $display("  %s error planted in word %0d at cycle %0d", what, addr, cycle);
            if (scrub_on) begin
              guard_wait_visit(m.scrub, addr, 200_000, seen);
              check(seen, $sformatf("%s: the scrubber did not visit word %0d", what, addr));
              // a control memory visit counts the error and marks the word; a data memory visit
              // leaves it to the reader, whose count the total at the end checks
              $display("  %s: scrub visit of word %0d ended by cycle %0d", what, addr, cycle);
              if (m.control) begin
                u_apb.read(A_CNT_DBE, value);
                check(value == dbe0 + 32'd1, $sformatf("%s: the scrub visit of word %0d counted %0d", what, addr,
                                                       value - dbe0));
                u_apb.read(A_CNT_FATAL, value);
                check(value == fatal0 + 32'd1, $sformatf("%s: CNT_FATAL %0d after the scrub visit", what, value));
              end
            end else begin
              wait_cycles(1000);
            end
          end
          u_switch.stall = 1'b0;

          // the job row is written back by its reader and a payload beat is not checked once sent
          if (addr >= 0 && (mem == "buffer" || mem == "pattern" || mem == "link" || mem == "xw" || mem == "llr")) begin
            guard_wait_reader(mem, addr, 400_000, seen);
            check(seen, $sformatf("%s: word %0d never read", what, addr));
            $display("  %s: word %0d read by its reader at cycle %0d", what, addr, cycle);
            guard_restore(mem, addr, n_bits, image);
          end
        end
      join
      guard_track = 1'b0;
    end
    check(planted, $sformatf("%s: nothing planted", what));

    // outcome of the reader, every other burst decoded without a flag
    fault_headers(h, err_records);
    check(h.size() == 8, $sformatf("%s: %0d headers, expected 8", what, h.size()));
    n_flagged = 0;
    n_dropped = 0;
    foreach (h[k]) begin
      bit dropped_ok;
      if (h[k].dbe === 1'b1) n_flagged++;
      if (h[k].status == ST_DROPPED) n_dropped++;
      if (n_bits == 1) begin
        check(h[k].status == ST_DECODED && h[k].dbe === 1'b0,
              $sformatf("%s: carrier %0d plan %0d status %0d dbe %b, expected decoded", what, h[k].carrier,
                        h[k].plan_idx, h[k].status, h[k].dbe));
        continue;
      end
      case (mem)
        "plan", "link", "job": dropped_ok = h[k].cause == CAUSE_CTRL_MEM && h[k].dbe === 1'b1;
        "ccfg": dropped_ok = int'(h[k].carrier) == victim_carrier && h[k].cause == CAUSE_NO_SAMPLE;
        default: dropped_ok = 1'b0;
      endcase
      if (h[k].status == ST_DROPPED) begin
        check(dropped_ok, $sformatf("%s: carrier %0d plan %0d dropped with cause %0d dbe %b", what, h[k].carrier,
                                    h[k].plan_idx, h[k].cause, h[k].dbe));
        if (mem == "plan")
          check(int'(h[k].carrier) == victim_carrier, $sformatf("%s: carrier %0d dropped", what, h[k].carrier));
        check(h[k].timing_offset == 0 && h[k].freq_offset == 0 && h[k].esn0 == 0,
              $sformatf("%s: carrier %0d plan %0d dropped with figures", what, h[k].carrier, h[k].plan_idx));
      end else begin
        check(h[k].status == ST_DECODED, $sformatf("%s: carrier %0d plan %0d status %0d, expected decoded", what,
                                                   h[k].carrier, h[k].plan_idx, h[k].status));
      end
    end

    // how many bursts the error reaches
    if (n_bits == 2) begin
      case (mem)
        "plan", "link", "job": check(n_dropped == 1 && n_flagged == 1,
                                     $sformatf("%s: %0d dropped and %0d with dbe, expected one burst", what,
                                               n_dropped, n_flagged));
        "ccfg": check(n_dropped == 2 && n_flagged == 0,
                      $sformatf("%s: %0d dropped and %0d with dbe, expected the carrier's two entries", what,
                                n_dropped, n_flagged));
        "payload": check(err_records == 1 && n_dropped == 0,
                         $sformatf("%s: %0d records with the error bit, %0d dropped", what, err_records, n_dropped));
        default: check(n_flagged == 1 && n_dropped == 0,
                       $sformatf("%s: %0d headers with dbe, %0d dropped, expected one flagged burst", what,
                                 n_flagged, n_dropped));
      endcase
    end
    if (mem != "payload") check(err_records == 0, $sformatf("%s: %0d records with the error bit", what, err_records));

    // one count for the error, at the visit in a control memory or at the reader's read in a data
    // memory, however many passes visit the word
    guard_count_on = 1'b0;
    if (n_bits == 2) begin
      want = '{sbe: 0, dbe: 1, fatal: m.control ? 1 : 0, dropped: n_dropped,
               cause6: (mem == "plan" || mem == "link" || mem == "job") ? 1 : 0};
      $display("  %s: %0d scrub finds or visits seen before its reader", what, guard_found);
    end else begin
      want = '{sbe: 1, dbe: 0, fatal: 0, dropped: 0, cause6: 0};
    end
    guard_expect_counts(what, want);
    if (mem == "ccfg" && n_bits == 2) begin
      u_apb.read(A_CNT_DISABLED, value);
      check(value > 0, $sformatf("%s: no beat of carrier %0d counted as disabled", what, victim_carrier));
    end
    wait_cycles(4000);
    order_check_free(what);
    traffic_ctrl_extra = 32'h0;
  endtask

  initial begin
    string mem;
    wait (test_started);
    if (test_name.len() > 11 && test_name.substr(0, 10) == "scrub_read_") begin
      mem = test_name.substr(11, test_name.len() - 1);
      if (mem == "buffer" || mem == "link" || mem == "ccfg" || mem == "job" || mem == "plan" || mem == "xw" ||
          mem == "payload" || mem == "llr") begin
        test_claimed = 1'b1;
        test_guard_read(mem, 2, 1'b1);
        test_done = 1'b1;
      end
    end
  end

  // a real double-bit error in a symbol word with the check pattern that once marked a broken
  // symbol write: the reader counts it and its burst carries dbe
  initial begin
    wait (test_started);
    if (test_name == "dbe_buffer_pattern") begin
      test_claimed = 1'b1;
      test_guard_read("pattern", 2, 1'b0);
      test_done = 1'b1;
    end
  end

  initial begin
    string mem;
    wait (test_started);
    if (test_name.len() > 11 && test_name.substr(0, 10) == "count_once_") begin
      mem = test_name.substr(11, test_name.len() - 1);
      if (mem == "link" || mem == "job" || mem == "plan" || mem == "llr") begin
        test_claimed = 1'b1;
        test_guard_read(mem, 1, 1'b0);
        test_done = 1'b1;
      end
    end
  end

  // sequencer context C of carrier 18 in the middle of its first capture: two bits of the first
  // code's data (page1 and length), two bits of the second code alone, or one bit
  localparam int GUARD_CTX_CARRIER = 18;

  task automatic test_ctx_c(input string mode);
    string       path;
    int          k_victim;
    int          bits[$];
    int          tries;
    bit          counted;
    bit          hit;
    hdr_fields_t h[$];
    int          err_records;
    int          n_dropped;
    logic [31:0] value;
    logic [31:0] irq_status;
    guard_counts_t want;
    case (mode)
      "dbe":    bits = '{12, 40};
      "second": bits = '{56, 60};
      default:  bits = '{23};
    endcase
    counted = 1'b0;
    tries = 0;
    k_victim = -1;
    u_sb.model_mem_flags = 1'b1;
    fork
      test_traffic("multi_carrier", 1'b0);
      begin
        fault_note_tick();
        find_memories();
        guard_relax();
        path = guard_find("u_sequencer.u_ctx_c");
        foreach (plan_list[k]) if (k_victim < 0 && plan_list[k].carrier == GUARD_CTX_CARRIER) k_victim = k;
        fault_wait_mid_capture(k_victim);

        // a visit in flight writes back the row it read before the flip, which erases the error
        // before any read finds it, so the flip is repeated until a read counts it
        while (!counted && tries < 20 && path != "") begin
          logic [31:0] count0;
          u_apb.read(mode == "sbe" ? A_CNT_SBE : A_CNT_DBE, count0);
          @(negedge clk);
          foreach (bits[b]) flip_mem_bit(path, GUARD_CTX_CARRIER, bits[b]);
          u_model_mon.note_fault(bits[0] < CTX_C_FIRST_BITS ? FAULT_MODEL_CTX_C : FAULT_MODEL_CTX_C_SECOND,
                                 GUARD_CTX_CARRIER, bits.size());
          tries++;
          wait_cycles(200);
          u_apb.read(mode == "sbe" ? A_CNT_SBE : A_CNT_DBE, value);
          counted = value != count0;
        end
        $display("  context C of carrier %0d, bits %p, counted after %0d flips", GUARD_CTX_CARRIER, bits, tries);
      end
    join
    check(counted, $sformatf("ctx_c %s: no read counted the error in %0d tries", mode, tries));

    fault_headers(h, err_records);
    check(h.size() == 8, $sformatf("ctx_c %s: %0d headers, expected 8", mode, h.size()));
    n_dropped = 0;
    foreach (h[k]) begin
      hit = int'(h[k].carrier) == GUARD_CTX_CARRIER && int'(h[k].plan_idx) == plan_list[k_victim].plan_idx;
      if (h[k].status == ST_DROPPED) n_dropped++;
      if (hit && mode == "dbe")
        check(h[k].status == ST_DROPPED && h[k].cause == CAUSE_CTRL_MEM && h[k].dbe === 1'b1 &&
              h[k].timing_offset == 0 && h[k].freq_offset == 0 && h[k].esn0 == 0,
              $sformatf("ctx_c %s: hit burst status %0d cause %0d dbe %b toff %0d", mode, h[k].status, h[k].cause,
                        h[k].dbe, $signed(h[k].timing_offset)));
      else
        check(h[k].status == ST_DECODED && h[k].dbe === 1'b0 && h[k].sbe === 1'b0,
              $sformatf("ctx_c %s: carrier %0d plan %0d status %0d sbe %b dbe %b, expected decoded without a flag",
                        mode, h[k].carrier, h[k].plan_idx, h[k].status, h[k].sbe, h[k].dbe));
    end
    check(n_dropped == (mode == "dbe" ? 1 : 0), $sformatf("ctx_c %s: %0d dropped headers", mode, n_dropped));

    case (mode)
      "dbe":    want = '{sbe: 0, dbe: 1, fatal: 1, dropped: 1, cause6: 1};
      "second": want = '{sbe: 0, dbe: 1, fatal: 0, dropped: 0, cause6: 0};
      default:  want = '{sbe: 1, dbe: 0, fatal: 0, dropped: 0, cause6: 0};
    endcase
    guard_expect_counts({"ctx_c ", mode}, want);
    u_apb.read(A_IRQ_STATUS, irq_status);
    check(irq_status[IRQ_FATAL] == (mode == "dbe"), $sformatf("ctx_c %s: IRQ_STATUS 0x%03h", mode, irq_status));
    wait_cycles(4000);
    order_check_free({"ctx_c ", mode});
  endtask

  initial begin
    wait (test_started);
    if (test_name == "ctx_c_dbe" || test_name == "ctx_c_second" || test_name == "ctx_c_sbe") begin
      test_claimed = 1'b1;
      test_ctx_c(test_name.substr(6, test_name.len() - 1));
      test_done = 1'b1;
    end
  end

  // several bits of one copy of a timing recovery read tag (lane and link flag) and of a symbol
  // word destination (lane and address), each at the head of its queue: outvoted, repaired, one
  // count each in CNT_TMR and no other effect
  task automatic test_tr_copy_upset();
    int          planted;
    logic [31:0] tmr0;
    logic [31:0] tmr1;
    logic [31:0] irq_status;
    guard_counts_t want;
    planted = 0;
    fork
      test_traffic("multi_carrier", 1'b1);
      begin
        wait (u_chan.playing === 1'b1);
        find_memories();
        wait_cycles(3000);
        for (int n = 0; n < 2; n++) begin
          int    head;
          int    q;
          int    copy;
          int    bits[$];
          string path;
          q    = (n == 0) ? Q_TR_TAG : Q_TR_DEST;
          copy = (n == 0) ? 0 : 2;
          if (n == 0) bits = '{3, 2, 1};
          else bits = '{13, 12, 5, 0};
          wait_queue_word(q, 400_000, head);
          if (head < 0) continue;
          path = queue_copy_path(q, head, copy);
          if (path == "") continue;
          u_apb.read(A_CNT_TMR, tmr0);
          @(negedge clk);
          foreach (bits[b]) begin
            int rc;
            upset_copy_bit(path, bits[b], rc);
            check(rc == 0, $sformatf("cannot flip bit %0d of %s", bits[b], path));
          end
          planted++;
          wait_cycles(16);
          u_apb.read(A_CNT_TMR, tmr1);
          check(tmr1 == tmr0 + 32'd1, $sformatf("%s: CNT_TMR rose by %0d after one upset", path, tmr1 - tmr0));
          $display("  bits %p of copy %0d of %s word %0d: CNT_TMR %0d -> %0d", bits, copy, queue_array(q), head,
                   tmr0, tmr1);
          wait_cycles(2000);
        end
      end
    join
    check(planted == 2, $sformatf("%0d upsets planted, expected 2", planted));
    want = '{sbe: 0, dbe: 0, fatal: 0, dropped: 0, cause6: 0};
    guard_expect_counts("tr_copy_upset", want);
    u_apb.expect_read(A_CNT_TMR, 32'd2, '1, 1'b0, "CNT_TMR after two upsets");
    u_apb.read(A_IRQ_STATUS, irq_status);
    check(irq_status[IRQ_TMR] === 1'b1 && irq_status[IRQ_FATAL] === 1'b0,
          $sformatf("IRQ_STATUS 0x%03h, expected TMR and no FATAL", irq_status));
    wait_cycles(4000);
    order_check_free("tr_copy_upset");
  endtask

  initial begin
    wait (test_started);
    if (test_name == "tr_copy_upset") begin
      test_claimed = 1'b1;
      test_tr_copy_upset();
      test_done = 1'b1;
    end
  end
