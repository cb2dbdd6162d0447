  // memory errors in symbol chain links, which carrier recovery reads

  // symbol chain links as timing recovery writes them at the buffer port
  int     symlink_next[N_PAGES];

  // plan entry of each granted job
  int     symlink_job_carrier[N_JOBS];
  int     symlink_job_plan[N_JOBS];

  // each symbol chain as written when timing recovery's result for it passes, head to tail
  int     symlink_chain_job[$];
  int     symlink_chain_start[$];
  int     symlink_chain_len[$];
  int     symlink_chain_pages[$];

  always @(posedge clk) begin
    job_req_t request;
    job_rsp_t response;
    tr_rsp_t  result;
    request  = u_dut.job_req;
    response = u_dut.job_rsp;
    result   = u_dut.tr_rsp;

    if (u_dut.tr_link_wr.valid === 1'b1) symlink_next[int'(u_dut.tr_link_wr.page)] = int'(u_dut.tr_link_wr.next);

    if (request.valid === 1'b1 && response.gnt === 1'b1) begin
      symlink_job_carrier[int'(response.job)] = int'(request.carrier);
      symlink_job_plan[int'(response.job)]    = int'(request.plan_idx);
    end

    if (result.valid === 1'b1 && result.ctrl === 1'b0) begin
      int p;
      symlink_chain_job.push_back(int'(result.job));
      symlink_chain_start.push_back(symlink_chain_pages.size());
      p = int'(result.head);
      for (int k = 0; k < N_PAGES; k++) begin
        symlink_chain_pages.push_back(p);
        if (p == int'(result.tail)) break;
        p = symlink_next[p];
      end
      symlink_chain_len.push_back(symlink_chain_pages.size() - symlink_chain_start[$]);
    end
  end

  // the latest symbol chain of a job, or -1
  function automatic int symlink_chain_of(input int job);
    for (int c = symlink_chain_job.size() - 1; c >= 0; c--) if (symlink_chain_job[c] == job) return c;
    return -1;
  endfunction

  // the next burst offered to carrier recovery and its chain; no link of it has been read yet
  task automatic symlink_wait_offer(input int carrier, input int plan, input longint limit, output int job,
                                    output int chain);
    longint start;
    start = cycle;
    job   = -1;
    chain = -1;
    forever begin
      @(posedge clk);
      if (cycle - start > limit) return;
      if (u_dut.cr_job.valid !== 1'b1) continue;
      job = int'(u_dut.cr_job.job);
      if (carrier >= 0 && (symlink_job_carrier[job] != carrier || symlink_job_plan[job] != plan)) continue;
      chain = symlink_chain_of(job);
      check(chain >= 0 && symlink_chain_pages[symlink_chain_start[chain]] == int'(u_dut.cr_job.head),
            $sformatf("job %0d offered to carrier recovery with head %0d, not the head of its chain as written",
                      job, u_dut.cr_job.head));
      @(negedge clk);
      return;
    end
  endtask

  // the link ram array and word holding a page's link in one of its two columns
  function automatic void symlink_locate(input int page, input int column, output int array, output int word);
    array = -1;
    word  = page % 512;
    foreach (fault_arrays[a])
      if (has_text(fault_arrays[a].path, $sformatf("g_row[%0d]", page / 512)) &&
          has_text(fault_arrays[a].path, $sformatf("g_col[%0d]", column)))
        array = a;
  endfunction

  // a random page of the chain that has a successor, so carrier recovery reads its link
  function automatic int symlink_pick(input int chain, output int index);
    index = $urandom_range(symlink_chain_len[chain] - 2);
    return symlink_chain_pages[symlink_chain_start[chain]+index];
  endfunction

  // expectations of the spec for a link error: no header flag and no drop
  function automatic void symlink_expect_clean();
    for (int c = 0; c < N_CARRIERS; c++)
      foreach (u_sb.exp_q[c][k]) begin
        u_sb.exp_q[c][k].sbe = 0;
        u_sb.exp_q[c][k].dbe = 0;
      end
  endfunction

  // single-bit errors in symbol chain links, one burst at a time
  task automatic test_symlink_sbe(input int n_wanted);
    hdr_fields_t h[$];
    int          err_records;
    int          n_flagged;
    int          planted_jobs[$];
    logic [31:0] sbe;
    logic [31:0] irq_status;
    int unsigned seed;
    watchdog_limit = 3_000_000;
    if (!$value$plusargs("fault_seed=%d", seed)) seed = 32'h5be0_0011;
    void'($urandom(seed));
    fault_planted = 0;
    fault_counted = 0;
    fault_lost    = 0;
    u_sb.unit_compare = 1'b1;
    fork
      fault_traffic("multi_carrier", 0, 1'b0);
      begin
        fault_note_tick();
        u_sb.model_mem_flags = 1'b1;
        symlink_expect_clean();
        fault_select("link");
        for (int n = 0; n < n_wanted + 4 && fault_counted < n_wanted && u_sb.outstanding() > 0; n++) begin
          int          job;
          int          chain;
          int          index;
          int          page;
          int          array;
          int          word;
          bit          counted;
          bit          again;
          logic [31:0] count0;
          u_apb.read(A_CNT_SBE, count0);
          do begin
            symlink_wait_offer(-1, -1, 400_000, job, chain);
            again = 1'b0;
            foreach (planted_jobs[k]) if (planted_jobs[k] == job) again = 1'b1;
          end while (again && chain >= 0);
          if (chain < 0 || symlink_chain_len[chain] < 2) continue;
          planted_jobs.push_back(job);
          page = symlink_pick(chain, index);
          symlink_locate(page, $urandom_range(1), array, word);
          fault_flip(array, word, 1, 0, fault_arrays[array].bits - 1);
          $display("  link of page %0d, page %0d of %0d in the symbol chain of job %0d (carrier %0d plan %0d)", page,
                   index, symlink_chain_len[chain], job, symlink_job_carrier[job], symlink_job_plan[job]);
          fault_planted++;
          fault_await(A_CNT_SBE, count0, array, word, 150_000, counted);
          if (counted) fault_counted++;
          else fault_lost++;
        end
        fault_injecting = 1'b0;
      end
    join
    order_check_free("symlink");

    fault_headers(h, err_records);
    n_flagged = 0;
    foreach (h[k]) n_flagged += int'(h[k].sbe) + int'(h[k].dbe);
    u_apb.read(A_CNT_SBE, sbe);
    u_apb.read(A_IRQ_STATUS, irq_status);
    u_apb.expect_read(A_CNT_DBE, 32'h0, '1, 1'b0, "CNT_DBE after single-bit errors");
    u_apb.expect_read(A_CNT_FATAL, 32'h0, '1, 1'b0, "CNT_FATAL after single-bit errors");
    u_apb.expect_read(A_CNT_DROPPED, 32'h0, '1, 1'b0, "CNT_DROPPED after single-bit errors");
    check(fault_counted == n_wanted, $sformatf("%0d of %0d single-bit errors were read (%0d planted, %0d not read)",
                                               fault_counted, n_wanted, fault_planted, fault_lost));
    check(sbe == 32'(fault_counted), $sformatf("CNT_SBE %0d after %0d errors, each in a link read once", sbe,
                                               fault_counted));
    check(irq_status[IRQ_SBE] === 1'b1, $sformatf("IRQ_STATUS 0x%03h without SBE", irq_status));
    check(n_flagged == 0, $sformatf("%0d headers with sbe or dbe after link errors", n_flagged));
    check(err_records == 0, $sformatf("%0d records with the TUSER error bit", err_records));
    check(h.size() == plan_list.size() && u_sb.n_model_matched == u_sb.n_headers,
          $sformatf("%0d headers for %0d planned bursts, %0d equal to the C model's", h.size(), plan_list.size(),
                    u_sb.n_model_matched));
    $display("  symlink: %0d planted, %0d read, %0d not read; CNT_SBE %0d, %0d flagged headers", fault_planted,
             fault_counted, fault_lost, sbe, n_flagged);
  endtask

  // one double-bit error in a symbol chain link of the last burst of a random carrier
  task automatic test_symlink_dbe();
    hdr_fields_t h[$];
    int          err_records;
    int          chain;
    int          index;
    int          victim;
    int          job;
    int          carrier;
    int          plan;
    int          broken;
    int          n_victim;
    int          n_dropped;
    int          n_others;
    int          owned;
    int          lost;
    logic [31:0] dbe;
    logic [31:0] fatal;
    logic [31:0] dropped;
    logic [31:0] cause6;
    logic [31:0] decoded;
    logic [31:0] irq_status;
    int unsigned seed;
    watchdog_limit = 3_000_000;
    if (!$value$plusargs("fault_seed=%d", seed)) seed = 32'hdbe0_0011;
    void'($urandom(seed));
    fault_planted = 0;
    fault_counted = 0;
    fault_lost    = 0;
    chain         = -1;
    index         = -1;
    job           = -1;
    broken        = -1;
    fork
      fault_traffic("multi_carrier", 0, 1'b0);
      begin
        int          array;
        int          word;
        bit          counted;
        logic [31:0] count0;
        fault_note_tick();
        u_sb.model_mem_flags = 1'b1;
        symlink_expect_clean();
        fault_select("link");
        victim  = fault_last_burst(plan_list[$urandom_range(plan_list.size() - 1)].carrier);
        carrier = plan_list[victim].carrier;
        plan    = plan_list[victim].plan_idx;
        foreach (u_sb.exp_q[carrier][k])
          if (u_sb.exp_q[carrier][k].plan_idx == plan) begin
            u_sb.exp_q[carrier][k].status_ok = 4'b1000;
            u_sb.exp_q[carrier][k].cause     = int'(CAUSE_CTRL_MEM);
            u_sb.exp_q[carrier][k].dbe       = 1;
          end
        u_apb.read(A_CNT_DBE, count0);
        symlink_wait_offer(carrier, plan, 1_500_000, job, chain);
        check(chain >= 0 && symlink_chain_len[chain] >= 2,
              $sformatf("carrier %0d plan %0d reached carrier recovery without a chain of two pages", carrier, plan));
        if (chain >= 0 && symlink_chain_len[chain] >= 2) begin
          broken = symlink_pick(chain, index);
          symlink_locate(broken, $urandom_range(1), array, word);
          fault_flip(array, word, 2, 0, fault_arrays[array].bits - 1);
          fault_planted++;
          $display("  link of page %0d broken, page %0d of %0d in the symbol chain of job %0d (carrier %0d plan %0d)",
                   broken, index, symlink_chain_len[chain], job, carrier, plan);
          fault_await(A_CNT_DBE, count0, array, word, 150_000, counted);
          if (counted) fault_counted++;
          else fault_lost++;
        end
        fault_injecting = 1'b0;
      end
    join

    fault_headers(h, err_records);
    n_victim  = 0;
    n_dropped = 0;
    foreach (h[k]) begin
      if (h[k].status == ST_DROPPED) n_dropped++;
      if (int'(h[k].carrier) == carrier && int'(h[k].plan_idx) == plan && h[k].bank == 1'b0) begin
        n_victim++;
        check(h[k].status == ST_DROPPED && h[k].cause == CAUSE_CTRL_MEM && h[k].dbe === 1'b1,
              $sformatf("victim header status %0d cause %0d dbe %b, expected dropped, 6 and 1", h[k].status,
                        h[k].cause, h[k].dbe));
        check(h[k].payload_bytes == 0 && h[k].iterations == 0 && !h[k].crc_ok,
              $sformatf("victim header with %0d payload bytes, %0d iterations, crc_ok %b", h[k].payload_bytes,
                        h[k].iterations, h[k].crc_ok));
        check(h[k].timing_offset == 0 && h[k].freq_offset == 0 && h[k].esn0 == 0,
              $sformatf("victim header timing %0d freq %0d esn0 %0d, a dropped record carries zero",
                        $signed(h[k].timing_offset), $signed(h[k].freq_offset), $signed(h[k].esn0)));
      end
    end
    n_others = h.size() - n_victim;
    u_apb.read(A_CNT_DBE, dbe);
    u_apb.read(A_CNT_FATAL, fatal);
    u_apb.read(A_CNT_DROPPED, dropped);
    u_apb.read(A_CNT_CAUSE1 + 16'(4 * (int'(CAUSE_CTRL_MEM) - 1)), cause6);
    u_apb.read(A_CNT_DECODED, decoded);
    u_apb.read(A_IRQ_STATUS, irq_status);
    check(fault_counted == 1, $sformatf("the double-bit error was not read (%0d planted)", fault_planted));
    check(n_victim == 1, $sformatf("%0d headers for the victim, expected one", n_victim));
    check(h.size() == plan_list.size(), $sformatf("%0d headers for %0d planned bursts", h.size(),
                                                  plan_list.size()));
    check(n_dropped == 1 && dropped == 1 && cause6 == 1,
          $sformatf("%0d dropped headers, CNT_DROPPED %0d, CNT_CAUSE6 %0d, expected 1, 1 and 1", n_dropped,
                    dropped, cause6));
    check(decoded == 32'(n_others), $sformatf("CNT_DECODED %0d, expected %0d", decoded, n_others));
    check(dbe == 1 && fatal == 1, $sformatf("CNT_DBE %0d CNT_FATAL %0d, expected 1 and 1", dbe, fatal));
    check(irq_status[IRQ_DBE] === 1'b1 && irq_status[IRQ_FATAL] === 1'b1,
          $sformatf("IRQ_STATUS 0x%03h without DBE and FATAL", irq_status));
    check(err_records == 0, $sformatf("%0d records with the TUSER error bit", err_records));
    check(u_sb.n_model_matched == u_sb.n_headers,
          $sformatf("%0d of %0d records equal to the C model's", u_sb.n_model_matched, u_sb.n_headers));

    // the pages carrier recovery had not left when it met the link are given back by the
    // reclaim walk once the buffer is idle, so every page is free at the end
    wait_cycles(4000);
    owned = 0;
    lost  = 0;
    for (int p = 0; p < N_PAGES; p++) begin
      if (u_dut.u_burst_buffer.u_page_alloc.page_state[p] == 2) owned++;
      if (u_dut.u_burst_buffer.u_page_alloc.page_state[p] == 3) lost++;
    end
    check(owned == 0 && lost == 0,
          $sformatf("%0d pages owned and %0d lost after the walk, expected 0 and 0", owned, lost));
    check(int'(u_dut.u_burst_buffer.u_job_manager.unused_fj_count) == N_JOBS,
          $sformatf("%0d free jobs at the end, expected %0d", u_dut.u_burst_buffer.u_job_manager.unused_fj_count,
                    N_JOBS));
    $display("  symlink: CNT_DBE %0d CNT_FATAL %0d CNT_DROPPED %0d CNT_DECODED %0d, %0d pages owned at the end",
             dbe, fatal, dropped, decoded, owned);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "sbe_symlink") begin
      test_claimed = 1'b1;
      test_symlink_sbe(4);
      test_done = 1'b1;
    end
    if (test_name == "dbe_symlink") begin
      test_claimed = 1'b1;
      test_symlink_dbe();
      test_done = 1'b1;
    end
  end
