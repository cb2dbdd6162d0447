  // captures ended by the visits after a tick with a beat in every cycle, and bursts dropped for want of a job
  // under a sustained overload

  // code 0: (32,26) shortened by 23 rows and 15 columns, a 16APSK burst of 103 symbols
  localparam logic [63:0] FULLRATE_CODE = {51'h0, 1'b0, 6'd23, 6'd15};
  localparam int FULLRATE_MOD = 2;
  localparam int FULLRATE_LENGTH = 103;

  // a capture that a visit ends frees its pages within this many cycles of the tick cycle
  localparam int FULLRATE_VISIT_BOUND = 274;

  // fixed beat order: carrier s mod period in step s, its queued samples and then noise; a carrier cleared in
  // fullrate_sent leaves its steps without a beat, and a tick goes out with the beat of each step listed in
  // fullrate_ticks
  int     fullrate_period = 32;
  bit     fullrate_sent[N_CARRIERS];
  longint fullrate_ticks[$];
  longint fullrate_step;
  longint fullrate_beats[N_CARRIERS];

  task automatic fullrate_drive(input longint n_steps);
    int c;
    u_chan.noise_amp = 200;
    u_chan.direct_begin();
    repeat (n_steps) begin
      c = int'(fullrate_step % fullrate_period);
      if (fullrate_ticks.size() > 0 && fullrate_ticks[0] == fullrate_step) begin
        void'(fullrate_ticks.pop_front());
        fork
          u_timing.tick();
        join_none
      end
      if (fullrate_sent[c] && u_chan.queue[c].size() > 0) begin
        logic [23:0] sample;
        sample = u_chan.queue[c].pop_front();
        fullrate_beats[c]++;
        u_chan.direct_beat(c, sample[11:0], sample[23:12]);
      end else if (fullrate_sent[c]) begin
        fullrate_beats[c]++;
        u_chan.direct_beat(c, u_chan.noise(), u_chan.noise());
      end else begin
        u_chan.direct_idle(1);
      end
      fullrate_step++;
    end
    u_chan.direct_end();
  endtask

  function automatic void fullrate_start(input int period);
    fullrate_period = period;
    fullrate_step   = 0;
    fullrate_ticks.delete();
    for (int c = 0; c < N_CARRIERS; c++) begin
      fullrate_sent[c]  = c < period;
      fullrate_beats[c] = 0;
    end
  endfunction

  // step at which sample n of a carrier goes out, counted from the first step
  function automatic longint fullrate_sample_step(input int carrier, input int n);
    return longint'(n) * fullrate_period + carrier;
  endfunction

  function automatic int fullrate_owned_pages();
    int owned;
    owned = 0;
    for (int p = 0; p < N_PAGES; p++)
      if (u_dut.u_burst_buffer.u_page_alloc.page_state[p] == 2) owned++;
    return owned;
  endfunction

  // the tick with the given count has come; then the capture's pages must be free at the bound. The check
  // lies one cycle past it, because the monitor reads the counts as the edge updates them
  task automatic fullrate_check_bound(input int unsigned tick, input string what);
    wait (u_timing.n_ticks >= tick);
    while (u_timing.cycle - u_timing.last_tick_cycle < FULLRATE_VISIT_BOUND + 1) @(posedge clk);
    check(fullrate_owned_pages() == 0,
          $sformatf("%s: %0d pages still owned %0d cycles after the tick", what, fullrate_owned_pages(),
                    u_timing.cycle - u_timing.last_tick_cycle));
  endtask

  task automatic fullrate_setup();
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    u_sb.model_compare = 1'b1;
    u_sb.unit_compare = 1'b1;
    reset_and_init();
    tbl_write(T_CODE, 0, FULLRATE_CODE);
    tbl_write(T_UW, 0, 64'h0123_4567_89AB_CDEF);
    tbl_write(T_UW, 1, 64'hFEDC_BA98_7654_3210);
  endtask

  // 32 carriers one sample every 32 cycles: carrier 6's capture straddles tick 1, which disables it while the
  // channelizer goes on sending it; tick 2 enables it again with a burst at sample 100
  task automatic test_fullrate_disable();
    int          carrier;
    int unsigned ticks;
    logic [SLOT_W-1:0] slot;
    logic [63:0] entry;
    logic [31:0] disabled;
    longint      tick_steps[2];
    longint      n_disabled;
    carrier = 6;
    fullrate_setup();

    // superframe 0: one entry at sample 40, every carrier enabled
    entry = order_entry(carrier, 40, FULLRATE_LENGTH, FULLRATE_MOD, 0, 0);
    tbl_write(T_PLAN, 0, entry);
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, c == carrier ? {47'h0, 9'd1, 8'd0} : 64'h0);
      tbl_write(T_CCFG, c, CCFG_ON);
    end
    reg_write(A_CTRL, CTRL_RUN);
    tb_loop_settings();
    slot = u_timing.next_slot;
    commit_and_tick();
    ticks = u_timing.n_ticks;

    // superframe 1: no entry, the carrier disabled
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, 64'h0);
      tbl_write(T_CCFG, c, c == carrier ? 64'h0 : CCFG_ON);
    end
    commit();

    u_sb.expect_burst(order_expect(carrier, 1, 0, slot, entry, 4'b1000, CAUSE_DISABLED, "fullrate_disable"));
    u_sb.expect_burst(order_expect(carrier, 1, 0, slot + 2, entry, 4'b0110, -1, "fullrate_disable"));

    // ticks half a turn away from the carrier's beats, at samples 150 and 250
    fullrate_start(32);
    tick_steps[0] = fullrate_sample_step((carrier + 16) % 32, 150);
    tick_steps[1] = fullrate_sample_step((carrier + 16) % 32, 250);
    fullrate_ticks = '{tick_steps[0], tick_steps[1]};
    n_disabled = 0;
    for (longint s = tick_steps[0] + 1; s < tick_steps[1]; s++) if (s % 32 == carrier) n_disabled++;
    u_switch.ready_percent = 100;
    fork
      fullrate_drive(fullrate_sample_step(0, 590));
      begin
        fullrate_check_bound(ticks + 1, "fullrate_disable tick 1");

        // superframe 2: the shadow bank is superframe 0's, so one entry moves to sample 100
        entry = order_entry(carrier, 100, FULLRATE_LENGTH, FULLRATE_MOD, 0, 0);
        tbl_write(T_PLAN, 0, entry);
        commit();
        check(u_timing.n_ticks == ticks + 1, "fullrate_disable: the commit for tick 2 came too late");
      end
    join
    order_wait_headers(20_000, "fullrate_disable");

    u_apb.expect_read(A_CNT_DROPPED, 32'd1, '1, 1'b0, "CNT_DROPPED");
    u_apb.expect_read(A_CNT_CAUSE1 + 4 * (CAUSE_DISABLED - 1), 32'd1, '1, 1'b0, "CNT_CAUSE7");
    u_apb.read(A_CNT_DISABLED, disabled);
    check(disabled == 32'(n_disabled),
          $sformatf("fullrate_disable: CNT_DISABLED %0d, expected the %0d beats of the disabled superframe", disabled,
                    n_disabled));
    order_check_free("fullrate_disable");
    $display("  %0d headers", u_sb.n_headers);
  endtask

  // carrier 20 stops being sent inside its capture and its beat cycles stay empty, while the other 31 carriers
  // send in every other cycle; the capture ends with cause 10 at its visit after the second tick
  task automatic test_fullrate_unserved();
    int          carrier;
    int unsigned ticks;
    logic [SLOT_W-1:0] slot;
    logic [63:0] entry;
    longint      tick_steps[2];
    carrier = 20;
    fullrate_setup();

    entry = order_entry(carrier, 40, FULLRATE_LENGTH, FULLRATE_MOD, 0, 0);
    tbl_write(T_PLAN, 0, entry);
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, c == carrier ? {47'h0, 9'd1, 8'd0} : 64'h0);
      tbl_write(T_CCFG, c, CCFG_ON);
    end
    reg_write(A_CTRL, CTRL_RUN);
    tb_loop_settings();
    slot = u_timing.next_slot;
    commit_and_tick();
    ticks = u_timing.n_ticks;

    // from tick 1 no entry, every carrier still enabled
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, 64'h0);
      tbl_write(T_CCFG, c, CCFG_ON);
    end
    commit();
    u_sb.expect_burst(order_expect(carrier, 1, 0, slot, entry, 4'b1000, CAUSE_NO_SAMPLE, "fullrate_unserved"));

    fullrate_start(32);
    tick_steps[0] = fullrate_sample_step((carrier + 16) % 32, 150);
    tick_steps[1] = fullrate_sample_step((carrier + 16) % 32, 225);
    fullrate_ticks = '{tick_steps[0], tick_steps[1]};
    u_switch.ready_percent = 100;
    fork
      fullrate_drive(fullrate_sample_step(0, 245));
      begin
        while (fullrate_step < fullrate_sample_step(carrier, 100)) @(posedge clk);
        fullrate_sent[carrier] = 1'b0;
        wait (u_timing.n_ticks >= ticks + 2);
        check(u_sb.exp_q[carrier].size() == 1, "fullrate_unserved: the capture ended before the second tick");
        fullrate_check_bound(ticks + 2, "fullrate_unserved tick 2");
      end
    join
    order_wait_headers(20_000, "fullrate_unserved");

    u_apb.expect_read(A_CNT_DROPPED, 32'd1, '1, 1'b0, "CNT_DROPPED");
    u_apb.expect_read(A_CNT_DISABLED, 32'd0, '1, 1'b0, "CNT_DISABLED");
    order_check_free("fullrate_unserved");
    $display("  %0d headers", u_sb.n_headers);
  endtask

  // 8 carriers one sample every 8 cycles, each with 16APSK bursts back to back and the unique word changing
  // from burst to burst; the switch holds every job, so the later bursts find none. Each of those would take
  // a drop run record of its own under 32-record runs
  localparam int OVERLOAD_CARRIERS = 8;
  localparam int OVERLOAD_BURSTS = 21;
  localparam int OVERLOAD_SLOT = 2 * (FULLRATE_LENGTH + 16);

  task automatic test_overload_drops();
    logic [SLOT_W-1:0] slot;
    logic [63:0] entry;
    logic [31:0] value;
    hdr_fields_t h[$];
    int          n_dropped;
    int          n_no_job;
    int          idx;
    fullrate_setup();
    for (int u = 2; u < 8; u++) tbl_write(T_UW, u, {32'(u) * 32'h0101_0101, 32'h5A5A_A5A5 ^ 32'(u)});

    idx = 0;
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, c < OVERLOAD_CARRIERS ? {47'h0, 9'(OVERLOAD_BURSTS), 8'(idx)} : 64'h0);
      tbl_write(T_CCFG, c, c < OVERLOAD_CARRIERS ? CCFG_ON : 64'h0);
      if (c < OVERLOAD_CARRIERS) idx += OVERLOAD_BURSTS;
    end
    slot = u_timing.next_slot;
    idx = 0;
    for (int c = 0; c < OVERLOAD_CARRIERS; c++) begin
      for (int k = 0; k < OVERLOAD_BURSTS; k++) begin
        entry = order_entry(c, 16 + c + OVERLOAD_SLOT * k, FULLRATE_LENGTH, FULLRATE_MOD, 0, (c + k) % 4);
        tbl_write(T_PLAN, idx, entry);
        u_sb.expect_burst(order_expect(c, 1, idx, slot, entry, 4'b1110, -1, "overload_drops"));
        idx++;
      end
    end
    reg_write(A_CTRL, CTRL_RUN);
    tb_loop_settings();
    commit_and_tick();

    u_switch.stall = 1'b1;
    fullrate_start(OVERLOAD_CARRIERS);
    fullrate_drive(fullrate_sample_step(0, 16 + OVERLOAD_CARRIERS + OVERLOAD_SLOT * OVERLOAD_BURSTS));
    u_switch.stall = 1'b0;
    order_wait_headers(50_000, "overload_drops");

    // every burst that found no job is dropped with cause 2, and none is lost
    qdata_headers(h);
    n_dropped = 0;
    n_no_job  = OVERLOAD_CARRIERS * OVERLOAD_BURSTS;
    foreach (h[k]) begin
      if (h[k].status != ST_DROPPED) n_no_job--;
      if (h[k].status == ST_DROPPED) begin
        n_dropped++;
        check(h[k].cause == CAUSE_NO_JOB,
              $sformatf("overload_drops: carrier %0d plan %0d dropped with cause %0d", h[k].carrier, h[k].plan_idx,
                        h[k].cause));
      end
      check(h[k].lost === 1'b0, $sformatf("overload_drops: carrier %0d plan %0d has lost set", h[k].carrier,
                                          h[k].plan_idx));
    end
    check(n_no_job > 32, $sformatf("overload_drops: %0d bursts found no job, the case needs more than 32",
                                   n_no_job));
    u_apb.expect_read(A_CNT_LOST, 32'd0, '1, 1'b0, "CNT_LOST");
    u_apb.expect_read(A_CNT_CAUSE1 + 4 * (CAUSE_NO_JOB - 1), 32'(n_dropped), '1, 1'b0, "CNT_CAUSE2");
    u_apb.read(A_IRQ_STATUS, value);
    check(value[IRQ_LOST] === 1'b0, $sformatf("overload_drops: IRQ_STATUS 0x%03h with LOST", value));
    order_check_free("overload_drops");
    $display("  %0d headers, %0d bursts found no job, %0d dropped headers", u_sb.n_headers, n_no_job, n_dropped);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "fullrate_disable") begin
      test_claimed = 1'b1;
      test_fullrate_disable();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "fullrate_unserved") begin
      test_claimed = 1'b1;
      test_fullrate_unserved();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "overload_drops") begin
      test_claimed = 1'b1;
      test_overload_drops();
      test_done = 1'b1;
    end
  end
