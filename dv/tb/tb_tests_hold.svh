  // plan bank holds under a double-bit error in a trailer word: 8 carriers as in overload_drops, one
  // superframe in bank 1 and one in bank 0, both waiting behind a stalled switch. Carrier 0's
  // newest job keeps segment a in bank 1 and segment b in bank 0, and its trailer word gets
  // bank_b and a check bit flipped, so egress sends segment b from bank 1 with dbe set.
  localparam int HOLD_VICTIM = 0;

  function automatic logic [63:0] hold_entry(input int carrier, input int k, input bit rewritten);
    return order_entry(carrier, 16 + carrier + OVERLOAD_SLOT * k, FULLRATE_LENGTH,
                       rewritten ? 1 : FULLRATE_MOD, rewritten ? 1 : 0, (carrier + k + int'(rewritten)) % 4);
  endfunction

  // one attempt at both words of a bank's plan entry, which is refused as a whole while the bank is held
  task automatic hold_plan_write(input int entry, input logic [63:0] data, output logic refused);
    logic [31:0] unused;
    logic        err;
    u_apb.access(1'b1, table_addr(T_PLAN, entry, 1), data[63:32], 4'hf, u_apb.prot, unused, err);
    u_apb.access(1'b1, table_addr(T_PLAN, entry, 0), data[31:0], 4'hf, u_apb.prot, unused, err);
    refused = err;
  endtask

  task automatic hold_write_until(input int entry, input logic [63:0] data, input longint limit,
                                  input string what, output longint at);
    logic refused;
    longint start;
    start = cycle;
    at = -1;
    while (cycle - start < limit) begin
      hold_plan_write(entry, data, refused);
      if (refused === 1'b0) begin
        at = cycle;
        return;
      end
      wait_cycles(16);
    end
    error($sformatf("hold_trailer_dbe: %s plan entry %0d still refused after %0d cycles", what, entry, limit));
  endtask

  task automatic test_hold_trailer_dbe();
    logic [SLOT_W-1:0] slot;
    logic [tnd_buffer_pkg::TRAIL_W+tnd_buffer_pkg::TRAIL_CHECK_W-1:0] word;
    logic [tnd_buffer_pkg::NODE_W-1:0] node;
    tnd_buffer_pkg::trail_t trail;
    exp_burst x;
    longint accepted;
    longint tick_step;
    int idx;
    fullrate_setup();
    // the C model keeps no trailer words, so the headers are checked against the plan alone
    u_sb.model_compare = 1'b0;
    u_sb.unit_compare = 1'b0;
    for (int u = 2; u < 8; u++) tbl_write(T_UW, u, {32'(u) * 32'h0101_0101, 32'h5A5A_A5A5 ^ 32'(u)});

    // the same plan in both banks
    for (int bank = 0; bank < 2; bank++) begin
      idx = 0;
      for (int c = 0; c < N_CARRIERS; c++) begin
        tbl_write(T_PLAN_INDEX, c, c < OVERLOAD_CARRIERS ? {47'h0, 9'(OVERLOAD_BURSTS), 8'(idx)} : 64'h0);
        tbl_write(T_CCFG, c, c < OVERLOAD_CARRIERS ? CCFG_ON : 64'h0);
        if (c < OVERLOAD_CARRIERS) idx += OVERLOAD_BURSTS;
      end
      idx = 0;
      for (int c = 0; c < OVERLOAD_CARRIERS; c++)
        for (int k = 0; k < OVERLOAD_BURSTS; k++) begin
          tbl_write(T_PLAN, idx, hold_entry(c, k, 1'b0));
          idx++;
        end
      if (bank == 0) begin
        reg_write(A_CTRL, CTRL_RUN);
        tb_loop_settings();
        slot = u_timing.next_slot;
        commit_and_tick();
      end
    end
    commit();

    // superframe 0 in bank 1 and superframe 1 in bank 0. Headers of carrier 0's dropped bursts carry
    // dbe, and those of superframe 1 name bank 1
    for (int sf = 0; sf < 2; sf++) begin
      idx = 0;
      for (int c = 0; c < OVERLOAD_CARRIERS; c++)
        for (int k = 0; k < OVERLOAD_BURSTS; k++) begin
          x = order_expect(c, sf == 0 ? 1 : 0, idx, slot + SLOT_W'(sf), hold_entry(c, k, 1'b0),
                           sf == 0 ? 4'b1110 : 4'b1000, -1, "hold_trailer_dbe");
          if (c == HOLD_VICTIM) begin
            x.dbe = -1;
            if (sf == 1) x.bank = 1;
          end
          u_sb.expect_burst(x);
          idx++;
        end
    end

    u_switch.stall = 1'b1;
    fullrate_start(OVERLOAD_CARRIERS);
    tick_step = fullrate_sample_step(0, OVERLOAD_SLOT * OVERLOAD_BURSTS + 16);
    fullrate_ticks = '{tick_step};
    fullrate_drive(tick_step + fullrate_sample_step(0, 16 + OVERLOAD_CARRIERS + OVERLOAD_SLOT * OVERLOAD_BURSTS));
    wait_cycles(2000);

    // the victim's newest node must hold both segments
    node  = u_dut.u_burst_buffer.u_order_queue.cs_r[HOLD_VICTIM].newest;
    word  = u_dut.u_burst_buffer.u_order_queue.u_drop_runs.trail_mem[node];
    trail = word[tnd_buffer_pkg::TRAIL_W-1:0];
    check(trail.count_a != '0 && trail.count_b != '0 && trail.bank_b == 1'b0,
          $sformatf("hold_trailer_dbe: carrier %0d node %0d has counts %0d and %0d, bank b %0d", HOLD_VICTIM,
                    node, trail.count_a, trail.count_b, trail.bank_b));
    word[PLAN_IDX_W] = ~word[PLAN_IDX_W];
    word[tnd_buffer_pkg::TRAIL_W] = ~word[tnd_buffer_pkg::TRAIL_W];
    u_dut.u_burst_buffer.u_order_queue.u_drop_runs.trail_mem[node] = word;

    // bank 1 is the shadow bank. The switch takes few beats, so egress reads each plan entry just
    // before its header leaves. A write is refused while any cause-2 header waits, so once one is
    // accepted the switch is stalled again and the entries of every other carrier are rewritten,
    // which a header still waiting would show
    u_switch.ready_percent = 3;
    u_switch.stall = 1'b0;
    hold_write_until(OVERLOAD_BURSTS * OVERLOAD_CARRIERS - 1, hold_entry(OVERLOAD_CARRIERS - 1, OVERLOAD_BURSTS - 1, 1'b1),
                     1_000_000, "bank 1", accepted);
    u_switch.stall = 1'b1;
    $display("  bank 1 written at cycle %0d with %0d headers outstanding", accepted, u_sb.outstanding());
    for (int c = 1; c < OVERLOAD_CARRIERS; c++)
      for (int k = 0; k < OVERLOAD_BURSTS; k++)
        hold_write_until(OVERLOAD_BURSTS * c + k, hold_entry(c, k, 1'b1), 1000, "bank 1", accepted);
    u_switch.ready_percent = 100;
    u_switch.stall = 1'b0;
    order_wait_headers(100_000, "hold_trailer_dbe");

    // with the trailers gone and the carriers off, both banks take writes
    for (int c = 0; c < OVERLOAD_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, 64'h0);
      tbl_write(T_CCFG, c, 64'h0);
    end
    commit_and_tick();
    hold_write_until(0, hold_entry(0, 0, 1'b1), SWEEP_CYCLES + 1000, "bank 0", accepted);
    for (int c = 0; c < OVERLOAD_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, 64'h0);
      tbl_write(T_CCFG, c, 64'h0);
    end
    commit_and_tick();
    hold_write_until(0, hold_entry(0, 0, 1'b1), SWEEP_CYCLES + 1000, "bank 1", accepted);
    wait_cycles(2000);
    order_check_free("hold_trailer_dbe");
    $display("  %0d headers", u_sb.n_headers);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "hold_trailer_dbe") begin
      test_claimed = 1'b1;
      test_hold_trailer_dbe();
      test_done = 1'b1;
    end
  end
