  // drop runs over several superframes: 32 carriers one sample every 32 cycles, superframes of 400
  // samples a carrier, one 16APSK burst of code 5 a carrier in each plan, plans A and B alternating by
  // commits alone
  localparam int RECORDS_CODE = 5;
  localparam int RECORDS_SAMPLES = 400;

  logic [63:0] records_entry[2][N_CARRIERS];
  bit          records_has[2][N_CARRIERS];
  int          records_idx[2][N_CARRIERS];
  int          records_bank[2];
  logic [SLOT_W-1:0] records_slot;

  // plan p (0 for A, 1 for B) into the shadow bank, carrier c at entry base + c when c < n_with
  task automatic records_write_plan(input int p, input int base, input int n_with);
    logic [31:0] status;
    u_apb.read(A_STATUS, status);
    records_bank[p] = status[ST_BANK] ? 0 : 1;
    for (int c = 0; c < N_CARRIERS; c++) begin
      records_has[p][c]   = c < n_with;
      records_idx[p][c]   = base + c;
      records_entry[p][c] = order_entry(c, 16 + c % 8, FULLRATE_LENGTH, FULLRATE_MOD, RECORDS_CODE,
                                        $urandom_range(0, 3));
      if (records_has[p][c]) tbl_write(T_PLAN, base + c, records_entry[p][c]);
      tbl_write(T_PLAN_INDEX, c, records_has[p][c] ? {47'h0, 9'd1, 8'(base + c)} : 64'h0);
      tbl_write(T_CCFG, c, CCFG_ON);
    end
  endtask

  // plan A active in superframe 0 and plan B committed for superframe 1; every planned burst of n_sf
  // superframes is expected, with either outcome
  task automatic records_setup(input string name, input logic [31:0] ctrl, input int n_with_b, input int n_sf);
    fullrate_setup();
    tbl_write(T_CODE, RECORDS_CODE, FULLRATE_CODE);
    for (int u = 2; u < 8; u++) tbl_write(T_UW, u, {32'(u) * 32'h0101_0101, 32'h5A5A_A5A5 ^ 32'(u)});
    records_write_plan(0, 0, N_CARRIERS);
    reg_write(A_CTRL, ctrl);
    tb_loop_settings();
    records_slot = u_timing.next_slot;
    commit_and_tick();
    records_write_plan(1, 64, n_with_b);
    commit();
    u_switch.ready_percent = 100;
    for (int s = 0; s < n_sf; s++)
      for (int c = 0; c < N_CARRIERS; c++)
        if (records_has[s % 2][c])
          u_sb.expect_burst(order_expect(c, records_bank[s % 2], records_idx[s % 2][c], records_slot + SLOT_W'(s),
                                         records_entry[s % 2][c], 4'b1111, -1, name));
  endtask

  // ticks 12,800 cycles apart; after each tick's sweep the next switch is committed
  task automatic records_drive(input int n_sf);
    int unsigned ticks;
    ticks = u_timing.n_ticks;
    fullrate_start(N_CARRIERS);
    for (int s = 1; s < n_sf; s++) fullrate_ticks.push_back(fullrate_sample_step(0, RECORDS_SAMPLES * s));
    fork
      fullrate_drive(fullrate_sample_step(0, RECORDS_SAMPLES * n_sf));
      for (int s = 1; s < n_sf - 1; s++) begin
        wait (u_timing.n_ticks >= ticks + s);
        wait_cycles(SWEEP_CYCLES);
        records_in_superframe(s);
        commit();
      end
    join
  endtask

  // one header for each of the n planned bursts, every drop of cause 2 and none lost
  task automatic records_check(input string name, input int n, ref hdr_fields_t h[$], output int n_dropped);
    logic [31:0] value;
    h.delete();
    qdata_headers(h);
    check(h.size() == n, $sformatf("%s: %0d headers, expected %0d", name, h.size(), n));
    n_dropped = 0;
    foreach (h[k]) begin
      if (h[k].status == ST_DROPPED) begin
        n_dropped++;
        check(h[k].cause == CAUSE_NO_JOB, $sformatf("%s: carrier %0d plan %0d bank %0d dropped with cause %0d", name,
                                                   h[k].carrier, h[k].plan_idx, h[k].bank, h[k].cause));
      end
      check(h[k].lost === 1'b0, $sformatf("%s: carrier %0d plan %0d bank %0d has lost set", name, h[k].carrier,
                                          h[k].plan_idx, h[k].bank));
    end
    u_apb.expect_read(A_CNT_LOST, 32'd0, '1, 1'b0, "CNT_LOST");
    u_apb.expect_read(A_CNT_CAUSE1 + 4 * (CAUSE_NO_JOB - 1), 32'(n_dropped), '1, 1'b0, "CNT_CAUSE2");
    u_apb.read(A_IRQ_STATUS, value);
    check(value[IRQ_LOST] === 1'b0, $sformatf("%s: IRQ_STATUS 0x%03h with LOST", name, value));
  endtask

  // the reproducing case: the decoder finishes about 11 of the 32 bursts of a superframe, so jobs go to
  // whichever carrier asks next and a carrier often gets none for a whole superframe
  localparam int RECORDS_SUPERFRAMES = 10;

  task automatic test_overload_records();
    hdr_fields_t h[$];
    int          n_dropped;
    int          n_far;
    logic [31:0] job_slot[N_CARRIERS];
    bit          have_job[N_CARRIERS];
    records_setup("overload_records", 32'h0000_0041, N_CARRIERS, RECORDS_SUPERFRAMES);
    records_drive(RECORDS_SUPERFRAMES);
    order_wait_headers(600_000, "overload_records");
    records_check("overload_records", N_CARRIERS * RECORDS_SUPERFRAMES, h, n_dropped);

    // drops two or more superframes after their carrier's last job, which a run must take
    n_far = 0;
    foreach (have_job[c]) have_job[c] = 1'b0;
    foreach (h[k]) begin
      if (h[k].status != ST_DROPPED) begin
        have_job[h[k].carrier] = 1'b1;
        job_slot[h[k].carrier] = h[k].slot;
      end else if (have_job[h[k].carrier] && h[k].slot - job_slot[h[k].carrier] >= 2) begin
        n_far++;
      end
    end
    check(n_far > 0, "overload_records: no burst dropped two superframes after its carrier's last job");
    order_check_free("overload_records");
    $display("  %0d headers, %0d dropped, %0d of them two or more superframes after the carrier's last job",
             h.size(), n_dropped, n_far);
  endtask

  // Plan A gives every carrier a burst and plan B only carriers 0 to 15, and the switch is stalled, so
  // the 128 jobs are gone after superframe 4. Carriers 16 to 31 then drop in superframes 6 and 8 with
  // no entry in 7. PLAN and PLAN_INDEX writes are refused in superframes 5 and 6, one of each bank, and
  // accepted in both banks once every header has been sent.
  localparam int GAPS_SUPERFRAMES = 9;
  localparam int GAPS_WITH_B = 16;
  int gaps_refused[2];

  // both words of a table entry; the entry must then read as written, or as before when refused
  task automatic gaps_attempt(input int t, input int entry, input logic [63:0] data, input logic [63:0] previous,
                              input logic refuse, input string what);
    logic [31:0] unused;
    logic [31:0] status;
    logic        err;
    logic        read_err;
    logic [63:0] now;
    int          shadow;
    u_apb.read(A_STATUS, status);
    shadow = status[ST_BANK] ? 0 : 1;
    u_apb.access(1'b1, table_addr(t, entry, 1), data[63:32], 4'hf, u_apb.prot, unused, err);
    u_apb.access(1'b1, table_addr(t, entry, 0), data[31:0], 4'hf, u_apb.prot, unused, err);
    check(err === refuse, $sformatf("overload_gaps: %s, table %0d entry %0d of bank %0d: slverr %b, expected %b (%0d cause-2 headers counted waiting)",
                                    what, t, entry, shadow, err, refuse, u_sb.no_job_waiting));
    if (err === 1'b1) gaps_refused[shadow]++;
    tbl_read(t, entry, now, read_err);
    check(read_err === 1'b0 && (now & TABLE_MASK[t]) === ((refuse ? previous : data) & TABLE_MASK[t]),
          $sformatf("overload_gaps: %s, table %0d entry %0d of bank %0d reads 0x%016h, expected 0x%016h", what, t,
                    entry, shadow, now & TABLE_MASK[t], (refuse ? previous : data) & TABLE_MASK[t]));
  endtask

  // a write to carrier 0's entry and to carrier 16's index in the shadow bank, while dropped headers wait
  task automatic records_in_superframe(input int s);
    int p;
    if (test_name != "overload_gaps" || (s != 5 && s != 6)) return;
    p = (s + 1) % 2;
    check(u_sb.no_job_waiting > 0, $sformatf("overload_gaps: no cause-2 header waits in superframe %0d", s));
    gaps_attempt(T_PLAN, records_idx[p][0], records_entry[p][0] ^ (64'h3 << 46), records_entry[p][0], 1'b1,
                 $sformatf("plan %s entry in superframe %0d", p ? "B" : "A", s));
    gaps_attempt(T_PLAN_INDEX, 16, {47'h0, 9'd1, 8'd200},
                 records_has[p][16] ? {47'h0, 9'd1, 8'(records_idx[p][16])} : 64'h0, 1'b1,
                 $sformatf("plan %s index in superframe %0d", p ? "B" : "A", s));
  endtask

  task automatic test_overload_gaps();
    hdr_fields_t h[$];
    int          n_dropped;
    int          n_gaps;
    int          state[N_CARRIERS];
    gaps_refused = '{0, 0};
    records_setup("overload_gaps", 32'h0000_0013, GAPS_WITH_B, GAPS_SUPERFRAMES);
    u_switch.stall = 1'b1;
    records_drive(GAPS_SUPERFRAMES);
    u_switch.stall = 1'b0;
    order_wait_headers(400_000, "overload_gaps");
    records_check("overload_gaps", N_CARRIERS * 5 + GAPS_WITH_B * 4, h, n_dropped);
    check(gaps_refused[0] == 2 && gaps_refused[1] == 2,
          $sformatf("overload_gaps: %0d writes refused in bank 0 and %0d in bank 1, expected 2 and 2",
                    gaps_refused[0], gaps_refused[1]));

    // carriers without an entry in plan B whose drops of superframes 6 and 8 follow each other
    n_gaps = 0;
    foreach (state[c]) state[c] = 0;
    foreach (h[k]) begin
      int c;
      int s;
      c = int'(h[k].carrier);
      s = int'(h[k].slot - records_slot);
      if (c < GAPS_WITH_B) continue;
      if (h[k].status == ST_DROPPED && s == 6) state[c] = 1;
      else if (h[k].status == ST_DROPPED && s == 8 && state[c] == 1) n_gaps++;
      else state[c] = 0;
    end
    check(n_gaps > 0, "overload_gaps: no carrier dropped in superframes 6 and 8 without an entry between");

    // with every header sent both banks take writes: the shadow one here, the other after a switch to an
    // empty plan
    check(u_sb.no_job_waiting == 0, $sformatf("overload_gaps: %0d cause-2 headers counted waiting at the end",
                                              u_sb.no_job_waiting));
    gaps_attempt(T_PLAN, 250, records_entry[1][0], 64'h0, 1'b0, "plan B entry after the headers");
    for (int c = 0; c < N_CARRIERS; c++)
      gaps_attempt(T_PLAN_INDEX, c, 64'h0, 64'h0, 1'b0, "empty plan index after the headers");
    commit_and_tick();
    wait_cycles(SWEEP_CYCLES);
    gaps_attempt(T_PLAN, 251, records_entry[0][0], 64'h0, 1'b0, "plan A entry after the headers");
    gaps_attempt(T_PLAN_INDEX, 0, {47'h0, 9'd1, 8'd251}, 64'h0, 1'b0, "plan A index after the headers");
    wait_cycles(2000);
    order_check_free("overload_gaps");
    $display("  %0d headers, %0d dropped, %0d carriers with drops on both sides of a superframe without an entry",
             h.size(), n_dropped, n_gaps);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "overload_records") begin
      test_claimed = 1'b1;
      test_overload_records();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "overload_gaps") begin
      test_claimed = 1'b1;
      test_overload_gaps();
      test_done = 1'b1;
    end
  end
