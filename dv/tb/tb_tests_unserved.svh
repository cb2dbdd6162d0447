  // carrier 25 is not sent from one tick to the next while its capture is open, and is sent again from its
  // first beat cycle after the second tick, with an entry early in that superframe
  task automatic test_unserved_resume();
    int          carriers[$];
    int          carrier;
    logic [63:0] e;
    logic [SLOT_W-1:0] slot;
    logic [31:0] ctrl;
    carrier  = 25;
    carriers = '{carrier};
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

    // bank 1: a capture from sample 5,000 that is still open at the tick
    e = order_entry(carrier, 5000, 2240, 0, 0, 0);
    tbl_write(T_PLAN, 0, e);
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, c == carrier ? {47'h0, 9'd1, 8'd0} : 64'h0);
      tbl_write(T_CCFG, c, c == carrier ? CCFG_ON : 64'h0);
    end
    commit_and_tick();
    slot = u_timing.next_slot - 1;
    u_sb.expect_burst(order_expect(carrier, 1, 0, slot, e, 4'b1000, 10, "capture left unserved"));

    // bank 0: the carrier stays enabled without entries
    tbl_write(T_PLAN_INDEX, carrier, 64'h0);
    tbl_write(T_CCFG, carrier, CCFG_ON);
    commit();
    u_chan.noise_amp = 200;
    order_noise(carriers, 7000);
    u_timing.tick();
    wait_cycles(20);

    // bank 1 again, an entry at sample 300, and no sample from the tick to the next
    e = order_entry(carrier, 300, 2240, 0, 0, 1);
    tbl_write(T_PLAN, 2, e);
    tbl_write(T_PLAN_INDEX, carrier, {47'h0, 9'd1, 8'd2});
    tbl_write(T_CCFG, carrier, CCFG_ON);
    commit();
    wait_cycles(5000);

    // the carrier is sent again right after the tick
    u_chan.flush();
    for (int c = 0; c < N_CARRIERS; c++) u_chan.weight[c] = 0;
    u_chan.weight[carrier] = 1;
    for (int s = 0; s < 7000; s++) u_chan.push(carrier, u_chan.noise(), u_chan.noise());
    u_timing.tick();
    u_chan.start();
    slot = u_timing.next_slot - 1;
    u_sb.expect_burst(order_expect(carrier, 1, 2, slot, e, 4'b0110, -1, "entry after the unserved superframe"));
    u_chan.drain();
    u_chan.stop();
    wait_cycles(20);

    tbl_write(T_PLAN_INDEX, carrier, 64'h0);
    tbl_write(T_CCFG, carrier, CCFG_ON);
    commit();
    u_timing.tick();
    order_wait_headers(200_000, "unserved_resume");
    soak_final("unserved_resume", 2, 0, 1'b0);
    order_check_free("unserved_resume");
  endtask

  initial begin
    wait (test_started);
    if (test_name == "unserved_resume") begin
      test_claimed = 1'b1;
      test_unserved_resume();
      test_done = 1'b1;
    end
  end
