  // every planned burst accounted for under switches, pauses, stalls and watchdog endings

  // bank of every job at its grant
  int soak_job_bank[N_JOBS];

  always @(posedge clk)
    if (rst_n === 1'b1 && u_dut.job_req.valid === 1'b1 && u_dut.job_rsp.gnt === 1'b1)
      soak_job_bank[int'(u_dut.job_rsp.job)] = int'(u_dut.job_req.bank);

  // carriers the channelizer does not send in a superframe, and the bursts whose outcome that changes
  int soak_silent[RS_MAX][$];
  int soak_cause[RS_MAX][$];

  function automatic bit soak_is_silent(input int s, input int c);
    foreach (soak_silent[s][k]) if (soak_silent[s][k] == c) return 1'b1;
    return 1'b0;
  endfunction

  // the capture of an entry runs from 16 samples before its start for twice its length and 32 more
  function automatic bit soak_straddles(input int s, input int k);
    rand_entry_t r;
    r = rand_plan[s][k];
    return r.cls == RC_NORMAL && int'(r.e[28:5]) - 16 + 2 * int'(r.e[40:29]) + 32 > rand_n[s][r.carrier];
  endfunction

  // in a superframe of mixed or calm kind, one carrier whose capture straddles the tick into it and one
  // that starts afresh stop being served; both stay enabled. The straddling carrier stays enabled at the
  // next switch too, because a disabling switch there ends the silent capture with cause 7 as well
  function automatic void soak_pick_silent(input int n_sf);
    for (int s = 0; s < n_sf; s++) begin
      soak_silent[s].delete();
      soak_cause[s].delete();
      foreach (rand_plan[s][k]) soak_cause[s].push_back(0);
    end
    for (int s = 1; s < n_sf - 1; s++) begin
      int straddler;
      int fresh;
      if (rand_kind[s] != RK_MIXED && rand_kind[s] != RK_CALM) continue;
      straddler = -1;
      fresh = -1;
      foreach (rand_plan[s-1][k]) begin
        int c;
        c = rand_plan[s-1][k].carrier;
        if (straddler < 0 && rand_en[s][c] && rand_en[s+1][c] && soak_straddles(s - 1, k)) begin
          straddler = c;
          soak_cause[s-1][k] = 10;
        end
      end
      foreach (rand_plan[s][k]) begin
        int  c;
        bit  carried;
        c = rand_plan[s][k].carrier;
        carried = 1'b0;
        foreach (rand_plan[s-1][j])
          if (rand_plan[s-1][j].carrier == c && soak_straddles(s - 1, j)) carried = 1'b1;
        if (fresh < 0 && c != straddler && !carried && rand_range(0, 1) == 1) fresh = c;
      end
      if (straddler >= 0) soak_silent[s].push_back(straddler);
      if (fresh >= 0) soak_silent[s].push_back(fresh);
      foreach (rand_plan[s][k]) if (soak_is_silent(s, rand_plan[s][k].carrier)) soak_cause[s][k] = 10;
    end
  endfunction

  // a detection result lost with its key word in the first superframe of long bursts; the burst's
  // expectation becomes a cause-11 drop once its job is known
  bit soak_watchdog_done;
  int soak_watchdog_job;

  task automatic soak_lose_detection();
    int          job;
    logic [63:0] entry_saved;
    logic [63:0] key_saved;
    int          carrier;
    bit          found;
    find_memories();
    hang_lose_event("det", 2, job, entry_saved, key_saved);
    soak_watchdog_job = job;
    if (job < 0) begin
      soak_watchdog_done = 1'b1;
      return;
    end
    carrier = hang_job_carrier[job];
    found = 1'b0;
    foreach (u_sb.exp_q[carrier][k]) begin
      if (!found && u_sb.exp_q[carrier][k].plan_idx == hang_job_plan[job] &&
          u_sb.exp_q[carrier][k].bank == soak_job_bank[job]) begin
        u_sb.exp_q[carrier][k].status_ok = 4'b1000;
        u_sb.exp_q[carrier][k].cause = HANG_CAUSE_STALLED;
        found = 1'b1;
      end
    end
    check(found, $sformatf("no header awaited for carrier %0d plan %0d bank %0d of job %0d", carrier,
                           hang_job_plan[job], soak_job_bank[job], job));
    soak_watchdog_done = 1'b1;
  endtask

  // the end state every soak test must reach: each planned burst has its header or counts in CNT_LOST,
  // the status counters add up to the headers, no shadow switch waits and the buffer is idle
  task automatic soak_final(input string what, input int n_planned, input int n_stalled, input bit timing_ended);
    logic [31:0] value[4];
    logic [31:0] lost;
    logic [31:0] stalled;
    logic [31:0] status;
    logic [31:0] peak[3];
    u_apb.read(A_CNT_DECODED, value[0]);
    u_apb.read(A_CNT_CRC, value[1]);
    u_apb.read(A_CNT_NOTDET, value[2]);
    u_apb.read(A_CNT_DROPPED, value[3]);
    u_apb.read(A_CNT_LOST, lost);
    u_apb.read(A_CNT_STALLED, stalled);
    u_apb.read(A_STATUS, status);
    u_apb.read(A_WDOG_PEAK_TR, peak[0]);
    u_apb.read(A_WDOG_PEAK_CR, peak[1]);
    u_apb.read(A_WDOG_PEAK_EG, peak[2]);
    $display("  %s: %0d planned, %0d headers, counters decoded %0d crc failed %0d not detected %0d dropped %0d lost %0d stalled %0d",
             what, n_planned, u_sb.n_headers, value[0], value[1], value[2], value[3], lost, stalled);
    $display("  %s: watchdog peaks %0d %0d %0d", what, peak[0], peak[1], peak[2]);
    check(lost == 0, $sformatf("%s: CNT_LOST %0d", what, lost));
    check(u_sb.n_headers == 32'(n_planned) - lost,
          $sformatf("%s: %0d headers for %0d planned bursts and %0d lost", what, u_sb.n_headers, n_planned, lost));
    check(value[0] + value[1] + value[2] + value[3] == u_sb.n_headers,
          $sformatf("%s: status counters add up to %0d, %0d headers seen", what,
                    value[0] + value[1] + value[2] + value[3], u_sb.n_headers));
    check(stalled == 32'(n_stalled), $sformatf("%s: CNT_STALLED %0d, expected %0d", what, stalled, n_stalled));
    check(status[ST_INIT_DONE] === 1'b1 && status[ST_COMMIT_PENDING] === 1'b0,
          $sformatf("%s: STATUS 0x%08h", what, status));
    check(peak[0] == (timing_ended ? HANG_BOUND_TR - 1 : peak[0]) && peak[0] < HANG_BOUND_TR &&
          peak[1] < HANG_BOUND_CR - 1 && peak[2] < HANG_BOUND_EG - 1,
          $sformatf("%s: watchdog peaks %0d %0d %0d", what, peak[0], peak[1], peak[2]));
    order_check_free(what);
  endtask

  // the order_random plans with silent carriers and one watchdog ending
  task automatic test_soak_random(input int unsigned seed);
    int          n_sf;
    int          n_planned;
    int          since_busy;
    bit          watchdog;
    logic [SLOT_W-1:0] slot;
    longint      last_sample;
    n_sf = 6;
    watchdog = !$test$plusargs("soak_no_watchdog");
    if (!$test$plusargs("watchdog=")) watchdog_limit = 8_000_000;
    rand_state = seed * 32'h9E37_79B9 + 32'h2468_ACE1;
    $display("  seed %0d, %0d superframes", seed, n_sf);
    rand_generate(n_sf);
    soak_pick_silent(n_sf);
    n_planned = 0;
    soak_watchdog_done = !watchdog;
    soak_watchdog_job = -1;

    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    u_sb.model_compare = 1'b1;
    u_sb.unit_compare = 1'b1;
    reset_and_init();
    order_tables();
    reg_write(A_CTRL, CTRL_RUN & ~32'h70 | (32'd1 << 4));
    tb_loop_settings();
    reg_write(A_DETECT, {16'h0, 8'd182, 8'd0});
    rand_program(0);
    commit_and_tick();
    u_chan.noise_amp = 200;
    u_switch.ready_percent = 60;
    since_busy = 8;

    for (int s = 0; s < n_sf; s++) begin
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
        ok = 4'b1000;
        case (r.cls)
          RC_NORMAL: ok = (since_busy >= 2) ? 4'b0110 : 4'b1110;
          RC_SHORT: cause = 5;
          RC_INVALID: cause = 8;
          RC_DISABLED: cause = 7;
          default: cause = 9;
        endcase
        if (soak_cause[s][k] == 10) begin
          ok = 4'b1000;
          cause = 10;
        end
        // a busy superframe may leave the burst without a job or a page
        if (since_busy < 2) cause = -1;
        n_planned++;
        u_sb.expect_burst(order_expect(r.carrier, rand_bank[s], r.plan_idx, slot, r.e, ok, cause,
                                       $sformatf("superframe %0d", s)));
      end
      total = 0;
      for (int c = 0; c < N_CARRIERS; c++) begin
        u_chan.weight[c] = !rand_en[s][c] || soak_is_silent(s, c) ? 0 :
                           (rand_kind[s] == RK_MIXED ? rand_weight[c] : 1);
        if (u_chan.weight[c] > 0) total += rand_n[s][c];
      end
      $display("  superframe %0d kind %0d bank %0d commit %b: %0d samples, %0d entries, silent carriers %p",
               s, rand_kind[s], rand_bank[s], rand_commit[s], total, rand_plan[s].size(), soak_silent[s]);
      u_switch.stall = (rand_kind[s] == RK_STALL);
      u_chan.flush();
      for (int c = 0; c < N_CARRIERS; c++)
        if (u_chan.weight[c] > 0)
          for (int k = 0; k < rand_n[s][c]; k++) u_chan.push(c, u_chan.noise(), u_chan.noise());
      u_chan.start();
      if (watchdog && rand_kind[s] == RK_STALL && soak_watchdog_job < 0)
        fork
          soak_lose_detection();
        join_none

      wait_cycles(3000);
      fork
        if (s + 1 < n_sf && rand_commit[s+1]) begin
          rand_program(s + 1);
          commit();
        end else if (s + 1 == n_sf) begin
          for (int c = 0; c < N_CARRIERS; c++) tbl_write(T_PLAN_INDEX, c, 64'h0);
          commit();
        end
        begin
          u_chan.drain();
          u_chan.stop();
          wait_cycles(20);
          u_switch.stall = 1'b0;
        end
      join
      // the last superframe ends at a tick too, into an empty plan
      u_timing.tick();
      wait_cycles(20);
    end
    last_sample = cycle;
    order_wait_headers(400_000, "soak_random");
    wait (soak_watchdog_done);
    check(!watchdog || soak_watchdog_job >= 0, "no detection result lost");
    $display("  %0d cycles from the last sample to the end, %0d plan writes waited for cause-2 headers",
             cycle - last_sample, n_plan_waits);
    soak_final("soak_random", n_planned, watchdog ? 1 : 0, watchdog);
  endtask

  // a switch that clears CTRL.RUN and disables carrier 11 while captures of four carriers are open, two
  // superframes without RUN, then a switch that sets RUN and enables carrier 11 again
  task automatic test_soak_run_pause();
    int          carriers[$];
    logic [63:0] e;
    logic [SLOT_W-1:0] slot;
    logic [31:0] ctrl;
    int          n_planned;
    longint      last_sample;
    string       list;
    carriers = '{3, 11, 17, 25};
    // a shorter list of carriers from +soak_pause_carriers=A,B,...
    if ($value$plusargs("soak_pause_carriers=%s", list)) begin
      int value;
      carriers.delete();
      value = 0;
      for (int k = 0; k <= list.len(); k++) begin
        if (k == list.len() || list[k] == ",") begin
          carriers.push_back(value);
          value = 0;
        end else begin
          value = 10 * value + int'(list[k] - "0");
        end
      end
    end
    n_planned = 0;
    ctrl = CTRL_RUN & ~32'h70 | (32'd1 << 4);
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    u_sb.model_compare = 1'b1;
    u_sb.unit_compare = 1'b1;
    reset_and_init();
    order_tables();
    reg_write(A_CTRL, ctrl);
    tb_loop_settings();
    reg_write(A_DETECT, {16'h0, 8'd182, 8'd0});

    // superframe 0 in bank 1: captures from samples 300 and 5,000, the second one straddles the tick
    for (int k = 0; k < carriers.size(); k++) begin
      tbl_write(T_PLAN, 2 * k, order_entry(carriers[k], 300, 2240, 0, 0, 0));
      tbl_write(T_PLAN, 2 * k + 1, order_entry(carriers[k], 5000, 2240, 0, 0, 1));
    end
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, 64'h0);
      tbl_write(T_CCFG, c, 64'h0);
    end
    for (int k = 0; k < carriers.size(); k++) begin
      tbl_write(T_PLAN_INDEX, carriers[k], {47'h0, 9'd2, 8'(2 * k)});
      tbl_write(T_CCFG, carriers[k], CCFG_ON);
    end
    commit_and_tick();
    slot = u_timing.next_slot - 1;
    for (int k = 0; k < carriers.size(); k++) begin
      e = order_entry(carriers[k], 300, 2240, 0, 0, 0);
      u_sb.expect_burst(order_expect(carriers[k], 1, 2 * k, slot, e, 4'b0110, -1, "first capture"));
      e = order_entry(carriers[k], 5000, 2240, 0, 0, 1);
      // the switch that clears RUN ends the capture at the carrier's visit, as a disabled carrier's
      u_sb.expect_burst(order_expect(carriers[k], 1, 2 * k + 1, slot, e, 4'b1000, 7,
                                     "capture open when RUN clears"));
      n_planned += 2;
    end

    // bank 0 without RUN and with carrier 11 disabled, one entry on each other carrier
    reg_write(A_CTRL, ctrl & ~32'h1);
    for (int k = 0; k < carriers.size(); k++)
      if (carriers[k] != 11) tbl_write(T_PLAN, 20 + k, order_entry(carriers[k], 200, 2240, 0, 0, 2));
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, 64'h0);
      tbl_write(T_CCFG, c, 64'h0);
    end
    for (int k = 0; k < carriers.size(); k++) begin
      tbl_write(T_PLAN_INDEX, carriers[k], carriers[k] == 11 ? 64'h0 : {47'h0, 9'd1, 8'(20 + k)});
      tbl_write(T_CCFG, carriers[k], carriers[k] == 11 ? 64'h0 : CCFG_ON);
    end
    commit();

    u_chan.noise_amp = 200;
    u_switch.ready_percent = 60;
    order_noise(carriers, 7000);

    // two superframes without RUN while the switch holds its ready low; the channelizer keeps sending
    u_switch.stall = 1'b1;
    for (int s = 1; s <= 2; s++) begin
      u_timing.tick();
      wait_cycles(20);
      slot = u_timing.next_slot - 1;
      for (int k = 0; k < carriers.size(); k++)
        if (carriers[k] != 11) begin
          e = order_entry(carriers[k], 200, 2240, 0, 0, 2);
          u_sb.expect_burst(order_expect(carriers[k], 0, 20 + k, slot, e, 4'b1000, 10,
                                         $sformatf("superframe %0d without RUN", s)));
          n_planned++;
        end
      order_noise(carriers, 3000);
    end
    u_apb.expect_read(A_CTRL + ACTIVE_OFFSET, ctrl & ~32'h1, '1, 1'b0, "RUN clear in the active copy");

    // bank 1 with RUN, every carrier enabled and one entry each
    reg_write(A_CTRL, ctrl);
    for (int k = 0; k < carriers.size(); k++) begin
      tbl_write(T_PLAN, 40 + k, order_entry(carriers[k], 300, 2240, 0, 0, 3));
      tbl_write(T_PLAN_INDEX, carriers[k], {47'h0, 9'd1, 8'(40 + k)});
      tbl_write(T_CCFG, carriers[k], CCFG_ON);
    end
    commit();
    u_timing.tick();
    wait_cycles(20);
    slot = u_timing.next_slot - 1;
    for (int k = 0; k < carriers.size(); k++) begin
      e = order_entry(carriers[k], 300, 2240, 0, 0, 3);
      u_sb.expect_burst(order_expect(carriers[k], 1, 40 + k, slot, e, 4'b0110, -1, "after RUN is set"));
      n_planned++;
    end
    u_switch.stall = 1'b0;
    order_noise(carriers, 7000);
    last_sample = cycle;

    // an empty bank 0 for the superframe after
    for (int k = 0; k < carriers.size(); k++) tbl_write(T_PLAN_INDEX, carriers[k], 64'h0);
    commit();
    u_timing.tick();
    order_wait_headers(200_000, "soak_run_pause");
    $display("  %0d cycles from the last sample to the end", cycle - last_sample);
    soak_final("soak_run_pause", n_planned, 0, 1'b0);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "soak_random") begin
      test_claimed = 1'b1;
      test_soak_random(1);
      test_done = 1'b1;
    end
  end

  initial begin
    int unsigned seed;
    wait (test_started);
    if (test_name.len() > 17 && test_name.substr(0, 16) == "soak_random_seed_") begin
      seed = test_name.substr(17, test_name.len() - 1).atoi();
      test_claimed = 1'b1;
      test_soak_random(seed);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "soak_run_pause") begin
      test_claimed = 1'b1;
      test_soak_run_pause();
      test_done = 1'b1;
    end
  end
