  // jobs whose own event never comes, ended by the buffer's watchdogs

  localparam int HANG_BOUND_TR = 16_384;
  localparam int HANG_BOUND_CR = 65_536;
  localparam int HANG_BOUND_EG = 65_536;
  localparam int HANG_CAUSE_STALLED = 11;

  // latest grant of every job, and the job of the latest close and detection report at the buffer's ports
  int hang_job_carrier[N_JOBS];
  int hang_job_plan[N_JOBS];
  int hang_job_grants[N_JOBS];
  int hang_close_job = -1;
  int hang_det_job = -1;

  // carrier of each page, from the capture words written into it
  int hang_page_carrier[N_PAGES];

  // largest count of each watchdog at the buffer's port to control: timing, carrier, egress
  int hang_wdog_max[3];

  always @(posedge clk) begin
    logic [47:0] counts;
    counts = u_dut.u_burst_buffer.o_wdog_count;
    if (rst_n !== 1'b1) begin
      foreach (hang_wdog_max[k]) hang_wdog_max[k] = 0;
    end else begin
      for (int k = 0; k < 3; k++)
        if (int'(counts[16*k+:16]) > hang_wdog_max[k]) hang_wdog_max[k] = int'(counts[16*k+:16]);
    end
  end

  initial begin
    for (int j = 0; j < N_JOBS; j++) begin
      hang_job_carrier[j] = -1;
      hang_job_plan[j]    = -1;
      hang_job_grants[j]  = 0;
    end
    foreach (hang_page_carrier[p]) hang_page_carrier[p] = -1;
  end

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (u_dut.job_req.valid === 1'b1 && u_dut.job_rsp.gnt === 1'b1) begin
        hang_job_carrier[int'(u_dut.job_rsp.job)] = int'(u_dut.job_req.carrier);
        hang_job_plan[int'(u_dut.job_rsp.job)]    = int'(u_dut.job_req.plan_idx);
        hang_job_grants[int'(u_dut.job_rsp.job)]++;
      end
      if (u_dut.job_close.valid === 1'b1) hang_close_job = int'(u_dut.job_close.job);
      if (u_dut.det.valid === 1'b1) hang_det_job = int'(u_dut.det.job);
      if (u_dut.fe_wr.valid === 1'b1 && u_sb.s1_pipe[7][CARRIER_W] === 1'b1)
        hang_page_carrier[int'(u_dut.fe_wr.addr) / PAGE_WORDS] = int'(u_sb.s1_pipe[7][CARRIER_W-1:0]);
    end
  end

  typedef string hang_paths_t[$];

  // raw bits of one word of an array, up to 64
  function automatic logic [63:0] hang_word(input string path, input int word);
    logic [63:0] value;
    value = '0;
    for (int b = 0; b < tb_word_bits(path, word) && b < 64; b++) value[b] = tb_get_bit(path, word, b) == 1;
    return value;
  endfunction

  function automatic void hang_put_word(input string path, input int word, input logic [63:0] value);
    logic [63:0] now;
    now = hang_word(path, word);
    for (int b = 0; b < tb_word_bits(path, word) && b < 64; b++)
      if (now[b] != value[b]) flip_mem_bit(path, word, b);
  endfunction

  function automatic string hang_path(input string parts[$]);
    string paths[$];
    qdata_paths(parts, paths);
    if (paths.size() != 1) begin
      error($sformatf("%0d arrays hold %p", paths.size(), parts));
      return "";
    end
    return paths[0];
  endfunction

  // the two key arrays of the capture link write queue, told from the timing side's by the names below
  // the queue block
  function automatic hang_paths_t hang_fe_keys();
    string       paths[$];
    hang_paths_t keys;
    qdata_paths('{"u_link_queues", "key", "u_fifo.mem"}, paths);
    foreach (paths[k]) begin
      string below;
      for (int c = 0; c + 13 <= paths[k].len(); c++)
        if (paths[k].substr(c, c + 12) == "u_link_queues") below = paths[k].substr(c + 13, paths[k].len() - 1);
      if (has_text(below, "fe") && !has_text(below, "tr")) keys.push_back(paths[k]);
    end
    keys.sort();
    return keys;
  endfunction

  // the next word written to an entry array and the slots its key arrays wrote in the same cycle (-1 for
  // a key word written with its old value); returned at the negedge after the write, before any read
  task automatic hang_next_entry(input string entry, input string keys[$], input longint limit, output int word,
                                 output int key_word[$]);
    longint start;
    word = -1;
    key_word.delete();
    void'(tb_snap_memory(entry, qdata_depth(entry)));
    foreach (keys[k]) void'(tb_snap_memory(keys[k], qdata_depth(keys[k])));
    start = cycle;
    while (word < 0 && cycle - start < limit) begin
      int w;
      @(negedge clk);
      w = tb_changed_word(entry, 0);
      key_word.delete();
      foreach (keys[k]) key_word.push_back(tb_changed_word(keys[k], 0));
      if (w >= 0) word = w;
    end
  endtask

  // the event queue of the job table and its key array; the job sits above the carrier in a detection key
  function automatic int hang_event_queue(input string kind, output string entry, output string key);
    int q;
    case (kind)
      "snap":  q = 0;
      "close": q = 1;
      "det":   q = 2;
      "tr":    q = 3;
      default: q = 4;
    endcase
    entry = hang_path('{"u_job_manager.u_events", $sformatf("u_%s_q.u_fifo.mem", kind)});
    key   = hang_path('{"u_job_manager.u_events", $sformatf("g_key[%0d].u_key.u_fifo.mem", q)});
    return q;
  endfunction

  function automatic int hang_key_job(input string key, input int word, input string kind);
    logic [63:0] value;
    value = hang_word(key, word);
    return kind == "det" ? int'(value[CARRIER_W+:JOB_W]) : int'(value[JOB_W-1:0]);
  endfunction

  // one event of the job table written with its key word, skipping the first skip; its raw words as
  // written, then two data bits of each flipped, and the C model told that the job waits for ever
  task automatic hang_lose_event(input string kind, input int skip, output int job,
                                 output logic [63:0] entry_saved, output logic [63:0] key_saved);
    string entry;
    string key;
    int    word;
    int    key_word[$];
    int    seen;
    void'(hang_event_queue(kind, entry, key));
    job  = -1;
    seen = 0;
    while (job < 0 && entry != "" && key != "") begin
      int port_job;
      hang_next_entry(entry, '{key}, 400_000, word, key_word);
      if (word < 0) begin
        error($sformatf("no %s event written", kind));
        return;
      end
      if (key_word[0] < 0) continue;
      port_job = kind == "det" ? hang_det_job : hang_close_job;
      if (seen++ < skip) continue;
      job = hang_key_job(key, key_word[0], kind);
      if ((kind == "close" || kind == "det") && job != port_job)
        error($sformatf("%s key names job %0d, the port's last was job %0d", kind, job, port_job));
      entry_saved = hang_word(entry, word);
      key_saved   = hang_word(key, key_word[0]);
      flip_mem_bit(entry, word, 0);
      flip_mem_bit(entry, word, 1);
      flip_mem_bit(key, key_word[0], 0);
      flip_mem_bit(key, key_word[0], 1);
      u_model_mon.note_fault(FAULT_MODEL_JOB_EVENT, job, 2);
      $display("  %s event of job %0d (carrier %0d plan %0d) lost with its key: %s[%0d], %s[%0d] at cycle %0d",
               kind, job, hang_job_carrier[job], hang_job_plan[job], entry, word, key, key_word[0], cycle);
    end
  endtask

  // every outcome allowed to the multi_carrier bursts, whose records the C model predicts, and the switch
  // stalled from the start of the beats
  task automatic hang_traffic_stalled();
    wait (u_chan.playing === 1'b1);
    find_memories();
    for (int c = 0; c < N_CARRIERS; c++)
      foreach (u_sb.exp_q[c][k]) begin
        u_sb.exp_q[c][k].status_ok = 4'b1111;
        u_sb.exp_q[c][k].cause = -1;
        u_sb.exp_q[c][k].dbe = -1;
      end
    u_switch.stall = 1'b1;
  endtask

  // headers of the run: the dropped ones, and every other one decoded without a flag
  function automatic void hang_headers(output int dropped[$]);
    hdr_fields_t h[$];
    dropped.delete();
    qdata_headers(h);
    foreach (h[k]) begin
      if (h[k].status == ST_DROPPED) dropped.push_back(k);
      else check(h[k].status == ST_DECODED && !h[k].dbe && !h[k].sbe,
                 $sformatf("carrier %0d plan %0d: status %0d dbe %b sbe %b", h[k].carrier, h[k].plan_idx,
                           h[k].status, h[k].dbe, h[k].sbe));
    end
  endfunction

  task automatic hang_expect_counts(input string what, input int dbe, input int fatal, input int stalled,
                                    input int stale, input int dropped);
    logic [31:0] value[6];
    u_apb.read(A_CNT_DBE, value[0]);
    u_apb.read(A_CNT_FATAL, value[1]);
    u_apb.read(A_CNT_STALLED, value[2]);
    u_apb.read(A_CNT_STALE, value[3]);
    u_apb.read(A_CNT_DROPPED, value[4]);
    u_apb.read(A_CNT_SBE, value[5]);
    check(value[0] == 32'(dbe) && value[1] == 32'(fatal) && value[2] == 32'(stalled) &&
          value[3] == 32'(stale) && value[4] == 32'(dropped) && value[5] == 0,
          $sformatf({"%s: CNT_DBE %0d CNT_FATAL %0d CNT_STALLED %0d CNT_STALE %0d CNT_DROPPED %0d CNT_SBE %0d, ",
                     "expected %0d %0d %0d %0d %0d 0"}, what, value[0], value[1], value[2], value[3], value[4],
                    value[5], dbe, fatal, stalled, stale, dropped));
  endtask

  // largest count of each watchdog; ended names the one that must have reached its bound
  task automatic hang_expect_peaks(input string what, input string ended);
    logic [31:0] tr;
    logic [31:0] cr;
    logic [31:0] eg;
    u_apb.read(A_WDOG_PEAK_TR, tr);
    u_apb.read(A_WDOG_PEAK_CR, cr);
    u_apb.read(A_WDOG_PEAK_EG, eg);
    $display("  %s: watchdog peaks timing %0d of %0d, carrier %0d of %0d, egress %0d of %0d", what, tr,
             HANG_BOUND_TR, cr, HANG_BOUND_CR, eg, HANG_BOUND_EG);
    check(tr == hang_wdog_max[0] && cr == hang_wdog_max[1] && eg == hang_wdog_max[2],
          $sformatf("%s: WDOG_PEAK registers %0d %0d %0d, counts at the buffer's port peaked at %0d %0d %0d", what,
                    tr, cr, eg, hang_wdog_max[0], hang_wdog_max[1], hang_wdog_max[2]));
    check(tr == (ended == "tr" ? HANG_BOUND_TR - 1 : tr) && tr < HANG_BOUND_TR,
          $sformatf("%s: WDOG_PEAK_TR %0d", what, tr));
    check(cr == (ended == "cr" ? HANG_BOUND_CR - 1 : cr) && cr < HANG_BOUND_CR,
          $sformatf("%s: WDOG_PEAK_CR %0d", what, cr));
    check(eg == (ended == "eg" ? HANG_BOUND_EG - 1 : eg) && eg < HANG_BOUND_EG,
          $sformatf("%s: WDOG_PEAK_EG %0d", what, eg));
    if (ended == "")
      check(tr < HANG_BOUND_TR - 1 && cr < HANG_BOUND_CR - 1 && eg < HANG_BOUND_EG - 1,
            $sformatf("%s: a watchdog reached its bound", what));
    if (ended == "any")
      check(tr == HANG_BOUND_TR - 1 || cr == HANG_BOUND_CR - 1 || eg == HANG_BOUND_EG - 1 || eg == HANG_BOUND_TR - 1,
            $sformatf("%s: no watchdog reached its bound", what));
  endtask

  // a detection result lost with its key word: the timing watchdog ends that job alone, with cause 11
  task automatic test_hang_event();
    string       kind;
    int          job;
    int          dropped[$];
    hdr_fields_t h[$];
    logic [63:0] entry_saved;
    logic [63:0] key_saved;
    if (!$value$plusargs("hang_event=%s", kind)) kind = "det";
    job = -1;
    fork
      test_traffic("multi_carrier", 1'b0);
      begin
        hang_traffic_stalled();
        hang_lose_event(kind, 2, job, entry_saved, key_saved);
        wait_cycles(2 * HANG_BOUND_TR);
        u_switch.stall = 1'b0;
      end
    join
    check(u_sb.outstanding() == 0, $sformatf("%0d headers missing", u_sb.outstanding()));

    hang_headers(dropped);
    qdata_headers(h);
    check(h.size() == 8, $sformatf("%0d headers, expected 8", h.size()));
    check(dropped.size() == 1, $sformatf("%0d dropped headers, expected 1", dropped.size()));
    if (dropped.size() == 1 && job >= 0) begin
      hdr_fields_t d;
      d = h[dropped[0]];
      check(d.cause == HANG_CAUSE_STALLED && !d.dbe && int'(d.carrier) == hang_job_carrier[job] &&
            int'(d.plan_idx) == hang_job_plan[job],
            $sformatf("carrier %0d plan %0d dropped with cause %0d dbe %b, job %0d is carrier %0d plan %0d",
                      d.carrier, d.plan_idx, d.cause, d.dbe, job, hang_job_carrier[job], hang_job_plan[job]));
    end
    hang_expect_counts("hang_event", 2, 1, 1, 0, 1);
    hang_expect_peaks("hang_event", kind == "det" || kind == "close" ? "tr" : (kind == "tr" ? "cr" : "eg"));
    wait_cycles(4000);
    order_check_free("hang_event");
  endtask

  // both words of one correlator request lost: no result comes, and the timing watchdog ends the job
  task automatic test_hang_uw_req();
    string       request;
    string       tag;
    int          word;
    int          tag_word[$];
    int          seen;
    int          dropped[$];
    hdr_fields_t h[$];
    word = -1;
    fork
      test_traffic("multi_carrier", 1'b0);
      begin
        hang_traffic_stalled();
        request = hang_path('{"u_uw_correlator.u_queue.u_fifo.mem"});
        tag     = hang_path('{"u_uw_correlator.u_tag.u_fifo.mem"});
        seen    = 0;
        while (request != "" && tag != "") begin
          hang_next_entry(request, '{tag}, 400_000, word, tag_word);
          if (word < 0) begin
            error("no detection request written");
            break;
          end
          if (tag_word[0] < 0 || seen++ < 2) continue;
          flip_mem_bit(request, word, 0);
          flip_mem_bit(request, word, 1);
          flip_mem_bit(tag, tag_word[0], 0);
          flip_mem_bit(tag, tag_word[0], 1);
          u_model_mon.note_fault(FAULT_MODEL_UW_REQ, word, 2);
          u_model_mon.note_fault(FAULT_MODEL_UW_TAG, tag_word[0], 2);
          $display("  request %s[%0d] and tag %s[%0d] lost at cycle %0d", request, word, tag, tag_word[0], cycle);
          break;
        end
        wait_cycles(2 * HANG_BOUND_TR);
        u_switch.stall = 1'b0;
      end
    join
    check(word >= 0, "no request planted");
    check(u_sb.outstanding() == 0, $sformatf("%0d headers missing", u_sb.outstanding()));

    hang_headers(dropped);
    qdata_headers(h);
    check(h.size() == 8, $sformatf("%0d headers, expected 8", h.size()));
    check(dropped.size() == 1, $sformatf("%0d dropped headers, expected 1", dropped.size()));
    if (dropped.size() == 1)
      check(h[dropped[0]].cause == HANG_CAUSE_STALLED && !h[dropped[0]].dbe,
            $sformatf("carrier %0d plan %0d dropped with cause %0d dbe %b", h[dropped[0]].carrier,
                      h[dropped[0]].plan_idx, h[dropped[0]].cause, h[dropped[0]].dbe));
    hang_expect_counts("hang_uw_req", 2, 1, 1, 0, 1);
    hang_expect_peaks("hang_uw_req", "tr");
    wait_cycles(4000);
    order_check_free("hang_uw_req");
  endtask

  // a capture link write lost with both key words: the page keeps the poison link written when it left
  // the free list, so timing recovery drops that burst with cause 6 instead of following the old successor
  task automatic test_hang_link_write();
    string       entry;
    string       keys[$];
    int          word;
    int          key_word[$];
    int          seen;
    int          page;
    int          carrier;
    int          dropped[$];
    hdr_fields_t h[$];
    logic [31:0] cause6;
    word    = -1;
    carrier = -1;
    fork
      test_traffic("multi_carrier", 1'b0);
      begin
        hang_traffic_stalled();
        entry = hang_path('{"u_link_queues.u_lwr_fe.u_fifo.mem"});
        keys = hang_fe_keys();
        if (keys.size() != 2) error($sformatf("%0d key arrays of the capture link writes, expected 2", keys.size()));
        seen = 0;
        while (entry != "" && keys.size() == 2) begin
          hang_next_entry(entry, keys, 400_000, word, key_word);
          if (word < 0) begin
            error("no capture link write");
            break;
          end
          if (key_word[0] < 0 || key_word[1] < 0 || seen++ < 1) continue;

          // the key names the page whose link is written, which the capture of one carrier has filled
          page    = int'(hang_word(keys[0], key_word[0]) & ((64'd1 << PAGE_W) - 1));
          carrier = page < N_PAGES ? hang_page_carrier[page] : -1;
          check(carrier >= 0 && int'(hang_word(keys[1], key_word[1]) & ((64'd1 << PAGE_W) - 1)) == page,
                $sformatf("link write keys name pages %0d and %0d", page,
                          hang_word(keys[1], key_word[1]) & ((64'd1 << PAGE_W) - 1)));
          flip_mem_bit(entry, word, 0);
          flip_mem_bit(entry, word, PAGE_W);
          foreach (keys[k]) begin
            flip_mem_bit(keys[k], key_word[k], 0);
            flip_mem_bit(keys[k], key_word[k], 1);
          end
          u_model_mon.note_fault(FAULT_MODEL_LINK_WRITE, carrier, 2);
          $display("  link write of page %0d (carrier %0d) lost with both keys: %s[%0d] at cycle %0d", page,
                   carrier, entry, word, cycle);
          break;
        end
        wait_cycles(2 * HANG_BOUND_TR);
        u_switch.stall = 1'b0;
      end
    join
    check(word >= 0, "no link write planted");
    check(u_sb.outstanding() == 0, $sformatf("%0d headers missing", u_sb.outstanding()));

    hang_headers(dropped);
    qdata_headers(h);
    check(h.size() == 8, $sformatf("%0d headers, expected 8", h.size()));
    check(dropped.size() == 1, $sformatf("%0d dropped headers, expected 1", dropped.size()));
    if (dropped.size() == 1)
      check(h[dropped[0]].cause == CAUSE_CTRL_MEM && h[dropped[0]].dbe && int'(h[dropped[0]].carrier) == carrier &&
            h[dropped[0]].timing_offset == 0 && h[dropped[0]].freq_offset == 0 && h[dropped[0]].esn0 == 0,
            $sformatf("carrier %0d plan %0d dropped with cause %0d dbe %b, the link was of carrier %0d",
                      h[dropped[0]].carrier, h[dropped[0]].plan_idx, h[dropped[0]].cause, h[dropped[0]].dbe,
                      carrier));
    hang_expect_counts("hang_link_write", 3, 1, 0, 0, 1);
    u_apb.read(A_CNT_CAUSE1 + 4 * (CAUSE_CTRL_MEM - 1), cause6);
    check(cause6 == 1, $sformatf("CNT_CAUSE6 %0d", cause6));
    hang_expect_peaks("hang_link_write", "");
    wait_cycles(4000);
    order_check_free("hang_link_write");
  endtask

  // carrier 9 left unserved from the middle of its capture over a whole superframe, then served again: the
  // capture ends with cause 10 at the carrier's visit after the second tick, and no later
  task automatic test_hang_unserved_carrier();
    logic [63:0] ccfg[N_CARRIERS];
    exp_burst    x;
    logic [SLOT_W-1:0] slot;
    int          carriers[$];
    int          starts[$];
    int          served[$];
    longint      second_tick;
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
    served   = '{6, 20};
    starts   = '{500};
    for (int c = 0; c < N_CARRIERS; c++) ccfg[c] = 64'h0;
    foreach (carriers[c]) ccfg[carriers[c]] = CCFG_ON;
    program_noise_plan(carriers, starts, 0, ccfg);
    reg_write(A_CTRL, CTRL_RUN);
    tb_loop_settings();
    slot = u_timing.next_slot;
    commit_and_tick();

    // the next bank keeps the carriers enabled and plans nothing
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, 64'h0);
      tbl_write(T_CCFG, c, ccfg[c]);
    end
    commit();

    foreach (carriers[c]) begin
      x = new();
      x.carrier   = carriers[c];
      x.bank      = 1;
      x.plan_idx  = c;
      x.slot      = slot;
      x.status_ok = 4'b0110;
      if (carriers[c] == 9) begin
        x.status_ok = 4'b1000;
        x.cause     = 10;
      end
      x.name = "hang_unserved_carrier";
      u_sb.expect_burst(x);
    end

    // captures of 4,480 samples from sample 500; carrier 9 stops at sample 2,600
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

    // a whole superframe without a sample of carrier 9; the others end their captures in it
    u_timing.tick();
    u_chan.weight[9] = 0;
    foreach (served[c])
      for (int n = 0; n < 4000; n++) u_chan.push(served[c], u_chan.noise(), u_chan.noise());
    u_chan.start();
    u_chan.drain();
    u_chan.stop();
    wait_cycles(100);
    check(u_sb.exp_q[9].size() == 1, "the unserved capture ended before the second tick");
    second_tick = cycle;
    u_timing.tick();

    // served again after the visit
    wait_cycles(200);
    u_chan.weight[9] = 1;
    foreach (carriers[c])
      for (int n = 0; n < 1000; n++) u_chan.push(carriers[c], u_chan.noise(), u_chan.noise());
    u_chan.start();
    u_chan.drain();
    u_chan.stop();
    order_wait_headers(100_000, "hang_unserved_carrier");

    u_apb.expect_read(A_CNT_DROPPED, 32'd1, '1, 1'b0, "CNT_DROPPED");
    u_apb.expect_read(A_CNT_DISABLED, 32'd0, '1, 1'b0, "CNT_DISABLED");
    hang_expect_counts("hang_unserved_carrier", 0, 0, 0, 0, 1);
    hang_expect_peaks("hang_unserved_carrier", "");
    wait_cycles(2000);
    order_check_free("hang_unserved_carrier");
    $display("  %0d headers, second tick at cycle %0d", u_sb.n_headers, second_tick);
  endtask

  // a close lost with its key word ends its job at the timing bound; once the job is granted again, its
  // new close is replaced in the queue by the old one, which carries the old generation bit. The old close
  // must be discarded and counted, so the new use waits for ever and is ended at the bound as well
  task automatic test_hang_late_event();
    logic [63:0] e;
    logic [SLOT_W-1:0] slot;
    int          carriers[$];
    int          idx;
    int          job;
    int          first_grants;
    logic [63:0] entry_saved;
    logic [63:0] key_saved;
    bit          replayed;
    bit          traffic_done;
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    u_sb.model_compare = 1'b1;
    u_sb.unit_compare = 1'b1;
    u_sb.model_mem_flags = 1'b1;
    reset_and_init();
    order_tables();

    // the plan of stall_jobs: eight carriers, twelve noise bursts each a superframe
    carriers = '{0, 4, 8, 12, 16, 20, 24, 28};
    idx = 0;
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, 64'h0);
      tbl_write(T_CCFG, c, 64'h0);
    end
    foreach (carriers[k]) begin
      tbl_write(T_CCFG, carriers[k], CCFG_ON);
      tbl_write(T_PLAN_INDEX, carriers[k], {47'h0, 9'd12, 8'(idx)});
      for (int b = 0; b < 12; b++) begin
        tbl_write(T_PLAN, idx, order_entry(carriers[k], 100 + 450 * b + 3 * k, 192, 0, 1, k % 4));
        idx++;
      end
    end
    reg_write(A_CTRL, CTRL_RUN);
    tb_loop_settings();
    commit_and_tick();

    job      = -1;
    replayed = 1'b0;
    u_switch.ready_percent = 60;
    u_chan.noise_amp = 200;
    traffic_done = 1'b0;
    fork
      begin
        for (int sf = 0; sf < 3; sf++) begin
          slot = u_timing.next_slot;
          if (sf == 0) slot = slot - 1;
          foreach (carriers[k])
            for (int b = 0; b < 12; b++) begin
              e = order_entry(carriers[k], 100 + 450 * b + 3 * k, 192, 0, 1, k % 4);
              u_sb.expect_burst(order_expect(carriers[k], 1, 12 * k + b, slot, e, 4'b1110, -1, "late"));
            end
          if (sf > 0) u_timing.tick();
          order_noise(carriers, 5600);
        end
        traffic_done = 1'b1;
      end
      begin
        find_memories();
        hang_lose_event("close", 4, job, entry_saved, key_saved);
        if (job >= 0) begin
          string entry;
          string key;
          int    word;
          int    key_word[$];
          first_grants = hang_job_grants[job];
          while (hang_job_grants[job] == first_grants && !traffic_done) wait_cycles(16);
          if (hang_job_grants[job] == first_grants)
            error($sformatf("job %0d not granted again while the beats lasted", job));
          $display("  job %0d granted again to carrier %0d plan %0d at cycle %0d", job, hang_job_carrier[job],
                   hang_job_plan[job], cycle);
          void'(hang_event_queue("close", entry, key));
          while (!replayed && hang_job_grants[job] > first_grants) begin
            hang_next_entry(entry, '{key}, 400_000, word, key_word);
            if (word < 0) break;
            if (key_word[0] < 0 || hang_key_job(key, key_word[0], "close") != job) continue;
            hang_put_word(entry, word, entry_saved);
            hang_put_word(key, key_word[0], key_saved);
            u_model_mon.note_fault(FAULT_MODEL_JOB_EVENT, job, 0);
            replayed = 1'b1;
            $display("  close of job %0d replaced by its close of the ended use at cycle %0d", job, cycle);
          end
        end
      end
    join
    check(job >= 0 && replayed, $sformatf("job %0d, old close %s", job, replayed ? "replayed" : "not replayed"));
    order_wait_headers(2 * HANG_BOUND_EG + 100_000, "hang_late_event");

    // the ended jobs hold the egress head, so later windows may find no job, as the C model takes
    // from the grants
    hang_expect_counts("hang_late_event", 2, 1, 2, 1, 2 + int'(u_sb.n_resource_drops));
    hang_expect_peaks("hang_late_event", "any");
    wait_cycles(4000);
    order_check_free("hang_late_event");
    $display("  %0d headers", u_sb.n_headers);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "hang_event" || test_name == "hang_uw_req" || test_name == "hang_link_write" ||
        test_name == "hang_unserved_carrier" || test_name == "hang_late_event") begin
      test_claimed = 1'b1;
      watchdog_limit = 3_000_000;
      case (test_name)
        "hang_event": test_hang_event();
        "hang_uw_req": test_hang_uw_req();
        "hang_link_write": test_hang_link_write();
        "hang_unserved_carrier": test_hang_unserved_carrier();
        default: test_hang_late_event();
      endcase
      test_done = 1'b1;
    end
  end
