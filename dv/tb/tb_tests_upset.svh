  // upsets of the egress records and descriptor while the switch holds its ready low

  localparam int EG_HELD_BACK = 0;
  localparam int EG_HELD_FRONT = 1;
  localparam int EG_HELD_DISPATCH = 2;

  // status, cause, payload length and beat count of a record
  localparam int EG_STEER_BITS = $bits(burst_status_e) + $bits(drop_cause_e) + tnd_eg_pkg::BYTES_W
                                 + tnd_eg_pkg::BEATS_W;

  // copy 0 of the triplicated register whose path contains owner, or "" when there is none
  function automatic string eg_copy_path(input string owner);
    int n;
    n = tb_find_memories("q_r");
    for (int k = 0; k < n; k++) begin
      if (has_text(tb_memory_path(k), owner) && has_text(tb_memory_path(k), "g_copy[0]"))
        return tb_memory_path(k);
    end
    return "";
  endfunction

  // wait until the register of held holds an item with payload that it cannot pass on
  task automatic eg_wait_held(input int held, input longint limit, output bit seen);
    longint start;
    bit     hit;
    start = cycle;
    seen  = 1'b0;
    while (cycle - start < limit) begin
      @(posedge clk);
      case (held)
        EG_HELD_BACK:
        hit = u_dut.u_egress.u_back.o_rec_ready && (u_dut.u_egress.u_back.i_rec.beats != '0);
        EG_HELD_FRONT:
        hit = u_dut.u_egress.u_front.o_rec_valid && !u_dut.u_egress.u_front.i_rec_ready
              && (u_dut.u_egress.u_front.o_rec.beats != '0);
        default:
        hit = u_dut.u_burst_buffer.u_order_queue.u_dispatch.o_eg_job.valid
              && !u_dut.u_burst_buffer.u_order_queue.u_dispatch.i_eg_job_ready
              && u_dut.u_burst_buffer.u_order_queue.u_dispatch.o_eg_job.payload;
      endcase
      if (hit) begin
        seen = 1'b1;
        return;
      end
    end
  endtask

  // The stream is stalled from the start, so the first record with payload stops in its
  // header and the next ones queue behind it. The flip lands two cycles after the held
  // register has taken its item, and the stall ends 3,000 cycles later.
  task automatic eg_held_upset(input string name, input int held, input string target,
                               input int width, input int flip_bit);
    logic [31:0] count;
    int          status;
    bit          seen;
    check(target != "", $sformatf("%s: no register copy to flip", name));
    if (target == "") return;
    // a copy of another width does not hold the steering fields
    check(tb_vector_bits(target) == width,
          $sformatf("%s: %s has %0d bits, expected %0d", name, target, tb_vector_bits(target), width));
    if (tb_vector_bits(target) != width) return;
    $display("  flipping bit %0d of %s (%0d bits)", flip_bit, target, tb_vector_bits(target));
    u_switch.stall = 1'b1;
    fork
      test_traffic("multi_carrier", 1'b1);
      begin
        wait (u_chan.playing === 1'b1);
        u_apb.expect_read(A_CNT_TMR, 32'h0, '1, 1'b0, "CNT_TMR before the upset");
        eg_wait_held(held, 400_000, seen);
        check(seen, $sformatf("%s: the register never held an item with payload", name));
        if (seen) begin
          wait_cycles(2);
          @(negedge clk);
          upset_copy_bit(target, flip_bit, status);
          check(status == 0, $sformatf("cannot flip %s", target));
        end
        wait_cycles(3000);
        u_switch.stall = 1'b0;
      end
    join
    u_apb.read(A_CNT_TMR, count);
    check(count == 32'd1, $sformatf("%s: CNT_TMR %0d after one upset, expected 1", name, count));
  endtask

  initial begin
    wait (test_started);
    if (test_name == "eg_back_upset") begin
      test_claimed = 1'b1;
      // beat count, bit 0 of the steering fields
      eg_held_upset(test_name, EG_HELD_BACK, eg_copy_path("u_egress.u_back.u_rec_q."),
                    EG_STEER_BITS, 0);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "eg_front_upset") begin
      test_claimed = 1'b1;
      // beat count, above the job status
      eg_held_upset(test_name, EG_HELD_FRONT, eg_copy_path("u_egress.u_front.u_rec_q."),
                    EG_STEER_BITS + $bits(burst_status_e), $bits(burst_status_e));
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "eg_dispatch_upset") begin
      test_claimed = 1'b1;
      // payload flag, above the code entry, cause and status, below the release chain
      eg_held_upset(test_name, EG_HELD_DISPATCH, eg_copy_path("u_dispatch.u_eg_chain_r."),
                    $bits(tnd_buffer_pkg::chain_free_t) + 1 + $bits(burst_status_e)
                    + $bits(drop_cause_e) + $bits(code_entry_t),
                    $bits(code_entry_t) + $bits(drop_cause_e) + $bits(burst_status_e));
      test_done = 1'b1;
    end
  end

  // carrier, bank, plan index and slot of a record or descriptor
  localparam int EG_ID_BITS = CARRIER_W + 1 + PLAN_IDX_W + SLOT_W;
  localparam int EG_ID_CARRIER_BIT = 1 + PLAN_IDX_W + SLOT_W;

  initial begin
    wait (test_started);
    if (test_name == "eg_back_id_upset") begin
      test_claimed = 1'b1;
      eg_held_upset(test_name, EG_HELD_BACK, eg_copy_path("u_egress.u_back.u_id_q."), EG_ID_BITS,
                    EG_ID_CARRIER_BIT);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "eg_front_id_upset") begin
      test_claimed = 1'b1;
      eg_held_upset(test_name, EG_HELD_FRONT, eg_copy_path("u_egress.u_front.u_id_q."), EG_ID_BITS,
                    EG_ID_CARRIER_BIT);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "eg_dispatch_id_upset") begin
      test_claimed = 1'b1;
      eg_held_upset(test_name, EG_HELD_DISPATCH, eg_copy_path("u_dispatch.u_eg_id_r."),
                    JOB_W + EG_ID_BITS, EG_ID_CARRIER_BIT);
      test_done = 1'b1;
    end
  end

  // the descriptor's job number gives back the job's UW place in carrier recovery
  initial begin
    wait (test_started);
    if (test_name == "eg_dispatch_job_upset") begin
      test_claimed = 1'b1;
      eg_held_upset(test_name, EG_HELD_DISPATCH, eg_copy_path("u_dispatch.u_eg_id_r."),
                    JOB_W + EG_ID_BITS, EG_ID_BITS);
      test_done = 1'b1;
    end
  end

  // fields of a trailer header held in the dispatch
  localparam int EG_TRAIL_BITS = EG_ID_BITS + $bits(mod_e) + CODE_W + UW_IDX_W + 2;

  // Cause-2 trailer headers of the overload case queue behind a stalled switch.
  // One bit of copy 0 is flipped two cycles after the dispatch offers a trailer
  // header that egress does not take, and the stall ends 3,000 cycles later.
  task automatic eg_trail_upset(input string name, input int flip_bit);
    string       target;
    logic [31:0] count;
    int          status;
    bit          seen;
    target = eg_copy_path("u_dispatch.u_eg_trail_r.");
    check(target != "", $sformatf("%s: no register copy to flip", name));
    if (target == "") return;
    check(tb_vector_bits(target) == EG_TRAIL_BITS,
          $sformatf("%s: %s has %0d bits, expected %0d", name, target, tb_vector_bits(target), EG_TRAIL_BITS));
    if (tb_vector_bits(target) != EG_TRAIL_BITS) return;
    $display("  flipping bit %0d of %s (%0d bits)", flip_bit, target, tb_vector_bits(target));
    seen = 1'b0;
    fork
      test_overload_drops();
      begin
        // the stall of the overload case ends before its trailers, so a second one is raised
        wait (u_switch.stall === 1'b1);
        wait (u_switch.stall === 1'b0);
        wait (u_dut.u_burst_buffer.u_order_queue.u_dispatch.o_eg_job.valid
              && (u_dut.u_burst_buffer.u_order_queue.u_dispatch.o_eg_job.cause == CAUSE_NO_JOB));
        u_switch.stall = 1'b1;
        for (int k = 0; k < 20_000 && !seen; k++) begin
          @(posedge clk);
          seen = u_dut.u_burst_buffer.u_order_queue.u_dispatch.o_eg_job.valid
                 && !u_dut.u_burst_buffer.u_order_queue.u_dispatch.i_eg_job_ready
                 && (u_dut.u_burst_buffer.u_order_queue.u_dispatch.o_eg_job.cause == CAUSE_NO_JOB);
        end
        check(seen, $sformatf("%s: no trailer header waited behind the stalled switch", name));
        if (seen) begin
          u_apb.expect_read(A_CNT_TMR, 32'h0, '1, 1'b0, "CNT_TMR before the upset");
          wait_cycles(2);
          @(negedge clk);
          upset_copy_bit(target, flip_bit, status);
          check(status == 0, $sformatf("cannot flip %s", target));
        end
        wait_cycles(3000);
        u_switch.stall = 1'b0;
      end
    join
    u_apb.read(A_CNT_TMR, count);
    check(count == 32'd1, $sformatf("%s: CNT_TMR %0d after one upset, expected 1", name, count));
  endtask

  initial begin
    wait (test_started);
    if (test_name == "eg_trail_id_upset") begin
      test_claimed = 1'b1;
      // carrier, the top field
      eg_trail_upset(test_name, EG_TRAIL_BITS - CARRIER_W);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "eg_trail_upset") begin
      test_claimed = 1'b1;
      // lost flag, bit 0
      eg_trail_upset(test_name, 0);
      test_done = 1'b1;
    end
  end
