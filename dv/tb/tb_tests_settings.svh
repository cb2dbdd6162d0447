  // reset values, switches of the shadow tables, unmapped addresses and the held and kept table words

  // every header on the switch stream, in order
  hdr_fields_t settings_headers[$];
  bit          settings_watch = 1'b0;

  always @(u_sb.n_headers) if (settings_watch) settings_headers.push_back(u_sb.cur);

  // detector and decoder settings of the traffic tests, with LOOP left as it is
  task automatic settings_detect_decode();
    reg_write(A_DETECT, {16'h0, 8'd182, 8'd40});
    reg_write(A_NOTCH, {8'd64, 4'd2, 4'd3, 8'd200, 8'd230});
    reg_write(A_ALPHA_LO, {2'b0, 6'd16, 6'd13, 6'd10, 6'd8, 6'd0});
    reg_write(A_ALPHA_HI, {14'b0, 6'd26, 6'd22, 6'd19});
    reg_write(A_BETA_LO, {2'b0, 6'd14, 6'd12, 6'd10, 6'd8, 6'd6});
    reg_write(A_BETA_HI, {14'b0, 6'd20, 6'd18, 6'd16});
  endtask

  // a case of dv/tests/cases/settings_cases.py, its plan committed for the beat file's own tick and one
  // decoded record expected for every burst
  task automatic settings_case(input string name, input bit loop_at_reset, output bit ok);
    string    root;
    string    cmd;
    exp_burst e;
    ok = 1'b0;
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    u_sb.model_compare = 1'b1;
    u_sb.model_max_resource_drops = 0;
    if (u_sb.model_mem_flags) u_sb.unit_compare = 1'b1;
    if (!$value$plusargs("root=%s", root)) root = "../..";
    cmd = $sformatf("python3 %s/dv/tests/cases/settings_cases.py --out %s %s > %s.log 2>&1", root, case_dir,
                    name, name);
    if ($system(cmd) != 0) begin
      error($sformatf("case generator failed: %s", cmd));
      return;
    end
    reset_and_init();

    load_plan({case_dir, "/", name, "/plan.txt"}, ok);
    if (!ok) begin
      error("plan file incomplete");
      return;
    end
    program_plan();
    for (int c = 0; c < N_CARRIERS; c++) tbl_write(T_PLAN_INDEX, c, 64'h0);
    reg_write(A_CTRL, CTRL_RUN);
    if (loop_at_reset) settings_detect_decode();
    else tb_loop_settings();
    commit_and_tick();
    program_plan();
    commit();

    foreach (plan_list[k]) begin
      e = new();
      e.carrier      = plan_list[k].carrier;
      e.bank         = 0;
      e.plan_idx     = plan_list[k].plan_idx;
      e.slot         = u_timing.next_slot;
      e.modulation   = plan_list[k].modulation;
      e.code         = plan_list[k].code;
      e.uw           = plan_list[k].uw;
      e.status_ok    = 4'b0001;
      e.have_payload = 1'b1;
      e.payload      = plan_list[k].payload;
      e.name         = name;
      u_sb.expect_burst(e);
    end
    settings_headers.delete();
    settings_watch = 1'b1;
  endtask

  task automatic settings_wait_headers(input longint limit, input string what);
    longint start;
    start = cycle;
    while (u_sb.outstanding() > 0 && cycle - start < limit) wait_cycles(100);
    wait_cycles(2000);
    check(u_sb.outstanding() == 0, $sformatf("%s: %0d headers missing", what, u_sb.outstanding()));
  endtask

  // two bursts of one carrier at one level with LOOP as reset leaves it: the second opens with the gain
  // that the first trained, which must be close to the first one's
  task automatic test_loop_reset_agc();
    bit     ok;
    longint n_lines;
    int     gain_step;
    settings_case("loop_reset_agc", 1'b1, ok);
    if (!ok) return;
    u_apb.expect_read(A_LOOP + ACTIVE_OFFSET, reg_model[A_LOOP + ACTIVE_OFFSET], '1, 1'b0,
                      "LOOP_ACTIVE at its reset value");

    u_switch.ready_percent = 100;
    u_chan.play_file({case_dir, "/loop_reset_agc/beats.hex"}, n_lines);
    check(n_lines > 0, "empty beat file");
    settings_wait_headers(100_000, "loop_reset_agc");
    u_apb.expect_read(A_CNT_DECODED, 32'd2, '1, 1'b0, "both bursts decoded");

    if (settings_headers.size() != 2) begin
      error($sformatf("%0d headers, expected 2", settings_headers.size()));
      return;
    end
    gain_step = int'(settings_headers[1].gain) - int'(settings_headers[0].gain);
    $display("  gain %0d then %0d, esn0 %0d then %0d (0.25 dB)", settings_headers[0].gain,
             settings_headers[1].gain, $signed(settings_headers[0].esn0), $signed(settings_headers[1].esn0));
    // one gain code is an eighth of an octave or less, and the page gives the second burst about 0.5 dB
    check(gain_step >= -2 && gain_step <= 2,
          $sformatf("second burst opens with gain %0d against %0d of the first", settings_headers[1].gain,
                    settings_headers[0].gain));
  endtask

  // new symbols of uw 2 committed while a burst of uw 2 is captured across the tick that applies them
  localparam logic [63:0] UW2_NEW_LOW  = 64'h0123_4567_89AB_CDEF;
  localparam logic [63:0] UW2_NEW_HIGH = 64'hFEDC_BA98_7654_3210;

  task automatic test_uw_switch_inflight();
    bit          ok;
    longint      n_lines;
    int unsigned ticks;
    longint      first_tick;
    longint      switch_tick;
    int          freq;
    int          esn0;
    settings_case("uw_switch_inflight", 1'b0, ok);
    if (!ok) return;

    u_switch.stall = 1'b1;
    ticks = u_timing.n_ticks;
    fork
      u_chan.play_file({case_dir, "/uw_switch_inflight/beats.hex"}, n_lines);
      begin
        wait (u_timing.n_ticks != ticks);
        first_tick = u_timing.last_tick_cycle;
        while (u_timing.cycle < first_tick + 3200) @(posedge clk);
        tbl_write(T_UW, 4, UW2_NEW_LOW);
        tbl_write(T_UW, 5, UW2_NEW_HIGH);
        commit();
        check(u_timing.cycle < first_tick + 7900, "uw rewrite and commit not done before the second tick");
        while (u_timing.cycle + 1 < first_tick + 8000) @(posedge clk);
        u_timing.tick();
        wait_cycles(1);
        switch_tick = u_timing.last_tick_cycle;
        wait_cycles(3);
        u_apb.expect_read(A_STATUS, 32'h5, 32'h7, 1'b0, "bank 1 active after the uw switch");
        while (u_timing.cycle < switch_tick + 4000) @(posedge clk);
        u_switch.stall = 1'b0;
      end
    join
    check(n_lines > 0, "empty beat file");
    $display("  ticks at cycles %0d and %0d", first_tick, switch_tick);
    settings_wait_headers(100_000, "uw_switch_inflight");
    tbl_expect(T_UW, 4, UW2_NEW_LOW, "uw 2 after the switch");

    if (settings_headers.size() != 1) begin
      error($sformatf("%0d headers, expected 1", settings_headers.size()));
      return;
    end
    freq = int'($signed(settings_headers[0].freq_offset));
    esn0 = int'($signed(settings_headers[0].esn0));
    check(settings_headers[0].payload_bytes == 81,
          $sformatf("%0d payload bytes, expected 81", settings_headers[0].payload_bytes));
    // sent without an offset; 32 is 2^-11 cycle a symbol
    check(freq >= -32 && freq <= 32, $sformatf("freq_offset %0d, sent at 0", freq));
    // the largest error of the carrier page at 25 dB, QPSK with pilots, is 6.75 dB
    check(esn0 >= 4 * 25 - 27 && esn0 <= 4 * 25 + 27, $sformatf("esn0 %0d (0.25 dB), sent at 25 dB", esn0));
  endtask

  // writes of 0x15 to addresses of no register, at the offsets of COMMIT, DETECT and IRQ_ENABLE
  task automatic test_apb_unmapped();
    logic [15:0] pages[$];
    logic [15:0] offsets[$];
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    reset_and_init();

    pages   = '{16'h1000, 16'h2000, 16'h3000, 16'h8000, 16'hA000, 16'hF000};
    offsets = '{A_COMMIT, A_DETECT, A_IRQ_ENABLE};
    foreach (pages[p])
      foreach (offsets[k])
        u_apb.expect_write(pages[p] | offsets[k], 32'h0000_0015, 1'b1, 4'hf,
                           $sformatf("unmapped write 0x%04h", pages[p] | offsets[k]));
    check_all_regs("after unmapped writes", 1'b0);

    // no switch is pending, so the tick keeps the bank and the active copies
    wait_cycles(2);
    u_timing.tick();
    wait_cycles(2);
    check_all_regs("after the tick", 1'b0);
  endtask

  // word-1 and word-0 accesses to an entry beyond a table's size: every one refused, no held or
  // kept word changed, and no entry of the table written
  task automatic settings_beyond(input int t, input int entry);
    logic [31:0] data;
    logic        err;
    string       what;
    what = $sformatf("table %0d entry %0d", t, entry);

    u_apb.expect_write(table_addr(T_UW, 3, 1), 32'h600D_0000 | 32'(entry), 1'b0, 4'hf, "held word");
    u_apb.expect_write(table_addr(t, entry, 1), 32'hBAD0_0001, 1'b1, 4'hf, {what, " word-1 write"});
    u_apb.expect_write(table_addr(t, entry, 0), 32'hBAD0_0000, 1'b1, 4'hf, {what, " word-0 write"});
    u_apb.expect_write(table_addr(T_UW, 3, 0), 32'h1357_9BDF, 1'b0, 4'hf, "uw 3 word 0");
    tbl_expect(T_UW, 3, {32'h600D_0000 | 32'(entry), 32'h1357_9BDF}, {"held word after ", what});

    u_apb.expect_read(table_addr(T_UW, 3, 0), 32'h1357_9BDF, '1, 1'b0, "uw 3 word 0");
    u_apb.access(1'b0, table_addr(t, entry, 0), 32'h0, 4'h0, 3'h0, data, err);
    check(err === 1'b1 && data === 32'h0,
          $sformatf("%s word-0 read: 0x%08h pslverr %b, expected an error", what, data, err));
    u_apb.access(1'b0, table_addr(t, entry, 1), 32'h0, 4'h0, 3'h0, data, err);
    check(err === 1'b1 && data === 32'h0,
          $sformatf("%s word-1 read: 0x%08h pslverr %b, expected an error", what, data, err));
    u_apb.expect_read(table_addr(T_UW, 3, 1), 32'h600D_0000 | 32'(entry), '1, 1'b0,
                      {"kept word after ", what});
  endtask

  task automatic test_table_held_word();
    logic [31:0] data;
    logic        err;
    int          n_refused;
    longint      start;
    int          beyond[5];
    int          tables[5];
    logic [63:0] alias_value[5][2];
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    reset_and_init();

    // word 0 retried while the sweep after a switch refuses plan writes
    commit();
    wait_cycles(2);
    u_timing.tick();
    foreach (regs[k]) if (regs[k].kind == REG_SHADOW)
      reg_model[regs[k].addr + ACTIVE_OFFSET] = reg_model[regs[k].addr];
    reg_model[A_STATUS][ST_BANK] = ~reg_model[A_STATUS][ST_BANK];
    wait_cycles(1);
    u_apb.expect_write(table_addr(T_PLAN, 9, 1), 32'h0000_C3A5, 1'b0, 4'hf, "plan 9 word 1 in the sweep");
    n_refused = 0;
    start = cycle;
    forever begin
      u_apb.access(1'b1, table_addr(T_PLAN, 9, 0), 32'h2468_ACE1, 4'hf, 3'h0, data, err);
      if (err !== 1'b1 || cycle - start > SWEEP_CYCLES + 100) break;
      n_refused++;
    end
    $display("  %0d word-0 writes refused in the sweep", n_refused);
    check(n_refused > 0, "no word-0 write refused in the sweep, the case is not shown");
    check(err === 1'b0, "word-0 write still refused after the sweep");
    tbl_expect(T_PLAN, 9, 64'h0000_C3A5_2468_ACE1, "plan 9 after refused word-0 writes");

    // word 0 refused for its strobes and while a commit is pending
    u_apb.expect_write(table_addr(T_UW, 6, 1), 32'hA5A5_0F0F, 1'b0, 4'hf, "uw 6 word 1");
    u_apb.expect_write(table_addr(T_UW, 6, 0), 32'h7777_7777, 1'b1, 4'b0111, "uw 6 word 0 partial strobes");
    u_apb.expect_write(table_addr(T_UW, 6, 0), 32'h3333_3333, 1'b0, 4'hf, "uw 6 word 0");
    tbl_expect(T_UW, 6, 64'hA5A5_0F0F_3333_3333, "uw 6 after a refused partial write");
    u_apb.expect_write(table_addr(T_UW, 6, 1), 32'h5A5A_F0F0, 1'b0, 4'hf, "uw 6 word 1");
    commit();
    u_apb.expect_write(table_addr(T_UW, 6, 0), 32'h4444_4444, 1'b1, 4'hf, "uw 6 word 0 while pending");
    wait_cycles(2);
    u_timing.tick();
    foreach (regs[k]) if (regs[k].kind == REG_SHADOW)
      reg_model[regs[k].addr + ACTIVE_OFFSET] = reg_model[regs[k].addr];
    reg_model[A_STATUS][ST_BANK] = ~reg_model[A_STATUS][ST_BANK];
    wait_cycles(2);
    u_apb.expect_write(table_addr(T_UW, 6, 0), 32'h5555_5555, 1'b0, 4'hf, "uw 6 word 0 after the tick");
    tbl_expect(T_UW, 6, 64'h5A5A_F0F0_5555_5555, "uw 6 after a word-0 write refused while pending");

    // BIAS entry 171 refuses word 0, and the held word stays
    u_apb.expect_write(16'h580C, 32'h1F62_A485, 1'b0, 4'hf, "uw 1 word 1");
    u_apb.expect_write(16'h6558, 32'h0000_0000, 1'b1, 4'hf, "bias 171 word 0");
    u_apb.expect_write(16'h5808, 32'h1111_1111, 1'b0, 4'hf, "uw 1 word 0");
    tbl_expect(T_UW, 1, 64'h1F62_A485_1111_1111, "uw 1 after a refused bias 171 write");

    // BIAS entry 146 refuses a read, and the kept word stays
    tbl_write(T_UW, 2, 64'hDEAD_BEEF_0246_8ACE);
    u_apb.expect_read(16'h5810, 32'h0246_8ACE, '1, 1'b0, "uw 2 word 0");
    u_apb.expect_read(16'h6490, 32'h0, '1, 1'b1, "bias 146 word 0");
    u_apb.expect_read(16'h5814, 32'hDEAD_BEEF, '1, 1'b0, "uw 2 word 1 after a refused bias 146 read");

    // entries beyond each table's size, with the entries they would alias onto kept
    tables = '{T_BIAS, T_CODE, T_PLAN_INDEX, T_CCFG, T_UW};
    foreach (tables[k]) begin
      beyond[k] = TABLE_ENTRIES[tables[k]];
      for (int n = 0; n < 2; n++) begin
        alias_value[k][n] = {$urandom, $urandom} & TABLE_MASK[tables[k]];
        if (tables[k] == T_PLAN_INDEX) alias_value[k][n][16:8] = '0;
        if (n == 0 || 200 % beyond[k] != 0) tbl_write(tables[k], n * (200 % beyond[k]), alias_value[k][n]);
      end
    end
    foreach (tables[k]) begin
      settings_beyond(tables[k], beyond[k]);
      settings_beyond(tables[k], 200);
    end
    foreach (tables[k])
      for (int n = 0; n < 2; n++)
        if (n == 0 || 200 % beyond[k] != 0)
          tbl_expect(tables[k], n * (200 % beyond[k]), alias_value[k][n], "entry under an out-of-range address");
    check_all_regs("after the table accesses", 1'b0);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "loop_reset_agc") begin
      test_claimed = 1'b1;
      test_loop_reset_agc();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "uw_switch_inflight") begin
      test_claimed = 1'b1;
      test_uw_switch_inflight();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "apb_unmapped") begin
      test_claimed = 1'b1;
      test_apb_unmapped();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "table_held_word") begin
      test_claimed = 1'b1;
      test_table_held_word();
      test_done = 1'b1;
    end
  end
