  // UW places given back when the job that holds them is freed

  localparam int UWPLACE_SWITCH_SAMPLE = 1000;
  localparam int UWPLACE_RETURN_SAMPLE = 6000;
  localparam int UWPLACE_CAUSE_DISABLED = 7;
  localparam int UWPLACE_CAUSE_STALLED = 11;

  // cycle of the tick that opens a superframe at the given sample of every carrier
  task automatic uwplace_tick_at(input longint first_tick, input int sample);
    while (u_timing.cycle + 1 < first_tick + 8 * sample + 12) @(posedge clk);
    u_timing.tick();
    wait_cycles(1);
  endtask

  // bursts of uw 0 to 3 taken and then ended without a carrier result, two by a switch that disables their
  // carriers and two by the timing watchdog after a lost detection result; that switch gives every uw new
  // symbols and the next brings the old ones back, so the held places are superseded, and the same bursts
  // sent again must decode
  task automatic test_uw_place_free();
    string       root;
    string       cmd;
    string       line;
    string       kind;
    int          fd;
    int          idx;
    bit          ok;
    longint      n_lines;
    longint      first_tick;
    int unsigned ticks;
    int          lost_job[2];
    int          lost_carrier[2];
    int          carriers[4];
    bit          cut[N_CARRIERS];
    logic [127:0] uw_bits[4];
    logic [127:0] bits;
    logic [SLOT_W-1:0] slot_first;
    logic [SLOT_W-1:0] slot_return;
    logic [63:0] entry_saved;
    logic [63:0] key_saved;
    logic [31:0] data;
    plan_burst_t first[$];
    plan_burst_t again[$];
    exp_burst    e;
    int          n_cut;
    int          n_stalled;
    int          n_decoded;

    carriers = '{3, 10, 17, 24};
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    u_sb.model_compare = 1'b1;
    u_sb.model_max_resource_drops = 0;
    if (u_sb.model_mem_flags) u_sb.unit_compare = 1'b1;
    if (!$value$plusargs("root=%s", root)) root = "../..";
    cmd = $sformatf("python3 %s/dv/tests/cases/settings_cases.py --out %s uw_place_free > uw_place_free.log 2>&1",
                    root, case_dir);
    if ($system(cmd) != 0) begin
      error($sformatf("case generator failed: %s", cmd));
      return;
    end
    reset_and_init();
    find_memories();

    // plan of the first superframe, and the bursts sent again in the third
    load_plan({case_dir, "/uw_place_free/plan.txt"}, ok);
    if (!ok) begin
      error("plan file incomplete");
      return;
    end
    foreach (plan_list[k]) begin
      if (plan_list[k].start < UWPLACE_SWITCH_SAMPLE) begin
        plan_list[k].plan_idx = first.size();
        first.push_back(plan_list[k]);
      end else begin
        again.push_back(plan_list[k]);
      end
    end
    plan_list = first;
    check(first.size() == 4 && again.size() == 4,
          $sformatf("%0d and %0d bursts in the case, expected 4 and 4", first.size(), again.size()));

    fd = $fopen({case_dir, "/uw_place_free/plan.txt"}, "r");
    while (fd != 0 && $fgets(line, fd) > 0) begin
      void'($sscanf(line, "%s", kind));
      if (kind == "uw") begin
        void'($sscanf(line, "uw %d %h", idx, bits));
        uw_bits[idx] = bits;
      end
    end
    if (fd != 0) $fclose(fd);

    program_plan();
    for (int c = 0; c < N_CARRIERS; c++) tbl_write(T_PLAN_INDEX, c, 64'h0);
    reg_write(A_CTRL, CTRL_RUN);
    tb_loop_settings();
    commit_and_tick();
    program_plan();
    commit();
    slot_first = u_timing.next_slot;

    // the first bursts end however the run takes them; the checks below name each ending
    foreach (first[k]) begin
      e = new();
      e.carrier    = first[k].carrier;
      e.bank       = 0;
      e.plan_idx   = first[k].plan_idx;
      e.slot       = slot_first;
      e.modulation = first[k].modulation;
      e.code       = first[k].code;
      e.uw         = first[k].uw;
      e.status_ok  = 4'b1111;
      e.cause      = -1;
      e.dbe        = -1;
      e.name       = "uw_place_free first";
      u_sb.expect_burst(e);
    end
    settings_headers.delete();
    settings_watch = 1'b1;

    u_switch.ready_percent = 100;
    ticks = u_timing.n_ticks;
    lost_job = '{-1, -1};
    fork
      u_chan.play_file({case_dir, "/uw_place_free/beats.hex"}, n_lines);
      begin
        wait (u_timing.n_ticks != ticks);
        first_tick = u_timing.last_tick_cycle;

        // two detection results lost on their way into the job table
        for (int k = 0; k < 2; k++) begin
          hang_lose_event("det", 0, lost_job[k], entry_saved, key_saved);
          lost_carrier[k] = lost_job[k] >= 0 ? hang_job_carrier[lost_job[k]] : -1;
        end

        // the other two carriers disabled, every UW changed and no plan entries
        foreach (cut[c]) cut[c] = 1'b0;
        foreach (carriers[k]) begin
          cut[carriers[k]] = carriers[k] != lost_carrier[0] && carriers[k] != lost_carrier[1];
        end
        for (int c = 0; c < N_CARRIERS; c++) begin
          tbl_write(T_PLAN_INDEX, c, 64'h0);
          tbl_write(T_CCFG, c, (plan_ccfg[c] != 0 && !cut[c] && (c == carriers[0] || c == carriers[1] ||
                                 c == carriers[2] || c == carriers[3])) ? plan_ccfg[c] : 64'h0);
        end
        for (int u = 0; u < 4; u++) begin
          tbl_write(T_UW, 2 * u, ~uw_bits[u][63:0]);
          tbl_write(T_UW, 2 * u + 1, ~uw_bits[u][127:64]);
        end
        commit();
        check(u_timing.cycle < first_tick + 8 * UWPLACE_SWITCH_SAMPLE,
              "second switch not committed before its tick");
        uwplace_tick_at(first_tick, UWPLACE_SWITCH_SAMPLE);

        // the old symbols and the first plan back for the third superframe
        program_plan();
        for (int u = 0; u < 4; u++) begin
          tbl_write(T_UW, 2 * u, uw_bits[u][63:0]);
          tbl_write(T_UW, 2 * u + 1, uw_bits[u][127:64]);
        end
        commit();
        slot_return = u_timing.next_slot;
        foreach (again[k]) begin
          e = new();
          e.carrier      = again[k].carrier;
          e.bank         = 0;
          e.plan_idx     = k;
          e.slot         = slot_return;
          e.modulation   = again[k].modulation;
          e.code         = again[k].code;
          e.uw           = again[k].uw;
          e.status_ok    = 4'b0001;
          e.have_payload = 1'b1;
          e.payload      = again[k].payload;
          e.name         = "uw_place_free again";
          u_sb.expect_burst(e);
        end
        uwplace_tick_at(first_tick, UWPLACE_RETURN_SAMPLE);
      end
    join
    check(n_lines > 0, "empty beat file");
    check(lost_job[0] >= 0 && lost_job[1] >= 0, "detection results not lost");
    $display("  detection results of carriers %0d and %0d lost, ticks at cycles %0d, +%0d, +%0d",
             lost_carrier[0], lost_carrier[1], first_tick, 8 * UWPLACE_SWITCH_SAMPLE + 12,
             8 * UWPLACE_RETURN_SAMPLE + 12);
    settings_wait_headers(200_000, "uw_place_free");

    // headers: each first burst ended by its own route, then every burst sent again decoded
    n_cut = 0;
    n_stalled = 0;
    n_decoded = 0;
    foreach (settings_headers[k]) begin
      hdr_fields_t h;
      h = settings_headers[k];
      $display("  carrier %0d plan %0d slot %0h: status %0d cause %0d dbe %b", h.carrier, h.plan_idx, h.slot,
               h.status, h.cause, h.dbe);
      if (h.slot == slot_first) begin
        if (cut[h.carrier]) begin
          check(h.status == ST_DROPPED && h.cause == UWPLACE_CAUSE_DISABLED,
                $sformatf("carrier %0d disabled after its take: status %0d cause %0d", h.carrier, h.status,
                          h.cause));
          n_cut++;
        end else begin
          check(h.status == ST_DROPPED && h.cause == UWPLACE_CAUSE_STALLED,
                $sformatf("carrier %0d without its detection result: status %0d cause %0d", h.carrier,
                          h.status, h.cause));
          n_stalled++;
        end
      end else begin
        check(h.status == ST_DECODED && !h.dbe,
              $sformatf("carrier %0d sent again: status %0d cause %0d dbe %b", h.carrier, h.status, h.cause,
                        h.dbe));
        if (h.status == ST_DECODED) n_decoded++;
      end
    end
    check(n_cut == 2 && n_stalled == 2 && n_decoded == 4,
          $sformatf("%0d cut, %0d ended by the watchdog and %0d decoded, expected 2, 2 and 4", n_cut, n_stalled,
                    n_decoded));
    u_apb.read(A_CNT_CAUSE1 + 4 * (6 - 1), data);
    check(data == 0, $sformatf("CNT_CAUSE6 %0d, expected 0", data));
    u_apb.expect_read(A_CNT_DECODED, 32'd4, '1, 1'b0, "the bursts sent again decoded");
  endtask

  initial begin
    wait (test_started);
    if (test_name == "uw_place_free") begin
      test_claimed = 1'b1;
      test_uw_place_free();
      test_done = 1'b1;
    end
  end
