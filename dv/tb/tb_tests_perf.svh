  typedef struct {
    int engaged;
    int bin;
    int status;
    int step;
    int truth;
    int group;
  } perf_expect_t;

  perf_expect_t perf_expect[$];

  // header fields by plan index, as the switch takes them
  int          perf_toff[int];
  int          perf_status[int];
  int          perf_notch[int];
  logic [AXO_W-1:0] perf_hbeat[HDR_BEATS];
  int          perf_hcount = 0;
  int          perf_n_headers = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && sw_tvalid === 1'b1 && sw_tready === 1'b1 && sw_tuser[0] === 1'b1) begin
      perf_hbeat[perf_hcount] = sw_tdata;
      if (perf_hcount == HDR_BEATS - 1) begin
        perf_toff[int'(perf_hbeat[0][15:8])]   = int'($signed(perf_hbeat[2][15:0]));
        perf_status[int'(perf_hbeat[0][15:8])] = int'(perf_hbeat[0][26:24]);
        perf_notch[int'(perf_hbeat[0][15:8])]  = int'(perf_hbeat[3][8:0]);
        perf_n_headers++;
        perf_hcount = 0;
      end else begin
        perf_hcount++;
      end
    end
  end

  // page accounting mirrored from the buffer's grants, links and frees
  int     perf_next_page[N_PAGES];
  int     perf_pages;
  int     perf_pages_peak;
  int     perf_jobs;
  int     perf_jobs_peak;
  longint perf_dec_busy;
  longint perf_window_start;
  longint perf_window_end;
  int     perf_engage_events;
  bit     perf_on = 1'b0;
  bit     perf_broken = 1'b0;

  function automatic int perf_chain_pages(input logic [PAGE_W-1:0] head, input logic [PAGE_W-1:0] tail);
    int page;
    int n;
    page = int'(head);
    n    = 1;
    while (page != int'(tail) && n <= N_PAGES) begin
      page = perf_next_page[page];
      n++;
    end
    if (n > N_PAGES) perf_broken = 1'b1;
    return n;
  endfunction

  always @(posedge clk) begin
    if (perf_on && rst_n === 1'b1) begin
      if (u_dut.fe_link_wr.valid) perf_next_page[u_dut.fe_link_wr.page] = int'(u_dut.fe_link_wr.next);
      if (u_dut.tr_link_wr.valid) perf_next_page[u_dut.tr_link_wr.page] = int'(u_dut.tr_link_wr.next);
      if (u_dut.fe_page_gnt) perf_pages++;
      if (u_dut.tr_page_gnt) perf_pages++;
      if (u_dut.fe_chain_free.valid)
        perf_pages -= perf_chain_pages(u_dut.fe_chain_free.head, u_dut.fe_chain_free.tail);
      if (u_dut.tr_page_free.valid)
        perf_pages -= perf_chain_pages(u_dut.tr_page_free.head, u_dut.tr_page_free.tail);
      if (u_dut.cr_page_free.valid)
        perf_pages -= perf_chain_pages(u_dut.cr_page_free.head, u_dut.cr_page_free.tail);
      if (u_dut.u_burst_buffer.job_chain_free.valid)
        perf_pages -= perf_chain_pages(u_dut.u_burst_buffer.job_chain_free.head,
                                       u_dut.u_burst_buffer.job_chain_free.tail);
      if (perf_pages < 0) perf_broken = 1'b1;
      if (perf_pages > perf_pages_peak) perf_pages_peak = perf_pages;

      // a job is in use from its grant until its header has left
      if (u_dut.job_rsp.gnt) perf_jobs++;
      if (perf_jobs - perf_n_headers > perf_jobs_peak) perf_jobs_peak = perf_jobs - perf_n_headers;

      if (u_dut.u_tpc_decoder.u_ctrl.busy_q) perf_dec_busy++;

      if (u_dut.s5_notch.engage_event) perf_engage_events++;
    end
  end

  task automatic perf_reset_counters();
    foreach (perf_next_page[k]) perf_next_page[k] = k;
    perf_pages         = 0;
    perf_pages_peak    = 0;
    perf_jobs          = 0;
    perf_jobs_peak     = 0;
    perf_dec_busy      = 0;
    perf_engage_events = 0;
    perf_n_headers     = 0;
    perf_broken        = 1'b0;
    perf_toff.delete();
    perf_status.delete();
    perf_notch.delete();
  endtask

  task automatic load_expect(input string file_name, output bit ok);
    int fd;
    perf_expect_t x;
    ok = 1'b0;
    perf_expect.delete();
    fd = $fopen(file_name, "r");
    if (fd == 0) begin
      error($sformatf("cannot open %s", file_name));
      return;
    end
    while ($fscanf(fd, "%d %d %d %d %d %d", x.engaged, x.bin, x.status, x.step, x.truth, x.group) == 6)
      perf_expect.push_back(x);
    $fclose(fd);
    ok = (perf_expect.size() == plan_list.size());
    if (!ok) error($sformatf("%0d expectations for %0d planned bursts", perf_expect.size(), plan_list.size()));
  endtask

  // bias table as the floating-point model wrote it, entry by entry
  task automatic load_bias_table(input string root);
    int     fd;
    int     n;
    string  line;
    longint value;
    fd = $fopen({root, "/dv/tests/cases/bias_table.hex"}, "r");
    if (fd == 0) begin
      error("cannot open the bias table");
      return;
    end
    n = 0;
    while ($fgets(line, fd) > 0) begin
      if (line.substr(0, 1) == "//") continue;
      void'($sscanf(line, "%h", value));
      tbl_write(T_BIAS, n, {18'h0, value[45:0]});
      n++;
    end
    $fclose(fd);
    check(n == 128, $sformatf("bias table has %0d entries", n));
  endtask

  // one case of the terminal model through the block, every burst checked against its expectation
  // ctrl sets the decoder's iterations and early stop; the timing loop shifts default to their
  // reset values (3 and 13), and +tr_kp= and +tr_ki= override them; the pair of the averaging window
  // (kp2, ki2, +tr_kp2=, +tr_ki2=) follows the first pair unless given
  task automatic perf_traffic(input string name, input int ready_percent, input longint limit,
                              input bit load_bias, input logic [31:0] ctrl = CTRL_RUN,
                              input int kp = 3, input int kp2 = -1, input int ki2 = -1);
    string    root;
    string    dir;
    string    cmd;
    bit       ok;
    longint   n_lines;
    longint   start;
    exp_burst e;
    logic [SLOT_W-1:0] slot;
    int       n_sent;
    int       n_decode;
    int       tr_kp;
    int       tr_ki;
    int       tr_kp2;
    int       tr_ki2;
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    u_sb.model_compare = 1'b1;
    u_sb.unit_compare = 1'b1;
    u_sb.model_max_resource_drops = 0;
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
    load_expect({dir, "/expect.txt"}, ok);
    if (!ok) return;
    if (load_bias) load_bias_table(root);

    program_plan();
    for (int c = 0; c < N_CARRIERS; c++) tbl_write(T_PLAN_INDEX, c, 64'h0);
    reg_write(A_CTRL, ctrl);
    tb_loop_settings();

    tr_kp = kp;
    tr_ki = 13;
    void'($value$plusargs("tr_kp=%d", tr_kp));
    void'($value$plusargs("tr_ki=%d", tr_ki));
    tr_kp2 = kp2 < 0 ? tr_kp : kp2;
    tr_ki2 = ki2 < 0 ? tr_ki : ki2;
    void'($value$plusargs("tr_kp2=%d", tr_kp2));
    void'($value$plusargs("tr_ki2=%d", tr_ki2));
    reg_write(A_LOOP, {4'h0, 4'(tr_ki2), 4'(tr_kp2), 4'd11, 4'd5, 4'(tr_ki), 4'(tr_kp), 4'd6});
    $display("  timing loop shifts kp %0d ki %0d, window kp %0d ki %0d, ctrl 0x%08h", tr_kp, tr_ki, tr_kp2, tr_ki2,
             ctrl);
    commit_and_tick();
    program_plan();
    commit();

    slot = u_timing.next_slot;
    n_sent = 0;
    n_decode = 0;
    foreach (plan_list[k]) begin
      e = new();
      e.carrier        = plan_list[k].carrier;
      e.bank           = 0;
      e.plan_idx       = plan_list[k].plan_idx;
      e.slot           = slot;
      e.modulation     = plan_list[k].modulation;
      e.code           = plan_list[k].code;
      e.uw             = plan_list[k].uw;
      e.status_ok      = perf_expect[k].status[3:0];
      e.have_payload   = 1'b1;
      e.payload        = plan_list[k].payload;
      e.notch0_engaged = perf_expect[k].engaged;
      e.notch0_bin     = perf_expect[k].bin;
      e.step           = perf_expect[k].step;
      e.name           = name;
      n_sent++;
      if (perf_expect[k].status == 1) n_decode++;
      u_sb.expect_burst(e);
    end

    perf_reset_counters();
    perf_on = 1'b1;
    u_switch.ready_percent = ready_percent;
    perf_window_start = cycle;
    u_chan.play_file({dir, "/beats.hex"}, n_lines);
    check(n_lines > 0, "empty beat file");
    check(u_chan.n_spacing_sent == 0, "beat file breaks the spacing rule");

    start = cycle;
    while (u_sb.outstanding() > 0 && cycle - start < limit) wait_cycles(100);
    perf_window_end = cycle;
    wait_cycles(2000);
    perf_on = 1'b0;
    check(!perf_broken, "page accounting lost track of a chain");
    u_apb.expect_read(A_CNT_SPACING, 32'h0, '1, 1'b0, "no spacing drop");
    u_apb.expect_read(A_CNT_DROPPED, 32'h0, '1, 1'b0, "no dropped burst");
    u_apb.expect_read(A_CNT_CAUSE1, 32'h0, '1, 1'b0, "no buffer-full drop");
    check(u_sb.n_payload_ok >= n_decode, $sformatf("%0d payloads correct, %0d bursts must decode",
                                                   u_sb.n_payload_ok, n_decode));
    $display("  %0d headers, %0d payloads checked, %0d matched, %0d must decode", u_sb.n_headers,
             u_sb.n_payload_checked, u_sb.n_payload_ok, n_decode);
  endtask

  task automatic test_throughput();
    real busy;
    // four full iterations, early stop off
    perf_traffic("throughput", 60, 1_500_000, 1'b0, 32'h0000_0041, 3);
    busy = real'(perf_dec_busy) / real'(perf_window_end - perf_window_start);
    check(perf_n_headers == 200, $sformatf("%0d headers for 200 bursts", perf_n_headers));
    $display("  throughput: %0d bursts, %0d cycles from the first beat to the last header", perf_n_headers,
             perf_window_end - perf_window_start);
    $display("  throughput: peak buffer pages %0d of %0d, peak jobs in use %0d of %0d, decoder busy %.3f",
             perf_pages_peak, N_PAGES, perf_jobs_peak, N_JOBS, busy);
    hang_expect_peaks("throughput", "");
  endtask

  // mean of reported minus true offset per interferer frequency, target 1 % of a symbol
  task automatic test_timing_bias(input string name, input real freqs[2]);
    real target;
    real sum;
    real sum2;
    real mean;
    real sd;
    real se;
    int  n;
    int  idx;
    target = 0.01;
    perf_traffic(name, 100, 600_000, 1'b1);
    for (int g = 0; g < 2; g++) begin
      sum = 0.0;
      sum2 = 0.0;
      n = 0;
      foreach (plan_list[k]) begin
        idx = plan_list[k].plan_idx;
        if (perf_expect[k].group != g || !perf_toff.exists(idx)) continue;
        if (perf_status[idx] != ST_DECODED && perf_status[idx] != ST_CRC_FAIL) continue;
        sum += real'(perf_toff[idx] - perf_expect[k].truth) / 4096.0;
        sum2 += (real'(perf_toff[idx] - perf_expect[k].truth) / 4096.0) ** 2;
        n++;
      end
      if (n < 2) begin
        error($sformatf("interferer at %.2f: %0d bursts with a timing offset", freqs[g], n));
        continue;
      end
      mean = sum / n;
      sd   = ((sum2 - n * mean * mean) / (n - 1)) ** 0.5;
      se   = sd / (real'(n) ** 0.5);
      $display("  timing bias: interferer at %.2f cycle per sample, %0d bursts, mean %.5f symbol, rms spread %.5f, standard error %.5f",
               freqs[g], n, mean, sd, se);
      check(n >= 100, $sformatf("interferer at %.2f: %0d bursts, 100 needed", freqs[g], n));
      check(mean < target && mean > -target,
            $sformatf("interferer at %.2f: timing bias %.5f symbol, target under %.2f", freqs[g], mean, target));
      check(se < target / 3.0,
            $sformatf("interferer at %.2f: standard error %.5f symbol is not well below the target", freqs[g], se));
    end
  endtask

  initial begin
    wait (test_started);
    if (test_name == "throughput") begin
      test_claimed = 1'b1;
      test_throughput();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "timing_bias_a") begin
      test_claimed = 1'b1;
      test_timing_bias("timing_bias_a", '{0.0, 0.1});
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "timing_bias_b") begin
      test_claimed = 1'b1;
      test_timing_bias("timing_bias_b", '{-0.17, 0.24});
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "timing_bias_c") begin
      test_claimed = 1'b1;
      test_timing_bias("timing_bias_c", '{-0.31, 0.4});
      test_done = 1'b1;
    end
  end

  // timing loop with the window pair at kp 2 ki 10 against the first pair's 3 and 13, against the C model
  initial begin
    wait (test_started);
    if (test_name == "timing_loop2") begin
      test_claimed = 1'b1;
      perf_traffic("timing_loop2", 100, 600_000, 1'b1, CTRL_RUN, 3, 2, 10);
      test_done = 1'b1;
    end
  end

  // bursts whose UW peak lies at either end of the correlator's offsets, against the C model
  initial begin
    wait (test_started);
    if (test_name == "uw_edge_offsets") begin
      test_claimed = 1'b1;
      perf_traffic("uw_edge_offsets", 100, 600_000, 1'b1);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "notch_center") begin
      test_claimed = 1'b1;
      perf_traffic("notch_center", 60, 300_000, 1'b1);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "notch_clean") begin
      test_claimed = 1'b1;
      perf_traffic("notch_clean", 60, 400_000, 1'b1);
      check(perf_n_headers == 112, $sformatf("%0d headers for 112 bursts", perf_n_headers));
      check(perf_engage_events == 0, $sformatf("%0d notch engagements on clean carriers", perf_engage_events));
      $display("  notch engagements on clean carriers: %0d", perf_engage_events);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "notch_chirp") begin
      test_claimed = 1'b1;
      perf_traffic("notch_chirp", 60, 300_000, 1'b1);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "notch_cw_edge") begin
      test_claimed = 1'b1;
      perf_traffic("notch_cw_edge", 60, 300_000, 1'b1);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "notch_cw_switch") begin
      test_claimed = 1'b1;
      perf_traffic("notch_cw_switch", 60, 300_000, 1'b1);
      test_done = 1'b1;
    end
  end
