  // header order, entries not reached, restart after idle ticks, stalls and settings at switches

  // code table of the noise tests: 0 (64,57)^2, 1 (32,26) shortened to 16 x 16, 2 (32,26)^2
  localparam int ORDER_CODE_LONG[3] = '{1, 0, 0};
  localparam int ORDER_CODE_SHORT[3] = '{0, 16, 0};

  function automatic int order_n_symbols(input int modulation, input int code);
    int n;
    int bits;
    int n_data;
    n = ORDER_CODE_LONG[code] ? 64 : 32;
    bits = (n - ORDER_CODE_SHORT[code]) * (n - ORDER_CODE_SHORT[code]);
    n_data = (bits + modulation + 1) / (modulation + 2);
    return 64 + n_data + 16 * (n_data / 256);
  endfunction

  function automatic logic [63:0] order_entry(input int carrier, input int start, input int length,
                                              input int modulation, input int code, input int uw);
    logic [63:0] e;
    e = '0;
    e[4:0]   = 5'(carrier);
    e[28:5]  = 24'(start);
    e[40:29] = 12'(length);
    e[42:41] = 2'(modulation);
    e[45:43] = 3'(code);
    e[47:46] = 2'(uw);
    return e;
  endfunction

  task automatic order_tables();
    for (int k = 0; k < 3; k++)
      tbl_write(T_CODE, k, {51'h0, 1'(ORDER_CODE_LONG[k]), 6'(ORDER_CODE_SHORT[k]),
                            6'(ORDER_CODE_SHORT[k])});
    for (int u = 0; u < 8; u++) tbl_write(T_UW, u, {$urandom, $urandom});
  endtask

  function automatic exp_burst order_expect(input int carrier, input int bank, input int plan_idx,
                                            input logic [SLOT_W-1:0] slot, input logic [63:0] e,
                                            input bit [3:0] status_ok, input int cause,
                                            input string name);
    exp_burst x;
    x = new();
    x.carrier    = carrier;
    x.bank       = bank;
    x.plan_idx   = plan_idx;
    x.slot       = slot;
    x.modulation = int'(e[42:41]);
    x.code       = int'(e[45:43]);
    x.uw         = int'(e[47:46]);
    x.status_ok  = status_ok;
    x.cause      = cause;
    x.name       = name;
    return x;
  endfunction

  // noise on the listed carriers, n samples each, then the channel goes quiet
  task automatic order_noise(input int carriers[$], input int n);
    u_chan.flush();
    for (int c = 0; c < N_CARRIERS; c++) u_chan.weight[c] = 0;
    foreach (carriers[k]) u_chan.weight[carriers[k]] = 1;
    for (int s = 0; s < n; s++) foreach (carriers[k]) u_chan.push(carriers[k], u_chan.noise(), u_chan.noise());
    u_chan.start();
    u_chan.drain();
    u_chan.stop();
    wait_cycles(20);
  endtask

  // every page back on the free list or in the prefetch, every job in the free-job fifo
  task automatic order_check_free(input string what);
    int owned;
    int lost;
    owned = 0;
    lost  = 0;
    for (int p = 0; p < N_PAGES; p++) begin
      if (u_dut.u_burst_buffer.u_page_alloc.page_state[p] == 2) owned++;
      if (u_dut.u_burst_buffer.u_page_alloc.page_state[p] == 3) lost++;
    end
    check(owned == 0 && lost == 0, $sformatf("%s: %0d pages owned and %0d lost at the end", what, owned, lost));
    check(int'(u_dut.u_burst_buffer.u_job_manager.unused_fj_count) == N_JOBS,
          $sformatf("%s: %0d free jobs at the end, expected %0d", what,
                    u_dut.u_burst_buffer.u_job_manager.unused_fj_count, N_JOBS));
  endtask

  task automatic order_wait_headers(input longint limit, input string what);
    longint start;
    start = cycle;
    while (u_sb.outstanding() > 0 && cycle - start < limit) wait_cycles(200);
    wait_cycles(2000);
    check(u_sb.outstanding() == 0, $sformatf("%s: %0d headers missing", what, u_sb.outstanding()));
  endtask

  // entries whose start the superframe never reaches, and a carrier idle for 16 ticks
  task automatic test_not_reached();
    logic [63:0] ccfg[N_CARRIERS];
    logic [63:0] plan_a[$];
    logic [63:0] plan_b[$];
    logic [63:0] e;
    logic [SLOT_W-1:0] slot_a;
    logic [SLOT_W-1:0] slot_b;
    logic [SLOT_W-1:0] slot_c;
    logic [31:0] data;
    int          carriers[$];
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    u_sb.model_compare = 1'b1;
    u_sb.unit_compare = 1'b1;
    u_sb.model_max_resource_drops = 0;
    reset_and_init();
    order_tables();
    for (int c = 0; c < N_CARRIERS; c++) ccfg[c] = 64'h0;
    carriers = '{3, 17, 20, 28};
    foreach (carriers[k]) ccfg[carriers[k]] = CCFG_ON;

    // plan a, 2,000 samples a carrier: carrier 3 misses its last two entries, carrier 17 its only one
    plan_a = '{order_entry(3, 500, 192, 0, 1, 0), order_entry(3, 2600, 150, 1, 1, 1),
               order_entry(3, 3400, 128, 2, 1, 2), order_entry(17, 5000, 192, 0, 1, 3),
               order_entry(20, 100, 192, 0, 1, 0), order_entry(28, 100, 192, 0, 1, 1),
               order_entry(28, 900, 150, 1, 1, 2), order_entry(28, 1800, 192, 0, 1, 3)};
    foreach (plan_a[k]) tbl_write(T_PLAN, k, plan_a[k]);
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, 64'h0);
      tbl_write(T_CCFG, c, ccfg[c]);
    end
    tbl_write(T_PLAN_INDEX, 3, {47'h0, 9'd3, 8'd0});
    tbl_write(T_PLAN_INDEX, 17, {47'h0, 9'd1, 8'd3});
    tbl_write(T_PLAN_INDEX, 20, {47'h0, 9'd1, 8'd4});
    tbl_write(T_PLAN_INDEX, 28, {47'h0, 9'd3, 8'd5});
    reg_write(A_CTRL, CTRL_RUN);
    tb_loop_settings();
    slot_a = u_timing.next_slot;
    commit_and_tick();

    // plan b in bank 0; carrier 20 starts at 0, so its window opens before the tick. The carriers
    // the sweep holds start late, because the cycle in which the sweep lets a carrier go is free.
    plan_b = '{order_entry(3, 200, 192, 0, 1, 1), order_entry(17, 200, 192, 0, 1, 2),
               order_entry(28, 300, 192, 0, 1, 0), order_entry(20, 0, 192, 0, 1, 3)};
    foreach (plan_b[k]) tbl_write(T_PLAN, 20 + k, plan_b[k]);
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, 64'h0);
      tbl_write(T_CCFG, c, ccfg[c]);
    end
    tbl_write(T_PLAN_INDEX, 3, {47'h0, 9'd1, 8'd20});
    tbl_write(T_PLAN_INDEX, 17, {47'h0, 9'd1, 8'd21});
    tbl_write(T_PLAN_INDEX, 28, {47'h0, 9'd1, 8'd22});
    tbl_write(T_PLAN_INDEX, 20, {47'h0, 9'd1, 8'd23});
    commit();

    u_sb.expect_burst(order_expect(3, 1, 0, slot_a, plan_a[0], 4'b0110, -1, "plan a"));
    u_sb.expect_burst(order_expect(3, 1, 1, slot_a, plan_a[1], 4'b1000, 9, "not reached"));
    u_sb.expect_burst(order_expect(3, 1, 2, slot_a, plan_a[2], 4'b1000, 9, "not reached"));
    u_sb.expect_burst(order_expect(17, 1, 3, slot_a, plan_a[3], 4'b1000, 9, "not reached"));
    u_sb.expect_burst(order_expect(20, 1, 4, slot_a, plan_a[4], 4'b0110, -1, "plan a"));
    for (int k = 5; k < 8; k++)
      u_sb.expect_burst(order_expect(28, 1, k, slot_a, plan_a[k], 4'b0110, -1, "plan a"));

    u_switch.ready_percent = 50;
    u_chan.noise_amp = 200;
    order_noise('{3, 17, 20, 28}, 2000);
    slot_b = u_timing.next_slot;
    u_sb.expect_burst(order_expect(3, 0, 20, slot_b, plan_b[0], 4'b0110, -1, "plan b"));
    u_sb.expect_burst(order_expect(17, 0, 21, slot_b, plan_b[1], 4'b0110, -1, "plan b"));
    u_sb.expect_burst(order_expect(28, 0, 22, slot_b, plan_b[2], 4'b0110, -1, "plan b"));
    u_sb.expect_burst(order_expect(20, 0, 23, slot_b, plan_b[3], 4'b0110, -1, "plan b"));
    u_timing.tick();
    order_noise('{3, 17, 20, 28}, 1500);
    order_wait_headers(300_000, "plans a and b");

    // carrier 20 sees no sample for 16 ticks, then plan c gives it one burst at 300
    e = order_entry(20, 300, 192, 0, 1, 3);
    tbl_write(T_PLAN, 40, e);
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, 64'h0);
      tbl_write(T_CCFG, c, ccfg[c]);
    end
    tbl_write(T_PLAN_INDEX, 20, {47'h0, 9'd1, 8'd40});

    // the first tick ends plan b's served superframe, every later one a superframe without
    // samples, whose entries the sweep drops with cause 10 and the superframe's slot
    for (int t = 1; t <= 15; t++)
      foreach (plan_b[k])
        u_sb.expect_burst(order_expect(int'(plan_b[k][4:0]), 0, 20 + k, slot_b + SLOT_W'(t), plan_b[k],
                                       4'b1000, CAUSE_NO_SAMPLE, "silent plan b"));
    for (int t = 0; t < 15; t++) begin
      u_timing.tick();
      wait_cycles(50);
    end
    commit();
    wait_cycles(10);
    slot_c = u_timing.next_slot;
    u_timing.tick();
    wait_cycles(10);
    u_apb.expect_read(A_STATUS, 32'h5, 32'h7, 1'b0, "bank 1 active for plan c");
    u_sb.expect_burst(order_expect(20, 1, 40, slot_c, e, 4'b0110, -1, "after 16 idle ticks"));
    order_noise('{20}, 1200);
    order_wait_headers(200_000, "plan c");

    u_apb.read(A_CNT_DROPPED, data);
    check(data == 32'd63, $sformatf("CNT_DROPPED %0d, expected 63", data));
    u_apb.read(A_CNT_LOST, data);
    check(data == 32'd0, $sformatf("CNT_LOST %0d", data));
    order_check_free("not_reached");
    $display("  %0d headers", u_sb.n_headers);
  endtask

  // a capture of zero samples beside one of noise, both at threshold 0: only the noise is detected
  task automatic test_silent_window();
    logic [63:0] e;
    logic [SLOT_W-1:0] slot;
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    u_sb.model_compare = 1'b1;
    u_sb.model_max_resource_drops = 0;
    reset_and_init();
    order_tables();
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, 64'h0);
      tbl_write(T_CCFG, c, (c == 7 || c == 8) ? CCFG_ON : 64'h0);
    end
    e = order_entry(7, 300, 192, 0, 1, 0);
    tbl_write(T_PLAN, 0, e);
    tbl_write(T_PLAN, 1, order_entry(8, 300, 192, 0, 1, 1));
    tbl_write(T_PLAN_INDEX, 7, {47'h0, 9'd1, 8'd0});
    tbl_write(T_PLAN_INDEX, 8, {47'h0, 9'd1, 8'd1});
    reg_write(A_CTRL, CTRL_RUN);
    tb_loop_settings();
    reg_write(A_DETECT, {16'h0, 8'd64, 8'd0});
    slot = u_timing.next_slot;
    commit_and_tick();
    u_sb.expect_burst(order_expect(7, 1, 0, slot, e, 4'b0100, -1, "silent"));
    u_sb.expect_burst(order_expect(8, 1, 1, slot, order_entry(8, 300, 192, 0, 1, 1), 4'b0011, -1, "noise"));

    u_switch.ready_percent = 80;
    u_chan.noise_amp = 200;
    u_chan.flush();
    for (int c = 0; c < N_CARRIERS; c++) u_chan.weight[c] = 0;
    u_chan.weight[7] = 1;
    u_chan.weight[8] = 1;
    for (int n = 0; n < 1200; n++) begin
      u_chan.push(7, 0, 0);
      u_chan.push(8, u_chan.noise(), u_chan.noise());
    end
    u_chan.start();
    u_chan.drain();
    u_chan.stop();
    order_wait_headers(200_000, "silent_window");
    u_apb.expect_read(A_CNT_NOTDET, 32'd1, '1, 1'b0, "one capture not detected");
    order_check_free("silent_window");
    $display("  %0d headers", u_sb.n_headers);
  endtask

  // egress stalled until the jobs run out, across a tick, then released
  task automatic test_stall_jobs();
    logic [63:0] e;
    logic [SLOT_W-1:0] slot;
    logic [31:0] data;
    int          carriers[$];
    int          idx;
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    u_sb.model_compare = 1'b1;
    u_sb.unit_compare = 1'b1;
    reset_and_init();
    order_tables();

    // eight carriers, twelve bursts each a superframe with one modulation, code and uw a carrier
    carriers = '{0, 4, 8, 12, 16, 20, 24, 28};
    idx = 0;
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, 64'h0);
      tbl_write(T_CCFG, c, 64'h0);
    end
    foreach (carriers[k]) begin
      tbl_write(T_CCFG, carriers[k], CCFG_ON);
      tbl_write(T_PLAN_INDEX, carriers[k], {47'h0, 9'd12, 8'(idx)});
      for (int b = 0; b < 12; b++) begin
        tbl_write(T_PLAN, idx, order_entry(carriers[k], 100 + 450 * b + 3 * k, 192, 0, 1, k % 4));
        idx++;
      end
    end
    reg_write(A_CTRL, CTRL_RUN);
    tb_loop_settings();
    commit_and_tick();

    // three superframes of the same plan; the switch takes nothing until the third
    u_switch.stall = 1'b1;
    u_chan.noise_amp = 200;
    for (int sf = 0; sf < 3; sf++) begin
      slot = u_timing.next_slot;
      if (sf == 0) slot = slot - 1;
      foreach (carriers[k])
        for (int b = 0; b < 12; b++) begin
          e = order_entry(carriers[k], 100 + 450 * b + 3 * k, 192, 0, 1, k % 4);
          u_sb.expect_burst(order_expect(carriers[k], 1, 12 * k + b, slot, e, 4'b1110, -1, "stall"));
        end
      if (sf > 0) u_timing.tick();
      if (sf == 2) begin
        fork
          begin
            wait_cycles(20_000);
            u_switch.stall = 1'b0;
            u_switch.ready_percent = 40;
          end
        join_none
      end
      order_noise(carriers, 5600);
    end
    order_wait_headers(400_000, "stall_jobs");

    u_apb.read(A_CNT_CAUSE1 + 4, data);
    check(data > 0, "no burst found the job table empty");
    $display("  %0d bursts without a job", data);
    u_apb.read(A_CNT_LOST, data);
    check(data == 32'd0, $sformatf("CNT_LOST %0d", data));
    order_check_free("stall_jobs");
    hang_expect_peaks("stall_jobs", "");
    $display("  %0d headers", u_sb.n_headers);
  endtask

  localparam int OT_PLAIN = 0;
  localparam int OT_SETTINGS = 1;
  localparam int OT_CODE = 2;
  localparam int OT_UW = 3;
  localparam int OT_BIAS = 4;

  // terminal-model traffic with bursts sent with a wrong CRC, and optionally a switch while bursts
  // are in flight: loop, ring ratio and decoder settings with the captures open, the code table
  // with every burst waiting behind a stalled switch, or the UW table and threshold between
  // detection requests, or the BIAS table with the captures open
  task automatic order_traffic(input string name, input int mode);
    string    root;
    string    dir;
    string    cmd;
    string    line;
    string    kind;
    bit       ok;
    longint   n_lines;
    exp_burst e;
    logic [SLOT_W-1:0] slot;
    int       fd;
    int       carrier;
    int       start;
    int       n_decoded;
    int       n_crc;
    bit       bad[int];
    bit       settings_switch;
    logic [31:0] data;
    int       n_det_seen;
    int       n_not_detected;
    int       n_closed;
    logic [31:0] detect;
    settings_switch = (mode == OT_SETTINGS);
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    u_sb.model_compare = 1'b1;
    u_sb.unit_compare = 1'b1;
    u_sb.model_max_resource_drops = 0;
    if (!$value$plusargs("root=%s", root)) root = "../..";
    dir = {case_dir, "/", name};
    cmd = $sformatf("python3 %s/dv/py/terminal.py --out %s %s > %s.log 2>&1", root, case_dir, name,
                    name);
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
    fd = $fopen({dir, "/plan.txt"}, "r");
    while ($fgets(line, fd) > 0) begin
      void'($sscanf(line, "%s", kind));
      if (kind == "crcfail") begin
        void'($sscanf(line, "crcfail %d %d", carrier, start));
        bad[carrier * 65536 + start] = 1'b1;
      end
    end
    $fclose(fd);

    program_plan();
    for (int c = 0; c < N_CARRIERS; c++) tbl_write(T_PLAN_INDEX, c, 64'h0);
    reg_write(A_CTRL, CTRL_RUN);
    tb_loop_settings();
    commit_and_tick();
    program_plan();
    commit();

    slot = u_timing.next_slot;
    n_decoded = 0;
    n_crc = 0;
    foreach (plan_list[k]) begin
      e = new();
      e.carrier    = plan_list[k].carrier;
      e.bank       = 0;
      e.plan_idx   = plan_list[k].plan_idx;
      e.slot       = slot;
      e.modulation = plan_list[k].modulation;
      e.code       = plan_list[k].code;
      e.uw         = plan_list[k].uw;
      e.name       = name;
      if (mode == OT_BIAS) begin
        e.notch0_engaged = plan_notch_engaged[e.carrier];
        e.notch0_bin     = plan_notch_bin[e.carrier];
      end
      if (bad.exists(e.carrier * 65536 + plan_list[k].start)) begin
        e.status_ok    = 4'b0010;
        e.have_payload = 1'b0;
        n_crc++;
      end else begin
        e.status_ok    = (mode == OT_UW) ? 4'b0101 : 4'b0001;
        e.have_payload = 1'b1;
        e.payload      = plan_list[k].payload;
        n_decoded++;
      end
      u_sb.expect_burst(e);
    end

    // other settings go live at a tick 16,000 cycles after the beat file's own tick
    if (settings_switch && !$test$plusargs("order_no_switch")) begin
      fork
        begin
          int n_ticks;
          n_ticks = u_timing.n_ticks;
          while (u_timing.n_ticks == n_ticks) wait_cycles(1);
          wait_cycles(50);
          reg_write(A_DETECT, {16'h0, 8'd64, 8'd40});
          reg_write(A_LOOP, {12'h0, 4'd1, 4'd1, 4'd0, 4'd0, 4'd6});
          reg_write(A_CTRL, CTRL_RUN & ~32'h70 | (32'd1 << 4));
          reg_write(A_ALPHA_LO, 32'h0);
          reg_write(A_ALPHA_HI, 32'h0);
          reg_write(A_BETA_LO, 32'h0);
          reg_write(A_BETA_HI, 32'h0);
          commit();
          wait_cycles(16_000 - 400);
          u_timing.tick();
        end
      join_none
    end

    // new symbols for uw 2 and 3 and a threshold of 150, switched between the second and third
    // detection requests; an idle correlator starts a search within a few cycles of its request
    if (mode == OT_UW) begin
      u_apb.read(A_DETECT, detect);
      fork
        begin
          int n_ticks;
          n_ticks = u_timing.n_ticks;
          while (u_timing.n_ticks == n_ticks) wait_cycles(1);
          wait_cycles(50);
          for (int u = 4; u < 8; u++) tbl_write(T_UW, u, {32'h0F0F_3C3C ^ 32'(u), 32'h5A5A_A5A5 ^ 32'(u)});
          reg_write(A_DETECT, {detect[31:8], 8'd150});
          commit();
          n_det_seen = 0;
          while (n_det_seen < 2) begin
            @(posedge clk);
            if (u_dut.u_burst_detector.u_sequencer.o_det_req.valid) begin
              n_det_seen++;
              // the model takes the UW and threshold one cycle after the request
              @(posedge clk);
              check(u_dut.u_burst_detector.u_uw_correlator.q_pop,
                    "the idle correlator did not take the request in the next cycle");
            end
          end
          wait_cycles(64);
          u_timing.tick();
        end
      join_none
    end

    // bias of 400 (0.1 symbol) for every entry of ksel 0, written once the first window has opened
    // and long before the first capture closes
    if (mode == OT_BIAS) begin
      fork
        begin
          int n_ticks;
          n_ticks = u_timing.n_ticks;
          while (u_timing.n_ticks == n_ticks) wait_cycles(1);
          do @(posedge clk); while (!u_dut.u_burst_detector.o_job_req.valid);
          n_closed = 0;
          fork
            forever begin
              @(posedge clk);
              if (u_dut.u_burst_detector.u_sequencer.o_job_close.valid) n_closed++;
            end
          join_none
          for (int b = 0; b < 32; b++) tbl_write(T_BIAS, b, 64'd1600);
          check(n_closed == 0, $sformatf("%0d captures closed before the BIAS writes completed", n_closed));
        end
      join_none
    end

    u_switch.ready_percent = 60;
    if (mode == OT_CODE) u_switch.stall = 1'b1;
    u_chan.play_file({dir, "/beats.hex"}, n_lines);
    check(n_lines > 0, "empty beat file");

    // other geometry for codes 1, 4 and 6 while every burst waits behind the stalled switch
    if (mode == OT_CODE) begin
      wait_cycles(2000);
      check(u_sb.n_headers == 0, $sformatf("%0d headers before the code switch", u_sb.n_headers));
      tbl_write(T_CODE, 1, {51'h0, 1'b1, 6'd0, 6'd0});
      tbl_write(T_CODE, 4, {51'h0, 1'b0, 6'd6, 6'd6});
      tbl_write(T_CODE, 6, {51'h0, 1'b0, 6'd0, 6'd4});
      commit();
      u_timing.tick();
      wait_cycles(200);
      u_switch.stall = 1'b0;
    end
    order_wait_headers(600_000, name);
    if (mode == OT_UW) begin
      u_apb.read(A_CNT_NOTDET, data);
      n_not_detected = int'(data);
      u_apb.read(A_CNT_DECODED, data);
      check(n_not_detected > 0 && data > 0,
            $sformatf("%0d not detected and %0d decoded across the UW switch", n_not_detected, data));
    end
    if (settings_switch && !$test$plusargs("order_no_switch")) begin
      u_apb.expect_read(A_STATUS, 32'h5, 32'h7, 1'b0, "bank 1 active after the settings switch");
      u_apb.expect_read(A_CTRL_ACTIVE_ADDR, CTRL_RUN & ~32'h70 | (32'd1 << 4), '1, 1'b0,
                        "one iteration active after the switch");
    end
    if (mode != OT_UW) begin
      u_apb.expect_read(A_CNT_DECODED, 32'(n_decoded), '1, 1'b0, "decoded count");
      u_apb.expect_read(A_CNT_CRC, 32'(n_crc), '1, 1'b0, "CRC failed count");
    end
    order_check_free(name);
    $display("  %0d headers, %0d payloads checked, %0d matched", u_sb.n_headers,
             u_sb.n_payload_checked, u_sb.n_payload_ok);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "not_reached") begin
      test_claimed = 1'b1;
      test_not_reached();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "silent_window") begin
      test_claimed = 1'b1;
      test_silent_window();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "stall_jobs") begin
      test_claimed = 1'b1;
      test_stall_jobs();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "crc_rewind") begin
      test_claimed = 1'b1;
      order_traffic("crc_rewind", OT_PLAIN);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "settings_switch") begin
      test_claimed = 1'b1;
      order_traffic("settings_switch", OT_SETTINGS);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "code_switch") begin
      test_claimed = 1'b1;
      order_traffic("code_switch", OT_CODE);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "bias_write") begin
      test_claimed = 1'b1;
      order_traffic("notch_cw", OT_BIAS);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "uw_switch") begin
      test_claimed = 1'b1;
      order_traffic("uw_switch", OT_UW);
      test_done = 1'b1;
    end
  end

  // long random run: superframe kinds, per-carrier rates and enables, random plans
  localparam int RS_MAX = 16;
  localparam int RK_MIXED = 0;
  localparam int RK_STALL = 1;
  localparam int RK_HEAVY = 2;
  localparam int RK_CALM = 3;
  localparam int RC_NORMAL = 0;
  localparam int RC_SHORT = 1;
  localparam int RC_INVALID = 2;
  localparam int RC_UNREACHED = 3;
  localparam int RC_DISABLED = 4;

  typedef struct {
    int          carrier;
    logic [63:0] e;
    int          cls;
    int          plan_idx;
  } rand_entry_t;

  int unsigned rand_state;
  rand_entry_t rand_plan[RS_MAX][$];
  int          rand_kind[RS_MAX];
  bit          rand_commit[RS_MAX];
  int          rand_bank[RS_MAX];
  bit          rand_en[RS_MAX][N_CARRIERS];
  int          rand_n[RS_MAX][N_CARRIERS];
  int          rand_weight[N_CARRIERS];

  function automatic int unsigned rand_next();
    rand_state ^= rand_state << 13;
    rand_state ^= rand_state >> 17;
    rand_state ^= rand_state << 5;
    return rand_state;
  endfunction

  function automatic int rand_range(input int lo, input int hi);
    return lo + int'(rand_next() % 32'(hi - lo + 1));
  endfunction

  // plans of every superframe; carry and flush follow each carrier from one superframe to the next.
  // a capture may outlast the next superframe, and it ends with cause 7 when a switch disables its carrier
  function automatic void rand_generate(input int n_sf);
    int carry[N_CARRIERS];
    int carry_sf[N_CARRIERS];
    int carry_k[N_CARRIERS];
    int cont;
    bit tail_ok[N_CARRIERS];
    int set[$];
    int kinds[8];
    kinds = '{RK_MIXED, RK_MIXED, RK_STALL, RK_CALM, RK_HEAVY, RK_CALM, RK_MIXED, RK_MIXED};
    for (int c = 0; c < N_CARRIERS; c++) begin
      carry[c] = 0;
      tail_ok[c] = 1'b1;
      rand_weight[c] = rand_range(1, 4);
    end
    for (int s = 0; s < n_sf; s++) begin
      rand_kind[s] = (s == n_sf - 1) ? RK_MIXED : kinds[s % 8];
      rand_commit[s] = (s == 0) || rand_kind[s] != RK_MIXED || rand_kind[s-1] != RK_MIXED ||
                       (rand_range(0, 3) != 0);
    end

    // enables and sample counts
    for (int s = 0; s < n_sf; s++) begin
      if (!rand_commit[s]) begin
        rand_en[s] = rand_en[s-1];
        rand_n[s]  = rand_n[s-1];
        continue;
      end
      set.delete();
      for (int c = 0; c < N_CARRIERS; c++) set.push_back(c);
      for (int k = N_CARRIERS - 1; k > 0; k--) begin
        int j;
        int t;
        j = rand_range(0, k);
        t = set[k];
        set[k] = set[j];
        set[j] = t;
      end
      for (int c = 0; c < N_CARRIERS; c++) begin
        rand_en[s][c] = 1'b0;
        rand_n[s][c]  = 0;
      end
      case (rand_kind[s])
        RK_STALL:
          for (int k = 0; k < 13; k++) begin
            rand_en[s][set[k]] = 1'b1;
            rand_n[s][set[k]]  = 5600;
          end
        RK_HEAVY:
          for (int k = 0; k < 21; k++) begin
            rand_en[s][set[k]] = 1'b1;
            rand_n[s][set[k]]  = 4700;
          end
        RK_CALM:
          for (int c = 0; c < N_CARRIERS; c++) begin
            rand_en[s][c] = rand_en[s-1][c];
            rand_n[s][c]  = rand_en[s][c] ? 1200 : 0;
          end
        default:
          for (int c = 0; c < N_CARRIERS; c++) begin
            rand_en[s][c] = rand_range(0, 7) != 0;
            rand_n[s][c]  = rand_en[s][c] ? 600 * rand_weight[c] : 0;
          end
      endcase
    end

    // plans
    for (int s = 0; s < n_sf; s++) begin
      int next_idx;
      bit last;
      bit repeat_next;
      rand_plan[s].delete();
      rand_bank[s] = (s == 0) ? 1 : (rand_commit[s] ? 1 - rand_bank[s-1] : rand_bank[s-1]);
      last = (s == n_sf - 1);
      repeat_next = !last && !rand_commit[s+1];

      // captures still open from earlier superframes
      for (int c = 0; c < N_CARRIERS; c++) begin
        if (carry[c] > 0 && !rand_en[s][c]) begin
          rand_plan[carry_sf[c]][carry_k[c]].cls = RC_DISABLED;
          carry[c] = 0;
        end
      end
      if (!rand_commit[s]) begin
        rand_plan[s] = rand_plan[s-1];
        for (int c = 0; c < N_CARRIERS; c++) carry[c] = (carry[c] > rand_n[s][c]) ? carry[c] - rand_n[s][c] : 0;
        continue;
      end
      next_idx = 0;
      for (int c = 0; c < N_CARRIERS; c++) if (!rand_en[s][c]) tail_ok[c] = 1'b1;
      for (int c = 0; c < N_CARRIERS; c++) begin
        int  pos;
        int  cap_free;
        int  n;
        int  count;
        int  max_count;
        bit  calm_mode;
        bit  may_straddle;
        int  mod0;
        int  code0;
        int  uw0;
        if (!rand_en[s][c]) continue;
        n = rand_n[s][c];
        calm_mode = rand_kind[s] != RK_MIXED;
        may_straddle = !last && !repeat_next && rand_kind[s] == RK_MIXED && rand_en[s+1][c] &&
                       rand_kind[s+1] == RK_MIXED;
        mod0  = rand_range(0, 2);
        code0 = (rand_kind[s] == RK_HEAVY) ? 0 : rand_range(1, 2);
        uw0   = rand_range(0, 3);
        if (rand_kind[s] == RK_STALL) begin
          mod0  = 0;
          code0 = 1;
        end
        if (rand_kind[s] == RK_HEAVY) mod0 = 0;
        max_count = (rand_kind[s] == RK_STALL) ? 13 : (rand_kind[s] == RK_HEAVY ? 1 : 7);
        cont = (carry[c] > n) ? carry[c] - n : 0;
        if (carry[c] > 0) pos = carry[c] + rand_range(64, 200);
        else if (rand_kind[s] == RK_HEAVY) pos = rand_range(40, 150);
        else if (tail_ok[c] && !repeat_next && rand_kind[s] == RK_MIXED && rand_range(0, 3) == 0)
          pos = rand_range(0, 15);
        else pos = rand_range(64, 300);
        cap_free = 0;
        carry[c] = 0;
        count = 0;
        while (count < max_count && next_idx < 250) begin
          rand_entry_t r;
          int cls;
          int mod;
          int code;
          int uw;
          int len;
          int start;
          cls = RC_NORMAL;
          if (!calm_mode) begin
            int pick;
            pick = rand_range(0, 99);
            if (pick < 8) cls = RC_SHORT;
            else if (pick < 14) cls = RC_INVALID;
          end
          mod  = calm_mode ? mod0 : rand_range(0, 2);
          code = calm_mode ? code0 : (rand_range(0, 9) == 0 ? 0 : rand_range(1, 2));
          uw   = calm_mode ? uw0 : rand_range(0, 3);
          len  = order_n_symbols(mod, code);
          start = pos;
          if (cls == RC_NORMAL && start < cap_free) start = cap_free;
          if (start > n - 20) break;
          if (cls == RC_NORMAL) begin
            len = len + (calm_mode ? 0 : rand_range(0, 8));
            if (start - 16 + 2 * len + 32 > n) begin
              if (!may_straddle) break;
              carry[c] = start - 16 + 2 * len + 32 - n;
            end
          end else if (cls == RC_SHORT) begin
            len = len - rand_range(1, 20);
          end else begin
            mod = 3;
            len = rand_range(64, 400);
          end
          r.carrier  = c;
          r.e        = order_entry(c, start, len, mod, code, uw);
          r.cls      = cls;
          r.plan_idx = next_idx;
          if (carry[c] > 0) begin
            carry_sf[c] = s;
            carry_k[c]  = rand_plan[s].size();
          end
          rand_plan[s].push_back(r);
          next_idx++;
          count++;
          if (cls == RC_NORMAL) begin
            cap_free = start + 2 * len + 48;
            pos = cap_free + (calm_mode ? rand_range(0, 40) : rand_range(0, 300));
          end else begin
            pos = start + rand_range(4, 200);
          end
          if (carry[c] > 0) break;
        end
        if (cont > 0) carry[c] = cont;
        tail_ok[c] = (carry[c] == 0) && (cap_free <= n - 16);

        // entries past the end of the superframe, dropped at the carrier's next samples
        if (!last && !repeat_next && rand_kind[s] == RK_MIXED && rand_en[s+1][c] &&
            rand_kind[s+1] == RK_MIXED && next_idx < 248 && rand_range(0, 3) == 0) begin
          int n_late;
          int start;
          tail_ok[c] = 1'b0;
          n_late = rand_range(1, 2);
          start = n + rand_range(10, 2000);
          if (count > 0 && start <= int'(rand_plan[s][$].e[28:5])) start = int'(rand_plan[s][$].e[28:5]) + 1;
          for (int k = 0; k < n_late; k++) begin
            rand_entry_t r;
            int mod;
            int code;
            mod  = rand_range(0, 2);
            code = rand_range(1, 2);
            r.carrier  = c;
            r.e        = order_entry(c, start, order_n_symbols(mod, code), mod, code, rand_range(0, 3));
            r.cls      = RC_UNREACHED;
            r.plan_idx = next_idx;
            rand_plan[s].push_back(r);
            next_idx++;
            start += rand_range(1, 500);
          end
        end
      end
    end
  endfunction

  // plan and carrier configuration of superframe s into the shadow bank
  task automatic rand_program(input int s);
    int first[N_CARRIERS];
    int count[N_CARRIERS];
    for (int c = 0; c < N_CARRIERS; c++) begin
      first[c] = 0;
      count[c] = 0;
    end
    foreach (rand_plan[s][k]) begin
      if (count[rand_plan[s][k].carrier] == 0) first[rand_plan[s][k].carrier] = rand_plan[s][k].plan_idx;
      count[rand_plan[s][k].carrier]++;
      tbl_write(T_PLAN, rand_plan[s][k].plan_idx, rand_plan[s][k].e);
    end
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, {47'h0, 9'(count[c]), 8'(first[c])});
      tbl_write(T_CCFG, c, rand_en[s][c] ? CCFG_ON : 64'h0);
    end
  endtask

  task automatic test_order_random(input int unsigned default_seed);
    int          n_sf;
    int unsigned seed;
    int          n_expect[5];
    int          n_disabled_sure;
    int          since_busy;
    logic [SLOT_W-1:0] slot;
    logic [31:0] data;
    logic [31:0] cause_count[10];
    if (!$value$plusargs("order_seed=%d", seed)) seed = default_seed;
    if (!$value$plusargs("order_superframes=%d", n_sf)) n_sf = 7;
    if (n_sf > RS_MAX) n_sf = RS_MAX;
    if (!$test$plusargs("watchdog=")) watchdog_limit = 8_000_000;
    rand_state = seed * 32'h9E37_79B9 + 32'h1234_5677;
    $display("  seed %0d, %0d superframes", seed, n_sf);
    rand_generate(n_sf);
    foreach (n_expect[k]) n_expect[k] = 0;
    n_disabled_sure = 0;

    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    u_sb.model_compare = 1'b1;
    u_sb.unit_compare = 1'b1;
    reset_and_init();
    order_tables();
    reg_write(A_CTRL, CTRL_RUN & ~32'h70 | (32'd1 << 4));
    tb_loop_settings();
    // every capture is detected, so every burst runs through timing, carrier recovery and decoding
    reg_write(A_DETECT, {16'h0, 8'd182, 8'd0});
    rand_program(0);
    commit_and_tick();
    u_chan.noise_amp = 200;
    u_switch.ready_percent = 60;
    since_busy = 8;

    for (int s = 0; s < n_sf; s++) begin
      int carriers[$];
      int total;
      slot = u_timing.next_slot - 1;
      if (rand_kind[s] == RK_STALL || rand_kind[s] == RK_HEAVY) since_busy = 0;
      else since_busy++;
      foreach (rand_plan[s][k]) begin
        rand_entry_t r;
        bit [3:0] ok;
        int cause;
        r = rand_plan[s][k];
        cause = -1;
        case (r.cls)
          RC_NORMAL: ok = (since_busy >= 2) ? 4'b0110 : 4'b1110;
          RC_SHORT: begin
            ok = 4'b1000;
            if (since_busy >= 2) cause = 5;
          end
          RC_INVALID: begin
            ok = 4'b1000;
            if (since_busy >= 2) cause = 8;
          end
          RC_DISABLED: begin
            ok = 4'b1000;
            if (since_busy >= 2) begin
              cause = 7;
              n_disabled_sure++;
            end
          end
          default: begin
            ok = 4'b1000;
            if (since_busy >= 2) cause = 9;
          end
        endcase
        n_expect[r.cls]++;
        u_sb.expect_burst(order_expect(r.carrier, rand_bank[s], r.plan_idx, slot, r.e, ok, cause,
                                       $sformatf("superframe %0d", s)));
      end
      total = 0;
      for (int c = 0; c < N_CARRIERS; c++) begin
        // equal rates in a superframe of long bursts keep all their captures open at once
        u_chan.weight[c] = !rand_en[s][c] ? 0 : (rand_kind[s] == RK_MIXED ? rand_weight[c] : 1);
        if (rand_en[s][c]) begin
          carriers.push_back(c);
          total += rand_n[s][c];
        end
      end
      $display("  superframe %0d kind %0d bank %0d commit %b: %0d carriers, %0d samples, %0d entries",
               s, rand_kind[s], rand_bank[s], rand_commit[s], carriers.size(), total,
               rand_plan[s].size());
      u_switch.stall = (rand_kind[s] == RK_STALL);
      u_chan.flush();
      for (int c = 0; c < N_CARRIERS; c++)
        for (int k = 0; k < rand_n[s][c]; k++) u_chan.push(c, u_chan.noise(), u_chan.noise());
      u_chan.start();

      // the shadow bank is rewritten only after the flushes of entries not reached have read it.
      // its plan writes may wait for cause-2 headers held back by a stall, so the stall ends with
      // the samples and the tick waits for the commit
      wait_cycles(3000);
      fork
        if (s + 1 < n_sf && rand_commit[s+1]) begin
          rand_program(s + 1);
          commit();
        end
        begin
          u_chan.drain();
          u_chan.stop();
          wait_cycles(20);
          u_switch.stall = 1'b0;
        end
      join
      if (s + 1 < n_sf) u_timing.tick();
      wait_cycles(20);
    end
    order_wait_headers(600_000, "order_random");

    for (int k = 1; k <= 8; k++) u_apb.read(A_CNT_CAUSE1 + 16'(4 * (k - 1)), cause_count[k]);
    u_apb.read(A_CNT_DROPPED, data);
    cause_count[9] = data;
    for (int k = 1; k <= 8; k++) cause_count[9] -= cause_count[k];
    $display("  entries: %0d normal, %0d short, %0d invalid, %0d not reached, %0d disabled", n_expect[0],
             n_expect[1], n_expect[2], n_expect[3], n_expect[4]);
    $display("  dropped by cause 1 to 9: %0d %0d %0d %0d %0d %0d %0d %0d %0d", cause_count[1],
             cause_count[2], cause_count[3], cause_count[4], cause_count[5], cause_count[6],
             cause_count[7], cause_count[8], cause_count[9]);
    check(cause_count[3] == 0, "overlap drops in a plan built without overlaps");
    check(cause_count[4] == 0, "unsorted drops in a sorted plan");
    check(cause_count[6] == 0, "control-memory drops");
    check(cause_count[7] <= n_expect[RC_DISABLED] && cause_count[7] >= n_disabled_sure,
          $sformatf("%0d disabled drops for %0d captures ended by a switch", cause_count[7],
                    n_expect[RC_DISABLED]));
    check(cause_count[1] > 0, "no burst found the buffer full");
    check(cause_count[2] > 0, "no burst found the job table empty");
    u_apb.read(A_CNT_LOST, data);
    check(data == 32'd0, $sformatf("CNT_LOST %0d", data));
    order_check_free("order_random");
    $display("  %0d headers, %0d plan writes waited for cause-2 headers, longest %0d cycles", u_sb.n_headers,
             n_plan_waits, plan_wait_max);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "order_random") begin
      test_claimed = 1'b1;
      test_order_random(1);
      test_done = 1'b1;
    end
  end

  // further seeds, each its own test
  initial begin
    int unsigned seed;
    wait (test_started);
    if (test_name.len() > 18 && test_name.substr(0, 17) == "order_random_seed_") begin
      seed = test_name.substr(18, test_name.len() - 1).atoi();
      test_claimed = 1'b1;
      test_order_random(seed);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "qpsk_beside_16apsk") begin
      test_claimed = 1'b1;
      order_traffic("qpsk_beside_16apsk", OT_PLAIN);
      test_done = 1'b1;
    end
  end
