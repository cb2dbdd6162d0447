  // a switch that clears CTRL.RUN ends the open capture of an enabled carrier at its visit, with cause 7

  // carrier 5's capture straddles tick 1, whose configuration clears RUN and keeps every carrier enabled;
  // tick 2 passes without a commit and tick 3 sets RUN again with a burst at sample 100
  task automatic test_runvisit();
    int          carrier;
    int unsigned ticks;
    logic [SLOT_W-1:0] slot;
    logic [63:0] entry;
    longint      tick_steps[3];
    carrier = 5;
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

    // superframe 1: no entry, run clear
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, 64'h0);
      tbl_write(T_CCFG, c, CCFG_ON);
    end
    reg_write(A_CTRL, CTRL_RUN & ~32'h1);
    commit();

    u_sb.expect_burst(order_expect(carrier, 1, 0, slot, entry, 4'b1000, CAUSE_DISABLED, "runvisit"));
    u_sb.expect_burst(order_expect(carrier, 1, 0, slot + 3, entry, 4'b0110, -1, "runvisit"));

    fullrate_start(32);
    tick_steps[0] = fullrate_sample_step((carrier + 16) % 32, 150);
    tick_steps[1] = fullrate_sample_step((carrier + 16) % 32, 250);
    tick_steps[2] = fullrate_sample_step((carrier + 16) % 32, 350);
    fullrate_ticks = '{tick_steps[0], tick_steps[1], tick_steps[2]};
    u_switch.ready_percent = 100;
    fork
      fullrate_drive(fullrate_sample_step(0, 690));
      begin
        fullrate_check_bound(ticks + 1, "runvisit tick 1");

        // the header leaves while run is still clear
        repeat (2000) begin
          if (u_sb.n_headers >= 1) break;
          @(posedge clk);
        end
        check(u_sb.n_headers == 1 && u_timing.n_ticks == ticks + 1,
              $sformatf("runvisit: %0d headers by tick %0d, expected the cause-7 header before tick %0d",
                        u_sb.n_headers, u_timing.n_ticks - ticks, 2));

        // superframe 3: the shadow bank is superframe 0's, so one entry moves to sample 100
        wait (u_timing.n_ticks >= ticks + 2);
        entry = order_entry(carrier, 100, FULLRATE_LENGTH, FULLRATE_MOD, 0, 0);
        tbl_write(T_PLAN, 0, entry);
        reg_write(A_CTRL, CTRL_RUN);
        commit();
        check(u_timing.n_ticks == ticks + 2, "runvisit: the commit for tick 3 came too late");
      end
    join
    order_wait_headers(20_000, "runvisit");

    u_apb.expect_read(A_CNT_DROPPED, 32'd1, '1, 1'b0, "CNT_DROPPED");
    u_apb.expect_read(A_CNT_CAUSE1 + 4 * (CAUSE_DISABLED - 1), 32'd1, '1, 1'b0, "CNT_CAUSE7");
    u_apb.expect_read(A_CNT_DISABLED, 32'd0, '1, 1'b0, "CNT_DISABLED");
    u_apb.expect_read(A_CNT_LOST, 32'd0, '1, 1'b0, "CNT_LOST");
    order_check_free("runvisit");
    $display("  %0d headers", u_sb.n_headers);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "runvisit") begin
      test_claimed = 1'b1;
      test_runvisit();
      test_done = 1'b1;
    end
  end
