  // protection under traffic: scrubber, upsets and memory errors


  typedef struct {
    logic [AXO_W-1:0]   data;
    logic [AXO_W/8-1:0] keep;
    logic               last;
    logic [1:0]         user;
  } stream_beat_t;

  stream_beat_t clean_stream[$];

  function automatic void save_stream(ref stream_beat_t dst[$]);
    stream_beat_t b;
    dst.delete();
    foreach (u_switch.beats[k]) begin
      b.data = u_switch.beats[k].data;
      b.keep = u_switch.beats[k].keep;
      b.last = u_switch.beats[k].last;
      b.user = u_switch.beats[k].user;
      dst.push_back(b);
    end
  endfunction

  // every beat of the switch stream equal to a stream recorded before
  function automatic void compare_stream(ref stream_beat_t ref_stream[$], input string what);
    stream_beat_t got[$];
    int           n_diff;
    save_stream(got);
    check(got.size() == ref_stream.size(),
          $sformatf("%s: %0d beats, the clean run sent %0d", what, got.size(), ref_stream.size()));
    n_diff = 0;
    for (int k = 0; k < got.size() && k < ref_stream.size(); k++) begin
      if (got[k] !== ref_stream[k]) begin
        if (n_diff < 4)
          error($sformatf("%s: beat %0d differs from the clean run (user %b last %b)", what, k,
                          got[k].user, got[k].last));
        n_diff++;
      end
    end
    $display("  %s: %0d beats compared, %0d differ", what, got.size(), n_diff);
  endfunction

  // the ram model array that holds one macro of a wrapper instance
  function automatic string macro_path(input string ram, input int row, input int col);
    string tag;
    tag = $sformatf("%s.g_row[%0d].g_col[%0d]", ram, row, col);
    foreach (memories[k]) if (has_text(memories[k], tag)) return memories[k];
    error($sformatf("no ram model for %s", tag));
    return "";
  endfunction

  // one bit of a buffer word (data bits 0 to 511), link word or carrier configuration word
  function automatic void flip_buffer_bit(input int word, input int bit_index);
    flip_mem_bit(macro_path("u_port.u_data_ram", word / 256, bit_index / 256), word % 256,
                 bit_index % 256);
  endfunction

  function automatic void flip_link_bit(input int page, input int bit_index);
    flip_mem_bit(macro_path("u_link_ram", page / 512, bit_index / 8), page % 512, bit_index % 8);
  endfunction

  function automatic void flip_ccfg_bit(input int bank, input int carrier, input int bit_index);
    flip_mem_bit(macro_path($sformatf("g_ccfg[%0d].u_ccfg_ram", bank), 0, 0), carrier, bit_index);
  endfunction

  task automatic wait_scrub_passes(input int n, input longint limit, output logic [31:0] passes);
    logic [31:0] first;
    longint      start;
    start = cycle;
    u_apb.read(A_CNT_SCRUB_PASS, first);
    do begin
      wait_cycles(500);
      u_apb.read(A_CNT_SCRUB_PASS, passes);
    end while (passes < first + 32'(n) && cycle - start < limit);
    check(passes >= first + 32'(n),
          $sformatf("%0d scrub passes in %0d cycles, expected %0d", passes - first, limit, n));
  endtask

  // planted errors in free buffer words, free page links and an unused carrier's configuration
  // while the multi-carrier case runs with the scrubber at its fastest rate
  task automatic test_scrub_repair();
    logic [31:0] passes;
    logic [31:0] sbe0;
    logic [31:0] sbe1;
    logic [31:0] sbe2;
    logic [31:0] dbe1;
    logic [31:0] fatal1;
    logic [31:0] irq_status;
    logic [31:0] status;
    int          active;
    int          n_sbe;
    traffic_ctrl_extra = CTRL_SCRUB_ON;
    u_sb.model_mem_flags = 1'b0;
    fork
      test_traffic("multi_carrier", 1'b1);
      begin
        wait (u_chan.playing === 1'b1);
        find_memories();
        wait_cycles(3000);
        wait_scrub_passes(1, 200_000, passes);
        u_apb.read(A_CNT_SBE, sbe0);
        u_apb.expect_read(A_CNT_DBE, 32'h0, '1, 1'b0, "CNT_DBE before planting");

        // single-bit errors: two buffer words and two links of pages far from the allocation
        // order, carrier 30 in the shadow bank and carrier 29 in the active bank, which the
        // front end's scrub tokens read as well
        u_apb.read(A_STATUS, status);
        active = int'(status[2]);
        @(negedge clk);
        flip_buffer_bit(2500, 17);
        flip_buffer_bit(2555, 300);
        flip_link_bit(1260, 5);
        flip_link_bit(1270, 12);
        flip_ccfg_bit(1 - active, 30, 2);
        flip_ccfg_bit(active, 29, 40);
        n_sbe = 6;

        // one full pass finds every planted word
        wait_scrub_passes(2, 200_000, passes);
        u_apb.read(A_CNT_SBE, sbe1);
        check(sbe1 == sbe0 + 32'(n_sbe),
              $sformatf("CNT_SBE rose by %0d after a pass, %0d errors planted", sbe1 - sbe0, n_sbe));

        // a repaired word is not found again
        wait_scrub_passes(1, 200_000, passes);
        u_apb.read(A_CNT_SBE, sbe2);
        check(sbe2 == sbe1, $sformatf("CNT_SBE rose by %0d in the pass after the repair", sbe2 - sbe1));
        u_apb.expect_read(A_CNT_DBE, 32'h0, '1, 1'b0, "CNT_DBE after single-bit errors");

        // double-bit errors: a free buffer word (data), which no reader meets and no visit counts, and
        // carrier 30 in the shadow bank (control), which the visit counts once and marks
        @(negedge clk);
        flip_buffer_bit(2510, 40);
        flip_buffer_bit(2510, 41);
        flip_ccfg_bit(1 - active, 30, 3);
        flip_ccfg_bit(1 - active, 30, 4);
        wait_scrub_passes(2, 200_000, passes);
        u_apb.read(A_CNT_DBE, dbe1);
        u_apb.read(A_CNT_FATAL, fatal1);
        u_apb.read(A_IRQ_STATUS, irq_status);
        check(dbe1 == 1, $sformatf("CNT_DBE %0d after two double-bit errors and two passes, expected 1", dbe1));
        check(fatal1 == 1, $sformatf("CNT_FATAL %0d after a configuration double-bit error, expected 1", fatal1));
        check(irq_status[IRQ_DBE] === 1'b1 && irq_status[IRQ_FATAL] === 1'b1,
              $sformatf("IRQ_STATUS 0x%03h without DBE and FATAL", irq_status));
        $display("  CNT_SBE %0d -> %0d -> %0d, CNT_DBE %0d, CNT_FATAL %0d, %0d passes", sbe0, sbe1,
                 sbe2, dbe1, fatal1, passes);
      end
    join
    traffic_ctrl_extra = 32'h0;
  endtask

  // a few hundred upsets, each in one copy of a random triplicated register at a random bit and
  // cycle, leave the switch stream of the multi-carrier case unchanged
  task automatic test_tmr_traffic(input int unsigned default_seed);
    string       copies[$];
    longint      start;
    longint      span;
    logic [31:0] tmr_count;
    int          n;
    int          n_upsets;
    int          done_upsets;
    int unsigned seed;
    logic [SLOT_W-1:0] slot0;
    logic [31:0] seen;
    int          n_odd;

    watchdog_limit = 4_000_000;
    n = tb_find_memories("q_r");
    for (int k = 0; k < n; k++) copies.push_back(tb_memory_path(k));
    check(copies.size() > 0, "no register copy q_r reachable");
    if (copies.size() == 0) return;

    // clean run; the second run starts from the same slot number, which headers carry
    slot0 = u_timing.next_slot;
    start = cycle;
    test_traffic("multi_carrier", 1'b1);
    span = cycle - start;
    save_stream(clean_stream);
    u_apb.expect_read(A_CNT_TMR, 32'h0, '1, 1'b0, "CNT_TMR after the clean run");
    $display("  clean run: %0d beats in %0d cycles, %0d register copies", clean_stream.size(), span,
             copies.size());
    u_switch.beats.delete();
    u_timing.next_slot = slot0;

    // the same run with upsets on distinct cycles
    n_upsets    = 300;
    done_upsets = 0;
    n_odd       = 0;
    if (!$value$plusargs("upset_seed=%d", seed)) seed = default_seed;
    void'($urandom(seed));
    fork
      test_traffic("multi_carrier", 1'b1);
      begin
        longint gap;
        wait (u_chan.playing === 1'b1);
        gap = (span * 3 / 4) / n_upsets;
        for (int u = 0; u < n_upsets; u++) begin
          string target;
          int    width;
          int    bit_index;
          int    status;
          wait_cycles(1 + longint'($urandom_range(32'(2 * gap - 1))));
          target    = copies[$urandom_range(copies.size() - 1)];
          width     = tb_vector_bits(target);
          bit_index = $urandom_range(width - 1);
          @(negedge clk);
          upset_copy_bit(target, bit_index, status);
          if (status != 0) error($sformatf("cannot flip %s", target));
          else done_upsets++;
          // each upset must add exactly one to the voter counter
          wait_cycles(16);
          u_apb.read(A_CNT_TMR, seen);
          if (seen != 32'(done_upsets)) begin
            if (n_odd < 10)
              $display("  upset %0d in bit %0d of %s: CNT_TMR %0d", done_upsets, bit_index, target,
                       seen);
            n_odd++;
            done_upsets = int'(seen);
          end
        end
      end
    join
    compare_stream(clean_stream, "upset run");
    u_apb.read(A_CNT_TMR, tmr_count);
    check(n_odd == 0, $sformatf("%0d of %0d upsets did not add exactly one to CNT_TMR", n_odd,
                                n_upsets));
    check(tmr_count == 32'(done_upsets),
          $sformatf("CNT_TMR %0d, the per-upset readings summed to %0d", tmr_count, done_upsets));
    $display("  %0d upsets, CNT_TMR %0d", n_upsets, tmr_count);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "scrub_repair") begin
      test_claimed = 1'b1;
      test_scrub_repair();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "tmr_traffic") begin
      test_claimed = 1'b1;
      test_tmr_traffic(32'h5eed_0001);
      test_done = 1'b1;
    end
  end

  // another draw of upsets, which hits the front-end pipeline's control copies
  initial begin
    wait (test_started);
    if (test_name == "tmr_traffic_seed2") begin
      test_claimed = 1'b1;
      test_tmr_traffic(32'd2);
      test_done = 1'b1;
    end
  end

  // a capture write to a word between its scrub read and the write-back of a single-bit
  // correction: the write-back is cancelled and the new word stays
  task automatic test_scrub_cancel();
    localparam int WORD = 100;
    logic [WORD_W-1:0] fresh;
    logic [WORD_W-1:0] stored;
    logic [31:0]       sbe0;
    logic [31:0]       sbe1;
    logic [31:0]       passes;
    buf_wr_t           wr;
    longint            start;
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    reset_and_init();
    find_memories();
    // the clear walk ends about 2,560 cycles after reset
    wait_cycles(2000);

    for (int k = 0; k < WORD_W / 32; k++) fresh[32*k +: 32] = $urandom();
    @(negedge clk);
    flip_buffer_bit(WORD, 77);
    reg_write(A_CTRL, CTRL_SCRUB_ON);
    commit_and_tick();

    // the scrub read of the word, then one capture write to it in the next cycle
    start = cycle;
    while (!(u_dut.u_burst_buffer.scrub_rd.valid && u_dut.u_burst_buffer.scrub_rd_ready &&
             int'(u_dut.u_burst_buffer.scrub_rd.addr) == WORD) && cycle - start < 100_000)
      @(posedge clk);
    check(cycle - start < 100_000, "the scrubber did not read the planted word");
    @(negedge clk);
    wr.valid = 1'b1;
    wr.addr  = WORD_ADDR_W'(WORD);
    wr.data  = fresh;
    force u_dut.fe_wr = wr;
    @(negedge clk);
    release u_dut.fe_wr;
    wait_cycles(20);

    for (int b = 0; b < WORD_W; b++)
      stored[b] = 1'(tb_get_bit(macro_path("u_port.u_data_ram", WORD / 256, b / 256), WORD % 256,
                                b % 256));
    check(stored === fresh, "the scrub write-back overwrote the capture write");
    u_apb.read(A_CNT_SBE, sbe0);
    check(sbe0 == 32'd1, $sformatf("CNT_SBE %0d after the scrub read, expected 1", sbe0));

    // the capture write left a valid codeword: a later pass finds nothing
    wait_scrub_passes(2, 200_000, passes);
    u_apb.read(A_CNT_SBE, sbe1);
    check(sbe1 == sbe0, $sformatf("CNT_SBE rose from %0d to %0d in later passes", sbe0, sbe1));
    u_apb.expect_read(A_CNT_DBE, 32'h0, '1, 1'b0, "CNT_DBE");

    // an idle pass at SCRUB_INTERVAL = 0 with the payload fifo empty takes 24,576 cycles:
    // 2,560 buffer words at 6 cycles, 704 configuration, job and plan words at 4, 2,048
    // words at 3 and 128 skipped payload words at 2
    begin
      logic [31:0] now;
      longint      edge_a;
      longint      edge_b;
      u_apb.read(A_CNT_SCRUB_PASS, passes);
      do u_apb.read(A_CNT_SCRUB_PASS, now); while (now == passes);
      edge_a = cycle;
      do u_apb.read(A_CNT_SCRUB_PASS, passes); while (passes == now);
      edge_b = cycle;
      check(edge_b - edge_a >= 24_576 - 8 && edge_b - edge_a <= 24_576 + 8,
            $sformatf("idle scrub pass took %0d cycles, expected 24,576", edge_b - edge_a));
      $display("  idle pass at interval 0: %0d cycles", edge_b - edge_a);
    end
    $display("  word %0d kept the capture write, CNT_SBE %0d, %0d passes", WORD, sbe1, passes);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "scrub_cancel") begin
      test_claimed = 1'b1;
      test_scrub_cancel();
      test_done = 1'b1;
    end
  end

  // a double-bit error in a symbol word that carrier recovery reads for the third burst of the
  // multi-carrier case: that burst's header alone carries dbe, CNT_DBE counts it and no control
  // memory reports a fatal error
  task automatic test_buffer_dbe();
    localparam int VICTIM = 2;
    hdr_fields_t h[$];
    logic [31:0] dbe;
    logic [31:0] fatal;
    int          n_disp;
    int          word;
    int          start;
    u_sb.model_mem_flags = 1'b0;
    fork
      test_traffic("multi_carrier", 1'b0);
      begin
        wait (u_chan.playing === 1'b1);
        find_memories();
        // the flag is checked below, header by header
        for (int c = 0; c < N_CARRIERS; c++)
          for (int k = 0; k < u_sb.exp_q[c].size(); k++) u_sb.exp_q[c][k].dbe = -1;
        n_disp = 0;
        while (n_disp <= VICTIM) begin
          @(posedge clk);
          if (u_dut.cr_job.valid === 1'b1 && u_dut.cr_job_ready === 1'b1) n_disp++;
        end
        // carrier recovery takes jobs in queue order, as egress sends their headers
        do @(posedge clk);
        while (!(u_dut.cr_rd.valid === 1'b1 && u_dut.cr_rd_ready === 1'b1 && u_dut.cr_rd.link === 1'b0));
        word = int'(u_dut.cr_rd.addr);
        @(negedge clk);
        flip_buffer_bit(word, 10);
        flip_buffer_bit(word, 11);
        $display("  double-bit error in buffer word %0d read for job %0d", word, VICTIM);
      end
    join

    // headers in the order sent
    start = 0;
    for (int k = 0; k < u_switch.beats.size(); k++) begin
      if (k == start && k + 3 < u_switch.beats.size())
        h.push_back(u_sb.decode_header(u_switch.beats[k].data, u_switch.beats[k + 1].data,
                                       u_switch.beats[k + 2].data, u_switch.beats[k + 3].data));
      if (u_switch.beats[k].last) start = k + 1;
    end
    check(h.size() == 8, $sformatf("%0d headers, expected 8", h.size()));
    foreach (h[k]) begin
      if (k == VICTIM) begin
        check(h[k].dbe === 1'b1, $sformatf("header %0d (carrier %0d plan %0d) without dbe", k,
                                           h[k].carrier, h[k].plan_idx));
        check(h[k].status != ST_DROPPED, $sformatf("header %0d dropped", k));
      end else begin
        check(h[k].dbe === 1'b0, $sformatf("header %0d (carrier %0d plan %0d) with dbe", k,
                                           h[k].carrier, h[k].plan_idx));
        check(h[k].status == ST_DECODED, $sformatf("header %0d status %0d, expected decoded", k,
                                                   h[k].status));
      end
    end
    u_apb.read(A_CNT_DBE, dbe);
    u_apb.read(A_CNT_FATAL, fatal);
    check(dbe == 1, $sformatf("CNT_DBE %0d after a double-bit error in a word read once, expected 1", dbe));
    check(fatal == 0, $sformatf("CNT_FATAL %0d after a data memory error", fatal));
    if (h.size() > VICTIM)
      $display("  header %0d: carrier %0d plan %0d status %0d dbe %b; CNT_DBE %0d CNT_FATAL %0d", VICTIM,
               h[VICTIM].carrier, h[VICTIM].plan_idx, h[VICTIM].status, h[VICTIM].dbe, dbe, fatal);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "buffer_dbe") begin
      test_claimed = 1'b1;
      test_buffer_dbe();
      test_done = 1'b1;
    end
  end

  // scrub paths of the job table, plan banks, extrinsic and hard-decision RAM, payload FIFO and
  // LLR memory

  typedef struct {
    string ram;
    int    depth;
    int    width;
    int    word_w;
    bit    control;
    int    split;
  } scrub_ram_t;

  bit traffic_over;

  // tile writes of assembly to the llr words a test has planted errors in
  int llr_watch[$];
  int llr_overwrites;

  always @(posedge clk) begin
    if (u_dut.u_cw_assembly.u_llr_mem.wr_en === 1'b1)
      foreach (llr_watch[k])
        if (llr_watch[k] == 256 * int'(u_dut.u_cw_assembly.u_llr_mem.wr_half) + int'(u_dut.u_cw_assembly.u_llr_mem.wr_addr))
          llr_overwrites++;
  end

  int llr_releases;

  always @(posedge clk) begin
    if (u_dut.cw_release === 1'b1) llr_releases++;
  end

  function automatic scrub_ram_t scrub_ram(input string which, input int bank);
    scrub_ram_t r;
    r.depth = 128;
    r.width = 64;
    r.split = 0;
    case (which)
      "job": begin
        r.ram = "u_job_manager.u_job_ram";
        r.word_w = $bits(tnd_buffer_pkg::job_row_t) + tnd_buffer_pkg::JOB_CHECK_W;
        r.control = 1'b1;
      end
      "plan": begin
        r.ram = $sformatf("u_plan_store.g_bank[%0d].u_ram", bank);
        r.depth = 256;
        r.word_w = PLAN_ENTRY_W + secded_check_w(PLAN_ENTRY_W);
        r.control = 1'b1;
      end
      "xw": begin
        r.ram = "u_tpc_decoder.u_xw_ram";
        r.word_w = tnd_tpc_pkg::XW_DATA_W + tnd_tpc_pkg::XW_CHECK_W;
        r.control = 1'b0;
      end
      "llr": begin
        r.ram = $sformatf("u_cw_assembly.u_llr_mem.g_half[%0d]", bank);
        r.depth = 256;
        r.word_w = TILE_W + secded_check_w(TILE_W);
        r.control = 1'b0;
        r.split = 64;
      end
      default: begin
        r.ram = "u_egress.u_fifo.u_ram";
        r.word_w = AXO_W + secded_check_w(AXO_W);
        r.control = 1'b0;
      end
    endcase
    return r;
  endfunction

  // a word split over a low and a high macro (the llr memory) has no row or column layout
  function automatic void scrub_flip(input scrub_ram_t r, input int word, input int bit_index);
    if (r.split > 0 && bit_index < r.split) flip_mem_bit(macro_path({r.ram, ".u_ram_lo"}, 0, 0), word, bit_index);
    else if (r.split > 0) flip_mem_bit(macro_path({r.ram, ".u_ram_hi"}, 0, 0), word, bit_index - r.split);
    else
      flip_mem_bit(macro_path(r.ram, word / r.depth, bit_index / r.width), word % r.depth,
                   bit_index % r.width);
  endfunction

  function automatic logic [255:0] scrub_word(input scrub_ram_t r, input int word);
    logic [255:0] w;
    w = '0;
    for (int b = 0; b < r.word_w; b++) begin
      if (r.split > 0 && b < r.split) w[b] = 1'(tb_get_bit(macro_path({r.ram, ".u_ram_lo"}, 0, 0), word, b));
      else if (r.split > 0) w[b] = 1'(tb_get_bit(macro_path({r.ram, ".u_ram_hi"}, 0, 0), word, b - r.split));
      else w[b] = 1'(tb_get_bit(macro_path(r.ram, word / r.depth, b / r.width), word % r.depth, b % r.width));
    end
    return w;
  endfunction

  // single-bit errors in two words and a double-bit error in a third while the multi-carrier case
  // runs with the scrubber at its fastest rate: both single errors are repaired and counted within
  // one pass, the double error is counted once and marked in a control memory and left to its
  // reader in a data memory, and the switch stream matches the C model
  task automatic test_scrub_memory(input string which);
    scrub_ram_t   r[2];
    int           sbe_word[2];
    int           sbe_bank[2];
    int           sbe_bit[2];
    int           dbe_word;
    int           dbe_bank;
    int           dbe_bit;
    logic [255:0] orig_word[2];
    logic [31:0]  passes;
    logic [31:0]  sbe0;
    logic [31:0]  sbe1;
    logic [31:0]  sbe2;
    logic [31:0]  dbe0;
    logic [31:0]  dbe1;
    logic [31:0]  fatal0;
    logic [31:0]  fatal1;
    logic [31:0]  irq_status;
    traffic_ctrl_extra = CTRL_SCRUB_ON;
    u_sb.model_mem_flags = 1'b0;
    u_sb.expect_err_bit  = (which == "payload");
    r[0] = scrub_ram(which, 0);
    r[1] = scrub_ram(which, 1);

    // words no burst of this case writes: free jobs and plan entries past the case's plan; every
    // codeword of the case rewrites the whole extrinsic RAM, so its errors go in after the last one
    sbe_bank = '{0, 1};
    dbe_bank = 1;
    case (which)
      "job": begin
        sbe_word = '{100, 127};
        dbe_word = 110;
      end
      "plan": begin
        sbe_word = '{200, 255};
        dbe_word = 230;
      end
      "llr": begin
        sbe_word = '{200, 17};
        dbe_word = 99;
      end
      default: begin
        sbe_bank = '{0, 0};
        dbe_bank = 0;
        sbe_word = '{255, 250};
        dbe_word = 245;
      end
    endcase
    sbe_bit = '{3, r[0].word_w - 1};
    dbe_bit = 7;

    traffic_over = 1'b0;
    fork
      begin
        test_traffic("multi_carrier", 1'b1);
        traffic_over = 1'b1;
      end
      begin
        wait (u_chan.playing === 1'b1);
        find_memories();
        if (which == "xw") wait (traffic_over);

        // every codeword of the case writes all 256 words of its half and the decoder reads
        // them, so the errors go in once the last of the eight codewords has been released;
        // the test counts any tile write to a planted word
        if (which == "llr") begin
          llr_watch.delete();
          llr_overwrites = 0;
          while (llr_releases < 8) @(posedge clk);
          llr_watch = '{256 * sbe_bank[0] + sbe_word[0], 256 * sbe_bank[1] + sbe_word[1],
                        256 * dbe_bank + dbe_word};
        end

        // the payload fifo checks only words holding beats not yet sent, so its errors go into
        // such words while the switch is stalled for four passes
        if (which == "payload") begin
          int live;
          do begin
            @(posedge clk);
            live = int'(u_dut.u_egress.u_fifo.wr_q - u_dut.u_egress.u_fifo.rd_q);
          end while (live < 8);
          u_switch.stall = 1'b1;
          wait_cycles(20);
          // the look-ahead buffer can still take four beats once the record is committed
          sbe_word = '{int'(u_dut.u_egress.u_fifo.rd_q[6:0] + 7'd5),
                       int'(u_dut.u_egress.u_fifo.rd_q[6:0] + 7'd6)};
          dbe_word = int'(u_dut.u_egress.u_fifo.rd_q[6:0] + 7'd7);
          // the double error goes in the check bits, so the beat's data stay right and only the
          // error bit of the stream marks it
          dbe_bit = AXO_W + 1;
        end else if (which != "llr") begin
          wait_cycles(3000);
          wait_scrub_passes(1, 400_000, passes);
        end
        u_apb.read(A_CNT_SBE, sbe0);
        u_apb.read(A_CNT_DBE, dbe0);
        u_apb.read(A_CNT_FATAL, fatal0);

        @(negedge clk);
        for (int k = 0; k < 2; k++) begin
          orig_word[k] = scrub_word(r[sbe_bank[k]], sbe_word[k]);
          scrub_flip(r[sbe_bank[k]], sbe_word[k], sbe_bit[k]);
        end
        wait_scrub_passes(2, 400_000, passes);
        u_apb.read(A_CNT_SBE, sbe1);
        check(sbe1 == sbe0 + 32'd2,
              $sformatf("%s: CNT_SBE rose by %0d in a pass, two errors planted", which, sbe1 - sbe0));
        for (int k = 0; k < 2; k++)
          check(scrub_word(r[sbe_bank[k]], sbe_word[k]) === orig_word[k],
                $sformatf("%s: word %0d of bank %0d not repaired", which, sbe_word[k], sbe_bank[k]));

        // a repaired word is not found again; then the double error
        @(negedge clk);
        scrub_flip(r[dbe_bank], dbe_word, dbe_bit);
        scrub_flip(r[dbe_bank], dbe_word, dbe_bit + 1);
        wait_scrub_passes(2, 400_000, passes);

        // the payload beat is counted by the egress read that sends it
        if (which == "payload") begin
          u_switch.stall = 1'b0;
          while (u_sb.n_err_beats == 0 && !traffic_over) @(posedge clk);
          wait_cycles(20);
        end
        u_apb.read(A_CNT_SBE, sbe2);
        u_apb.read(A_CNT_DBE, dbe1);
        u_apb.read(A_CNT_FATAL, fatal1);
        u_apb.read(A_IRQ_STATUS, irq_status);
        check(sbe2 == sbe1, $sformatf("%s: CNT_SBE rose by %0d after the repair", which, sbe2 - sbe1));
        // no reader meets the job, plan, extrinsic or llr word, so only a control memory visit counts
        // it; the payload beat's read counts it
        if (r[0].control || which == "payload") begin
          check(dbe1 == dbe0 + 32'd1, $sformatf("%s: CNT_DBE rose by %0d after a double error, expected 1",
                                                which, dbe1 - dbe0));
          check(irq_status[IRQ_DBE] === 1'b1, $sformatf("%s: IRQ_STATUS 0x%03h without DBE", which, irq_status));
        end else begin
          check(dbe1 == dbe0, $sformatf("%s: CNT_DBE rose by %0d after a double error no reader met", which,
                                        dbe1 - dbe0));
        end
        if (r[0].control) begin
          check(fatal1 == fatal0 + 32'd1, $sformatf("%s: CNT_FATAL %0d after a control memory double error",
                                                    which, fatal1));
          check(irq_status[IRQ_FATAL] === 1'b1, $sformatf("%s: IRQ_STATUS 0x%03h without FATAL", which,
                                                          irq_status));
        end else begin
          check(fatal1 == 0, $sformatf("%s: CNT_FATAL %0d after a data memory double error", which, fatal1));
        end
        $display("  %s: words %0d and %0d repaired, CNT_SBE %0d -> %0d -> %0d, CNT_DBE %0d -> %0d, CNT_FATAL %0d",
                 which, sbe_word[0], sbe_word[1], sbe0, sbe1, sbe2, dbe0, dbe1, fatal1);
        if (which == "llr") begin
          check(llr_overwrites == 0,
                $sformatf("llr: %0d tile writes to a planted word before the checks", llr_overwrites));
          llr_watch.delete();
        end
      end
    join
    if (which == "payload")
      check(u_sb.n_err_beats > 0, "payload: no beat of the stream carried the error bit");

    traffic_ctrl_extra = 32'h0;
  endtask

  initial begin
    wait (test_started);
    if (test_name == "scrub_job") begin
      test_claimed = 1'b1;
      test_scrub_memory("job");
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "scrub_plan") begin
      test_claimed = 1'b1;
      test_scrub_memory("plan");
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "scrub_xw") begin
      test_claimed = 1'b1;
      test_scrub_memory("xw");
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "scrub_payload") begin
      test_claimed = 1'b1;
      test_scrub_memory("payload");
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "scrub_llr") begin
      test_claimed = 1'b1;
      test_scrub_memory("llr");
      test_done = 1'b1;
    end
  end

  // a double-bit error in the first page link that timing recovery reads for the first burst it
  // takes: that burst alone ends in one dropped header with cause 6, the other seven decode, the
  // error is fatal, and after the drain the reclaim walk has returned the pages past the broken
  // link, so every page and every job is free at the end
  int tb_link[N_PAGES];

  always @(posedge clk) begin
    if (u_dut.fe_link_wr.valid === 1'b1) tb_link[int'(u_dut.fe_link_wr.page)] = int'(u_dut.fe_link_wr.next);
  end

  task automatic test_link_abort();
    int          victim;
    int          head;
    int          tail;
    int          carrier;
    int          leak;
    int          owned;
    int          lost;
    logic [31:0] fatal;
    logic [31:0] dropped;
    logic [31:0] cause6;
    logic [31:0] irq_status;
    logic [31:0] decoded;
    int          n_others;
    exp_burst    e;
    u_sb.model_mem_flags = 1'b0;
    leak = 0;
    n_others = 0;
    // the traffic helper's own decode count would include the victim, so the other bursts are
    // held to decoded here instead
    fork
      test_traffic("multi_carrier", 1'b0);
      begin
        wait (u_chan.playing === 1'b1);
        find_memories();
        do @(posedge clk);
        while (!(u_dut.tr_job.valid === 1'b1 && u_dut.tr_job_ready === 1'b1));
        victim  = int'(u_dut.tr_job.job);
        head    = int'(u_dut.tr_job.head);
        tail    = int'(u_dut.tr_job.tail);
        carrier = int'(u_dut.tr_job.carrier);
        @(negedge clk);
        flip_link_bit(head, 1);
        flip_link_bit(head, 2);
        for (int p = tb_link[head]; leak < N_PAGES; p = tb_link[p]) begin
          leak++;
          if (p == tail) break;
        end
        // no header has been sent yet, and the victim is the first burst of its carrier
        for (int c = 0; c < N_CARRIERS; c++) begin
          foreach (u_sb.exp_q[c][k]) begin
            u_sb.exp_q[c][k].status_ok = 4'b0001;
            n_others++;
          end
        end
        n_others--;
        e = u_sb.exp_q[carrier][0];
        e.status_ok = 4'b1000;
        e.cause     = int'(CAUSE_CTRL_MEM);
        e.dbe       = 1;
        $display("  double-bit error in the link of page %0d, head of job %0d (carrier %0d plan %0d), %0d pages behind it",
                 head, victim, carrier, e.plan_idx, leak);
      end
    join
    // idle time, then one walk over every page
    wait_cycles(4000);

    u_apb.read(A_CNT_FATAL, fatal);
    u_apb.read(A_CNT_DROPPED, dropped);
    u_apb.read(A_CNT_CAUSE1 + 16'(4 * (int'(CAUSE_CTRL_MEM) - 1)), cause6);
    u_apb.read(A_IRQ_STATUS, irq_status);
    u_apb.read(A_CNT_DECODED, decoded);
    check(decoded == 32'(n_others), $sformatf("CNT_DECODED %0d, expected %0d", decoded, n_others));
    check(dropped == 1 && cause6 == 1, $sformatf("CNT_DROPPED %0d and CNT_CAUSE6 %0d, expected 1 and 1",
                                                 dropped, cause6));
    check(fatal == 1, $sformatf("CNT_FATAL %0d after a page link double error, expected 1", fatal));
    check(irq_status[IRQ_FATAL] === 1'b1, $sformatf("IRQ_STATUS 0x%03h without FATAL", irq_status));
    owned = 0;
    lost  = 0;
    for (int p = 0; p < N_PAGES; p++) begin
      if (u_dut.u_burst_buffer.u_page_alloc.page_state[p] == 2) owned++;
      if (u_dut.u_burst_buffer.u_page_alloc.page_state[p] == 3) lost++;
    end
    check(owned == 0 && lost == 0, $sformatf("%0d pages owned and %0d lost at the end, expected 0 and 0",
                                             owned, lost));
    check(int'(u_dut.u_burst_buffer.u_job_manager.unused_fj_count) == N_JOBS,
          $sformatf("%0d free jobs at the end, expected %0d",
                    u_dut.u_burst_buffer.u_job_manager.unused_fj_count, N_JOBS));
    $display("  CNT_DROPPED %0d, CNT_CAUSE6 %0d, CNT_FATAL %0d, %0d pages owned at the end", dropped, cause6,
             fatal, owned);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "link_abort") begin
      test_claimed = 1'b1;
      test_link_abort();
      test_done = 1'b1;
    end
  end
