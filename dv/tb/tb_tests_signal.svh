  // symbol dumps for analysis, off unless +dump_symbols is given
  int  sym_dump_fd = 0;
  bit  sym_dump_on = 1'b0;

  initial begin
    sym_dump_on = $test$plusargs("dump_symbols");
    if (sym_dump_on) sym_dump_fd = $fopen("symbols.txt", "w");
  end

  always @(posedge clk) begin
    if (sym_dump_on && u_dut.dm_sym.valid && u_dut.dm_sym_ready) begin
      $fwrite(sym_dump_fd, "cr %0d %0d %0d %0d %0d %0d\n", u_dut.dm_sym.job, u_dut.dm_sym.modulation,
              u_dut.dm_sym.i, u_dut.dm_sym.q, u_dut.dm_sym.noise_shift, u_dut.dm_sym.noise_mant);
    end
    if (sym_dump_on && u_dut.tr_wr.valid && u_dut.tr_wr_ready) begin
      $fwrite(sym_dump_fd, "tr %0d %h\n", u_dut.tr_wr.addr, u_dut.tr_wr.data);
    end
  end

  logic [31:0] loop_reg;

  initial begin
    wait (test_started);
    if (test_name == "agc_alternate") begin
      test_claimed = 1'b1;
      test_traffic("agc_alternate", 1'b1);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "dd_loop_reset") begin
      test_claimed = 1'b1;
      loop_cr_at_reset = 1'b1;
      // take the carrier loop shifts from the register as it reads after reset
      reset_and_init();
      u_apb.read(A_LOOP, loop_reg);
      check(loop_reg == LOOP_RESET, $sformatf("LOOP reads 0x%08x after reset", loop_reg));
      loop_cr_reset = loop_reg[19:12];
      test_traffic("dd_loop_reset", 1'b1);
      test_done = 1'b1;
    end
  end

  // output stream of a run, for comparing a run with upsets against a clean one
  logic [AXO_W+AXO_W/8+2:0] out_beats[$];
  bit                       out_record = 1'b0;

  int                       out_header_beat = 0;

  // the superframe slot in the second header beat moves on between runs, so it is left out
  always @(posedge clk) begin
    logic [AXO_W-1:0] data;
    if (out_record && sw_tvalid === 1'b1 && sw_tready === 1'b1) begin
      data = sw_tdata;
      if (sw_tuser[0] && out_header_beat == 1) data[31:0] = '0;
      out_beats.push_back({data, sw_tkeep, sw_tlast, sw_tuser});
      out_header_beat = (sw_tuser[0] && !sw_tlast) ? out_header_beat + 1 : 0;
    end
  end

  task automatic test_pipeline_upset();
    string       copies[$];
    string       target;
    logic [AXO_W+AXO_W/8+2:0] clean[$];
    logic [31:0] count;
    int          n;
    int          n_upsets;
    int          width;
    int          flip_bit;
    int          status;
    n = tb_find_memories("q_r");
    for (int k = 0; k < n; k++) begin
      target = tb_memory_path(k);
      if (has_text(target, "u_pipe")
          || (has_text(target, "g_ctl_copy") && (has_text(target, "u_agc") || has_text(target, "u_notch_bank"))))
        copies.push_back(target);
    end
    $display("  %0d pipeline register copies", copies.size());
    check(copies.size() > 0, "no pipeline register copy reachable");
    if (copies.size() == 0) return;

    out_beats.delete();
    out_record = 1'b1;
    test_traffic("pipeline_upset", 1'b1);
    out_record = 1'b0;
    clean = out_beats;
    out_beats.delete();

    n_upsets = 0;
    out_record = 1'b1;
    fork
      test_traffic("pipeline_upset", 1'b1);
      begin
        wait (u_chan.playing === 1'b1);
        while (u_chan.playing === 1'b1) begin
          wait_cycles(200 + $urandom_range(0, 200));
          if (u_chan.playing !== 1'b1) break;
          target = copies[$urandom_range(0, copies.size() - 1)];
          width = tb_vector_bits(target);
          flip_bit = $urandom_range(0, width - 1);
          @(negedge clk);
          upset_copy_bit(target, flip_bit, status);
          if (status != 0) error($sformatf("cannot flip %s", target));
          else n_upsets++;
        end
      end
    join
    out_record = 1'b0;

    u_apb.read(A_CNT_TMR, count);
    $display("  %0d upsets, CNT_TMR %0d, %0d output beats clean, %0d with upsets", n_upsets, count,
             clean.size(), out_beats.size());
    check(n_upsets > 100, $sformatf("only %0d upsets", n_upsets));
    check(count == 32'(n_upsets), $sformatf("CNT_TMR %0d after %0d upsets", count, n_upsets));
    check(out_beats.size() == clean.size(), "output length differs from the clean run");
    foreach (clean[k]) begin
      if (k < out_beats.size() && out_beats[k] !== clean[k]) begin
        error($sformatf("output beat %0d differs from the clean run", k));
        break;
      end
    end
  endtask

  initial begin
    wait (test_started);
    if (test_name == "pipeline_upset") begin
      test_claimed = 1'b1;
      test_pipeline_upset();
      test_done = 1'b1;
    end
  end
