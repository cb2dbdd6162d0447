  // register values software should see, kept beside the design
  logic [31:0] reg_model[logic [15:0]];
  longint      reset_release_cycle;
  bit          pready_in_reset;

  // pready must stay low while reset is held, from the second reset cycle on
  always @(posedge clk) begin
    pready_in_reset <= (rst_n === 1'b0);
    if (rst_n === 1'b0 && pready_in_reset && pready !== 1'b0)
      error("o_pready not low during reset");
  end

  function automatic void model_reset();
    reg_model.delete();
    foreach (regs[k]) reg_model[regs[k].addr] = regs[k].reset;
  endfunction

  task automatic reset_and_init(input int n = 16);
    apply_reset(n);
    reset_release_cycle = cycle;
    u_sb.flush();
    wait_init_done();
  endtask

  task automatic wait_init_done(input int limit = 4096);
    logic [31:0] status;
    longint      start;
    start = cycle;
    forever begin
      u_apb.read(A_STATUS, status);
      if (status[ST_INIT_DONE] === 1'b1) break;
      if (cycle - start > limit) begin
        error($sformatf("STATUS.INIT_DONE not set %0d cycles after reset", cycle - start));
        return;
      end
    end
    if (cycle - reset_release_cycle > 2048 + 4)
      error($sformatf("init took %0d cycles, limit 2048", cycle - reset_release_cycle));
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hf);
    logic [31:0] bytes;
    u_apb.expect_write(addr, data, 1'b0, strb, "register write");
    bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    foreach (regs[k]) begin
      if (regs[k].addr == addr) begin
        case (regs[k].kind)
          REG_RW, REG_SHADOW:
            reg_model[addr] = (reg_model[addr] & ~(bytes & regs[k].mask)) |
                              (data & bytes & regs[k].mask);
          REG_W1C: reg_model[addr] = reg_model[addr] & ~(data & bytes);
          default: ;
        endcase
      end
    end
  endtask

  task automatic check_reg(input logic [15:0] addr, input string what = "");
    u_apb.expect_read(addr, reg_model[addr], '1, 1'b0, what);
  endtask

  // compare every register with the model, skipping status bits that move
  task automatic check_all_regs(input string what, input bit check_waits = 1'b1);
    foreach (regs[k]) begin
      if (regs[k].addr == A_STATUS) begin
        u_apb.expect_read(A_STATUS, reg_model[A_STATUS], 32'h7, 1'b0,
                          {what, " STATUS"});
      end else begin
        u_apb.expect_read(regs[k].addr, reg_model[regs[k].addr], '1, 1'b0,
                          {what, " ", regs[k].name});
      end
      if (check_waits && u_apb.last_wait != 0)
        error($sformatf("%s: %0d wait states on register %s", what, u_apb.last_wait, regs[k].name));
    end
  endtask

  task automatic tbl_write(input int t, input int entry, input logic [63:0] data,
                           input logic exp_err = 1'b0, input string what = "");
    // the bank swept after a tick refuses plan writes until the sweep ends
    if ((t <= 1) && !exp_err && (u_timing.last_tick_cycle >= 0)) begin
      while (u_timing.cycle - u_timing.last_tick_cycle < longint'(SWEEP_CYCLES)) @(posedge clk);
    end
    u_apb.expect_write(table_addr(t, entry, 1), data[63:32], exp_err, 4'hf,
                       $sformatf("%s table %0d entry %0d word 1", what, t, entry));
    if ((t == T_PLAN || t == T_PLAN_INDEX) && !exp_err) plan_word0_write(t, entry, data[31:0], what);
    else
      u_apb.expect_write(table_addr(t, entry, 0), data[31:0], exp_err, 4'hf,
                         $sformatf("%s table %0d entry %0d word 0", what, t, entry));
  endtask

  // both plan banks refuse PLAN and PLAN_INDEX word 0 while any cause-2 header waits, so retry until
  // they are sent; the held word survives a refusal
  localparam longint PLAN_WAIT_CYCLES = 400_000;
  longint plan_wait_max = 0;
  int     n_plan_waits = 0;

  task automatic plan_word0_write(input int t, input int entry, input logic [31:0] data, input string what);
    logic [31:0] unused;
    logic [31:0] status;
    logic        err;
    longint      start;
    bit          refused;
    start   = cycle;
    refused = 1'b0;
    forever begin
      u_apb.access(1'b1, table_addr(t, entry, 0), data, 4'hf, u_apb.prot, unused, err);
      if (err === 1'b0) break;
      refused = 1'b1;
      u_apb.read(A_STATUS, status);
      if (err !== 1'b1 || status[ST_COMMIT_PENDING] !== 1'b0 || u_sb.no_job_waiting == 0) begin
        error($sformatf("%s table %0d entry %0d word 0: slverr %b with commit pending %b and %0d cause-2 headers waiting",
                        what, t, entry, err, status[ST_COMMIT_PENDING], u_sb.no_job_waiting));
        return;
      end
      if (cycle - start > PLAN_WAIT_CYCLES) begin
        error($sformatf("%s table %0d entry %0d word 0 still refused after %0d cycles", what, t, entry,
                        cycle - start));
        return;
      end
      wait_cycles(64);
    end
    if (refused) begin
      n_plan_waits++;
      if (cycle - start > plan_wait_max) plan_wait_max = cycle - start;
    end
  endtask

  task automatic tbl_read(input int t, input int entry, output logic [63:0] data,
                          output logic err);
    logic [31:0] lo;
    logic [31:0] hi;
    logic [2:0]  unused_prot;
    logic        err1;
    u_apb.access(1'b0, table_addr(t, entry, 0), 32'h0, 4'h0, u_apb.prot, lo, err);
    u_apb.access(1'b0, table_addr(t, entry, 1), 32'h0, 4'h0, u_apb.prot, hi, err1);
    data = {hi, lo};
    if (err1 !== err) error($sformatf("table %0d entry %0d: pslverr differs between words", t, entry));
    if (u_apb.last_wait > 40) error($sformatf("table read took %0d wait states", u_apb.last_wait));
  endtask

  task automatic tbl_expect(input int t, input int entry, input logic [63:0] exp,
                            input string what = "");
    logic [63:0] data;
    logic        err;
    tbl_read(t, entry, data, err);
    if (err !== 1'b0 || (data & TABLE_MASK[t]) !== (exp & TABLE_MASK[t]))
      error($sformatf("%s table %0d entry %0d: read 0x%016h err %b, expected 0x%016h", what, t, entry,
                      data & TABLE_MASK[t], err, exp & TABLE_MASK[t]));
  endtask

  task automatic commit();
    u_apb.expect_write(A_COMMIT, 32'h1, 1'b0, 4'hf, "commit");
  endtask

  // commit, tick and wait until the switch has happened
  task automatic commit_and_tick();
    logic [31:0] status;
    commit();
    wait_cycles(2);
    u_timing.tick();
    wait_cycles(2);
    u_apb.read(A_STATUS, status);
    if (status[ST_COMMIT_PENDING] !== 1'b0) error("COMMIT.PENDING still set after the tick");
    // the swap moves shadow values into the active copies
    foreach (regs[k]) if (regs[k].kind == REG_SHADOW)
      reg_model[regs[k].addr + ACTIVE_OFFSET] = reg_model[regs[k].addr];
    reg_model[A_STATUS][ST_BANK] = ~reg_model[A_STATUS][ST_BANK];
  endtask

  // random legal value for every writable register
  task automatic write_random_regs();
    foreach (regs[k]) begin
      if (regs[k].kind == REG_SHADOW || (regs[k].kind == REG_RW && regs[k].addr != A_COMMIT)) begin
        // keep RUN clear so no traffic starts
        if (regs[k].addr == A_CTRL)
          reg_write(A_CTRL, ($urandom & 32'hFFFF_FF8E) | (32'(1 + $urandom % 4) << 4));
        else reg_write(regs[k].addr, $urandom);
      end
    end
  endtask

  // reset values, once from the random power-up state and once after a run of writes
  task automatic test_reset_values();
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    reset_and_init();
    check_all_regs("after power-up reset");
    check(irq === 1'b0, "o_irq high after reset");
    check(sw_tvalid === 1'b0, "o_sw_tvalid high after reset");

    write_random_regs();
    commit_and_tick();
    check_all_regs("after random writes");

    model_reset();
    reg_model[A_STATUS] = 32'h1;
    reset_and_init();
    check_all_regs("after second reset");
  endtask

  task automatic busy_write(input int t, input int entry, input logic [63:0] data);
    logic [31:0] unused;
    logic        err;
    u_apb.access(1'b1, table_addr(t, entry, 1), data[63:32], 4'hf, 3'h0, unused, err);
    u_apb.expect_write(table_addr(t, entry, 0), data[31:0], 1'b1, 4'hf,
                       $sformatf("busy table %0d entry %0d word 0", t, entry));
  endtask

  task automatic test_apb_errors();
    logic [15:0] unmapped[$];
    logic [31:0] data;
    logic        err;
    logic [63:0] entry_value;
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    u_apb.random_prot = 1'b1;
    reset_and_init();

    unmapped = '{16'h000C, 16'h0030, 16'h003C, 16'h0048, 16'h007C, 16'h00E4, 16'h00F8,
                 16'h0100, 16'h0104, 16'h0108, 16'h010C, 16'h0130, 16'h0140, 16'h0200,
                 16'h0FFC, 16'h1000, 16'h2000, 16'h3FFC, 16'h4900, 16'h4FF8, 16'h5040,
                 16'h5840, 16'h6900, 16'h6FFC, 16'h7000, 16'h8000, 16'hFFFC};

    // values to notice a stray write
    reg_write(A_IRQ_ENABLE, 32'h0000_0155);
    reg_write(A_NOTCH, 32'h1234_5678);
    reg_write(A_DETECT, 32'h0000_3C5A);

    foreach (unmapped[k]) begin
      u_apb.expect_read(unmapped[k], 32'h0, '1, 1'b1, "unmapped read");
      u_apb.access(1'b0, unmapped[k], 32'h0, 4'h0, 3'h0, data, err);
      check(err === 1'b1 && data === 32'h0,
            $sformatf("unmapped read 0x%04h: data 0x%08h slverr %b, expected zero data", unmapped[k],
                      data, err));
      u_apb.expect_write(unmapped[k], 32'hFFFF_FFFF, 1'b1, 4'hf, "unmapped write");
    end

    // read-only registers
    foreach (regs[k]) begin
      if (regs[k].kind == REG_RO) begin
        u_apb.expect_write(regs[k].addr, ~reg_model[regs[k].addr], 1'b1, 4'hf,
                           {"read-only ", regs[k].name});
      end
    end
    check_all_regs("after error accesses", 1'b0);

    // register write strobes, byte by byte
    reg_write(A_NOTCH, 32'hAABB_CCDD, 4'b0010);
    reg_write(A_NOTCH, 32'h1122_3344, 4'b1001);
    check_reg(A_NOTCH, "strobed NOTCH");
    reg_write(A_CTRL, 32'hFFFF_FFFE, 4'b0100);
    check_reg(A_CTRL, "strobed CTRL");
    reg_write(A_CTRL, 32'h0000_0000, 4'b0000);
    check_reg(A_CTRL, "CTRL after an empty strobe");

    // table writes with partial strobes end in error and change nothing
    tbl_write(T_CCFG, 5, 64'h0000_0000_0123_4567);
    tbl_expect(T_CCFG, 5, 64'h0000_0000_0123_4567, "before partial strobe");
    u_apb.expect_write(table_addr(T_CCFG, 5, 0), 32'h07FF_FFFF, 1'b1, 4'b0111, "table partial strobe");
    u_apb.expect_write(table_addr(T_CCFG, 5, 0), 32'h07FF_FFFF, 1'b1, 4'b0001, "table partial strobe");
    tbl_expect(T_CCFG, 5, 64'h0000_0000_0123_4567, "after partial strobe");
    tbl_write(T_BIAS, 17, 64'h0000_0000_0000_2345);
    u_apb.expect_write(table_addr(T_BIAS, 17, 0), 32'h0000_FFFF, 1'b1, 4'b0011, "bias partial strobe");
    tbl_expect(T_BIAS, 17, 64'h0000_0000_0000_2345, "bias after partial strobe");

    // shadow tables refuse writes while a commit is pending
    tbl_write(T_PLAN, 3, 64'h0000_1234_5678_9ABC & TABLE_MASK[T_PLAN]);
    tbl_write(T_PLAN_INDEX, 9, 64'h0000_0000_0001_0203);
    tbl_write(T_CODE, 2, 64'h0000_0000_0000_1041);
    tbl_write(T_UW, 4, 64'h0123_4567_89AB_CDEF);
    tbl_write(T_CCFG, 6, 64'h0000_0000_0246_8ACE);
    commit();
    u_apb.expect_read(A_STATUS, 32'h3, 32'h3, 1'b0, "commit pending");
    // a word-1 write only loads the held word, so only word 0 must be refused
    busy_write(T_PLAN, 3, 64'h0000_0FED_CBA9_8765);
    busy_write(T_PLAN_INDEX, 9, 64'h0000_0000_0000_1FFF);
    busy_write(T_CODE, 2, 64'h0000_0000_0000_0FFF);
    busy_write(T_UW, 4, 64'hFEDC_BA98_7654_3210);
    busy_write(T_CCFG, 6, 64'h0000_0000_0135_7913);
    tbl_write(T_BIAS, 18, 64'h0000_0000_0000_7777, 1'b0, "bias while pending");
    tbl_expect(T_PLAN, 3, 64'h0000_1234_5678_9ABC, "pending read");
    tbl_expect(T_PLAN_INDEX, 9, 64'h0000_0000_0001_0203, "pending read");
    tbl_expect(T_CODE, 2, 64'h0000_0000_0000_1041, "pending read");
    tbl_expect(T_UW, 4, 64'h0123_4567_89AB_CDEF, "pending read");
    tbl_expect(T_CCFG, 6, 64'h0000_0000_0246_8ACE, "pending read");
    tbl_expect(T_BIAS, 18, 64'h0000_0000_0000_7777, "bias written while pending");

    // after the tick the shadow tables accept writes again
    wait_cycles(2);
    u_timing.tick();
    wait_cycles(2);
    foreach (regs[k]) if (regs[k].kind == REG_SHADOW)
      reg_model[regs[k].addr + ACTIVE_OFFSET] = reg_model[regs[k].addr];
    reg_model[A_STATUS][ST_BANK] = 1'b1;
    check_all_regs("after commit", 1'b0);
    tbl_write(T_CODE, 2, 64'h0000_0000_0000_0FFF, 1'b0, "after the tick");
    tbl_expect(T_CODE, 2, 64'h0000_0000_0000_0FFF, "after the tick");
    u_apb.random_prot = 1'b0;
  endtask

  // first cycle after reset: registers answer at once, the table window refuses until init done
  task automatic test_apb_first_cycle();
    logic [31:0] data;
    logic        err;
    logic [31:0] status;
    build_reg_map();
    model_reset();

    apply_reset(16);
    reset_release_cycle = cycle;
    u_apb.expect_read(A_ID, ID_VALUE, '1, 1'b0, "ID in the first cycle after reset");
    check(u_apb.last_wait == 0, $sformatf("%0d wait states on the first register read",
                                          u_apb.last_wait));
    u_apb.read(A_STATUS, status);
    if (status[ST_INIT_DONE] === 1'b0) begin
      u_apb.access(1'b0, table_addr(T_CCFG, 0, 0), 32'h0, 4'h0, 3'h0, data, err);
      check(err === 1'b1 && data === 32'h0, "table read before INIT_DONE not refused");
    end else begin
      error("INIT_DONE set two cycles after reset, table refusal cannot be checked");
    end
    wait_init_done();

    // a write in the first cycle
    apply_reset(5);
    reset_release_cycle = cycle;
    u_apb.expect_write(A_IRQ_ENABLE, 32'h0000_02AA, 1'b0, 4'hf, "write in the first cycle");
    check(u_apb.last_wait == 0, "wait states on the first register write");
    u_apb.expect_read(A_IRQ_ENABLE, 32'h0000_02AA, '1, 1'b0, "IRQ_ENABLE written in the first cycle");
    u_apb.expect_write(table_addr(T_CCFG, 1, 0), 32'h1, 1'b1, 4'hf, "table write before init");
    wait_init_done();
    tbl_write(T_CCFG, 1, 64'h0000_0000_0000_0FF1);
    tbl_expect(T_CCFG, 1, 64'h0000_0000_0000_0FF1, "after init");

    // a single-cycle reset pulse, then a read in the first cycle
    apply_reset(1);
    reset_release_cycle = cycle;
    u_apb.expect_read(A_IRQ_ENABLE, 32'h0, '1, 1'b0, "IRQ_ENABLE after a one-cycle reset");
    u_apb.expect_read(A_CTRL_ACTIVE_ADDR, CTRL_RESET, '1, 1'b0, "CTRL_ACTIVE after reset");
    wait_init_done();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    check_all_regs("after one-cycle reset");
  endtask

  // read a register so that its access cycle is the tick cycle (late=0) or the cycle after (late=1)
  task automatic read_at_tick(input logic [15:0] addr, input bit late, output logic [31:0] data);
    logic err;
    u_timing.wait_tick_allowed();
    fork
      u_apb.access(1'b0, addr, 32'h0, 4'h0, 3'h0, data, err);
      begin
        if (!late) @(posedge clk);
        u_timing.tick();
      end
    join
  endtask

  // read with its access cycle a given number of cycles after the tick cycle
  task automatic read_after_tick(input logic [15:0] addr, input int after, output logic [31:0] data);
    logic err;
    u_timing.wait_tick_allowed();
    fork
      begin
        repeat (after - 1) @(posedge clk);
        u_apb.access(1'b0, addr, 32'h0, 4'h0, 3'h0, data, err);
      end
      u_timing.tick();
    join
  endtask

  task automatic write_at_tick(input logic [15:0] addr, input logic [31:0] value, input bit late);
    logic [31:0] unused;
    logic        err;
    u_timing.wait_tick_allowed();
    fork
      u_apb.access(1'b1, addr, value, 4'hf, 3'h0, unused, err);
      begin
        if (!late) @(posedge clk);
        u_timing.tick();
      end
    join
    check(err === 1'b0, $sformatf("write 0x%04h at the tick refused", addr));
  endtask

  task automatic test_shadow_switch();
    logic [31:0] data;
    logic [31:0] x;
    logic [31:0] y;
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    reset_and_init();

    // no commit, no switch
    x = 32'h00A5_0130;
    reg_write(A_CTRL, x);
    wait_cycles(3);
    u_timing.tick();
    wait_cycles(3);
    check_all_regs("tick without commit", 1'b0);

    // switch happens in the cycle after the tick cycle
    commit();
    reg_model[A_COMMIT] = 32'h1;
    reg_model[A_STATUS] = 32'h3;
    check_all_regs("commit pending", 1'b0);
    read_at_tick(A_CTRL_ACTIVE_ADDR, 1'b0, data);
    check(data === CTRL_RESET,
          $sformatf("CTRL_ACTIVE read in the tick cycle 0x%08h, expected the old 0x%08h", data,
                    CTRL_RESET));
    reg_model[A_COMMIT] = 32'h0;
    reg_model[A_STATUS] = 32'h5;
    reg_model[A_CTRL_ACTIVE_ADDR] = x;
    check_all_regs("after the switch", 1'b0);

    // a read returns the value of its access cycle, and the switch shows from the second cycle
    // after the tick cycle
    for (int after = 1; after <= 3; after++) begin
      logic [31:0] status;
      logic        ctrl_new;
      logic        status_new;
      y = 32'(after) << 16 | 32'h61;
      reg_write(A_CTRL, y);
      commit();
      read_after_tick(A_CTRL_ACTIVE_ADDR, after, data);
      ctrl_new = (data === y);
      check(ctrl_new || data === reg_model[A_CTRL_ACTIVE_ADDR],
            $sformatf("CTRL_ACTIVE 0x%08h %0d cycle(s) after the tick, neither old nor new", data,
                      after));
      reg_model[A_CTRL_ACTIVE_ADDR] = y;
      reg_model[A_STATUS][ST_BANK] = ~reg_model[A_STATUS][ST_BANK];
      wait_cycles(2);
      commit();
      read_after_tick(A_STATUS, after, status);
      status_new = (status[ST_BANK] !== reg_model[A_STATUS][ST_BANK]) &&
                   (status[ST_COMMIT_PENDING] === 1'b0);
      reg_model[A_STATUS][ST_BANK] = ~reg_model[A_STATUS][ST_BANK];
      $display("  read with access %0d cycle(s) after the tick cycle: CTRL_ACTIVE %s, STATUS %s", after,
               ctrl_new ? "new" : "old", status_new ? "new" : "old");
      if (after >= 2) check(ctrl_new && status_new,
                            $sformatf("switch not visible %0d cycles after the tick cycle", after));
      else check(!ctrl_new && !status_new, "switch visible in the cycle after the tick cycle");
      wait_cycles(2);
    end
    check_all_regs("after the second switch", 1'b0);

    // every shadow register moves
    write_random_regs();
    commit_and_tick();
    check_all_regs("after a switch of every register", 1'b0);

    // commit completing in the tick cycle is applied at that tick
    reg_write(A_DETECT, 32'h0000_1357);
    write_at_tick(A_COMMIT, 32'h1, 1'b0);
    wait_cycles(1);
    reg_model[A_DETECT+ACTIVE_OFFSET] = 32'h0000_1357;
    foreach (regs[k]) if (regs[k].kind == REG_SHADOW)
      reg_model[regs[k].addr + ACTIVE_OFFSET] = reg_model[regs[k].addr];
    reg_model[A_STATUS][ST_BANK] = ~reg_model[A_STATUS][ST_BANK];
    check_all_regs("commit in the tick cycle", 1'b0);

    // commit completing in the cycle after the tick waits for the next one
    reg_write(A_DETECT, 32'h0000_2468);
    write_at_tick(A_COMMIT, 32'h1, 1'b1);
    wait_cycles(1);
    reg_model[A_COMMIT] = 32'h1;
    reg_model[A_STATUS][ST_COMMIT_PENDING] = 1'b1;
    check_all_regs("commit after the tick cycle", 1'b0);
    wait_cycles(5);
    u_timing.tick();
    wait_cycles(2);
    reg_model[A_COMMIT] = 32'h0;
    reg_model[A_STATUS][ST_COMMIT_PENDING] = 1'b0;
    reg_model[A_STATUS][ST_BANK] = ~reg_model[A_STATUS][ST_BANK];
    reg_model[A_DETECT+ACTIVE_OFFSET] = 32'h0000_2468;
    check_all_regs("commit applied at the next tick", 1'b0);

    // a shadow write completing in the tick cycle is part of the switch, one a cycle later is not
    reg_write(A_LOOP, 32'h000A_BCDE);
    commit();
    write_at_tick(A_LOOP, 32'h0001_2345, 1'b0);
    wait_cycles(1);
    reg_model[A_LOOP] = 32'h0001_2345;
    reg_model[A_LOOP+ACTIVE_OFFSET] = 32'h0001_2345;
    reg_model[A_STATUS][ST_BANK] = ~reg_model[A_STATUS][ST_BANK];
    check_all_regs("shadow write in the tick cycle", 1'b0);
    commit();
    write_at_tick(A_LOOP, 32'h0006_789A, 1'b1);
    wait_cycles(1);
    reg_model[A_LOOP] = 32'h0006_789A;
    reg_model[A_STATUS][ST_BANK] = ~reg_model[A_STATUS][ST_BANK];
    check_all_regs("shadow write in the cycle after the tick cycle", 1'b0);
  endtask

  // write and read back the shadow tables, then follow the bank swap
  task automatic test_table_access();
    logic [63:0] v1[6][$];
    logic [63:0] v0[6][$];
    logic [63:0] data;
    logic        err;
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    reset_and_init();

    // plan index counts stay zero, because the sweep at the next switch drops every entry of an
    // active plan with a header, and this test plans no burst
    for (int t = 0; t < 6; t++) begin
      for (int e = 0; e < TABLE_ENTRIES[t]; e++) begin
        v1[t].push_back({$urandom, $urandom} & TABLE_MASK[t]);
        if (t == T_PLAN_INDEX) v1[t][e][16:8] = '0;
        tbl_write(t, e, v1[t][e]);
      end
      for (int e = 0; e < TABLE_ENTRIES[t]; e++) tbl_expect(t, e, v1[t][e], "shadow bank 1");
    end

    // word 1 alone is held, word 0 writes the entry and clears the held word
    u_apb.expect_write(table_addr(T_UW, 7, 1), 32'hCAFE_F00D, 1'b0, 4'hf, "uw word 1");
    tbl_expect(T_UW, 7, v1[T_UW][7], "uw after a word-1 write alone");
    u_apb.expect_write(table_addr(T_UW, 7, 0), 32'h1357_9BDF, 1'b0, 4'hf, "uw word 0");
    tbl_expect(T_UW, 7, 64'hCAFE_F00D_1357_9BDF, "uw word 1 then word 0");
    u_apb.expect_write(table_addr(T_UW, 7, 0), 32'h2468_ACE0, 1'b0, 4'hf, "uw word 0 alone");
    tbl_expect(T_UW, 7, 64'h0000_0000_2468_ACE0, "uw word 0 alone");
    v1[T_UW][7] = 64'h0000_0000_2468_ACE0;
    // word 1 reads repeat the bits kept by the last word-0 read
    u_apb.expect_read(table_addr(T_UW, 7, 1), 32'h0, '1, 1'b0, "uw word 1 kept");
    u_apb.expect_read(table_addr(T_UW, 5, 0), v1[T_UW][5][31:0], '1, 1'b0, "uw 5 word 0");
    u_apb.expect_read(table_addr(T_UW, 5, 1), v1[T_UW][5][63:32], '1, 1'b0, "uw 5 word 1");
    u_apb.expect_read(table_addr(T_UW, 5, 1), v1[T_UW][5][63:32], '1, 1'b0, "uw 5 word 1 again");

    // swap: the new shadow is the bank that was active
    commit_and_tick();
    for (int t = 0; t < 6; t++) begin
      for (int e = 0; e < TABLE_ENTRIES[t]; e++) begin
        v0[t].push_back({$urandom, $urandom} & TABLE_MASK[t]);
        if (t == T_PLAN_INDEX) v0[t][e][16:8] = '0;
        tbl_write(t, e, v0[t][e]);
      end
    end
    for (int t = 0; t < 6; t++)
      for (int e = 0; e < TABLE_ENTRIES[t]; e++) tbl_expect(t, e, v0[t][e], "shadow bank 0");

    // swap back: plan, plan index and ccfg show bank 1 again, code and uw keep the shadow copy
    commit_and_tick();
    for (int t = 0; t < 6; t++) begin
      for (int e = 0; e < TABLE_ENTRIES[t]; e++) begin
        if (t == T_PLAN || t == T_PLAN_INDEX || t == T_CCFG)
          tbl_expect(t, e, v1[t][e], "bank 1 after the second swap");
        else tbl_expect(t, e, v0[t][e], "single-bank table after the second swap");
      end
    end
    check_all_regs("after table access", 1'b0);
  endtask

  // reset in the middle of channelizer and apb traffic
  task automatic test_reset_mid_traffic();
    logic [31:0] data;
    logic        err;
    logic [31:0] count;
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    u_sb.model_compare = 1'b1;
    u_sb.unit_compare = 1'b1;
    reset_and_init();

    // carriers 0 to 7 enabled, empty plan, running
    for (int c = 0; c < 8; c++) tbl_write(T_CCFG, c, CCFG_ON);
    for (int c = 8; c < 32; c++) tbl_write(T_CCFG, c, 64'h0);
    for (int c = 0; c < 32; c++) tbl_write(T_PLAN_INDEX, c, 64'h0);
    reg_write(A_CTRL, CTRL_RESET | 32'h1);
    reg_write(A_IRQ_ENABLE, IRQ_MASK);
    commit_and_tick();

    for (int c = 0; c < 16; c++) u_chan.weight[c] = 1;
    for (int c = 16; c < 32; c++) u_chan.weight[c] = 0;
    u_chan.noise_fill = 1'b1;
    u_chan.noise_amp  = 300;
    u_chan.start();
    u_switch.ready_percent = 70;

    // apb traffic until the reset lands in the middle of a transfer
    fork
      begin
        int n;
        n = 0;
        while (!u_apb.abort) begin
          case (n % 4)
            0: u_apb.access(1'b0, A_CNT_DISABLED, 32'h0, 4'h0, 3'h0, data, err);
            1: u_apb.access(1'b1, A_NOTCH, $urandom, 4'hf, 3'h0, data, err);
            2: u_apb.access(1'b0, table_addr(T_CCFG, n % 32, 0), 32'h0, 4'h0, 3'h0, data, err);
            default: u_apb.access(1'b0, table_addr(T_CCFG, n % 32, 1), 32'h0, 4'h0, 3'h0, data, err);
          endcase
          n++;
        end
      end
      begin
        wait_cycles(3001);
        $display("  %0d beats sent before the reset", u_chan.n_total);
        u_apb.abort = 1'b1;
        apply_reset(12);
        reset_release_cycle = cycle;
      end
    join
    u_apb.abort = 1'b0;

    // the first cycle out of reset, traffic still running
    model_reset();
    u_apb.expect_read(A_ID, ID_VALUE, '1, 1'b0, "ID in the first cycle after a mid-traffic reset");
    check(u_apb.last_wait == 0, "wait states in the first cycle after reset");
    u_apb.expect_read(A_CTRL_ACTIVE_ADDR, CTRL_RESET, '1, 1'b0, "CTRL_ACTIVE after reset");
    u_sb.flush();
    wait_init_done();
    reg_model[A_STATUS] = 32'h1;
    check_all_regs("after a mid-traffic reset");

    // beats are ignored while RUN is clear, so nothing is counted
    wait_cycles(2000);
    $display("  %0d beats sent by the end of init", u_chan.n_total);
    u_apb.expect_read(A_CNT_DISABLED, 32'h0, '1, 1'b0, "no beat counted with RUN clear");
    u_apb.expect_read(A_CNT_SPACING, 32'h0, '1, 1'b0, "no spacing drop");

    // running again: beats of the disabled carriers 8 to 15 are counted
    for (int c = 0; c < 8; c++) tbl_write(T_CCFG, c, CCFG_ON);
    for (int c = 8; c < 32; c++) tbl_write(T_CCFG, c, 64'h0);
    for (int c = 0; c < 32; c++) tbl_write(T_PLAN_INDEX, c, 64'h0);
    reg_write(A_CTRL, CTRL_RESET | 32'h1);
    commit_and_tick();
    begin
      longint start_beats;
      start_beats = u_chan.n_total;
      wait_cycles(3000);
      u_apb.read(A_CNT_DISABLED, count);
      $display("  %0d beats sent in 3000 cycles after the restart, CNT_DISABLED %0d",
               u_chan.n_total - start_beats, count);
    end
    check(count > 0, "no disabled-carrier beat counted after the restart");
    u_chan.stop();
    wait_cycles(200);
    u_apb.expect_read(A_CNT_SPACING, 32'h0, '1, 1'b0, "no spacing drop after the restart");
    u_switch.ready_percent = 100;
  endtask

  // carrier configuration and loop settings used by the traffic tests

  typedef struct {
    int carrier;
    int start;
    int length;
    int modulation;
    int code;
    int uw;
    int plan_idx;
    byte payload[$];
  } plan_burst_t;

  plan_burst_t plan_list[$];
  logic [63:0] plan_ccfg[N_CARRIERS];
  int          plan_notch_engaged[N_CARRIERS];
  int          plan_notch_bin[N_CARRIERS];
  int          plan_shift[N_CARRIERS];

  // read the terminal model's plan file: code and uw tables, then bursts in carrier and start order
  task automatic load_plan(input string file_name, output bit ok);
    int          fd;
    string       line;
    string       kind;
    int          idx;
    int          a;
    int          b;
    int          c;
    logic [127:0] uw_bits;
    plan_burst_t p;
    int          n_bytes;
    int          value;
    ok = 1'b0;
    plan_list.delete();
    for (int k = 0; k < N_CARRIERS; k++) begin
      plan_ccfg[k]          = CCFG_ON;
      plan_notch_engaged[k] = -1;
      plan_notch_bin[k]     = -1;
      plan_shift[k]         = 0;
    end
    fd = $fopen(file_name, "r");
    if (fd == 0) begin
      error($sformatf("cannot open %s", file_name));
      return;
    end
    while ($fgets(line, fd) > 0) begin
      void'($sscanf(line, "%s", kind));
      if (kind == "code") begin
        void'($sscanf(line, "code %d %d %d %d", idx, a, b, c));
        tbl_write(T_CODE, idx, {51'h0, a[0], b[5:0], c[5:0]});
      end else if (kind == "uw") begin
        void'($sscanf(line, "uw %d %h", idx, uw_bits));
        tbl_write(T_UW, 2 * idx, uw_bits[63:0]);
        tbl_write(T_UW, 2 * idx + 1, uw_bits[127:64]);
      end else if (kind == "ccfg") begin
        void'($sscanf(line, "ccfg %d %h", idx, uw_bits));
        plan_ccfg[idx] = uw_bits[63:0];
      end else if (kind == "notch") begin
        void'($sscanf(line, "notch %d %d %d", idx, a, b));
        plan_notch_engaged[idx] = a;
        plan_notch_bin[idx]     = b;
      end else if (kind == "shift") begin
        void'($sscanf(line, "shift %d %d", idx, a));
        plan_shift[idx] = a;
      end else if (kind == "burst") begin
        void'($sscanf(line, "burst %d %d %d %d %d %d %d", p.carrier, p.start, p.length,
                      p.modulation, p.code, p.uw, n_bytes));
        p.payload.delete();
        for (int k = 0; k < n_bytes; k++) begin
          void'($fscanf(fd, "%h", value));
          p.payload.push_back(byte'(value));
        end
        void'($fgets(line, fd));
        p.plan_idx = plan_list.size();
        plan_list.push_back(p);
      end else if (kind == "end") begin
        ok = 1'b1;
      end
    end
    $fclose(fd);
  endtask

  // plan entries into the shadow bank, one index per carrier
  task automatic program_plan();
    int first[N_CARRIERS];
    int count[N_CARRIERS];
    logic [63:0] e;
    for (int c = 0; c < N_CARRIERS; c++) begin
      first[c] = 0;
      count[c] = 0;
    end
    foreach (plan_list[k]) begin
      if (count[plan_list[k].carrier] == 0) first[plan_list[k].carrier] = k;
      count[plan_list[k].carrier]++;
      e = '0;
      e[4:0]   = plan_list[k].carrier[4:0];
      e[28:5]  = plan_list[k].start[23:0];
      e[40:29] = plan_list[k].length[11:0];
      e[42:41] = plan_list[k].modulation[1:0];
      e[45:43] = plan_list[k].code[2:0];
      e[47:46] = plan_list[k].uw[1:0];
      tbl_write(T_PLAN, k, e);
    end
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, {47'h0, count[c][8:0], first[c][7:0]});
      tbl_write(T_CCFG, c, count[c] > 0 ? plan_ccfg[c] : 64'h0);
    end
  endtask

  // detector, loop and decoder settings for the traffic tests
  // a test may keep the carrier loop shifts at their reset values
  bit         loop_cr_at_reset = 1'b0;
  logic [31:0] loop_override_value;
  bit          loop_override = 1'b0;
  initial loop_override = $value$plusargs("loop=%h", loop_override_value);
  logic [7:0] loop_cr_reset = '0;

  task automatic tb_loop_settings();
    // uw threshold 40 against a clean ratio near 100, ring ratio 182/64 as the terminal model uses
    reg_write(A_DETECT, {16'h0, 8'd182, 8'd40});
    reg_write(A_NOTCH, {8'd64, 4'd2, 4'd3, 8'd200, 8'd230});
    // agc 6, both timing pairs kp 3 ki 13 (their reset values), carrier kp 5 ki 11
    reg_write(A_LOOP, {4'h0, 4'd13, 4'd3, 4'd11, 4'd5, 4'd13, 4'd3, 4'd6});
    if (loop_cr_at_reset) reg_write(A_LOOP, {4'h0, 4'd13, 4'd3, loop_cr_reset, 4'd13, 4'd3, 4'd6});
    if (loop_override) reg_write(A_LOOP, loop_override_value);
    reg_write(A_ALPHA_LO, {2'b0, 6'd16, 6'd13, 6'd10, 6'd8, 6'd0});
    reg_write(A_ALPHA_HI, {14'b0, 6'd26, 6'd22, 6'd19});
    reg_write(A_BETA_LO, {2'b0, 6'd14, 6'd12, 6'd10, 6'd8, 6'd6});
    reg_write(A_BETA_HI, {14'b0, 6'd20, 6'd18, 6'd16});
  endtask

  // CTRL bits a test adds to RUN for a traffic case, such as scrubbing
  logic [31:0] traffic_ctrl_extra = 32'h0;

  task automatic test_traffic(input string name, input bit require_decode);
    string    root;
    string    dir;
    string    cmd;
    bit       ok;
    longint   n_lines;
    longint   start;
    exp_burst e;
    logic [SLOT_W-1:0] slot;
    int       n_sent;
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    // every record and the values at the unit boundaries against the C model; the buffer is large
    // enough for every case, and a planted memory error changes the data after it, so a test that
    // plants one compares records only
    u_sb.model_compare = 1'b1;
    u_sb.model_max_resource_drops = 0;
    if (u_sb.model_mem_flags) u_sb.unit_compare = 1'b1;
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
    // the plan applies to every superframe, so it goes live at the beat file's own tick; an empty
    // plan runs before it, so the samples ahead of that tick fill the staging rings
    program_plan();
    for (int c = 0; c < N_CARRIERS; c++) tbl_write(T_PLAN_INDEX, c, 64'h0);
    reg_write(A_CTRL, CTRL_RUN | traffic_ctrl_extra);
    tb_loop_settings();
    commit_and_tick();
    program_plan();
    commit();

    // the beat file carries its own tick, which starts the superframe of every capture
    slot = u_timing.next_slot;
    n_sent = 0;
    foreach (plan_list[k]) begin
      e = new();
      e.carrier    = plan_list[k].carrier;
      e.bank       = 0;
      e.plan_idx   = plan_list[k].plan_idx;
      e.slot       = slot;
      e.modulation = plan_list[k].modulation;
      e.code       = plan_list[k].code;
      e.uw         = plan_list[k].uw;
      e.status_ok  = require_decode ? 4'b0001 : 4'b0111;
      e.have_payload = 1'b1;
      e.payload    = plan_list[k].payload;
      e.notch0_engaged = plan_notch_engaged[e.carrier];
      e.notch0_bin = plan_notch_bin[e.carrier];
      if (plan_notch_engaged[e.carrier] > 0) e.step = -1;
      // a slot planned without a payload carries noise only
      if (plan_list[k].payload.size() == 0) begin
        e.status_ok    = 4'b0100;
        e.have_payload = 1'b0;
      end else begin
        n_sent++;
      end
      // the sign of a shift of four symbols or more must show in the offset
      if (plan_shift[e.carrier] >= 4) e.timing_sign = 1;
      if (plan_shift[e.carrier] <= -4) e.timing_sign = -1;
      e.name       = name;
      u_sb.expect_burst(e);
    end

    u_switch.ready_percent = 60;
    u_chan.play_file({dir, "/beats.hex"}, n_lines);
    check(n_lines > 0, "empty beat file");
    check(u_chan.n_spacing_sent == 0, "beat file breaks the spacing rule");
    u_apb.expect_read(A_STATUS, 32'h1, 32'h7, 1'b0, "plan bank 0 active after the beat file's tick");

    start = cycle;
    while (u_sb.outstanding() > 0 && cycle - start < 600_000) wait_cycles(100);
    wait_cycles(2000);
    u_apb.expect_read(A_CNT_SPACING, 32'h0, '1, 1'b0, "no spacing drop");
    u_apb.expect_read(A_CNT_DECODED, require_decode ? 32'(n_sent) : 32'h0,
                      require_decode ? '1 : '0, 1'b0, "decoded count");
    if (n_sent < plan_list.size()) begin
      u_apb.expect_read(A_CNT_DROPPED, 32'h0, '1, 1'b0, "no dropped burst");
      u_apb.expect_read(A_CNT_CAUSE1, 32'h0, '1, 1'b0, "no buffer-full drop");
    end
    $display("  %0d headers, %0d payloads checked, %0d matched", u_sb.n_headers,
             u_sb.n_payload_checked, u_sb.n_payload_ok);
  endtask

  // the ram arrays the error-injection helpers can reach, with a flip and flip-back of each
  task automatic test_list_memories();
    reset_and_init();
    find_memories();
    foreach (memories[k]) begin
      $display("  memory %s word bits %0d", memories[k], tb_word_bits(memories[k], 0));
      flip_mem_bit(memories[k], 0, 0);
      flip_mem_bit(memories[k], 0, 0);
    end
    check(memories.size() > 0, "no ram model array reachable");
  endtask

  // interrupt and counters from channelizer events: disabled carrier, spacing, clear
  task automatic test_irq_counters();
    logic [31:0] data;
    int          n_disabled;
    int          n_spacing;
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    reset_and_init();

    tbl_write(T_CCFG, 0, CCFG_ON);
    tbl_write(T_CCFG, 1, 64'h0);
    for (int c = 0; c < N_CARRIERS; c++) tbl_write(T_PLAN_INDEX, c, 64'h0);
    reg_write(A_CTRL, CTRL_RUN);
    commit_and_tick();

    // beats of disabled carrier 1, nine cycles apart
    n_disabled = 37;
    u_chan.direct_begin();
    for (int k = 0; k < n_disabled; k++) begin
      u_chan.direct_beat(1, 12'(k * 5), 12'(-k));
      u_chan.direct_idle(8);
    end
    u_chan.direct_end();
    wait_cycles(30);
    u_apb.expect_read(A_CNT_DISABLED, 32'(n_disabled), '1, 1'b0, "CNT_DISABLED");
    u_apb.expect_read(A_IRQ_STATUS, 32'h1 << IRQ_DISABLED, 32'h1 << IRQ_DISABLED, 1'b0,
                      "IRQ_STATUS.DISABLED");
    check(irq === 1'b0, "o_irq high with IRQ_ENABLE clear");

    // enable: o_irq follows one cycle after, clear drops it
    u_apb.expect_write(A_IRQ_ENABLE, 32'h1 << IRQ_DISABLED, 1'b0, 4'hf, "IRQ_ENABLE");
    wait_cycles(2);
    check(irq === 1'b1, "o_irq low with IRQ_STATUS.DISABLED and its enable set");
    u_apb.expect_write(A_IRQ_STATUS, 32'h1 << IRQ_DISABLED, 1'b0, 4'hf, "IRQ_STATUS clear");
    wait_cycles(2);
    check(irq === 1'b0, "o_irq high after the status bit was cleared");
    u_apb.expect_read(A_IRQ_STATUS, 32'h0, 32'h1 << IRQ_DISABLED, 1'b0, "IRQ_STATUS after W1C");

    // spacing violations on enabled carrier 0, each followed by a long gap
    n_spacing = 5;
    u_chan.direct_begin();
    for (int k = 0; k < n_spacing; k++) begin
      u_chan.direct_beat(0, 12'h100, 12'h080);
      u_chan.direct_idle(3);
      u_chan.direct_beat(0, 12'h0F0, 12'h070);
      u_chan.direct_idle(20);
    end
    u_chan.direct_end();
    wait_cycles(30);
    u_apb.expect_read(A_CNT_SPACING, 32'(n_spacing), '1, 1'b0, "CNT_SPACING");
    u_apb.expect_read(A_CNT_DISABLED, 32'(n_disabled), '1, 1'b0, "CNT_DISABLED unchanged");
    u_apb.expect_read(A_IRQ_STATUS, 32'h1 << IRQ_SPACING, 32'h1 << IRQ_SPACING, 1'b0,
                      "IRQ_STATUS.SPACING");
    check(irq === 1'b0, "o_irq high for a disabled source");

    // clear one counter, the other stays
    u_apb.expect_write(A_CNT_CLEAR, 32'h1 << ((A_CNT_DISABLED - A_CNT_DECODED) / 4), 1'b0, 4'hf,
                       "CNT_CLEAR");
    u_apb.expect_read(A_CNT_DISABLED, 32'h0, '1, 1'b0, "CNT_DISABLED cleared");
    u_apb.expect_read(A_CNT_SPACING, 32'(n_spacing), '1, 1'b0, "CNT_SPACING kept");
    u_apb.expect_read(A_CNT_DECODED, 32'h0, '1, 1'b0, "CNT_DECODED");
    u_apb.expect_read(A_CNT_DROPPED, 32'h0, '1, 1'b0, "CNT_DROPPED");
  endtask

  // plan errors give one dropped header each with its cause; captures of noise are not detected
  task automatic test_plan_errors();
    logic [63:0] e;
    exp_burst    x;
    logic [SLOT_W-1:0] slot;
    logic [SLOT_W-1:0] silent_slot;
    int          starts[7];
    int          lengths[7];
    int          mods[7];
    int          causes[7];
    bit [3:0]    ok[7];
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    u_sb.model_compare = 1'b1;
    u_sb.unit_compare = 1'b1;
    reset_and_init();

    // code 0: (64,57)^2, QPSK needs 2,240 symbols
    tbl_write(T_CODE, 0, {51'h0, 1'b1, 6'd0, 6'd0});
    tbl_write(T_UW, 0, 64'h0123_4567_89AB_CDEF);
    tbl_write(T_UW, 1, 64'hFEDC_BA98_7654_3210);
    // short; invalid modulation; noise capture; overlapping it; unsorted; noise capture
    starts  = '{1000, 2000, 3000, 3100, 3050, 9000, 20000};
    lengths = '{2239, 2240, 2240, 2240, 2240, 2240, 2240};
    mods    = '{0, 3, 0, 0, 0, 0, 0};
    causes  = '{5, 8, -1, 3, 4, -1, -1};
    ok      = '{4'b1000, 4'b1000, 4'b0110, 4'b1000, 4'b1000, 4'b0110, 4'b0110};
    for (int k = 0; k < 7; k++) begin
      e = '0;
      e[4:0]   = 5'd2;
      e[28:5]  = 24'(starts[k]);
      e[40:29] = 12'(lengths[k]);
      e[42:41] = 2'(mods[k]);
      e[45:43] = 3'd0;
      e[47:46] = 2'd0;
      tbl_write(T_PLAN, k, e);
    end
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, c == 2 ? {47'h0, 9'd7, 8'd0} : 64'h0);
      tbl_write(T_CCFG, c, c == 2 ? CCFG_ON : 64'h0);
    end
    reg_write(A_CTRL, CTRL_RUN);
    tb_loop_settings();
    silent_slot = u_timing.next_slot;
    commit_and_tick();

    // the first superframe gives carrier 2 no sample, so the sweep drops all seven with cause 10
    slot = u_timing.next_slot;
    for (int s = 0; s < 2; s++) begin
      for (int k = 0; k < 7; k++) begin
        x = new();
        x.carrier    = 2;
        x.bank       = 1;
        x.plan_idx   = k;
        x.slot       = s == 0 ? silent_slot : slot;
        x.modulation = mods[k];
        x.code       = 0;
        x.uw         = 0;
        x.status_ok  = s == 0 ? 4'b1000 : ok[k];
        x.cause      = s == 0 ? CAUSE_NO_SAMPLE : causes[k];
        x.name       = s == 0 ? "plan_errors silent" : "plan_errors";
        u_sb.expect_burst(x);
      end
    end

    // a superframe of noise on carrier 2, switch ready a third of the time
    u_switch.ready_percent = 35;
    u_chan.flush();
    for (int c = 0; c < N_CARRIERS; c++) u_chan.weight[c] = (c == 2) ? 1 : 0;
    u_chan.noise_amp = 200;
    u_timing.tick();
    for (int n = 0; n < 26000; n++) u_chan.push(2, u_chan.noise(), u_chan.noise());
    u_chan.start();
    u_chan.drain();
    u_chan.stop();
    order_wait_headers(200_000, "plan_errors");
    u_apb.expect_read(A_CNT_DROPPED, 32'd11, '1, 1'b0, "CNT_DROPPED");
    u_apb.expect_read(A_CNT_CAUSE1 + 4 * (5 - 1), 32'd1, '1, 1'b0, "CNT_CAUSE5");
    u_apb.expect_read(A_CNT_CAUSE1 + 4 * (8 - 1), 32'd1, '1, 1'b0, "CNT_CAUSE8");
    u_apb.expect_read(A_CNT_CAUSE1 + 4 * (3 - 1), 32'd1, '1, 1'b0, "CNT_CAUSE3");
    u_apb.expect_read(A_CNT_CAUSE1 + 4 * (4 - 1), 32'd1, '1, 1'b0, "CNT_CAUSE4");
    $display("  %0d headers", u_sb.n_headers);
  endtask

  // a burst whose capture straddles a plan switch: every burst of both plans gets one header
  task automatic test_straddle_switch();
    logic [63:0] e;
    exp_burst    x;
    logic [SLOT_W-1:0] slot_a;
    logic [SLOT_W-1:0] slot_b;
    int          starts_a[2];
    int          starts_b[2];
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    u_sb.model_compare = 1'b1;
    u_sb.unit_compare = 1'b1;
    reset_and_init();

    tbl_write(T_CODE, 0, {51'h0, 1'b1, 6'd0, 6'd0});
    tbl_write(T_UW, 0, 64'h0123_4567_89AB_CDEF);
    tbl_write(T_UW, 1, 64'hFEDC_BA98_7654_3210);
    starts_a = '{500, 5100};
    starts_b = '{3000, 8000};

    // plan a goes to bank 1 and becomes active at the first tick
    for (int k = 0; k < 2; k++) begin
      e = '0;
      e[4:0]   = 5'd4;
      e[28:5]  = 24'(starts_a[k]);
      e[40:29] = 12'd2240;
      tbl_write(T_PLAN, k, e);
    end
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, c == 4 ? {47'h0, 9'd2, 8'd0} : 64'h0);
      tbl_write(T_CCFG, c, c == 4 ? CCFG_ON : 64'h0);
    end
    reg_write(A_CTRL, CTRL_RUN);
    tb_loop_settings();
    slot_a = u_timing.next_slot;
    commit_and_tick();

    // plan b into the shadow bank 0, applied at the tick that ends the first superframe
    for (int k = 0; k < 2; k++) begin
      e = '0;
      e[4:0]   = 5'd4;
      e[28:5]  = 24'(starts_b[k]);
      e[40:29] = 12'd2240;
      tbl_write(T_PLAN, 10 + k, e);
    end
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, c == 4 ? {47'h0, 9'd2, 8'd10} : 64'h0);
      tbl_write(T_CCFG, c, c == 4 ? CCFG_ON : 64'h0);
    end
    commit();

    for (int k = 0; k < 2; k++) begin
      x = new();
      x.carrier   = 4;
      x.bank      = 1;
      x.plan_idx  = k;
      x.slot      = slot_a;
      x.status_ok = 4'b0110;
      x.name      = "plan a";
      u_sb.expect_burst(x);
    end
    for (int k = 0; k < 2; k++) begin
      x = new();
      x.carrier   = 4;
      x.bank      = 0;
      x.plan_idx  = 10 + k;
      x.status_ok = 4'b0110;
      x.name      = "plan b";
      u_sb.expect_burst(x);
    end

    // the switch holds its ready low through both superframes
    u_switch.stall = 1'b1;
    u_chan.flush();
    for (int c = 0; c < N_CARRIERS; c++) u_chan.weight[c] = (c == 4) ? 1 : 0;
    u_chan.noise_amp = 200;
    for (int n = 0; n < 7000; n++) u_chan.push(4, u_chan.noise(), u_chan.noise());
    u_chan.start();
    u_chan.drain();
    u_chan.stop();
    wait_cycles(20);
    slot_b = u_timing.next_slot;
    u_timing.tick();
    wait_cycles(20);
    u_apb.expect_read(A_STATUS, 32'h1, 32'h7, 1'b0, "bank 0 active after the second switch");
    for (int c = 0; c < N_CARRIERS; c++) begin
      foreach (u_sb.exp_q[c][k]) if (u_sb.exp_q[c][k].bank == 0) u_sb.exp_q[c][k].slot = slot_b;
    end
    for (int n = 0; n < 13000; n++) u_chan.push(4, u_chan.noise(), u_chan.noise());
    u_chan.start();
    u_chan.drain();
    u_chan.stop();
    wait_cycles(100_000);
    u_switch.stall = 1'b0;
    u_switch.ready_percent = 50;
    order_wait_headers(50_000, "straddle_switch");
    $display("  %0d headers", u_sb.n_headers);
  endtask

  // single- and double-bit errors in the carrier configuration RAM, read through the table window,
  // which counts nothing, then found by the scrubber, which counts each word once
  task automatic test_mem_errors();
    string       ccfg[$];
    logic [63:0] data;
    logic        err;
    logic [31:0] sbe;
    logic [31:0] dbe;
    logic [31:0] fatal;
    logic [31:0] irq_status;
    logic [31:0] passes;
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    reset_and_init();

    find_memories();
    foreach (memories[k]) if (has_text(memories[k], "ccfg")) ccfg.push_back(memories[k]);
    check(ccfg.size() > 0, "no carrier configuration RAM model found");

    tbl_write(T_CCFG, 9, 64'h0000_0000_0555_5555);
    tbl_write(T_CCFG, 10, 64'h0000_0000_02AA_AAAA);
    tbl_expect(T_CCFG, 9, 64'h0000_0000_0555_5555, "before injection");
    u_apb.expect_read(A_CNT_DBE, 32'h0, '1, 1'b0, "CNT_DBE before injection");
    u_apb.expect_read(A_CNT_FATAL, 32'h0, '1, 1'b0, "CNT_FATAL before injection");

    // one bit of carrier 9's word in every bank is corrected on the read
    foreach (ccfg[k]) flip_mem_bit(ccfg[k], 9, 3);
    tbl_expect(T_CCFG, 9, 64'h0000_0000_0555_5555, "single-bit error corrected");
    u_apb.expect_read(A_CNT_DBE, 32'h0, '1, 1'b0, "CNT_DBE after a single-bit error");

    // two bits of carrier 10's word: counted, fatal, interrupt status
    foreach (ccfg[k]) begin
      flip_mem_bit(ccfg[k], 10, 3);
      flip_mem_bit(ccfg[k], 10, 4);
    end
    // word 0 ends with PSLVERR and word 1 reads zero without one
    begin
      logic [31:0] lo;
      logic [31:0] hi;
      logic        err_lo;
      logic        err_hi;
      u_apb.access(1'b0, table_addr(T_CCFG, 10, 0), 32'h0, 4'h0, 3'h0, lo, err_lo);
      u_apb.access(1'b0, table_addr(T_CCFG, 10, 1), 32'h0, 4'h0, 3'h0, hi, err_hi);
      $display("  read of the damaged entry: word 0 0x%08h pslverr %b, word 1 0x%08h pslverr %b", lo,
               err_lo, hi, err_hi);
      check(err_lo === 1'b1 && lo == 32'h0 && err_hi === 1'b0 && hi == 32'h0,
            $sformatf("damaged entry read as 0x%08h (pslverr %b) and 0x%08h (pslverr %b)", lo, err_lo, hi, err_hi));
    end
    wait_cycles(4);
    u_apb.expect_read(A_CNT_SBE, 32'h0, '1, 1'b0, "CNT_SBE after table reads");
    u_apb.expect_read(A_CNT_DBE, 32'h0, '1, 1'b0, "CNT_DBE after table reads");
    u_apb.expect_read(A_CNT_FATAL, 32'h0, '1, 1'b0, "CNT_FATAL after table reads");

    // the scrubber counts each of the four damaged words once: the single errors are written back
    // and the double errors marked, so the second pass finds nothing new
    reg_write(A_CTRL, CTRL_SCRUB_ON);
    commit_and_tick();
    wait_scrub_passes(2, 200_000, passes);
    u_apb.read(A_CNT_SBE, sbe);
    u_apb.read(A_CNT_DBE, dbe);
    u_apb.read(A_CNT_FATAL, fatal);
    u_apb.read(A_IRQ_STATUS, irq_status);
    check(sbe == 2 && dbe == 2 && fatal == 2,
          $sformatf("CNT_SBE %0d, CNT_DBE %0d, CNT_FATAL %0d after two passes, expected 2, 2 and 2", sbe, dbe, fatal));
    check(irq_status[IRQ_DBE] === 1'b1 && irq_status[IRQ_FATAL] === 1'b1,
          $sformatf("IRQ_STATUS 0x%03h without DBE and FATAL", irq_status));
    $display("  %0d ccfg arrays, CNT_SBE %0d, CNT_DBE %0d, CNT_FATAL %0d, IRQ_STATUS 0x%03h", ccfg.size(), sbe,
             dbe, fatal, irq_status);
  endtask

  function automatic bit has_text(input string s, input string part);
    for (int k = 0; k + part.len() <= s.len(); k++)
      if (s.substr(k, k + part.len() - 1) == part) return 1'b1;
    return 1'b0;
  endfunction

  // a spacing violation inside a capture flags that burst's header only
  task automatic test_spacing_flag();
    logic [63:0] e;
    exp_burst    x;
    logic [SLOT_W-1:0] slot;
    int          starts[3];
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    u_sb.model_compare = 1'b1;
    u_sb.unit_compare = 1'b1;
    reset_and_init();

    tbl_write(T_CODE, 0, {51'h0, 1'b1, 6'd0, 6'd0});
    tbl_write(T_UW, 0, 64'h0123_4567_89AB_CDEF);
    tbl_write(T_UW, 1, 64'hFEDC_BA98_7654_3210);
    starts = '{500, 5200, 9900};
    for (int k = 0; k < 3; k++) begin
      e = '0;
      e[4:0]   = 5'd6;
      e[28:5]  = 24'(starts[k]);
      e[40:29] = 12'd2240;
      tbl_write(T_PLAN, k, e);
    end
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, c == 6 ? {47'h0, 9'd3, 8'd0} : 64'h0);
      tbl_write(T_CCFG, c, c == 6 ? CCFG_ON : 64'h0);
    end
    reg_write(A_CTRL, CTRL_RUN);
    tb_loop_settings();
    slot = u_timing.next_slot;
    commit_and_tick();

    for (int k = 0; k < 3; k++) begin
      x = new();
      x.carrier   = 6;
      x.bank      = 1;
      x.plan_idx  = k;
      x.slot      = slot;
      x.status_ok = 4'b0110;
      x.spacing   = (k == 1) ? 1 : 0;
      x.name      = "spacing_flag";
      u_sb.expect_burst(x);
    end

    // one extra beat one cycle after a beat of carrier 6, inside the second capture
    u_switch.ready_percent = 80;
    u_chan.flush();
    for (int c = 0; c < N_CARRIERS; c++) u_chan.weight[c] = (c == 6) ? 1 : 0;
    u_chan.noise_amp = 200;
    for (int n = 0; n < 15000; n++) u_chan.push(6, u_chan.noise(), u_chan.noise());
    u_chan.start();
    while (u_chan.n_beats[6] < 7000) wait_cycles(1);
    while (!(chan_tvalid === 1'b1 && chan_tuser == 5'd6)) wait_cycles(1);
    u_chan.forced_carrier = 6;
    u_chan.drain();
    u_chan.stop();
    check(u_chan.n_spacing_sent == 1, $sformatf("%0d spacing violations sent, expected 1",
                                                u_chan.n_spacing_sent));
    order_wait_headers(100_000, "spacing_flag");
    u_apb.expect_read(A_CNT_SPACING, 32'd1, '1, 1'b0, "CNT_SPACING");
    $display("  %0d headers", u_sb.n_headers);
  endtask


  // plan entries of one length on a few carriers into the shadow bank, from plan index base
  task automatic program_noise_plan(input int carriers[$], input int starts[$], input int base,
                                    input logic [63:0] ccfg[N_CARRIERS]);
    logic [63:0] e;
    int          idx;
    idx = base;
    foreach (carriers[c]) begin
      foreach (starts[k]) begin
        e = '0;
        e[4:0]   = 5'(carriers[c]);
        e[28:5]  = 24'(starts[k]);
        e[40:29] = 12'd2240;
        tbl_write(T_PLAN, idx, e);
        idx++;
      end
    end
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, 64'h0);
      tbl_write(T_CCFG, c, ccfg[c]);
    end
    foreach (carriers[c])
      tbl_write(T_PLAN_INDEX, carriers[c],
                {47'h0, 9'(starts.size()), 8'(base + c * starts.size())});
  endtask

  // a switch that clears enable of carrier 6 while its capture is open: one dropped header, cause 7
  task automatic test_disable_mid_capture();
    logic [63:0] ccfg[N_CARRIERS];
    exp_burst    x;
    logic [SLOT_W-1:0] slot;
    logic [31:0] data;
    int          carriers[$];
    int          starts[$];
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    u_sb.model_compare = 1'b1;
    u_sb.unit_compare = 1'b1;
    reset_and_init();

    tbl_write(T_CODE, 0, {51'h0, 1'b1, 6'd0, 6'd0});
    tbl_write(T_UW, 0, 64'h0123_4567_89AB_CDEF);
    tbl_write(T_UW, 1, 64'hFEDC_BA98_7654_3210);
    carriers = '{6, 9, 20};
    starts   = '{500};
    for (int c = 0; c < N_CARRIERS; c++) ccfg[c] = 64'h0;
    foreach (carriers[c]) ccfg[carriers[c]] = CCFG_ON;
    program_noise_plan(carriers, starts, 0, ccfg);
    // scrub tokens after four idle cycles
    reg_write(A_CTRL, CTRL_RUN | (32'h1 << 8) | (32'd4 << 16));
    tb_loop_settings();
    slot = u_timing.next_slot;
    commit_and_tick();

    // the next bank has no entries and carrier 6 disabled
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, 64'h0);
      tbl_write(T_CCFG, c, (c == 9 || c == 20) ? CCFG_ON : 64'h0);
    end
    commit();

    foreach (carriers[c]) begin
      foreach (starts[k]) begin
        x = new();
        x.carrier   = carriers[c];
        x.bank      = 1;
        x.plan_idx  = c * starts.size() + k;
        x.slot      = slot;
        x.status_ok = 4'b0110;
        if (carriers[c] == 6) begin
          x.status_ok = 4'b1000;
          x.cause     = 7;
        end
        x.name = "disable_mid_capture";
        u_sb.expect_burst(x);
      end
    end

    // noise up to sample 2,600, inside the first capture (500 to 4,980), then the switch
    u_switch.ready_percent = 70;
    u_chan.flush();
    for (int c = 0; c < N_CARRIERS; c++) u_chan.weight[c] = 0;
    foreach (carriers[c]) u_chan.weight[carriers[c]] = 1;
    u_chan.noise_amp = 200;
    foreach (carriers[c])
      for (int n = 0; n < 2600; n++) u_chan.push(carriers[c], u_chan.noise(), u_chan.noise());
    u_chan.start();
    u_chan.drain();
    u_chan.stop();
    wait_cycles(20);
    u_timing.tick();
    wait_cycles(20);
    u_apb.expect_read(A_STATUS, 32'h1, 32'h7, 1'b0, "bank 0 active after the disabling switch");

    // carrier 6 keeps sending after it is disabled; the captures of carriers 9 and 20 straddle the switch
    foreach (carriers[c])
      for (int n = 0; n < 8000; n++) u_chan.push(carriers[c], u_chan.noise(), u_chan.noise());
    u_chan.start();
    u_chan.drain();
    u_chan.stop();
    order_wait_headers(150_000, "disable_mid_capture");
    u_apb.expect_read(A_CNT_CAUSE1 + 4 * (7 - 1), 32'd1, '1, 1'b0, "CNT_CAUSE7");
    u_apb.expect_read(A_CNT_DROPPED, 32'd1, '1, 1'b0, "CNT_DROPPED");
    u_apb.read(A_CNT_DISABLED, data);
    check(data == 32'd8000, $sformatf("CNT_DISABLED %0d, expected 8000 beats of carrier 6", data));
    $display("  %0d headers", u_sb.n_headers);
  endtask

  // one copy of a triplicated register flipped inside the qpsk_burst capture: output unchanged
  task automatic test_tmr_upset();
    string       copies[$];
    string       target;
    longint      base;
    logic [31:0] count;
    logic [31:0] irq_status;
    int          n;
    int          width;
    int          status;
    n = tb_find_memories("q_r");
    for (int k = 0; k < n; k++) copies.push_back(tb_memory_path(k));
    check(copies.size() > 0, "no register copy q_r reachable");
    if (copies.size() == 0) return;
    // a detector copy if there is one, so the upset lands in a unit busy with the burst
    target = copies[copies.size() / 2];
    foreach (copies[k]) if (has_text(copies[k], "det")) target = copies[k];
    width = tb_vector_bits(target);
    $display("  %0d register copies, flipping bit 0 of %s (%0d bits)", copies.size(), target, width);

    fork
      test_traffic("qpsk_burst", 1'b1);
      begin
        wait (u_chan.playing === 1'b1);
        base = u_chan.n_beats[3];
        // 1,500 samples into the capture that opens at sample 200 after the tick
        while (u_chan.n_beats[3] < base + 64 + 1700) wait_cycles(1);
        u_apb.expect_read(A_CNT_TMR, 32'h0, '1, 1'b0, "CNT_TMR before the upset");
        @(negedge clk);
        upset_copy_bit(target, 0, status);
        if (status != 0) error($sformatf("cannot flip %s", target));
      end
    join
    u_apb.read(A_CNT_TMR, count);
    u_apb.read(A_IRQ_STATUS, irq_status);
    check(count == 32'd1, $sformatf("CNT_TMR %0d after one upset, expected 1", count));
    check(irq_status[IRQ_TMR] === 1'b1, $sformatf("IRQ_STATUS 0x%03h without TMR", irq_status));
  endtask

  // one process per test keeps each generated function small enough to compile quickly; a test
  // file claims its names in its own processes, so no list of names is shared between files
  bit test_started;
  bit test_done;
  bit test_claimed;

  initial begin
    wait (test_started);
    if (test_name == "reset_values") begin
      test_claimed = 1'b1;
      test_reset_values();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "apb_errors") begin
      test_claimed = 1'b1;
      test_apb_errors();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "apb_first_cycle") begin
      test_claimed = 1'b1;
      test_apb_first_cycle();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "shadow_switch") begin
      test_claimed = 1'b1;
      test_shadow_switch();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "table_access") begin
      test_claimed = 1'b1;
      test_table_access();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "reset_mid_traffic") begin
      test_claimed = 1'b1;
      test_reset_mid_traffic();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "qpsk_burst") begin
      test_claimed = 1'b1;
      test_traffic("qpsk_burst", 1'b1);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "multi_carrier") begin
      test_claimed = 1'b1;
      test_traffic("multi_carrier", 1'b1);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "mixed_modcod") begin
      test_claimed = 1'b1;
      test_traffic("mixed_modcod", 1'b1);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "notch_cw") begin
      test_claimed = 1'b1;
      test_traffic("notch_cw", 1'b0);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "irq_counters") begin
      test_claimed = 1'b1;
      test_irq_counters();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "plan_errors") begin
      test_claimed = 1'b1;
      test_plan_errors();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "straddle_switch") begin
      test_claimed = 1'b1;
      test_straddle_switch();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "mem_errors") begin
      test_claimed = 1'b1;
      test_mem_errors();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "spacing_flag") begin
      test_claimed = 1'b1;
      test_spacing_flag();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "list_memories") begin
      test_claimed = 1'b1;
      test_list_memories();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "disable_mid_capture") begin
      test_claimed = 1'b1;
      test_disable_mid_capture();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "agc_after_gap") begin
      test_claimed = 1'b1;
      test_traffic("agc_after_gap", 1'b1);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "empty_slots") begin
      test_claimed = 1'b1;
      test_traffic("empty_slots", 1'b1);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "early_late_start") begin
      test_claimed = 1'b1;
      test_traffic("early_late_start", 1'b1);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "tmr_upset") begin
      test_claimed = 1'b1;
      test_tmr_upset();
      test_done = 1'b1;
    end
  end
