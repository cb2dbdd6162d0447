  // settings row errors that change the code geometry

  // row bit 112 is long_code and bit 111 short_rows[5], bits 48 and 47 of the second column
  localparam int CWSET_LONG_BIT = 48;
  localparam int CWSET_ROWS_BIT = 47;

  // a double error that flips long_code and short_rows[5] of one row, aimed at a (64,57) row of the
  // multi-carrier case or at a (32,26) row of the pipeline case; the burst is dropped either way
  task automatic test_cwset_geometry(input bit short_as_long);
    hdr_fields_t h[$];
    int          err_records;
    int          n_flag;
    int          n_dropped;
    int          n_seen;
    int          column;
    int          victim;
    int          victim_carrier;
    int          victim_plan;
    bit          code_long[8];
    logic [63:0] entry;
    logic        entry_err;
    logic [31:0] dbe0;
    logic [31:0] now;
    logic [31:0] dbe;
    logic [31:0] fatal;
    logic [31:0] dropped;
    logic [31:0] irq_status;
    longint      start;
    watchdog_limit = 3_000_000;
    victim         = -1;
    victim_carrier = -1;
    victim_plan    = -1;
    cwset_grants.delete();
    fork
      fault_traffic(short_as_long ? "pipeline_upset" : "multi_carrier", 0, 1'b0);
      begin
        fault_note_tick();
        u_sb.model_mem_flags = 1'b1;
        fault_select("cwset");
        column = -1;
        foreach (fault_arrays[c]) if (fault_arrays[c].bits == 57) column = c;
        check(column >= 0, "no 57-bit column in the decoder settings memory");
        for (int k = 0; k < 8; k++) begin
          tbl_read(T_CODE, k, entry, entry_err);
          code_long[k] = entry[12];
        end
        u_apb.read(A_CNT_DBE, dbe0);

        // the first row of the wanted geometry, left a few cycles to be written
        n_seen = 0;
        start  = cycle;
        while (victim < 0 && column >= 0 && cycle - start < 300_000) begin
          @(posedge clk);
          while (n_seen < cwset_grants.size()) begin
            int job;
            job = cwset_grants[n_seen];
            n_seen++;
            if (victim < 0 && code_long[plan_list[cwset_plan[job]].code] != short_as_long) victim = job;
          end
        end
        check(victim >= 0, "no granted job with the wanted code");
        wait_cycles(8);
        @(negedge clk);
        if (victim >= 0 && column >= 0) begin
          int was_long;
          was_long = tb_get_bit(fault_arrays[column].path, victim, CWSET_LONG_BIT);
          check(was_long == int'(!short_as_long),
                $sformatf("long_code of row %0d reads %0d before the flip", victim, was_long));
          flip_mem_bit(fault_arrays[column].path, victim, CWSET_LONG_BIT);
          flip_mem_bit(fault_arrays[column].path, victim, CWSET_ROWS_BIT);
          u_model_mon.note_fault(FAULT_MODEL_DROP, victim, 2);
          fault_planted  = 1;
          victim_carrier = cwset_carrier[victim];
          victim_plan    = cwset_plan[victim];
          $display("  long_code and short_rows[5] flipped in row %0d (carrier %0d plan %0d) at cycle %0d", victim,
                   victim_carrier, victim_plan, cycle);

          // the hit burst is decoded with fixed settings and dropped
          foreach (u_sb.exp_q[victim_carrier][k])
            if (u_sb.exp_q[victim_carrier][k].plan_idx == victim_plan) begin
              u_sb.exp_q[victim_carrier][k].dbe          = 1;
              u_sb.exp_q[victim_carrier][k].status_ok    = 4'b1000;
              u_sb.exp_q[victim_carrier][k].cause        = CAUSE_CTRL_MEM;
              u_sb.exp_q[victim_carrier][k].have_payload = 1'b0;
            end
        end
        start = cycle;
        do begin
          wait_cycles(500);
          u_apb.read(A_CNT_DBE, now);
        end while (now == dbe0 && cycle - start < 400_000);
        fault_injecting = 1'b0;
      end
    join
    order_check_free(test_name);

    fault_headers(h, err_records);
    n_flag    = 0;
    n_dropped = 0;
    foreach (h[k]) begin
      if (h[k].status == ST_DROPPED) n_dropped++;
      if (h[k].dbe) begin
        n_flag++;
        check(int'(h[k].carrier) == victim_carrier && int'(h[k].plan_idx) == victim_plan,
              $sformatf("carrier %0d plan %0d carries dbe, the error hit carrier %0d plan %0d", h[k].carrier,
                        h[k].plan_idx, victim_carrier, victim_plan));
        check(h[k].iterations == 0 && h[k].timing_offset == '0 && h[k].freq_offset == '0 && h[k].esn0 == '0,
              $sformatf("hit burst with iterations %0d timing %0d frequency %0d esn0 %0d, expected zero",
                        h[k].iterations, h[k].timing_offset, h[k].freq_offset, h[k].esn0));
      end
    end
    u_apb.read(A_CNT_DBE, dbe);
    u_apb.read(A_CNT_FATAL, fatal);
    u_apb.read(A_CNT_DROPPED, dropped);
    u_apb.read(A_IRQ_STATUS, irq_status);
    check(n_dropped == 1 && dropped == 1,
          $sformatf("%0d dropped headers, CNT_DROPPED %0d after a settings error, expected 1", n_dropped, dropped));
    u_apb.expect_read(A_CNT_CAUSE1 + 4 * (CAUSE_CTRL_MEM - 1), 32'd1, '1, 1'b0, "CNT_CAUSE6");
    check(err_records == 0, $sformatf("%0d records with the TUSER error bit", err_records));
    check(dbe == dbe0 + 32'd1 && fatal == 32'd1,
          $sformatf("CNT_DBE %0d -> %0d, CNT_FATAL %0d after one settings double-bit error, expected +1 and 1", dbe0,
                    dbe, fatal));
    check(irq_status[IRQ_DBE] === 1'b1 && irq_status[IRQ_FATAL] === 1'b1,
          $sformatf("IRQ_STATUS 0x%03h without DBE and FATAL", irq_status));
    check(n_flag == 1, $sformatf("%0d headers with dbe, expected one", n_flag));
    $display("  %s: CNT_DBE %0d CNT_FATAL %0d, %0d headers, %0d with dbe", test_name, dbe, fatal, h.size(), n_flag);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "dbe_cwset_long" || test_name == "dbe_cwset_short") begin
      test_claimed = 1'b1;
      test_cwset_geometry(test_name == "dbe_cwset_short");
      test_done = 1'b1;
    end
  end

  // bank switch against the zero rewrite of a broken carrier configuration word

  localparam int CLOSURE_HIT = 9;
  localparam int CLOSURE_SIDE = 22;
  localparam int CLOSURE_ERROR_SAMPLE = 250;
  localparam int CLOSURE_FIRST_OFFSET = -1;
  localparam int CLOSURE_LAST_OFFSET = 8;

  // one sample of the hit and the side carrier every eight cycles, four cycles apart
  task automatic closure_pair(input bit hit_on, input bit side_on);
    if (hit_on) u_chan.direct_beat(CLOSURE_HIT, u_chan.noise(), u_chan.noise());
    else u_chan.direct_idle();
    u_chan.direct_idle(3);
    if (side_on) u_chan.direct_beat(CLOSURE_SIDE, u_chan.noise(), u_chan.noise());
    else u_chan.direct_idle();
    u_chan.direct_idle(3);
  endtask

  // the tick of the switch is sampled offset cycles after the beat that finds the error; the
  // switch is seen two cycles after its tick, so offsets -1 and 0 land before the rewrite
  task automatic closure_ccfg_switch(input int offset);
    logic [63:0] entry_hit;
    logic [63:0] entry_side;
    logic [31:0] word;
    logic        err;
    logic [SLOT_W-1:0] slot;
    logic [31:0] status;
    logic [31:0] dbe;
    logic [31:0] fatal;
    logic [31:0] cause6;
    int          array;
    int          bank;
    longint      start;
    string       name;
    name = $sformatf("switch %0d cycles after the error", offset);
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    u_sb.model_compare = 1'b1;
    u_sb.model_mem_flags = 1'b1;
    u_sb.model_max_resource_drops = 0;
    reset_and_init();
    order_tables();

    // one capture on each carrier in the bank made active first
    entry_hit  = order_entry(CLOSURE_HIT, 100, 192, 0, 1, 0);
    entry_side = order_entry(CLOSURE_SIDE, 100, 192, 0, 1, 1);
    tbl_write(T_PLAN, 0, entry_hit);
    tbl_write(T_PLAN, 1, entry_side);
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, 64'h0);
      tbl_write(T_CCFG, c, (c == CLOSURE_HIT || c == CLOSURE_SIDE) ? CCFG_ON : 64'h0);
    end
    tbl_write(T_PLAN_INDEX, CLOSURE_HIT, {47'h0, 9'd1, 8'd0});
    tbl_write(T_PLAN_INDEX, CLOSURE_SIDE, {47'h0, 9'd1, 8'd1});
    reg_write(A_CTRL, CTRL_RUN);
    tb_loop_settings();
    slot = u_timing.next_slot;
    commit_and_tick();
    u_apb.read(A_STATUS, status);
    bank = int'(status[ST_BANK]);

    // the next bank enables both carriers with no plan, and its commit waits for the tick under test
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, 64'h0);
      tbl_write(T_CCFG, c, (c == CLOSURE_HIT || c == CLOSURE_SIDE) ? CCFG_ON : 64'h0);
    end
    commit();
    u_sb.expect_burst(order_expect(CLOSURE_HIT, bank, 0, slot, entry_hit, 4'b1000, CAUSE_CTRL_MEM, name));
    u_sb.exp_q[CLOSURE_HIT][$].dbe = 1;
    u_sb.expect_burst(order_expect(CLOSURE_SIDE, bank, 1, slot, entry_side, 4'b0110, -1, name));

    fault_select("ccfg");
    array = -1;
    foreach (fault_arrays[a]) if (has_text(fault_arrays[a].path, $sformatf("g_ccfg[%0d]", bank))) array = a;
    check(array >= 0, $sformatf("no carrier configuration array of bank %0d", bank));

    u_chan.noise_amp = 200;
    u_chan.direct_begin();
    for (int s = 0; s < CLOSURE_ERROR_SAMPLE; s++) closure_pair(1'b1, 1'b1);
    @(negedge clk);
    if (array >= 0) fault_flip(array, CLOSURE_HIT, 2, 0, fault_arrays[array].bits - 1);
    fork
      begin
        repeat (offset + 2) @(posedge clk);
        #0.1ns;
        u_timing.tick();
      end
    join_none
    u_chan.direct_idle(2);
    u_chan.direct_beat(CLOSURE_HIT, u_chan.noise(), u_chan.noise());
    u_chan.direct_idle(3);
    for (int s = 0; s < 8; s++) closure_pair(1'b0, 1'b1);
    for (int s = 0; s < 400; s++) closure_pair(1'b1, 1'b1);
    u_chan.direct_end();

    start = cycle;
    while (u_sb.outstanding() > 0 && cycle - start < 100_000) wait_cycles(200);
    wait_cycles(500);
    check(u_sb.outstanding() == 0, $sformatf("%s: %0d headers missing", name, u_sb.outstanding()));
    u_apb.read(A_STATUS, status);
    check(int'(status[ST_BANK]) != bank, $sformatf("%s: bank %0d still active", name, bank));

    // the broken word is in the shadow bank now and must read as the zero word without an error
    u_apb.read(A_CNT_DBE, dbe);
    check(dbe == 32'd1, $sformatf("%s: CNT_DBE %0d before the table read, expected 1", name, dbe));
    u_apb.access(1'b0, table_addr(T_CCFG, CLOSURE_HIT, 0), 32'h0, 4'h0, u_apb.prot, word, err);
    check(err === 1'b0 && word == 32'h0,
          $sformatf("%s: shadow word of carrier %0d reads 0x%08h with error %b, expected the zero word", name,
                    CLOSURE_HIT, word, err));
    u_apb.read(A_CNT_DBE, dbe);
    u_apb.read(A_CNT_FATAL, fatal);
    u_apb.read(A_CNT_CAUSE1 + 4 * (CAUSE_CTRL_MEM - 1), cause6);
    check(dbe == 32'd1 && fatal == 32'd1 && cause6 == 32'd1,
          $sformatf("%s: CNT_DBE %0d CNT_FATAL %0d CNT_CAUSE6 %0d, expected 1, 1 and 1", name, dbe, fatal, cause6));
    $display("  %s: CNT_DBE %0d CNT_FATAL %0d, shadow word 0x%08h error %b", name, dbe, fatal, word, err);
  endtask

  task automatic test_ccfg_switch_window();
    int first;
    int last;
    watchdog_limit = 4_000_000;
    first = CLOSURE_FIRST_OFFSET;
    last  = CLOSURE_LAST_OFFSET;
    if ($value$plusargs("switch_offset=%d", first)) last = first;
    for (int d = first; d <= last; d++) closure_ccfg_switch(d);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "dbe_ccfg_switch") begin
      test_claimed = 1'b1;
      test_ccfg_switch_window();
      test_done = 1'b1;
    end
  end

  // scrub token against a sample of its carrier on the staging word

  localparam int RACE_CARRIER = 12;
  localparam int RACE_DISTANCES = 8;
  localparam int RACE_SPACING = 600;

  // stage-1 entries and channel beats of each carrier, by the cycle they were seen
  bit     race_watch;
  longint race_token_at[N_CARRIERS];
  longint race_entry_at[N_CARRIERS];
  longint race_port_at[N_CARRIERS];

  always @(posedge clk) begin
    fe_entry_t entry;
    entry = u_dut.s1_entry;
    if (race_watch && rst_n === 1'b1) begin
      if (chan_tvalid === 1'b1) race_port_at[int'(chan_tuser)] = cycle;
      if (entry.valid === 1'b1 && entry.token === 1'b1) race_token_at[int'(entry.carrier)] = cycle;
      if (entry.valid === 1'b1 && entry.token === 1'b0) race_entry_at[int'(entry.carrier)] = cycle;
    end
  end

  task automatic race_beat(inout int samples);
    u_chan.direct_beat(RACE_CARRIER, u_chan.noise(), u_chan.noise());
    u_chan.direct_idle(7);
    samples++;
  endtask

  // first token of a carrier seen after a cycle, or -1
  task automatic race_wait_token(input int carrier, input longint after, input int limit, output longint at);
    at = -1;
    for (int n = 0; n < limit && at < 0; n++) begin
      @(posedge clk);
      #0.05ns;
      if (race_token_at[carrier] >= after) at = race_token_at[carrier];
    end
  endtask

  task automatic test_staging_race(input int n_bits);
    logic [63:0] entries[RACE_DISTANCES];
    logic [SLOT_W-1:0] slot;
    logic [31:0] status;
    logic [31:0] count0;
    logic [31:0] count;
    logic [31:0] other;
    logic [31:0] fatal;
    logic [15:0] counter;
    int          bank;
    int          samples;
    int          latency;
    int          lookahead;
    int          n_hit;
    longint      mark;
    longint      start;
    string       name;
    watchdog_limit = 2_000_000;
    counter = n_bits == 1 ? A_CNT_SBE : A_CNT_DBE;
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    u_sb.model_compare = 1'b1;
    u_sb.model_mem_flags = 1'b0;
    u_sb.model_max_resource_drops = 0;
    reset_and_init();
    order_tables();

    for (int j = 0; j < RACE_DISTANCES; j++) begin
      entries[j] = order_entry(RACE_CARRIER, 100 + RACE_SPACING * j, 192, 0, 1, j % 4);
      tbl_write(T_PLAN, j, entries[j]);
    end
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, 64'h0);
      tbl_write(T_CCFG, c, c == RACE_CARRIER ? CCFG_ON : 64'h0);
    end
    tbl_write(T_PLAN_INDEX, RACE_CARRIER, {47'h0, 9'(RACE_DISTANCES), 8'd0});

    // scrubbing at interval 0 sends a token in every cycle without a beat
    reg_write(A_CTRL, CTRL_RUN | (32'h1 << 8));
    tb_loop_settings();
    slot = u_timing.next_slot;
    commit_and_tick();
    u_apb.read(A_STATUS, status);
    bank = int'(status[ST_BANK]);
    for (int j = 0; j < RACE_DISTANCES; j++) begin
      u_sb.expect_burst(order_expect(RACE_CARRIER, bank, j, slot, entries[j], 4'b0110, -1,
                                     $sformatf("sample %0d cycles after the token", j + 1)));
      u_sb.exp_q[RACE_CARRIER][$].sbe = n_bits == 1;
      u_sb.exp_q[RACE_CARRIER][$].dbe = n_bits == 2;
    end
    fault_select("staging");
    foreach (race_token_at[c]) begin
      race_token_at[c] = -1;
      race_entry_at[c] = -1;
      race_port_at[c]  = -1;
    end
    race_watch = 1'b1;

    // the first beat gives the latency from the channel port to stage 1
    u_chan.noise_amp = 200;
    u_chan.direct_begin();
    samples = 0;
    race_beat(samples);
    u_chan.direct_idle(16);
    latency = int'(race_entry_at[RACE_CARRIER] - race_port_at[RACE_CARRIER]);
    lookahead = latency + 2;
    check(race_port_at[RACE_CARRIER] >= 0 && latency >= 0 && lookahead < N_CARRIERS,
          $sformatf("port to stage 1 latency %0d", latency));
    $display("  port to stage 1: %0d cycles", latency);

    n_hit = 0;
    for (int j = 0; j < RACE_DISTANCES; j++) begin
      int     distance;
      int     array;
      longint before_at;
      longint early_at;
      longint token_at;
      longint predicted;
      longint port_cycle;
      distance = j + 1;
      name = $sformatf("distance %0d", distance);

      // halfway into the capture, with the carrier quiet long enough for its token to be sent
      while (samples < 100 + RACE_SPACING * j + 200) race_beat(samples);
      u_apb.read(counter, count0);
      race_wait_token(RACE_CARRIER, cycle, 200, token_at);
      check(token_at >= 0, $sformatf("%s: no token for carrier %0d", name, RACE_CARRIER));
      wait_cycles(12);
      @(negedge clk);
      array = $urandom_range(fault_arrays.size() - 1);
      fault_flip(array, RACE_CARRIER, n_bits, 0, fault_arrays[array].bits - 1);
      mark = cycle;

      // the token of the carrier lookahead places before gives the cycle of the aimed one
      race_wait_token((RACE_CARRIER - lookahead - 1) & (N_CARRIERS - 1), mark, 200, before_at);
      race_wait_token((RACE_CARRIER - lookahead) & (N_CARRIERS - 1), mark, 200, early_at);
      predicted  = early_at + longint'(lookahead) * (early_at - before_at);
      port_cycle = predicted + distance - latency;
      check(before_at >= 0 && early_at > before_at && port_cycle >= cycle,
            $sformatf("%s: tokens at %0d and %0d leave no time to aim", name, before_at, early_at));
      while (cycle < port_cycle) begin
        @(posedge clk);
        #0.05ns;
      end
      race_beat(samples);

      // checked before the carrier's token of the next round can come
      if (race_token_at[RACE_CARRIER] == predicted &&
          race_entry_at[RACE_CARRIER] == predicted + distance) n_hit++;
      else
        error($sformatf("%s: token at %0d and sample at %0d, aimed at %0d and %0d", name,
                        race_token_at[RACE_CARRIER], race_entry_at[RACE_CARRIER], predicted,
                        predicted + distance));
      u_chan.direct_idle(24);
      u_apb.read(counter, count);
      check(count == count0 + 32'd1, $sformatf("%s: %s %0d -> %0d, expected one count", name,
                                               n_bits == 1 ? "CNT_SBE" : "CNT_DBE", count0, count));
    end

    // the last capture closes, then the carrier falls quiet
    while (samples < 100 + RACE_SPACING * RACE_DISTANCES) race_beat(samples);
    u_chan.direct_end();
    race_watch = 1'b0;
    start = cycle;
    while (u_sb.outstanding() > 0 && cycle - start < 200_000) wait_cycles(200);
    wait_cycles(500);
    check(u_sb.outstanding() == 0, $sformatf("%0d headers missing", u_sb.outstanding()));
    u_apb.read(counter, count);
    u_apb.read(n_bits == 1 ? A_CNT_DBE : A_CNT_SBE, other);
    u_apb.read(A_CNT_FATAL, fatal);
    check(count == 32'(RACE_DISTANCES) && other == 0 && fatal == 0,
          $sformatf("%s %0d, %s %0d, CNT_FATAL %0d after %0d staging errors", n_bits == 1 ? "CNT_SBE" : "CNT_DBE",
                    count, n_bits == 1 ? "CNT_DBE" : "CNT_SBE", other, fatal, RACE_DISTANCES));
    u_apb.expect_read(A_CNT_DROPPED, 32'h0, '1, 1'b0, "no dropped burst");
    $display("  %0d of %0d distances aimed, %s %0d", n_hit, RACE_DISTANCES, n_bits == 1 ? "CNT_SBE" : "CNT_DBE",
             count);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "staging_race_sbe" || test_name == "staging_race_dbe") begin
      test_claimed = 1'b1;
      test_staging_race(test_name == "staging_race_sbe" ? 1 : 2);
      test_done = 1'b1;
    end
  end

  // entries left at a tick, swept with cause 9 or 10

  localparam int SWEEP_SILENT = 4;
  localparam int SWEEP_DISABLED = 11;
  localparam int SWEEP_FAR = 17;
  localparam int SWEEP_SERVED = 25;

  // the tick of a commit, with the register model switched as commit_and_tick does
  task automatic sweep_switch_tick();
    u_timing.tick();
    foreach (regs[k]) if (regs[k].kind == REG_SHADOW)
      reg_model[regs[k].addr + ACTIVE_OFFSET] = reg_model[regs[k].addr];
    reg_model[A_STATUS][ST_BANK] = ~reg_model[A_STATUS][ST_BANK];
  endtask

  task automatic test_sweep_no_sample();
    logic [63:0] plan_x[$];
    logic [63:0] plan_y;
    logic [63:0] first[N_CARRIERS];
    logic [63:0] ccfg[N_CARRIERS];
    logic [SLOT_W-1:0] slots[3];
    logic [31:0] status;
    logic [31:0] data;
    int          bank_x;
    int          count[N_CARRIERS];
    int          base[N_CARRIERS];
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    u_sb.model_compare = 1'b1;
    u_sb.unit_compare = 1'b1;
    u_sb.model_max_resource_drops = 0;
    reset_and_init();
    order_tables();

    // a carrier never served, a disabled one, one with an entry past its samples, one with six
    plan_x = '{order_entry(SWEEP_SILENT, 200, 192, 0, 1, 0), order_entry(SWEEP_SILENT, 900, 192, 1, 1, 1)};
    for (int k = 0; k < 8; k++) plan_x.push_back(order_entry(SWEEP_DISABLED, 300 + 700 * k, 192, k % 2, 1, k % 4));
    plan_x.push_back(order_entry(SWEEP_SERVED, 100, 192, 0, 1, 2));
    plan_x.push_back(order_entry(SWEEP_SERVED, 5000, 192, 0, 1, 3));
    for (int k = 0; k < 6; k++) plan_x.push_back(order_entry(SWEEP_FAR, 100 + 700 * k, 192, 0, 1, (k + 1) % 4));
    foreach (plan_x[k]) tbl_write(T_PLAN, k, plan_x[k]);
    for (int c = 0; c < N_CARRIERS; c++) begin
      count[c] = 0;
      base[c]  = 0;
      ccfg[c]  = 64'h0;
    end
    foreach (plan_x[k]) begin
      int c;
      c = int'(plan_x[k][4:0]);
      if (count[c] == 0) base[c] = k;
      count[c]++;
    end
    ccfg[SWEEP_SILENT] = CCFG_ON;
    ccfg[SWEEP_SERVED] = CCFG_ON;
    ccfg[SWEEP_FAR]    = CCFG_ON;
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, {47'h0, 9'(count[c]), 8'(base[c])});
      tbl_write(T_CCFG, c, ccfg[c]);
    end
    reg_write(A_CTRL, CTRL_RUN);
    tb_loop_settings();
    slots[0] = u_timing.next_slot;
    commit_and_tick();
    u_apb.read(A_STATUS, status);
    bank_x = int'(status[ST_BANK]);

    // two superframes of the same plan, each with its own slot
    for (int s = 0; s < 2; s++) begin
      foreach (plan_x[k]) begin
        int          c;
        bit [3:0]    status_ok;
        int          cause;
        c = int'(plan_x[k][4:0]);
        status_ok = 4'b1000;
        cause     = 9;
        if (c == SWEEP_SILENT || c == SWEEP_DISABLED) cause = 10;
        if (c == SWEEP_SERVED && k == base[c]) begin
          status_ok = 4'b0110;
          cause     = -1;
        end
        u_sb.expect_burst(order_expect(c, bank_x, k, slots[s], plan_x[k], status_ok, cause,
                                       $sformatf("superframe %0d", s + 1)));
      end
      u_switch.ready_percent = 50;
      u_chan.noise_amp = 200;
      order_noise('{SWEEP_SERVED}, 600);
      order_noise('{SWEEP_FAR}, s == 0 ? 50 : 2);
      if (s == 0) begin
        slots[1] = u_timing.next_slot;
        u_timing.tick();
        wait_cycles(2100);
      end
    end

    // the next bank enables every carrier and plans the served one alone
    plan_y = order_entry(SWEEP_SERVED, 100, 192, 0, 1, 1);
    tbl_write(T_PLAN, 100, plan_y);
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, c == SWEEP_SERVED ? {47'h0, 9'd1, 8'd100} : 64'h0);
      tbl_write(T_CCFG, c, (c == SWEEP_SILENT || c == SWEEP_DISABLED || c == SWEEP_SERVED || c == SWEEP_FAR) ?
                           CCFG_ON : 64'h0);
    end
    commit();
    wait_cycles(2100);
    slots[2] = u_timing.next_slot;
    sweep_switch_tick();

    // plan writes to the swept bank are refused until the sweep ends
    u_apb.expect_write(table_addr(T_PLAN, 0, 0), 32'h0000_0004, 1'b1, 4'hf, "PLAN write in the sweep");
    u_apb.expect_write(table_addr(T_PLAN_INDEX, SWEEP_DISABLED, 0), 32'h0, 1'b1, 4'hf,
                       "PLAN_INDEX write in the sweep");
    u_apb.read(A_STATUS, status);
    check(int'(status[ST_BANK]) != bank_x, "the switch at the third tick did not happen");
    u_sb.expect_burst(order_expect(SWEEP_SERVED, int'(status[ST_BANK]), 100, slots[2], plan_y, 4'b0110, -1,
                                   "after the switch"));
    order_noise('{SWEEP_SILENT, SWEEP_DISABLED, SWEEP_SERVED}, 600);
    u_timing.tick();
    order_wait_headers(300_000, "sweeps");

    // the sweep is over, so the swept bank takes writes again
    tbl_write(T_PLAN, 0, plan_x[0], 1'b0, "after the sweep");
    u_apb.read(A_CNT_DROPPED, data);
    check(data == 32'd34, $sformatf("CNT_DROPPED %0d, expected 34", data));
    u_apb.expect_read(A_CNT_CAUSE1 + 4 * (CAUSE_DISABLED - 1), 32'h0, '1, 1'b0, "CNT_CAUSE7");
    u_apb.expect_read(A_CNT_CAUSE1 + 4 * (CAUSE_NO_JOB - 1), 32'h0, '1, 1'b0, "CNT_CAUSE2");
    u_apb.expect_read(A_CNT_DISABLED, 32'h0, '1, 1'b0, "CNT_DISABLED");
    u_apb.expect_read(A_CNT_LOST, 32'h0, '1, 1'b0, "CNT_LOST");
    order_check_free("sweep_no_sample");
    $display("  %0d headers", u_sb.n_headers);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "sweep_no_sample") begin
      test_claimed = 1'b1;
      test_sweep_no_sample();
      test_done = 1'b1;
    end
  end
