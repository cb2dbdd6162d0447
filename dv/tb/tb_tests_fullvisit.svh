  // visits owed after a tick while every cycle carries a beat, and a carrier whose capture is open at the tick
  // hands its beat cycles to another carrier

  // code 7: (32,26) shortened by 16 columns, a QPSK burst of 336 symbols and a capture of 704 samples
  localparam int FULLVISIT_CODE = 7;
  localparam logic [63:0] FULLVISIT_CODE_ENTRY = {51'h0, 1'b0, 6'd0, 6'd16};
  localparam int FULLVISIT_LENGTH = 336;

  // carriers 0 to 15 one sample every 16 cycles. In a superframe of 1,120 samples every burst planned from
  // sample 100 to 380 closes and sends its header before the next tick, so the tracked capture is the only
  // one holding pages at the tick. It opens at sample 704 and has taken 416 entries when the tick comes
  localparam int FULLVISIT_PERIOD = 16;
  localparam int FULLVISIT_SF = 1120;
  localparam int FULLVISIT_START = FULLVISIT_SF - 400;
  localparam int FULLVISIT_FIRST = 100;
  localparam int FULLVISIT_STEP = 20;

  // samples of the last superframe sent, enough for its last capture to close, and samples sent after the
  // tick whose visit ends the capture, well past the bound
  localparam int FULLVISIT_TAIL = 1100;
  localparam int FULLVISIT_AFTER = 40;

  int     fullvisit_carrier = -1;
  longint fullvisit_step;
  longint fullvisit_swap_step;
  longint fullvisit_return_step = 64'h7FFF_FFFF_FFFF_FFFF;
  bit     fullvisit_plain = 1'b0;
  longint fullvisit_ticks[$];
  longint fullvisit_stop_cycle;
  int     fullvisit_job;
  longint fullvisit_close_cycle;
  int     fullvisit_close_cause;
  logic   fullvisit_close_aborted;
  bit     fullvisit_armed;
  longint fullvisit_header_cycle;
  longint fullvisit_tick_cycle;

  // job of the tracked capture, its close at the buffer and its header at the switch
  always @(posedge clk) begin
    job_req_t   request;
    job_rsp_t   response;
    job_close_t close;
    request  = u_dut.job_req;
    response = u_dut.job_rsp;
    close    = u_dut.job_close;
    if (fullvisit_carrier >= 0) begin
      if (request.valid === 1'b1 && response.gnt === 1'b1 && request.drop === 1'b0 &&
          int'(request.carrier) == fullvisit_carrier)
        fullvisit_job <= int'(response.job);
      if (close.valid === 1'b1 && fullvisit_job >= 0 && int'(close.job) == fullvisit_job &&
          fullvisit_close_cycle < 0) begin
        fullvisit_close_cycle   <= cycle;
        fullvisit_close_cause   <= int'(close.cause);
        fullvisit_close_aborted <= close.aborted;
      end
      if (fullvisit_armed && fullvisit_header_cycle < 0 && u_sb.exp_q[fullvisit_carrier].size() == 0)
        fullvisit_header_cycle <= cycle;
    end
  end

  // the tracked burst carries its unique word and QPSK data, two samples a symbol, so that its capture is
  // detected and keeps its pages until it ends; every other sample is noise
  localparam int FULLVISIT_AMPLITUDE = 700;
  logic [63:0] fullvisit_uw[8];
  int          fullvisit_symbol;

  function automatic void fullvisit_sample(input int carrier, input int n, output logic [11:0] i,
                                           output logic [11:0] q);
    int k;
    int symbol;
    k = n - FULLVISIT_START;
    i = u_chan.noise();
    q = u_chan.noise();
    if (carrier != fullvisit_carrier || k < 0 || fullvisit_plain) return;
    if (k % 2 == 0) begin
      if (k < 2 * UW_LEN) begin
        symbol = int'(fullvisit_uw[2 * (carrier % 4) + k / 64] >> (2 * ((k / 2) % 32))) & 3;
      end else begin
        symbol = int'(u_chan.next_random() >> 7) & 3;
      end
      fullvisit_symbol = symbol;
    end
    i = 12'($signed(i) + (fullvisit_symbol[0] ? -FULLVISIT_AMPLITUDE : FULLVISIT_AMPLITUDE));
    q = 12'($signed(q) + (fullvisit_symbol[1] ? -FULLVISIT_AMPLITUDE : FULLVISIT_AMPLITUDE));
  endfunction

  // step s carries a beat of carrier s mod 16, and from the swap step to the return step carrier + 16 takes
  // the tracked carrier's steps. A tick goes out with the beat of each listed step
  task automatic fullvisit_drive(input longint n_steps);
    int          c;
    int          n_sent[N_CARRIERS];
    logic [11:0] i;
    logic [11:0] q;
    u_chan.noise_amp = 200;
    foreach (n_sent[k]) n_sent[k] = 0;
    u_chan.direct_begin();
    repeat (n_steps) begin
      c = int'(fullvisit_step % FULLVISIT_PERIOD);
      if (c == fullvisit_carrier && fullvisit_step >= fullvisit_swap_step && fullvisit_step < fullvisit_return_step)
        c += 16;
      if (fullvisit_ticks.size() > 0 && fullvisit_ticks[0] == fullvisit_step) begin
        void'(fullvisit_ticks.pop_front());
        fork
          u_timing.tick();
        join_none
      end
      fullvisit_sample(c, n_sent[c], i, q);
      n_sent[c]++;
      u_chan.direct_beat(c, i, q);
      fullvisit_step++;
    end
    u_chan.direct_end();
    fullvisit_stop_cycle = u_timing.cycle;
  endtask

  // step of tick n, eight cycles ahead of the tracked carrier's beat, so every carrier sends exactly
  // FULLVISIT_SF samples from one tick to the next
  function automatic longint fullvisit_tick_step(input int n);
    return longint'(n) * FULLVISIT_SF * FULLVISIT_PERIOD + (fullvisit_carrier + 8) % FULLVISIT_PERIOD;
  endfunction

  // one entry a carrier, at its own index; the others start 20 samples apart from sample 100
  function automatic logic [63:0] fullvisit_entry(input int carrier, input int start);
    return order_entry(carrier, start, FULLVISIT_LENGTH, 0, FULLVISIT_CODE, carrier % 4);
  endfunction

  function automatic int fullvisit_other_start(input int carrier);
    int rank;
    rank = carrier < fullvisit_carrier ? carrier : carrier - 1;
    return FULLVISIT_FIRST + FULLVISIT_STEP * rank;
  endfunction

  // a bank that plans one burst for each sent carrier, or none, with the given carriers enabled
  task automatic fullvisit_bank(input bit [N_CARRIERS-1:0] enabled, input bit [N_CARRIERS-1:0] planned,
                                input int tracked_start);
    for (int c = 0; c < N_CARRIERS; c++) begin
      if (planned[c])
        tbl_write(T_PLAN, c, fullvisit_entry(c, c == fullvisit_carrier ? tracked_start :
                                                c >= 16 ? FULLVISIT_FIRST : fullvisit_other_start(c)));
      tbl_write(T_PLAN_INDEX, c, planned[c] ? {47'h0, 9'd1, 8'(c)} : 64'h0);
      tbl_write(T_CCFG, c, enabled[c] ? CCFG_ON : 64'h0);
    end
  endtask

  task automatic fullvisit_expect(input bit [N_CARRIERS-1:0] planned, input int bank,
                                  input logic [SLOT_W-1:0] slot, input int tracked_start, input int cause,
                                  input string name);
    for (int c = 0; c < N_CARRIERS; c++) begin
      if (!planned[c]) continue;
      if (c == fullvisit_carrier)
        u_sb.expect_burst(order_expect(c, bank, c, slot, fullvisit_entry(c, tracked_start), 4'b1000, cause, name));
      else
        u_sb.expect_burst(order_expect(c, bank, c, slot, fullvisit_entry(c, c >= 16 ? FULLVISIT_FIRST :
                                                                             fullvisit_other_start(c)),
                                       4'b0111, -1, name));
    end
  endtask

  // at the tick, every earlier burst has sent its header, so only the tracked capture holds pages; within the
  // bound its job must close with the cause and every page must be free
  task automatic fullvisit_check_bound(input int unsigned tick, input int unsigned n_before, input int cause,
                                       input string what);
    longint tick_cycle;
    wait (u_timing.n_ticks >= tick);
    @(posedge clk);
    tick_cycle = u_timing.last_tick_cycle;
    check(u_sb.n_headers == n_before,
          $sformatf("%s: %0d headers by the tick, the case needs all %0d earlier ones sent", what, u_sb.n_headers,
                    n_before));
    check(fullvisit_close_cycle < 0, $sformatf("%s: the capture closed %0d cycles before the tick", what,
                                               tick_cycle - fullvisit_close_cycle));
    while (u_timing.cycle - tick_cycle < FULLRATE_VISIT_BOUND + 1) @(posedge clk);
    if (fullvisit_close_cycle < 0) begin
      error($sformatf("%s: carrier %0d's job %0d not closed %0d cycles after the tick, bound %0d", what,
                      fullvisit_carrier, fullvisit_job, u_timing.cycle - tick_cycle, FULLRATE_VISIT_BOUND));
    end else begin
      check(fullvisit_close_cycle - tick_cycle <= FULLRATE_VISIT_BOUND,
            $sformatf("%s: job closed %0d cycles after the tick, bound %0d", what, fullvisit_close_cycle - tick_cycle,
                      FULLRATE_VISIT_BOUND));
      check(fullvisit_close_cause == cause,
            $sformatf("%s: close with cause %0d, expected %0d", what, fullvisit_close_cause, cause));
    end
    fullvisit_tick_cycle = tick_cycle;
    check(fullrate_owned_pages() == 0,
          $sformatf("%s: %0d pages still owned %0d cycles after the tick", what, fullrate_owned_pages(),
                    u_timing.cycle - tick_cycle));
  endtask

  // carrier X (0 to 15) has a capture open at tick 1. The configuration of tick 1 sets the enable bit of
  // X + 16, which the channelizer sends in X's beat cycles from tick 1 on, and clears X's enable bit (disabled)
  // or keeps it (unserved). The capture must end at X's visit after tick 1 with cause 7, or after tick 2 with
  // cause 10
  task automatic test_fullvisit(input bit keep_enabled, input int default_carrier, input string name);
    int                x;
    int                z;
    int                cause;
    int unsigned       ticks;
    int unsigned       end_tick;
    int unsigned       n_before;
    bit [N_CARRIERS-1:0] sent0;
    bit [N_CARRIERS-1:0] sent1;
    bit [N_CARRIERS-1:0] enabled1;
    logic [SLOT_W-1:0] slot;
    logic [31:0]       value;
    longint            n_steps;

    x = default_carrier;
    void'($value$plusargs("fullvisit_carrier=%d", x));
    if (x < 0 || x > 15) begin
      error($sformatf("%s: carrier %0d, it must be one of 0 to 15", name, x));
      return;
    end
    z = x + 16;
    cause = keep_enabled ? CAUSE_NO_SAMPLE : CAUSE_DISABLED;
    end_tick = keep_enabled ? 2 : 1;
    $display("  carrier %0d, then carrier %0d in its beat cycles", x, z);

    fullvisit_carrier       = x;
    fullvisit_step          = 0;
    fullvisit_job           = -1;
    fullvisit_close_cycle   = -1;
    fullvisit_close_cause   = -1;
    fullvisit_close_aborted = 1'bx;
    fullvisit_armed         = 1'b0;
    fullvisit_header_cycle  = -1;
    fullvisit_stop_cycle    = -1;
    fullvisit_tick_cycle    = -1;
    fullvisit_swap_step     = fullvisit_tick_step(1);
    fullvisit_ticks.delete();
    for (int n = 0; n <= end_tick; n++) fullvisit_ticks.push_back(fullvisit_tick_step(n));
    n_steps = keep_enabled ? fullvisit_tick_step(2) + FULLVISIT_AFTER * FULLVISIT_PERIOD :
                             fullvisit_tick_step(1) + FULLVISIT_TAIL * FULLVISIT_PERIOD;
    watchdog_limit = cycle + n_steps + 60_000;

    fullrate_setup();
    tbl_write(T_CODE, FULLVISIT_CODE, FULLVISIT_CODE_ENTRY);
    fullvisit_uw = '{64'h0123_4567_89AB_CDEF, 64'hFEDC_BA98_7654_3210, 64'h5A5A_0F0F_3C3C_9696,
                     64'hA5A5_F0F0_C3C3_6969, 64'h1357_9BDF_0246_8ACE, 64'hECA8_6420_FDB9_7531,
                     64'h0F1E_2D3C_4B5A_6978, 64'h8796_A5B4_C3D2_E1F0};
    for (int u = 0; u < 8; u++) tbl_write(T_UW, u, fullvisit_uw[u]);

    // superframe 0 in bank 1: carriers 0 to 15 sent and enabled, X's burst at sample 720
    sent0 = 32'h0000_FFFF;
    sent1 = sent0 & ~(32'd1 << x) | (32'd1 << z);
    enabled1 = keep_enabled ? sent0 | sent1 : sent1;
    fullvisit_bank(sent0, sent0, FULLVISIT_START);
    reg_write(A_CTRL, CTRL_RUN);
    tb_loop_settings();
    commit();
    slot  = u_timing.next_slot;
    ticks = u_timing.n_ticks;
    fullvisit_expect(sent0, 1, slot, FULLVISIT_START, cause, name);
    fullvisit_expect(sent1, 0, slot + 1, 0, -1, name);
    fullvisit_armed = 1'b1;
    u_switch.ready_percent = 100;

    fork
      fullvisit_drive(n_steps);
      begin
        // superframe 1 in bank 0: X + 16 takes X's place, X's enable bit cleared or kept
        wait (u_timing.n_ticks >= ticks + 1);
        fullvisit_bank(enabled1, sent1, 0);
        commit();
        check(u_timing.n_ticks == ticks + 1, $sformatf("%s: the commit for tick 1 came too late", name));
        if (keep_enabled) begin
          // superframe 2 in bank 1 plans nothing, so that the input can stop soon after the bound
          wait (u_timing.n_ticks >= ticks + 2);
          fullvisit_bank(enabled1, '0, 0);
          commit();
          check(u_timing.n_ticks == ticks + 2, $sformatf("%s: the commit for tick 2 came too late", name));
        end
      end
      begin
        // the unserved capture stays open at its visit after tick 1, which the check at tick 2 shows
        n_before = $countones(sent0) - 1;
        if (keep_enabled) n_before += $countones(sent1);
        fullvisit_check_bound(ticks + end_tick + 1, n_before, cause, $sformatf("%s tick %0d", name, end_tick));
      end
    join
    order_wait_headers(20_000, name);

    check(fullvisit_header_cycle >= 0 && fullvisit_header_cycle < fullvisit_stop_cycle,
          $sformatf("%s: carrier %0d's header left in cycle %0d, the input stopped in cycle %0d", name, x,
                    fullvisit_header_cycle, fullvisit_stop_cycle));
    $display("  %s: tick %0d in cycle %0d, job %0d closed %0d cycles later (aborted %b cause %0d), header %0d cycles later, input stopped %0d cycles later",
             name, end_tick, fullvisit_tick_cycle, fullvisit_job, fullvisit_close_cycle - fullvisit_tick_cycle,
             fullvisit_close_aborted, fullvisit_close_cause, fullvisit_header_cycle - fullvisit_tick_cycle,
             fullvisit_stop_cycle - fullvisit_tick_cycle);
    check(u_chan.n_spacing_sent == 0, $sformatf("%s: the drive broke the spacing %0d times", name,
                                                u_chan.n_spacing_sent));
    u_apb.expect_read(A_CNT_SPACING, 32'd0, '1, 1'b0, "CNT_SPACING");
    u_apb.expect_read(A_CNT_DISABLED, 32'd0, '1, 1'b0, "CNT_DISABLED");
    u_apb.expect_read(A_CNT_LOST, 32'd0, '1, 1'b0, "CNT_LOST");
    u_apb.expect_read(A_CNT_DROPPED, 32'd1, '1, 1'b0, "CNT_DROPPED");
    if (!keep_enabled) u_apb.expect_read(A_CNT_CAUSE1 + 4 * (CAUSE_DISABLED - 1), 32'd1, '1, 1'b0, "CNT_CAUSE7");
    order_check_free(name);
    u_apb.read(A_CNT_NOTDET, value);
    $display("  %0d headers, %0d not detected", u_sb.n_headers, value);
    fullvisit_carrier = -1;
  endtask

  initial begin
    wait (test_started);
    if (test_name == "fullrate_visit_disabled") begin
      test_claimed = 1'b1;
      test_fullvisit(1'b0, 6, "fullrate_visit_disabled");
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "fullrate_visit_unserved") begin
      test_claimed = 1'b1;
      test_fullvisit(1'b1, 11, "fullrate_visit_unserved");
      test_done = 1'b1;
    end
  end

  // carrier X beats and job requests from a given cycle on, for the order after a side visit
  longint fullvisit_watch_from = -1;
  longint fullvisit_first_beat;
  longint fullvisit_first_request;

  always @(posedge clk) begin
    job_req_t request;
    job_rsp_t response;
    request  = u_dut.job_req;
    response = u_dut.job_rsp;
    if (fullvisit_watch_from >= 0 && cycle >= fullvisit_watch_from && fullvisit_carrier >= 0) begin
      if (fullvisit_first_beat < 0 && chan_tvalid === 1'b1 && int'(chan_tuser) == fullvisit_carrier)
        fullvisit_first_beat <= cycle;
      if (fullvisit_first_request < 0 && request.valid === 1'b1 && response.gnt === 1'b1 &&
          int'(request.carrier) == fullvisit_carrier)
        fullvisit_first_request <= cycle;
    end
  end

  function automatic void fullvisit_init(input int x);
    fullvisit_carrier       = x;
    fullvisit_step          = 0;
    fullvisit_job           = -1;
    fullvisit_close_cycle   = -1;
    fullvisit_close_cause   = -1;
    fullvisit_close_aborted = 1'bx;
    fullvisit_armed         = 1'b0;
    fullvisit_header_cycle  = -1;
    fullvisit_stop_cycle    = -1;
    fullvisit_tick_cycle    = -1;
    fullvisit_first_beat    = -1;
    fullvisit_first_request = -1;
    fullvisit_swap_step     = fullvisit_tick_step(1);
    fullvisit_ticks.delete();
    fullvisit_uw = '{64'h0123_4567_89AB_CDEF, 64'hFEDC_BA98_7654_3210, 64'h5A5A_0F0F_3C3C_9696,
                     64'hA5A5_F0F0_C3C3_6969, 64'h1357_9BDF_0246_8ACE, 64'hECA8_6420_FDB9_7531,
                     64'h0F1E_2D3C_4B5A_6978, 64'h8796_A5B4_C3D2_E1F0};
  endfunction

  task automatic fullvisit_tables();
    tbl_write(T_CODE, FULLVISIT_CODE, FULLVISIT_CODE_ENTRY);
    for (int u = 0; u < 8; u++) tbl_write(T_UW, u, fullvisit_uw[u]);
  endtask

  // carrier 0 keeps its enable bit and is not sent in superframe 1, then is sent again from tick 2. Tick 2
  // comes three cycles ahead of its beat, so the side visit of tick 2 (carrier 0 is the lowest owed) is chosen
  // one cycle ahead of that beat and ends the old capture with cause 10. The old capture sent its detection
  // request three samples before tick 1 and carries no unique word, so its not-detected result stays pending
  // until carrier 0 samples again. Its next entry is due at its second sample after tick 2
  localparam int RESUME_START = FULLVISIT_SF - 147;
  localparam int RESUME_NEXT = 1;
  localparam int RESUME_TAIL = 740;

  task automatic test_fullvisit_resume();
    string             name;
    int                x;
    int                z;
    int unsigned       ticks;
    bit [N_CARRIERS-1:0] sent0;
    bit [N_CARRIERS-1:0] sent1;
    bit [N_CARRIERS-1:0] enabled;
    bit [N_CARRIERS-1:0] planned2;
    logic [SLOT_W-1:0] slot;
    logic [31:0]       value;
    longint            tick2_step;
    longint            n_steps;
    name = "fullrate_visit_resume";
    x = 0;
    z = x + 16;

    fullvisit_init(x);
    fullvisit_plain       = 1'b1;
    tick2_step            = 2 * longint'(FULLVISIT_SF) * FULLVISIT_PERIOD + FULLVISIT_PERIOD - 3;
    fullvisit_return_step = tick2_step;
    fullvisit_ticks.push_back(fullvisit_tick_step(0));
    fullvisit_ticks.push_back(fullvisit_tick_step(1));
    fullvisit_ticks.push_back(tick2_step);
    n_steps = tick2_step + RESUME_TAIL * FULLVISIT_PERIOD;
    watchdog_limit = cycle + n_steps + 60_000;

    fullrate_setup();
    fullvisit_tables();
    sent0    = 32'h0000_FFFF;
    sent1    = sent0 & ~(32'd1 << x) | (32'd1 << z);
    enabled  = sent0 | sent1;
    planned2 = 32'd1 << x;
    fullvisit_bank(sent0, sent0, RESUME_START);
    reg_write(A_CTRL, CTRL_RUN);
    tb_loop_settings();
    commit();
    slot  = u_timing.next_slot;
    ticks = u_timing.n_ticks;
    fullvisit_expect(sent0, 1, slot, RESUME_START, CAUSE_NO_SAMPLE, name);
    fullvisit_expect(sent1, 0, slot + 1, 0, -1, name);
    // the gap from the ended capture is one sample at the open, so the next entry is an overlap drop
    u_sb.expect_burst(order_expect(x, 1, x, slot + 2, fullvisit_entry(x, RESUME_NEXT), 4'b1000,
                                   CAUSE_PLAN_OVERLAP, name));
    fullvisit_armed = 1'b1;
    u_switch.ready_percent = 100;

    fork
      fullvisit_drive(n_steps);
      begin
        wait (u_timing.n_ticks >= ticks + 1);
        fullvisit_bank(enabled, sent1, 0);
        commit();
        check(u_timing.n_ticks == ticks + 1, $sformatf("%s: the commit for tick 1 came too late", name));
        wait (u_timing.n_ticks >= ticks + 2);
        fullvisit_bank(enabled, planned2, RESUME_NEXT);
        commit();
        check(u_timing.n_ticks == ticks + 2, $sformatf("%s: the commit for tick 2 came too late", name));
        wait (u_timing.n_ticks >= ticks + 3);
        fullvisit_watch_from = u_timing.last_tick_cycle;
      end
      begin
        // the next capture may hold pages at the bound, so only the close is checked there
        wait (u_timing.n_ticks >= ticks + 3);
        @(posedge clk);
        fullvisit_tick_cycle = u_timing.last_tick_cycle;
        check(u_sb.n_headers == $countones(sent0) - 1 + $countones(sent1),
              $sformatf("%s: %0d headers by tick 2", name, u_sb.n_headers));
        check(fullvisit_close_cycle < 0, $sformatf("%s: the old capture closed before tick 2", name));
        while (u_timing.cycle - fullvisit_tick_cycle < FULLRATE_VISIT_BOUND + 1) @(posedge clk);
        check(fullvisit_close_cycle >= 0 && fullvisit_close_cycle - fullvisit_tick_cycle <= FULLRATE_VISIT_BOUND,
              $sformatf("%s: old job %0d closed %0d cycles after tick 2, bound %0d", name, fullvisit_job,
                        fullvisit_close_cycle - fullvisit_tick_cycle, FULLRATE_VISIT_BOUND));
        check(fullvisit_close_cause == CAUSE_NO_SAMPLE,
              $sformatf("%s: old job closed with cause %0d, expected %0d", name, fullvisit_close_cause,
                        CAUSE_NO_SAMPLE));
      end
    join
    order_wait_headers(20_000, name);

    // the stimulus: carrier 0's first beat three cycles after tick 2
    check(fullvisit_first_beat - fullvisit_tick_cycle == 3,
          $sformatf("%s: carrier %0d's first beat %0d cycles after tick 2, the case needs 3", name, x,
                    fullvisit_first_beat - fullvisit_tick_cycle));
    check(fullvisit_close_cycle >= 0 && fullvisit_first_request > fullvisit_close_cycle,
          $sformatf("%s: old job closed in cycle %0d, the next job request of carrier %0d granted in cycle %0d",
                    name, fullvisit_close_cycle, x, fullvisit_first_request));
    $display("  %s: tick 2 in cycle %0d, carrier %0d's first beat +%0d, old job %0d closed +%0d (cause %0d), next request +%0d",
             name, fullvisit_tick_cycle, x, fullvisit_first_beat - fullvisit_tick_cycle, fullvisit_job,
             fullvisit_close_cycle - fullvisit_tick_cycle, fullvisit_close_cause,
             fullvisit_first_request - fullvisit_tick_cycle);
    check(u_chan.n_spacing_sent == 0, $sformatf("%s: the drive broke the spacing %0d times", name,
                                                u_chan.n_spacing_sent));
    u_apb.expect_read(A_CNT_SPACING, 32'd0, '1, 1'b0, "CNT_SPACING");
    u_apb.expect_read(A_CNT_DISABLED, 32'd0, '1, 1'b0, "CNT_DISABLED");
    u_apb.expect_read(A_CNT_LOST, 32'd0, '1, 1'b0, "CNT_LOST");
    u_apb.expect_read(A_CNT_DBE, 32'd0, '1, 1'b0, "CNT_DBE");
    u_apb.expect_read(A_CNT_DROPPED, 32'd2, '1, 1'b0, "CNT_DROPPED");
    order_check_free(name);
    u_apb.read(A_CNT_NOTDET, value);
    $display("  %0d headers, %0d not detected", u_sb.n_headers, value);
    fullvisit_carrier = -1;
  endtask

  initial begin
    wait (test_started);
    if (test_name == "fullrate_visit_resume") begin
      test_claimed = 1'b1;
      test_fullvisit_resume();
      test_done = 1'b1;
    end
  end

  // carrier X disabled and not sent from tick 1, with its capture open at tick 1. Its word in the bank that
  // becomes active at tick 1 gets a double-bit error after it is written, which the scrubber finds and marks
  // before the commit takes effect. The side visit after tick 1 must end the capture with cause 6 and dbe.
  // The C model has no scrubber marks, so the records are checked against the interface alone
  task automatic test_ccfg_mark_sidevisit();
    string             name;
    int                x;
    int                z;
    int unsigned       ticks;
    bit [N_CARRIERS-1:0] sent0;
    bit [N_CARRIERS-1:0] sent1;
    logic [SLOT_W-1:0] slot;
    logic [31:0]       dbe0;
    logic [31:0]       value;
    longint            start;
    longint            n_steps;
    name = "ccfg_mark_sidevisit";
    x = 0;
    z = x + 16;

    // tick 0 goes out before the drive, which starts at its step
    fullvisit_init(x);
    fullvisit_step = fullvisit_tick_step(0);
    fullvisit_ticks.push_back(fullvisit_tick_step(1));
    n_steps = fullvisit_tick_step(1) - fullvisit_tick_step(0) + FULLVISIT_TAIL * FULLVISIT_PERIOD;
    watchdog_limit = cycle + n_steps + 160_000;

    fullrate_setup();
    u_sb.model_compare = 1'b0;
    u_sb.unit_compare  = 1'b0;
    fullvisit_tables();
    sent0 = 32'h0000_FFFF;
    sent1 = sent0 & ~(32'd1 << x) | (32'd1 << z);
    fullvisit_bank(sent0, sent0, FULLVISIT_START);
    reg_write(A_CTRL, CTRL_RUN | CTRL_SCRUB_ON);
    tb_loop_settings();
    slot = u_timing.next_slot;
    commit_and_tick();
    ticks = u_timing.n_ticks;
    fullvisit_expect(sent0, 1, slot, FULLVISIT_START, CAUSE_CTRL_MEM, name);
    u_sb.exp_q[x][$].dbe = 1;
    fullvisit_expect(sent1, 0, slot + 1, 0, -1, name);

    // bank 0 for tick 1, then two bits of X's word flipped and the scrubber's find awaited
    fullvisit_bank(sent1, sent1, 0);
    u_apb.read(A_CNT_DBE, dbe0);
    find_memories();
    @(negedge clk);
    guard_flip("ccfg", x, 2);
    u_model_mon.note_fault(1, x, 2);
    commit();
    start = cycle;
    do begin
      wait_cycles(200);
      u_apb.read(A_CNT_DBE, value);
    end while (value == dbe0 && cycle - start < 100_000);
    check(value == dbe0 + 32'd1, $sformatf("%s: the scrubber counted %0d errors in %0d cycles, expected 1", name,
                                           value - dbe0, cycle - start));
    $display("  %s: scrubber found the word %0d cycles after the flip", name, cycle - start);
    check(u_timing.n_ticks == ticks, $sformatf("%s: a tick came before the drive", name));

    fullvisit_armed = 1'b1;
    u_switch.ready_percent = 100;
    fork
      fullvisit_drive(n_steps);
      fullvisit_check_bound(ticks + 1, $countones(sent0) - 1, CAUSE_CTRL_MEM, $sformatf("%s tick 1", name));
    join
    order_wait_headers(20_000, name);

    check(fullvisit_header_cycle >= 0 && fullvisit_header_cycle < fullvisit_stop_cycle,
          $sformatf("%s: carrier %0d's header left in cycle %0d, the input stopped in cycle %0d", name, x,
                    fullvisit_header_cycle, fullvisit_stop_cycle));
    $display("  %s: tick 1 in cycle %0d, job %0d closed %0d cycles later (aborted %b cause %0d)", name,
             fullvisit_tick_cycle, fullvisit_job, fullvisit_close_cycle - fullvisit_tick_cycle,
             fullvisit_close_aborted, fullvisit_close_cause);
    u_apb.expect_read(A_CNT_DBE, dbe0 + 32'd1, '1, 1'b0, "CNT_DBE");
    u_apb.expect_read(A_CNT_CAUSE1 + 4 * (CAUSE_CTRL_MEM - 1), 32'd1, '1, 1'b0, "CNT_CAUSE6");
    u_apb.expect_read(A_CNT_CAUSE1 + 4 * (CAUSE_DISABLED - 1), 32'd0, '1, 1'b0, "CNT_CAUSE7");
    u_apb.expect_read(A_CNT_LOST, 32'd0, '1, 1'b0, "CNT_LOST");
    u_apb.read(A_CNT_FATAL, value);
    $display("  %s: CNT_FATAL %0d", name, value);
    order_check_free(name);
    fullvisit_carrier = -1;
  endtask

  initial begin
    wait (test_started);
    if (test_name == "ccfg_mark_sidevisit") begin
      test_claimed = 1'b1;
      test_ccfg_mark_sidevisit();
      test_done = 1'b1;
    end
  end
