  // memory errors and upsets under traffic

  import "DPI-C" context function int tb_snap_memory(input string path, input int depth);
  import "DPI-C" context function int tb_changed_word(input string path, input int pick);
  import "DPI-C" context function int tb_word_changed(input string path, input int word);

  // one ram model array of the memory under test and the bits of its word that hold the codeword
  typedef struct {
    string path;
    int    depth;
    int    bits;
  } fault_array_t;

  typedef enum int {
    FM_DATA,
    FM_PAYLOAD,
    FM_CONTROL
  } fault_kind_e;

  fault_array_t fault_arrays[$];
  fault_kind_e  fault_kind;
  string        fault_memory;
  int           fault_poll;
  bit           fault_fixed_words;
  int           fault_words[$];
  int           fault_bank;
  bit           fault_injecting;
  int           fault_planted;
  int           fault_counted;
  int           fault_lost;
  longint       fault_tick_beats[N_CARRIERS];
  int           fault_samples = 0;

  // sample chain links as the front end writes them, and the chain a broken link cuts
  int           fault_link_next[N_PAGES];
  longint       fault_link_at[N_PAGES];
  int           fault_broken_page = -1;
  int           fault_behind = -1;
  int           fault_cut_carrier = -1;

  initial foreach (fault_link_at[p]) fault_link_at[p] = -1;

  always @(posedge clk) begin
    if (u_dut.fe_link_wr.valid === 1'b1) begin
      fault_link_next[int'(u_dut.fe_link_wr.page)] = int'(u_dut.fe_link_wr.next);
      fault_link_at[int'(u_dut.fe_link_wr.page)]   = cycle;
    end

    // walk the chain timing recovery takes, as written, for the broken page
    if (fault_broken_page >= 0 && fault_behind < 0 && u_dut.tr_job.valid === 1'b1 &&
        u_dut.tr_job_ready === 1'b1) begin
      int p;
      int n;
      bit found;
      p     = int'(u_dut.tr_job.head);
      found = 1'b0;
      n     = 0;
      for (int k = 0; k < N_PAGES && p != int'(u_dut.tr_job.tail); k++) begin
        if (found) n++;
        if (p == fault_broken_page) found = 1'b1;
        p = fault_link_next[p];
      end
      if (found) begin
        fault_behind      = n + 1;
        fault_cut_carrier = int'(u_dut.tr_job.carrier);
      end
    end
  end

  // the job each buffer word was written for, with the word's place in its capture (-1 for a symbol word),
  // the job each LLR tile was written for, and the payload beats the egress FIFO has read since reset
  int           fault_word_job[2 * N_PAGES];
  int           fault_word_index[2 * N_PAGES];
  int           fault_word_symbol[2 * N_PAGES];
  int           fault_capture_words[N_CARRIERS];
  int           fault_symbol_words[N_JOBS];
  logic [CARRIER_W:0] fault_s1_pipe[8];
  int           fault_llr_owner[2][256];
  int           fault_llr_half_job[2] = '{-1, -1};
  int           fault_llr_last_half = -1;
  int           fault_llr_beat_job = -1;
  int           fault_llr_pending = -1;
  longint       fault_fifo_read = 0;
  logic [7:0]   fault_fifo_rd_prev = '0;

  // extrinsic words wait for the result of the codeword that wrote them, and the last error told to the
  // model, which is withdrawn when no read meets it
  int           fault_xw_bits[$];
  int           fault_told_memory = -1;
  int           fault_told_word;

  initial begin
    foreach (fault_word_job[a]) fault_word_job[a] = -1;
    foreach (fault_llr_owner[h, a]) fault_llr_owner[h][a] = -1;
  end

  always @(posedge clk) begin
    fe_entry_t  entry;
    llr_beat_t  beat;
    job_req_t   request;
    job_rsp_t   response;
    dec_done_t  done;
    logic [7:0] rd;
    entry    = u_dut.s1_entry;
    beat     = u_dut.llr;
    request  = u_dut.job_req;
    response = u_dut.job_rsp;
    done     = u_dut.dec_done;
    rd       = 8'(u_dut.u_egress.u_fifo.rd_q);
    if (rst_n !== 1'b1) begin
      fault_fifo_read    = 0;
      fault_fifo_rd_prev = rd;
    end else begin
      fault_fifo_read    += longint'(8'(rd - fault_fifo_rd_prev));
      fault_fifo_rd_prev = rd;
    end

    // capture words by the carrier of their stage-1 entry, symbol words by the job of their lane
    if (request.valid === 1'b1 && response.gnt === 1'b1 && request.drop !== 1'b1)
      fault_capture_words[int'(request.carrier)] = 0;
    if (u_dut.fe_wr.valid === 1'b1 && fault_s1_pipe[7][CARRIER_W]) begin
      int c;
      c = int'(fault_s1_pipe[7][CARRIER_W-1:0]);
      fault_word_job[int'(u_dut.fe_wr.addr)]   = u_sb.grant_job[c];
      fault_word_index[int'(u_dut.fe_wr.addr)] = fault_capture_words[c]++;
    end
    for (int k = 7; k > 0; k--) fault_s1_pipe[k] <= fault_s1_pipe[k-1];
    fault_s1_pipe[0] <= {entry.valid === 1'b1 && entry.token === 1'b0, entry.carrier};
    if (u_dut.tr_job.valid === 1'b1 && u_dut.tr_job_ready === 1'b1) fault_symbol_words[int'(u_dut.tr_job.job)] = 0;
    if (u_dut.tr_wr.valid === 1'b1 && u_dut.tr_wr_ready === 1'b1) begin
      int job;
      job = queue_lane_job[int'(u_dut.u_timing_recovery.wq_lane)];
      fault_word_job[int'(u_dut.tr_wr.addr)]    = job;
      fault_word_index[int'(u_dut.tr_wr.addr)]  = -1;
      fault_word_symbol[int'(u_dut.tr_wr.addr)] = fault_symbol_words[job]++;
    end

    // a codeword takes the half the one before it does not fill
    if (beat.valid === 1'b1 && u_dut.llr_ready === 1'b1 && int'(beat.job) != fault_llr_beat_job) begin
      fault_llr_beat_job = int'(beat.job);
      fault_llr_pending  = int'(beat.job);
    end
    if (u_dut.u_cw_assembly.u_llr_mem.wr_en === 1'b1) begin
      int h;
      h = int'(u_dut.u_cw_assembly.u_llr_mem.wr_half);
      if (fault_llr_pending >= 0 && h != fault_llr_last_half) begin
        fault_llr_half_job[h] = fault_llr_pending;
        fault_llr_pending     = -1;
        fault_llr_last_half   = h;
      end
      fault_llr_owner[h][int'(u_dut.u_cw_assembly.u_llr_mem.wr_addr)] = fault_llr_half_job[h];
    end

    // every write of a codeword's decoding comes before its result
    if (done.valid === 1'b1 && u_dut.dec_done_ready === 1'b1) begin
      foreach (fault_xw_bits[k]) fault_note_job(FAULT_MODEL_DATA, int'(done.job), fault_xw_bits[k]);
      fault_xw_bits.delete();
    end
  end

  function automatic void fault_note_job(input int memory, input int word, input int n_bits);
    fault_told_memory = memory;
    fault_told_word   = word;
    u_model_mon.note_fault(memory, word, n_bits);
  endfunction

  // the row of a ram model array inside its wrapper
  function automatic int fault_array_row(input int array);
    for (int r = 0; r < 16; r++) if (has_text(fault_arrays[array].path, $sformatf("g_row[%0d]", r))) return r;
    return 0;
  endfunction

  // page of a word of the link ram, 512 words a row
  function automatic int fault_link_page(input int array, input int word);
    int row;
    row = 0;
    for (int r = 0; r < 4; r++) if (has_text(fault_arrays[array].path, $sformatf("g_row[%0d]", r))) row = r;
    return 512 * row + word;
  endfunction

  // a link the front end has just written: the page has a successor in an open capture, so
  // timing recovery reads the link when it walks the chain
  task automatic fault_pick_sample_link(input longint limit, output int array, output int word);
    longint start;
    start = cycle;
    do begin
      int page;
      fault_pick(limit, -1, array, word);
      if (word < 0) return;
      page = fault_link_page(array, word);
      if (fault_link_at[page] >= 0 && cycle - fault_link_at[page] <= 80) return;
      word = -1;
    end while (cycle - start < limit);
  endtask

  // arrays whose path holds every part, each with the codeword bits of its column
  function automatic void fault_add(input string parts[$], input int col_bits[$]);
    foreach (memories[k]) begin
      bit hit;
      hit = 1'b1;
      foreach (parts[p]) if (!has_text(memories[k], parts[p])) hit = 1'b0;
      if (hit) begin
        fault_array_t a;
        int col;
        col = 0;
        for (int c = 0; c < col_bits.size(); c++)
          if (has_text(memories[k], $sformatf("g_col[%0d]", c))) col = c;
        a.path  = memories[k];
        a.bits  = col_bits[col];
        a.depth = 0;
        while (tb_word_bits(a.path, a.depth) > 0) a.depth++;
        if (a.bits > 0) fault_arrays.push_back(a);
      end
    end
  endfunction

  // the arrays of a memory as the injector lists them; widths are the codeword bits of each column
  task automatic fault_select(input string mem);
    fault_arrays.delete();
    fault_words.delete();
    fault_memory      = mem;
    fault_poll        = 32;
    fault_fixed_words = 1'b0;
    fault_kind        = FM_CONTROL;
    find_memories();
    case (mem)
      "buffer_data": begin
        fault_kind = FM_DATA;
        fault_add('{"u_port.u_data_ram"}, '{256, 256});
      end
      "buffer_check": begin
        fault_kind = FM_DATA;
        fault_add('{"u_port.u_check_ram"}, '{8, 3});
      end
      "link": fault_add('{"u_link_ram"}, '{8, 8});
      "job": fault_add('{"u_job_ram"}, '{64, 64, 64, 24});
      "plan0", "plan1": begin
        fault_add('{"u_plan_store", $sformatf("g_bank[%0d]", mem == "plan0" ? 0 : 1)}, '{55});
        fault_fixed_words = 1'b1;
      end
      "llr": begin
        fault_kind = FM_DATA;
        fault_add('{"u_cw_assembly", "u_ram_lo"}, '{64});
        fault_add('{"u_cw_assembly", "u_ram_hi"}, '{24});
      end
      "cwset": fault_add('{"u_cw_assembly", "u_dec_cfg"}, '{64, 57});
      "extrinsic": begin
        fault_kind = FM_DATA;
        fault_add('{"u_tpc_decoder", "u_xw_ram"}, '{64, 56});
      end
      "payload": begin
        fault_kind = FM_PAYLOAD;
        fault_add('{"u_egress", "u_fifo.u_ram"}, '{64, 8});
      end
      "ccfg": begin
        fault_add('{"u_ccfg_ram"}, '{27});
        fault_fixed_words = 1'b1;
      end
      "ingress_ctx": begin
        fault_poll = 1;
        fault_add('{"u_ingress.u_ctx_ram"}, '{46, 46});
      end
      "notch_ctx": begin
        fault_poll = 1;
        fault_add('{"u_notch_bank.u_ctx_ram"}, '{46, 46, 46, 46, 46, 46, 46, 41});
      end
      "seq_ctx": begin
        fault_poll = 1;
        fault_add('{"u_sequencer.u_ctx_a"}, '{46, 45});
      end
      "staging": begin
        fault_kind = FM_DATA;
        fault_poll = 1;
        fault_add('{"u_sequencer.u_staging"}, '{46, 46, 46, 46, 46, 46, 46, 46, 46, 46, 46, 46});
      end
      default: error($sformatf("no memory %s", mem));
    endcase
    check(fault_arrays.size() > 0, $sformatf("no ram model array found for %s", mem));
    foreach (fault_arrays[k])
      $display("  %s: %s, %0d words, %0d codeword bits", mem, fault_arrays[k].path, fault_arrays[k].depth,
               fault_arrays[k].bits);
  endtask

  // the multi-carrier traffic case with its plan in either bank; resource drops may be allowed
  task automatic fault_traffic(input string name, input int bank, input bit allow_resource_drops);
    string    root;
    string    dir;
    string    cmd;
    bit       ok;
    longint   n_lines;
    longint   start;
    exp_burst e;
    logic [SLOT_W-1:0] slot;
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    u_sb.model_compare = 1'b1;
    u_sb.model_mem_flags = 1'b0;
    u_sb.model_max_resource_drops = allow_resource_drops ? -1 : 0;
    if (!$value$plusargs("root=%s", root)) root = "../..";
    dir = {case_dir, "/", name};
    cmd = $sformatf("python3 %s/dv/py/terminal.py --out %s %s > %s.log 2>&1", root, case_dir, name,
                    name);
    if ($system(cmd) != 0) begin
      error($sformatf("terminal model failed: %s", cmd));
      return;
    end

    // a shortened case keeps the bursts that end within the first fault_samples samples of a carrier
    if (fault_samples > 0) begin
      cmd = $sformatf({"awk -v lim=%0d '$1 == \"burst\" { keep = ($3 + 2 * $4 + 64 <= lim); if (keep) print; ",
                       "getline; if (keep) print; next } { print }' %s/plan.txt > %s/plan_short.txt && ",
                       "awk -v lim=%0d '{ if ($2 == 1) n++; if (n > lim) exit; print }' %s/beats.hex > ",
                       "%s/beats_short.hex && mv %s/plan_short.txt %s/plan.txt && mv %s/beats_short.hex %s/beats.hex"},
                      fault_samples, dir, dir, 4 * (fault_samples + 400), dir, dir, dir, dir, dir, dir);
      if ($system(cmd) != 0) begin
        error($sformatf("cannot shorten the case: %s", cmd));
        return;
      end
    end
    reset_and_init();
    load_plan({dir, "/plan.txt"}, ok);
    if (!ok) begin
      error("plan file incomplete");
      return;
    end

    // empty plans ahead of the beat file's tick, one switch more for bank 1
    program_plan();
    for (int c = 0; c < N_CARRIERS; c++) tbl_write(T_PLAN_INDEX, c, 64'h0);
    reg_write(A_CTRL, CTRL_RUN);
    tb_loop_settings();
    commit_and_tick();
    if (bank == 1) begin
      program_plan();
      for (int c = 0; c < N_CARRIERS; c++) tbl_write(T_PLAN_INDEX, c, 64'h0);
      commit_and_tick();
    end
    program_plan();
    commit();

    slot = u_timing.next_slot;
    foreach (plan_list[k]) begin
      e = new();
      e.carrier      = plan_list[k].carrier;
      e.bank         = bank;
      e.plan_idx     = plan_list[k].plan_idx;
      e.slot         = slot;
      e.modulation   = plan_list[k].modulation;
      e.code         = plan_list[k].code;
      e.uw           = plan_list[k].uw;
      e.status_ok    = 4'b0001;
      e.have_payload = 1'b1;
      e.payload      = plan_list[k].payload;
      e.sbe          = -1;
      if (plan_list[k].payload.size() == 0) begin
        e.status_ok    = 4'b0100;
        e.have_payload = 1'b0;
      end
      e.name         = name;
      u_sb.expect_burst(e);
    end

    fault_injecting = 1'b1;
    u_switch.ready_percent = 60;
    u_chan.play_file({dir, "/beats.hex"}, n_lines);
    check(n_lines > 0, "empty beat file");

    // the injector owns the APB until it is done
    while (fault_injecting) wait_cycles(50);
    start = cycle;
    while (u_sb.outstanding() > 0 && cycle - start < 800_000) wait_cycles(100);
    wait_cycles(2000);
    u_apb.expect_read(A_STATUS, 32'(bank) << ST_BANK, 32'h1 << ST_BANK, 1'b0, "active bank after the traffic");
    u_apb.expect_read(A_CNT_SPACING, 32'h0, '1, 1'b0, "no spacing drop");
    $display("  %0d headers, %0d payloads checked, %0d matched", u_sb.n_headers,
             u_sb.n_payload_checked, u_sb.n_payload_ok);
  endtask

  // allow each planned burst the outcomes of a memory error
  function automatic void fault_allow(input bit dropped, input bit failed);
    for (int c = 0; c < N_CARRIERS; c++)
      foreach (u_sb.exp_q[c][k]) begin
        u_sb.exp_q[c][k].sbe = -1;
        u_sb.exp_q[c][k].dbe = -1;
        if (dropped) u_sb.exp_q[c][k].status_ok = u_sb.exp_q[c][k].status_ok | 4'b1000;
        if (failed) u_sb.exp_q[c][k].status_ok = u_sb.exp_q[c][k].status_ok | 4'b0110;
      end
  endfunction

  // beat counts of the traffic carriers at the beat file's tick, where plan starts count from
  task automatic fault_note_tick();
    wait (u_chan.playing === 1'b1);
    do @(posedge clk); while (sf_tick !== 1'b1);
    for (int c = 0; c < N_CARRIERS; c++) fault_tick_beats[c] = u_chan.n_beats[c];
  endtask

  // the last planned burst of a carrier, and when its capture is half done
  function automatic int fault_last_burst(input int carrier);
    int k_last;
    k_last = -1;
    foreach (plan_list[k]) if (plan_list[k].carrier == carrier) k_last = k;
    return k_last;
  endfunction

  // the plan entry whose capture holds sample n of its carrier, counted from the tick, or -1;
  // a capture opens at the sample at start and closes 2 length + WINDOW_HALF - 1 samples later
  function automatic int fault_capture_at(input int carrier, input longint n);
    foreach (plan_list[k])
      if (plan_list[k].carrier == carrier && n >= plan_list[k].start &&
          n <= plan_list[k].start + 2 * plan_list[k].length + WINDOW_HALF - 1)
        return k;
    return -1;
  endfunction

  function automatic longint fault_samples_now(input int carrier);
    return u_chan.n_beats[carrier] - fault_tick_beats[carrier];
  endfunction

  task automatic fault_wait_mid_capture(input int k);
    longint at;
    at = fault_tick_beats[plan_list[k].carrier] + plan_list[k].start + plan_list[k].length;
    while (u_chan.n_beats[plan_list[k].carrier] < at) wait_cycles(4);
  endtask

  // a word of the memory the design has just written (want >= 0 names the word), or a fixed word
  task automatic fault_pick(input longint limit, input int want, output int array, output int word);
    longint start;
    start = cycle;
    array = -1;
    word  = -1;
    if (fault_fixed_words) begin
      int pick;
      pick  = $urandom_range(fault_words.size() - 1);
      array = fault_words[pick] / 65536;
      word  = fault_words[pick] % 65536;
      @(negedge clk);
      return;
    end
    while (word < 0 && cycle - start < limit) begin
      int first;
      foreach (fault_arrays[k]) void'(tb_snap_memory(fault_arrays[k].path, fault_arrays[k].depth));
      wait_cycles(fault_poll);
      @(negedge clk);
      first = $urandom_range(fault_arrays.size() - 1);
      for (int j = 0; j < fault_arrays.size() && word < 0; j++) begin
        int a;
        a = (first + j) % fault_arrays.size();
        if (want >= 0) word = tb_word_changed(fault_arrays[a].path, want) == 1 ? want : -1;
        else word = tb_changed_word(fault_arrays[a].path, $urandom);
        if (word >= 0) array = a;
      end
      if (word < 0 && want < 0) wait_cycles(1 + $urandom_range(3 * fault_poll));
    end
  endtask

  // flip n distinct bits of one word at the current negedge; the snapshot then holds the damaged word
  int fault_chosen[$];

  function automatic void fault_flip(input int array, input int word, input int n_bits, input int lo,
                                     input int hi);
    int chosen[$];
    while (chosen.size() < n_bits) begin
      int b;
      bit seen;
      b    = lo + $urandom_range(hi - lo);
      seen = 1'b0;
      foreach (chosen[k]) if (chosen[k] == b) seen = 1'b1;
      if (!seen) chosen.push_back(b);
    end
    foreach (chosen[k]) flip_mem_bit(fault_arrays[array].path, word, chosen[k]);
    void'(tb_snap_memory(fault_arrays[array].path, fault_arrays[array].depth));
    $display("  %0d-bit error in %s[%0d] bits %p at cycle %0d", n_bits, fault_arrays[array].path, word, chosen,
             cycle);
    fault_chosen = chosen;
    fault_tell_model(array, word, n_bits);
  endfunction

  // the C model takes every planted error from the planting itself; front-end contexts and staging
  // words are addressed by carrier
  function automatic void fault_tell_model(input int array, input int word, input int n_bits);
    string path;
    path = fault_arrays[array].path;
    for (int b = 0; b < 2; b++) begin
      if (has_text(path, "u_plan_store") && has_text(path, $sformatf("g_bank[%0d]", b)))
        u_model_mon.note_fault(FAULT_MODEL_PLAN, 256 * b + word, n_bits);
      if (has_text(path, "u_ccfg_ram") && has_text(path, $sformatf("g_ccfg[%0d]", b)))
        u_model_mon.note_fault(FAULT_MODEL_CCFG, 32 * b + word, n_bits);
    end
    if (has_text(path, "u_ingress.u_ctx_ram")) u_model_mon.note_fault(FAULT_MODEL_INGRESS_CTX, word, n_bits);
    if (has_text(path, "u_notch_bank.u_ctx_ram")) u_model_mon.note_fault(FAULT_MODEL_NOTCH_CTX, word, n_bits);
    if (has_text(path, "u_sequencer.u_ctx_a")) u_model_mon.note_fault(FAULT_MODEL_SEQ_CTX, word, n_bits);
    if (has_text(path, "u_sequencer.u_staging")) u_model_mon.note_fault(FAULT_MODEL_STAGING, word, n_bits);

    // back-end memories name the job whose burst reads the word
    fault_told_memory = -1;
    if (has_text(path, "u_port.u_data_ram") || has_text(path, "u_port.u_check_ram")) begin
      int at;
      at = fault_array_row(array) * fault_arrays[array].depth + word;
      if (fault_word_job[at] >= 0) begin
        // data bits hit twice change the entries or symbols the burst reads; the data ram holds bits
        // 255:0 of a word in column 0 and 511:256 in column 1
        if (n_bits == 2 && has_text(path, "u_port.u_data_ram"))
          foreach (fault_chosen[k]) begin
            int index;
            int data_bit;
            index    = fault_word_index[at] >= 0 ? fault_word_index[at] : fault_word_symbol[at];
            data_bit = fault_chosen[k] + (has_text(path, "g_col[1]") ? 256 : 0);
            u_model_mon.note_fault(FAULT_MODEL_BUFFER_BIT, fault_word_job[at] + 128 * index +
                                   (fault_word_index[at] < 0 ? 65536 : 0) + 131072 * data_bit, 2);
          end
        fault_note_job(FAULT_MODEL_DATA, fault_word_job[at] + 256 * (fault_word_index[at] + 1), n_bits);
      end
    end
    if (has_text(path, "u_link_ram")) begin
      int at;
      at = 2 * fault_link_page(array, word);
      if (fault_word_job[at] >= 0)
        fault_note_job(fault_word_index[at] >= 0 ? FAULT_MODEL_LINK : FAULT_MODEL_DROP, fault_word_job[at], n_bits);
    end
    if (has_text(path, "u_job_ram")) fault_note_job(FAULT_MODEL_JOB_ROW, word, n_bits);
    if (has_text(path, "u_dec_cfg")) fault_note_job(FAULT_MODEL_DROP, word, n_bits);
    // the data bits of a tile hit twice change the LLRs the decoder reads; bits 63:0 of the 88-bit word
    // sit in the low macro
    for (int h = 0; h < 2; h++)
      if (has_text(path, $sformatf("u_llr_mem.g_half[%0d]", h)) && fault_llr_owner[h][word % 256] >= 0) begin
        int job;
        job = fault_llr_owner[h][word % 256];
        if (n_bits == 2)
          foreach (fault_chosen[k])
            u_model_mon.note_fault(FAULT_MODEL_LLR_BIT, job + 256 * (word % 256) +
                                   65536 * (fault_chosen[k] + (has_text(path, "u_ram_hi") ? 64 : 0)), 2);
        fault_note_job(FAULT_MODEL_DATA, job, n_bits);
      end
    if (has_text(path, "u_xw_ram")) begin
      fault_xw_bits.push_back(n_bits);
      fault_told_memory = FAULT_MODEL_DATA;
      fault_told_word   = -1;
    end

    // a payload word not yet read is the beat its distance from the read pointer names
    if (has_text(path, "u_egress") && has_text(path, "u_fifo.u_ram")) begin
      logic [7:0] rd;
      int         offset;
      rd     = 8'(u_dut.u_egress.u_fifo.rd_q);
      offset = (word - int'(rd[6:0])) & 127;
      if (offset < int'(8'(u_dut.u_egress.u_fifo.wr_q - u_dut.u_egress.u_fifo.rd_q)))
        fault_note_job(FAULT_MODEL_PAYLOAD, int'(fault_fifo_read + longint'(8'(rd - fault_fifo_rd_prev))) + offset,
                       n_bits);
    end
  endfunction

  // an error told to the model that no read met, because its word was written over first
  function automatic void fault_withdraw();
    if (fault_told_memory < 0) return;
    if (fault_told_word < 0) begin
      if (fault_xw_bits.size() > 0) fault_xw_bits.delete(fault_xw_bits.size() - 1);
    end else begin
      u_model_mon.note_fault(fault_told_memory, fault_told_word, 0);
    end
    fault_told_memory = -1;
  endfunction

  // wait until the counter at addr rises or the damaged word is written over; a word written over
  // before the counter moved was never read, so it does not count
  task automatic fault_await(input logic [15:0] addr, input logic [31:0] count0, input int array,
                             input int word, input longint limit, output bit counted);
    logic [31:0] now;
    longint      start;
    start   = cycle;
    counted = 1'b0;
    forever begin
      u_apb.read(addr, now);
      if (now != count0) begin
        counted = 1'b1;
        return;
      end
      if (tb_word_changed(fault_arrays[array].path, word) != 0) begin
        wait_cycles(12);
        u_apb.read(addr, now);
        counted = now != count0;
        if (!counted) begin
          $display("  the word was written over before any read");
          fault_withdraw();
        end
        return;
      end
      if (cycle - start > limit) begin
        $display("  the word was not read within %0d cycles", limit);
        fault_withdraw();
        return;
      end
      wait_cycles(8);
    end
  endtask

  // headers as sent, in order
  function automatic void fault_headers(ref hdr_fields_t h[$], ref int err_records);
    int start;
    bit err;
    start = 0;
    err   = 1'b0;
    err_records = 0;
    h.delete();
    for (int k = 0; k < u_switch.beats.size(); k++) begin
      if (k == start && k + 3 < u_switch.beats.size())
        h.push_back(u_sb.decode_header(u_switch.beats[k].data, u_switch.beats[k + 1].data,
                                       u_switch.beats[k + 2].data, u_switch.beats[k + 3].data));
      if (u_switch.beats[k].user[1]) err = 1'b1;
      if (u_switch.beats[k].last) begin
        start = k + 1;
        if (err) err_records++;
        err = 1'b0;
      end
    end
  endfunction

  // memories whose planted errors the C model follows, so their tests compare every record with it. A
  // double-bit error in the data bits of a staging or extrinsic word corrupts what the burst reads, which
  // the model does not follow; the payload FIFO test flips check bits only
  function automatic bit fault_model_knows(input string mem, input int n_bits);
    if (mem == "plan0" || mem == "plan1" || mem == "ccfg") return 1'b1;
    if (mem == "ingress_ctx" || mem == "notch_ctx" || mem == "seq_ctx") return 1'b1;
    if (mem == "buffer_check" || mem == "link" || mem == "job" || mem == "payload" || mem == "llr") return 1'b1;
    if (mem == "buffer_data") return 1'b1;
    return n_bits == 1 && (mem == "staging" || mem == "extrinsic");
  endfunction

  // the unit boundaries follow the model where the data reach them as written; timing recovery reads
  // zero samples behind a broken link, and broken samples, symbols or LLRs change what follows
  function automatic bit fault_unit_follows(input string mem, input int n_bits);
    return fault_model_knows(mem, n_bits) && !(n_bits == 2 && (mem == "link" || mem == "llr" || mem == "buffer_data"));
  endfunction

  // single-bit errors at random live words, bits and cycles of one memory
  task automatic test_fault_sbe(input string mem, input int n_wanted);
    hdr_fields_t h[$];
    int          err_records;
    int          n_sbe_headers;
    logic [31:0] sbe;
    logic [31:0] irq_status;
    int unsigned seed;
    watchdog_limit = 3_000_000;
    if (!$value$plusargs("fault_seed=%d", seed)) seed = 32'h5be0_0001;
    void'($urandom(seed));
    fault_planted = 0;
    fault_counted = 0;
    fault_lost    = 0;
    fault_bank    = mem == "plan1" ? 1 : 0;
    if (fault_unit_follows(mem, 1)) u_sb.unit_compare = 1'b1;
    fork
      fault_traffic("multi_carrier", fault_bank, 1'b0);
      begin
        fault_note_tick();
        fault_select(mem);

        // an extrinsic word is named by the next decoder result after its write, so it is picked in the
        // cycle after that write
        if (mem == "extrinsic") fault_poll = 1;
        if (fault_model_knows(mem, 1)) u_sb.model_mem_flags = 1'b1;
        if (fault_fixed_words) fault_sbe_fixed(mem, n_wanted);
        else if (mem == "staging") fault_sbe_staging(n_wanted);
        else fault_sbe_written(n_wanted);
        fault_injecting = 1'b0;
      end
    join
    order_check_free(mem);

    fault_headers(h, err_records);
    n_sbe_headers = 0;
    foreach (h[k]) n_sbe_headers += int'(h[k].sbe);
    u_apb.read(A_CNT_SBE, sbe);
    u_apb.read(A_IRQ_STATUS, irq_status);
    u_apb.expect_read(A_CNT_DBE, 32'h0, '1, 1'b0, "CNT_DBE after single-bit errors");
    u_apb.expect_read(A_CNT_FATAL, 32'h0, '1, 1'b0, "CNT_FATAL after single-bit errors");
    u_apb.expect_read(A_CNT_DROPPED, 32'h0, '1, 1'b0, "CNT_DROPPED after single-bit errors");
    // a word written late in the traffic may be read after it, so two reads suffice
    check(fault_counted >= 2 && (fault_counted == n_wanted || fault_fixed_words == 1'b0),
          $sformatf("%0d of %0d single-bit errors were read (%0d planted, %0d not read)",
                    fault_counted, n_wanted, fault_planted, fault_lost));
    // every memory here has one counting read for an error
    check(sbe == 32'(fault_counted), $sformatf("CNT_SBE %0d after %0d errors were read, each counts once", sbe,
                                               fault_counted));
    check(irq_status[IRQ_SBE] === 1'b1, $sformatf("IRQ_STATUS 0x%03h without SBE", irq_status));
    check(err_records == 0, $sformatf("%0d records with the TUSER error bit", err_records));
    if (fault_kind == FM_DATA)
      check(n_sbe_headers >= 1 && n_sbe_headers <= fault_counted,
            $sformatf("%0d headers with sbe after %0d corrected errors in burst data", n_sbe_headers,
                      fault_counted));

    // sbe on exactly the bursts whose open capture had a staging error corrected
    if (mem == "staging")
      foreach (h[k]) begin
        bit hit;
        hit = 1'b0;
        foreach (fault_sbe_victims[v])
          if (int'(h[k].carrier) == plan_list[fault_sbe_victims[v]].carrier &&
              int'(h[k].plan_idx) == plan_list[fault_sbe_victims[v]].plan_idx && int'(h[k].bank) == fault_bank)
            hit = 1'b1;
        check(h[k].sbe === hit, $sformatf("carrier %0d plan %0d: sbe %0d, expected %0d", h[k].carrier,
                                          h[k].plan_idx, h[k].sbe, hit));
      end
    $display("  %s: %0d planted, %0d read, %0d written over; CNT_SBE %0d, %0d headers with sbe", mem,
             fault_planted, fault_counted, fault_lost, sbe, n_sbe_headers);
  endtask

  // one error at a time in a word just written, each followed until it is read or written over
  task automatic fault_sbe_written(input int n_wanted);
    for (int n = 0; n < n_wanted + 4 && fault_counted < n_wanted && u_sb.outstanding() > 0; n++) begin
      int          array;
      int          word;
      bit          counted;
      logic [31:0] count0;
      wait_cycles(1 + $urandom_range(3000));
      u_apb.read(A_CNT_SBE, count0);
      if (fault_memory == "link") fault_pick_sample_link(40_000, array, word);
      else fault_pick(40_000, -1, array, word);
      if (word < 0) continue;
      fault_flip(array, word, 1, 0, fault_arrays[array].bits - 1);
      fault_planted++;
      fault_await(A_CNT_SBE, count0, array, word, 60_000, counted);
      if (counted) fault_counted++;
      else fault_lost++;

      // the next error is planted once this word is written over, so a later read of this one
      // cannot pass for a read of the next
      if (counted) fault_await_rewrite(array, word, 20_000);
    end
  endtask

  task automatic fault_await_rewrite(input int array, input int word, input longint limit);
    longint start;
    start = cycle;
    while (tb_word_changed(fault_arrays[array].path, word) == 0 && cycle - start < limit) wait_cycles(16);
  endtask

  // staging errors only in words of carriers inside a capture with at least 64 samples left, so
  // the sample that corrects the word belongs to that capture; each error read names its burst
  int fault_sbe_victims[$];

  task automatic fault_sbe_staging(input int n_wanted);
    fault_sbe_victims.delete();
    for (int n = 0; n < n_wanted + 4 && fault_counted < n_wanted && u_sb.outstanding() > 0; n++) begin
      int          open_carriers[$];
      int          carrier;
      int          victim;
      int          array;
      int          word;
      bit          counted;
      logic [31:0] count0;
      longint      start;
      wait_cycles(1 + $urandom_range(3000));
      start = cycle;
      do begin
        open_carriers.delete();
        for (int c = 0; c < N_CARRIERS; c++) begin
          victim = fault_capture_at(c, fault_samples_now(c));
          if (victim >= 0 && fault_capture_at(c, fault_samples_now(c) + 64) == victim) open_carriers.push_back(c);
        end
        if (open_carriers.size() == 0) wait_cycles(50);
      end while (open_carriers.size() == 0 && cycle - start < 200_000);
      if (open_carriers.size() == 0) break;

      carrier = open_carriers[$urandom_range(open_carriers.size() - 1)];
      u_apb.read(A_CNT_SBE, count0);
      fault_pick(4_000, carrier, array, word);
      if (word < 0) continue;
      victim = fault_capture_at(carrier, fault_samples_now(carrier));
      if (victim < 0 || fault_capture_at(carrier, fault_samples_now(carrier) + 8) != victim) continue;
      fault_flip(array, word, 1, 0, fault_arrays[array].bits - 1);
      fault_planted++;
      $display("  carrier %0d plan %0d open, sample %0d", carrier, plan_list[victim].plan_idx,
               fault_samples_now(carrier));
      fault_await(A_CNT_SBE, count0, array, word, 60_000, counted);
      if (counted) begin
        fault_counted++;
        fault_sbe_victims.push_back(victim);
      end else begin
        fault_lost++;
      end
    end
  endtask

  // words that are written before the traffic and read during it: the plan entries of each
  // carrier's last burst, which are read when its window opens, and the active configuration
  // words of the traffic carriers, which are read at every sample; all are planted at once
  task automatic fault_sbe_fixed(input string mem, input int n_wanted);
    logic [31:0] count0;
    logic [31:0] now;
    longint      start;
    foreach (plan_list[k]) begin
      if (fault_last_burst(plan_list[k].carrier) != k || fault_words.size() >= n_wanted) continue;
      if (mem == "ccfg") begin
        foreach (fault_arrays[a])
          if (has_text(fault_arrays[a].path, $sformatf("g_ccfg[%0d]", fault_bank)))
            fault_words.push_back(65536 * a + plan_list[k].carrier);
      end else begin
        fault_words.push_back(k);
      end
    end
    u_apb.read(A_CNT_SBE, count0);
    @(negedge clk);
    foreach (fault_words[k])
      fault_flip(fault_words[k] / 65536, fault_words[k] % 65536, 1, 0,
                 fault_arrays[fault_words[k] / 65536].bits - 1);
    fault_planted = fault_words.size();
    start = cycle;
    do begin
      wait_cycles(200);
      u_apb.read(A_CNT_SBE, now);
    end while (now < count0 + 32'(fault_planted) && cycle - start < 150_000);
    fault_counted = now - count0 >= 32'(fault_planted) ? fault_planted : int'(now - count0);
  endtask

  // a double-bit error in one live word of a memory, with the outcome of the error table
  task automatic test_fault_dbe(input string mem, input int unsigned default_seed = 32'hdbe0_0001);
    hdr_fields_t h[$];
    int          err_records;
    int          n_dbe_headers;
    int          n_dropped;
    int          victim;
    int          want;
    bit          check_victim;
    bit          ctx_victim;
    longint      beats_at_flip;
    int          owned;
    int          lost;
    logic [31:0] dbe;
    logic [31:0] fatal;
    logic [31:0] disabled;
    logic [31:0] disabled0;
    logic [31:0] irq_status;
    int unsigned seed;
    watchdog_limit = 3_000_000;
    if (!$value$plusargs("fault_seed=%d", seed)) seed = default_seed;
    void'($urandom(seed));
    fault_planted = 0;
    fault_counted = 0;
    fault_lost    = 0;
    fault_bank    = mem == "plan1" ? 1 : 0;
    victim        = -1;
    want          = -1;
    check_victim  = 1'b0;
    ctx_victim    = mem == "ingress_ctx" || mem == "notch_ctx" || mem == "seq_ctx";
    beats_at_flip = -1;
    fault_broken_page = -1;
    fault_behind      = -1;
    fault_cut_carrier = -1;
    if (fault_unit_follows(mem, 2)) u_sb.unit_compare = 1'b1;
    fork
      fault_traffic("multi_carrier", fault_bank, 1'b0);
      begin
        fault_note_tick();
        fault_select(mem);
        if (mem == "extrinsic") fault_poll = 1;
        u_sb.expect_err_bit = fault_kind == FM_PAYLOAD;
        fault_allow(fault_kind == FM_CONTROL, fault_kind == FM_DATA);
        if (fault_model_knows(mem, 2)) u_sb.model_mem_flags = 1'b1;

        // payload beats keep their data when both flipped bits are check bits, so the record
        // can still be compared with the model
        if (fault_kind == FM_PAYLOAD)
          for (int a = fault_arrays.size() - 1; a >= 0; a--)
            if (fault_arrays[a].bits != 8) fault_arrays.delete(a);

        // a control error hits the last burst of a carrier, so no later burst of that carrier
        // reads a damaged or reset context
        if (fault_kind == FM_CONTROL) begin
          victim = fault_last_burst(plan_list[$urandom_range(plan_list.size() - 1)].carrier);
          if (mem == "plan0" || mem == "plan1") begin
            fault_words.push_back(victim);
            check_victim = 1'b1;
          end else if (mem == "ccfg") begin
            foreach (fault_arrays[a])
              if (has_text(fault_arrays[a].path, $sformatf("g_ccfg[%0d]", fault_bank)))
                fault_words.push_back(65536 * a + plan_list[victim].carrier);
            check_victim = 1'b1;
          end else if (mem != "link" && mem != "job") begin
            want         = plan_list[victim].carrier;
            check_victim = 1'b1;
          end
          if (mem != "plan0" && mem != "plan1") fault_wait_mid_capture(victim);
          $display("  victim: carrier %0d plan %0d%s", plan_list[victim].carrier, victim,
                   check_victim ? "" : " (timing only, the word is one just written)");
        end else begin
          wait_cycles(20_000 + $urandom_range(20_000));
        end

        for (int n = 0; n < 6 && fault_counted == 0 && u_sb.outstanding() > 0; n++) begin
          int          array;
          int          word;
          bit          counted;
          logic [31:0] count0;
          u_apb.read(A_CNT_DBE, count0);
          u_apb.read(A_CNT_DISABLED, disabled0);
          if (mem == "link") fault_pick_sample_link(60_000, array, word);
          else fault_pick(60_000, want, array, word);
          if (word < 0) continue;
          fault_flip(array, word, 2, 0, fault_arrays[array].bits - 1);
          if (mem == "ccfg") beats_at_flip = u_chan.n_beats[plan_list[victim].carrier];

          // the burst whose capture holds the carrier's last sample and its next one is the victim
          if (ctx_victim) begin
            longint n;
            n      = fault_samples_now(want);
            victim = fault_capture_at(want, n - 1);
            check(victim >= 0 && fault_capture_at(want, n) == victim,
                  $sformatf("carrier %0d: the error after sample %0d is not inside one capture", want, n - 1));
            if (victim >= 0)
              $display("  open capture: carrier %0d plan %0d, sample %0d", want, plan_list[victim].plan_idx, n - 1);
          end
          if (mem == "link") begin
            fault_broken_page = fault_link_page(array, word);
            fault_behind      = -1;
          end
          fault_planted++;
          fault_await(A_CNT_DBE, count0, array, word, 150_000, counted);
          if (counted) fault_counted++;
          else fault_lost++;
        end
        fault_injecting = 1'b0;
      end
    join

    // pages behind a broken sample link are given back by the reclaim walk once the buffer is idle
    if (mem == "link") begin
      wait_cycles(4000);
      owned = 0;
      lost  = 0;
      for (int p = 0; p < N_PAGES; p++) begin
        if (u_dut.u_burst_buffer.u_page_alloc.page_state[p] == 2) owned++;
        if (u_dut.u_burst_buffer.u_page_alloc.page_state[p] == 3) lost++;
      end
      check(fault_behind > 0, $sformatf("page %0d with the broken link is in no chain timing recovery took",
                                        fault_broken_page));
      check(owned == 0 && lost == 0,
            $sformatf("link: %0d pages owned and %0d lost after the walk, expected 0 and 0 (%0d behind page %0d)",
                      owned, lost, fault_behind, fault_broken_page));
      check(int'(u_dut.u_burst_buffer.u_job_manager.unused_fj_count) == N_JOBS,
            $sformatf("link: %0d free jobs at the end, expected %0d",
                      u_dut.u_burst_buffer.u_job_manager.unused_fj_count, N_JOBS));
      $display("  link of page %0d broken in a chain of carrier %0d, %0d pages behind it, %0d owned at the end",
               fault_broken_page, fault_cut_carrier, fault_behind, owned);
    end else begin
      order_check_free(mem);
    end

    fault_headers(h, err_records);
    n_dbe_headers = 0;
    n_dropped     = 0;
    foreach (h[k]) begin
      n_dbe_headers += int'(h[k].dbe);
      if (h[k].status == ST_DROPPED) begin
        n_dropped++;
        check(h[k].cause == CAUSE_CTRL_MEM, $sformatf("carrier %0d plan %0d dropped with cause %0d",
                                                      h[k].carrier, h[k].plan_idx, h[k].cause));
        check(h[k].dbe === 1'b1, $sformatf("carrier %0d plan %0d dropped for a double-bit error without dbe",
                                           h[k].carrier, h[k].plan_idx));
        check(h[k].timing_offset == '0 && h[k].freq_offset == '0 && h[k].esn0 == '0,
              $sformatf("carrier %0d plan %0d dropped with timing %0d frequency %0d esn0 %0d", h[k].carrier,
                        h[k].plan_idx, h[k].timing_offset, h[k].freq_offset, h[k].esn0));
        if (check_victim)
          check(h[k].carrier == plan_list[victim].carrier && h[k].plan_idx == plan_list[victim].plan_idx,
                $sformatf("carrier %0d plan %0d dropped, the error hit carrier %0d plan %0d", h[k].carrier,
                          h[k].plan_idx, plan_list[victim].carrier, plan_list[victim].plan_idx));
        if (mem == "link")
          check(int'(h[k].carrier) == fault_cut_carrier,
                $sformatf("carrier %0d plan %0d dropped, the broken chain is of carrier %0d", h[k].carrier,
                          h[k].plan_idx, fault_cut_carrier));
      end
    end
    u_apb.read(A_CNT_DBE, dbe);
    u_apb.read(A_CNT_FATAL, fatal);
    u_apb.read(A_IRQ_STATUS, irq_status);
    check(fault_counted == 1, $sformatf("no double-bit error was read (%0d planted, %0d written over first)",
                                        fault_planted, fault_lost));
    // the error counts once, at its first counting read
    check(dbe == 1, $sformatf("CNT_DBE %0d after a double-bit error, expected 1", dbe));
    check(irq_status[IRQ_DBE] === 1'b1, $sformatf("IRQ_STATUS 0x%03h without DBE", irq_status));
    case (fault_kind)
      FM_CONTROL: begin
        check(dbe == 1 && fatal == 1, $sformatf("CNT_DBE %0d CNT_FATAL %0d after a control memory error, expected 1 and 1",
                                                dbe, fatal));
        check(irq_status[IRQ_FATAL] === 1'b1, $sformatf("IRQ_STATUS 0x%03h without FATAL", irq_status));
        check(n_dropped == 1, $sformatf("%0d dropped headers, expected exactly one", n_dropped));
        u_apb.expect_read(A_CNT_CAUSE1 + 4 * (CAUSE_CTRL_MEM - 1), 32'd1, '1, 1'b0, "CNT_CAUSE6");
        check(err_records == 0, $sformatf("%0d records with the TUSER error bit", err_records));

        // the victim of a context error: one dropped header of cause 6 with dbe and no other record
        // with dbe, each compared with the model in full
        if (ctx_victim) begin
          int n_victim;
          n_victim = 0;
          foreach (h[k])
            if (victim >= 0 && int'(h[k].carrier) == plan_list[victim].carrier &&
                int'(h[k].plan_idx) == plan_list[victim].plan_idx && int'(h[k].bank) == fault_bank) begin
              n_victim++;
              check(h[k].status == ST_DROPPED && h[k].cause == CAUSE_CTRL_MEM && h[k].dbe === 1'b1,
                    $sformatf("victim carrier %0d plan %0d: status %0d cause %0d dbe %0d", h[k].carrier,
                              h[k].plan_idx, h[k].status, h[k].cause, h[k].dbe));
            end
          check(n_victim == 1, $sformatf("%0d headers of the victim, expected one", n_victim));
          check(n_dbe_headers == 1, $sformatf("%0d headers with dbe, expected the victim's alone", n_dbe_headers));
          check(dbe == 1 && fatal == 1, $sformatf("CNT_DBE %0d CNT_FATAL %0d, expected 1 and 1", dbe, fatal));
        end

        // the broken word is rewritten as zero, so the carrier is disabled from then on and the
        // victim, its last planned burst, has no entry after it; the beat that finds the error
        // is dropped without a count, and a token may find it first
        if (mem == "ccfg") begin
          longint after;
          after = u_chan.n_beats[plan_list[victim].carrier] - beats_at_flip;
          u_apb.read(A_CNT_DISABLED, disabled);
          check(dbe == 1 && fatal == 1, $sformatf("CNT_DBE %0d CNT_FATAL %0d, expected 1 and 1", dbe, fatal));
          check(disabled0 == 0 && beats_at_flip >= 0 && after >= 1 &&
                (longint'(disabled) == after || longint'(disabled) == after - 1),
                $sformatf("CNT_DISABLED %0d before the error and %0d after %0d beats of the broken carrier",
                          disabled0, disabled, after));
          $display("  CNT_DISABLED %0d after %0d beats of carrier %0d", disabled, after, plan_list[victim].carrier);
        end
      end
      FM_DATA: begin
        check(fatal == 0, $sformatf("CNT_FATAL %0d after a data memory error", fatal));
        check(n_dropped == 0, $sformatf("%0d dropped headers after a data memory error", n_dropped));
        check(n_dbe_headers == 1, $sformatf("%0d headers with dbe, expected one", n_dbe_headers));
        check(err_records == 0, $sformatf("%0d records with the TUSER error bit", err_records));
      end
      FM_PAYLOAD: begin
        check(fatal == 0, $sformatf("CNT_FATAL %0d after a payload FIFO error", fatal));
        check(n_dropped == 0, $sformatf("%0d dropped headers after a payload FIFO error", n_dropped));
        check(err_records == 1, $sformatf("%0d records with the TUSER error bit, expected one", err_records));
      end
      default: ;
    endcase
    $display("  %s: %0d planted, %0d read; CNT_DBE %0d CNT_FATAL %0d, %0d dbe headers, %0d dropped, %0d records with the error bit",
             mem, fault_planted, fault_counted, dbe, fatal, n_dbe_headers, n_dropped, err_records);
  endtask

  // dbe_plan0 with fault seed 2, whose two flipped bits (21 and 28) leave the entry without a header
  initial begin
    wait (test_started);
    if (test_name == "dbe_plan0_seed2") begin
      test_claimed = 1'b1;
      test_fault_dbe("plan0", 2);
      test_done = 1'b1;
    end
  end

  // dbe_job with fault seed 3, which flips bits 1 and 19 of the last column of job 5's row just
  // after the row was written
  initial begin
    wait (test_started);
    if (test_name == "dbe_job_seed3") begin
      test_claimed = 1'b1;
      test_fault_dbe("job", 3);
      test_done = 1'b1;
    end
  end

  string fault_mems[$] = '{"buffer_data", "buffer_check", "link", "job", "plan0", "plan1", "llr", "extrinsic",
                           "payload", "ccfg", "ingress_ctx", "notch_ctx", "seq_ctx", "staging"};

  initial begin
    wait (test_started);
    foreach (fault_mems[k]) begin
      if (test_name == {"sbe_", fault_mems[k]}) begin
        test_claimed = 1'b1;
        test_fault_sbe(fault_mems[k], 4);
        test_done = 1'b1;
      end
      if (test_name == {"dbe_", fault_mems[k]}) begin
        test_claimed = 1'b1;
        test_fault_dbe(fault_mems[k]);
        test_done = 1'b1;
      end
    end
  end

  // decoder settings rows of codeword assembly, by job, as granted at each window open
  int cwset_carrier[N_JOBS];
  int cwset_plan[N_JOBS];
  int cwset_grants[$];

  always @(posedge clk) begin
    if (u_dut.dec_wr.valid === 1'b1) begin
      cwset_carrier[int'(u_dut.dec_wr.job)] = int'(u_dut.job_req.carrier);
      cwset_plan[int'(u_dut.dec_wr.job)]    = int'(u_dut.job_req.plan_idx);
      cwset_grants.push_back(int'(u_dut.dec_wr.job));
    end
  end

  // errors in the settings rows of the first four jobs, planted right after their grants; a row
  // is read when its codeword leaves assembly, long after, and never rewritten before its burst ends
  task automatic test_fault_cwset(input int n_bits);
    hdr_fields_t h[$];
    int          err_records;
    int          n_flag;
    int          n_dropped;
    int          n_rows;
    int          victim;
    int          victim_carrier;
    int          victim_plan;
    logic [31:0] sbe0;
    logic [31:0] dbe0;
    logic [31:0] now;
    logic [31:0] sbe;
    logic [31:0] dbe;
    logic [31:0] fatal;
    logic [31:0] irq_status;
    longint      start;
    int unsigned seed;
    watchdog_limit = 3_000_000;
    if (!$value$plusargs("fault_seed=%d", seed)) seed = 32'hc5e7_0001;
    void'($urandom(seed));
    n_rows = n_bits == 1 ? 4 : 1;
    victim = -1;
    victim_carrier = -1;
    victim_plan    = -1;
    cwset_grants.delete();
    if (n_bits == 1) u_sb.unit_compare = 1'b1;
    fork
      fault_traffic("multi_carrier", 0, 1'b0);
      begin
        fault_note_tick();
        u_sb.model_mem_flags = 1'b1;
        fault_select("cwset");
        while (cwset_grants.size() < 4) @(posedge clk);
        u_apb.read(A_CNT_SBE, sbe0);
        u_apb.read(A_CNT_DBE, dbe0);
        @(negedge clk);
        for (int k = 0; k < n_rows; k++) begin
          int job;
          int a;
          job = cwset_grants[n_rows == 1 ? $urandom_range(3) : k];
          a   = $urandom_range(fault_arrays.size() - 1);

          // +cwset_long aims the double error at long_code (row bit 112, bit 48 of the second
          // column) and the bit below it
          if (n_bits == 2 && $test$plusargs("cwset_long")) begin
            foreach (fault_arrays[c])
              if (fault_arrays[c].bits == 57) begin
                flip_mem_bit(fault_arrays[c].path, job, 48);
                flip_mem_bit(fault_arrays[c].path, job, 47);
                u_model_mon.note_fault(FAULT_MODEL_DROP, job, 2);
                $display("  long_code and short_rows[5] flipped in row %0d at cycle %0d", job, cycle);
              end
          end else begin
            fault_flip(a, job, n_bits, 0, fault_arrays[a].bits - 1);
          end
          if (n_bits == 2) victim = job;
        end
        fault_planted = n_rows;

        // the hit burst is dropped with cause 6; the others must not change
        if (victim >= 0) begin
          victim_carrier = cwset_carrier[victim];
          victim_plan    = cwset_plan[victim];
          foreach (u_sb.exp_q[victim_carrier][k])
            if (u_sb.exp_q[victim_carrier][k].plan_idx == victim_plan) begin
              u_sb.exp_q[victim_carrier][k].dbe       = 1;
              u_sb.exp_q[victim_carrier][k].status_ok = 4'b1000;
              u_sb.exp_q[victim_carrier][k].cause     = int'(CAUSE_CTRL_MEM);
            end
          $display("  victim: job %0d, carrier %0d plan %0d", victim, victim_carrier, victim_plan);
        end
        start = cycle;
        do begin
          wait_cycles(500);
          u_apb.read(n_bits == 1 ? A_CNT_SBE : A_CNT_DBE, now);
        end while (now < (n_bits == 1 ? sbe0 : dbe0) + 32'(n_rows) && cycle - start < 400_000);
        fault_injecting = 1'b0;
      end
    join
    order_check_free("cwset");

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
      end
    end
    u_apb.read(A_CNT_SBE, sbe);
    u_apb.read(A_CNT_DBE, dbe);
    u_apb.read(A_CNT_FATAL, fatal);
    u_apb.read(A_IRQ_STATUS, irq_status);
    check(n_dropped == (n_bits == 2 ? 1 : 0), $sformatf("%0d dropped headers after %0d-bit settings errors",
                                                      n_dropped, n_bits));
    check(err_records == 0, $sformatf("%0d records with the TUSER error bit", err_records));
    if (n_bits == 1) begin
      // each row is read at hand-over once, so each error counts once
      check(sbe == sbe0 + 32'(n_rows), $sformatf("CNT_SBE %0d -> %0d after %0d single-bit errors", sbe0, sbe,
                                                 n_rows));
      check(irq_status[IRQ_SBE] === 1'b1, $sformatf("IRQ_STATUS 0x%03h without SBE", irq_status));
      check(dbe == 0 && fatal == 0, $sformatf("CNT_DBE %0d CNT_FATAL %0d after single-bit errors", dbe, fatal));
      check(n_flag == 0, $sformatf("%0d headers with dbe after single-bit errors", n_flag));
    end else begin
      check(dbe == dbe0 + 32'd1 && fatal == 32'd1,
            $sformatf("CNT_DBE %0d -> %0d, CNT_FATAL %0d after a settings double-bit error, expected +1 and 1",
                      dbe0, dbe, fatal));
      check(irq_status[IRQ_DBE] === 1'b1 && irq_status[IRQ_FATAL] === 1'b1,
            $sformatf("IRQ_STATUS 0x%03h without DBE and FATAL", irq_status));
      check(n_flag == 1, $sformatf("%0d headers with dbe, expected one", n_flag));
    end
    $display("  cwset: %0d rows hit with %0d-bit errors; CNT_SBE %0d CNT_DBE %0d CNT_FATAL %0d, %0d dbe headers",
             n_rows, n_bits, sbe, dbe, fatal, n_flag);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "sbe_cwset" || test_name == "dbe_cwset") begin
      test_claimed = 1'b1;
      test_fault_cwset(test_name == "sbe_cwset" ? 1 : 2);
      test_done = 1'b1;
    end
  end

  // upsets spread evenly over the units: each upset goes to one copy of a random triplicated
  // register of the next unit in turn, at a random bit and cycle
  task automatic test_tmr_units();
    string       copies[$];
    string       units[$];
    int          unit_of[$];
    int          per_unit[$];
    longint      start;
    longint      span;
    logic [31:0] tmr_count;
    logic [31:0] seen;
    logic [SLOT_W-1:0] slot0;
    int          n;
    int          n_upsets;
    int          done_upsets;
    int          n_odd;
    int unsigned seed;

    watchdog_limit = 4_000_000;
    n = tb_find_memories("q_r");
    for (int k = 0; k < n; k++) begin
      string path;
      string unit;
      int    at;
      int    u;
      path = tb_memory_path(k);
      at   = -1;
      for (int j = 0; j + 6 <= path.len(); j++)
        if (at < 0 && path.substr(j, j + 5) == "u_dut.") at = j + 6;
      if (at < 0) continue;
      unit = "";
      for (int j = at; j < path.len() && path[j] != "."; j++) unit = {unit, string'(path[j])};
      u = -1;
      foreach (units[m]) if (units[m] == unit) u = m;
      if (u < 0) begin
        units.push_back(unit);
        per_unit.push_back(0);
        u = units.size() - 1;
      end
      copies.push_back(path);
      unit_of.push_back(u);
    end
    check(units.size() >= 11, $sformatf("register copies found in %0d units, expected 11", units.size()));
    if (copies.size() == 0) return;

    slot0 = u_timing.next_slot;
    start = cycle;
    test_traffic("multi_carrier", 1'b1);
    span = cycle - start;
    save_stream(clean_stream);
    u_apb.expect_read(A_CNT_TMR, 32'h0, '1, 1'b0, "CNT_TMR after the clean run");
    $display("  clean run: %0d beats in %0d cycles, %0d register copies in %0d units", clean_stream.size(),
             span, copies.size(), units.size());
    u_switch.beats.delete();
    u_timing.next_slot = slot0;

    n_upsets    = 30 * units.size();
    done_upsets = 0;
    n_odd       = 0;
    if (!$value$plusargs("upset_seed=%d", seed)) seed = 32'h7a11_0003;
    void'($urandom(seed));
    fork
      test_traffic("multi_carrier", 1'b1);
      begin
        longint gap;
        wait (u_chan.playing === 1'b1);
        gap = (span * 3 / 4) / n_upsets;
        for (int k = 0; k < n_upsets; k++) begin
          int    u;
          int    pick;
          int    bit_index;
          int    c;
          int    status;
          wait_cycles(1 + longint'($urandom_range(32'(2 * gap - 1))));
          u    = k % units.size();
          pick = $urandom_range(copies.size() - 1);
          // the next copy of unit u from a random starting point
          c = -1;
          for (int j = 0; j < copies.size() && c < 0; j++)
            if (unit_of[(pick + j) % copies.size()] == u) c = (pick + j) % copies.size();
          bit_index = $urandom_range(tb_vector_bits(copies[c]) - 1);
          @(negedge clk);
          upset_copy_bit(copies[c], bit_index, status);
          if (status != 0) error($sformatf("cannot flip %s", copies[c]));
          else begin
            done_upsets++;
            per_unit[u]++;
          end
          wait_cycles(16);
          u_apb.read(A_CNT_TMR, seen);
          if (seen != 32'(done_upsets)) begin
            if (n_odd < 10)
              $display("  upset %0d in bit %0d of %s: CNT_TMR %0d", done_upsets, bit_index, copies[c], seen);
            n_odd++;
            done_upsets = int'(seen);
          end
        end
      end
    join
    compare_stream(clean_stream, "upset run");
    u_apb.read(A_CNT_TMR, tmr_count);
    check(n_odd == 0, $sformatf("%0d of %0d upsets did not add exactly one to CNT_TMR", n_odd, n_upsets));
    check(tmr_count == 32'(done_upsets),
          $sformatf("CNT_TMR %0d, the per-upset readings summed to %0d", tmr_count, done_upsets));
    foreach (units[u]) begin
      $display("  %s: %0d upsets", units[u], per_unit[u]);
      check(per_unit[u] >= 20, $sformatf("only %0d upsets in %s", per_unit[u], units[u]));
    end
    order_check_free("upset run");
  endtask

  initial begin
    wait (test_started);
    if (test_name == "tmr_units") begin
      test_claimed = 1'b1;
      test_tmr_units();
      test_done = 1'b1;
    end
  end

  // plan entry of a noise capture or a short entry; code 0 is the (32,26) code, 608 symbols
  localparam int CTX_LEN = 608;

  function automatic logic [63:0] ctx_plan_entry(input int carrier, input int start, input int length);
    logic [63:0] e;
    e        = '0;
    e[4:0]   = 5'(carrier);
    e[28:5]  = 24'(start);
    e[40:29] = 12'(length);
    return e;
  endfunction

  // flip two bits of one carrier's word in a context memory, found as fault_select lists it
  function automatic void ctx_plant(input string mem, input int carrier);
    fault_arrays.delete();
    fault_memory = mem;
    find_memories();
    if (mem == "ingress_ctx") fault_add('{"u_ingress.u_ctx_ram"}, '{46, 46});
    else fault_add('{"u_sequencer.u_ctx_a"}, '{46, 45});
    check(fault_arrays.size() > 0, $sformatf("no ram model array found for %s", mem));
    if (fault_arrays.size() > 0) fault_flip(0, carrier, 2, 0, fault_arrays[0].bits - 1);
  endfunction

  // scrub tokens find context errors in the open captures of carriers 6 (ingress context) and 20
  // (context a), and a switch disables both before their next sample; each capture ends at the
  // disabled visit with one header of cause 6 and dbe. A later switch enables carrier 20 again,
  // whose captures the model still predicts, while the reset ingress context of carrier 6 would
  // differ from the model's
  task automatic test_dbe_ctx_disable();
    exp_burst    x;
    logic [SLOT_W-1:0] slot;
    logic [31:0] data;
    longint      start;
    int          carriers[$];
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    u_sb.model_compare = 1'b1;
    u_sb.model_mem_flags = 1'b1;
    reset_and_init();

    tbl_write(T_CODE, 0, 64'h0);
    tbl_write(T_UW, 0, 64'h0123_4567_89AB_CDEF);
    tbl_write(T_UW, 1, 64'hFEDC_BA98_7654_3210);
    carriers = '{6, 9, 20};
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, 64'h0);
      tbl_write(T_CCFG, c, 64'h0);
    end
    foreach (carriers[k]) begin
      tbl_write(T_PLAN, k, ctx_plan_entry(carriers[k], 500, CTX_LEN));
      tbl_write(T_PLAN_INDEX, carriers[k], {47'h0, 9'd1, 8'(k)});
      tbl_write(T_CCFG, carriers[k], CCFG_ON);
    end
    // scrub tokens after four idle cycles
    reg_write(A_CTRL, CTRL_RUN | (32'h1 << 8) | (32'd4 << 16));
    tb_loop_settings();
    slot = u_timing.next_slot;
    commit_and_tick();

    // the next bank keeps carrier 9 alone, without entries
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, 64'h0);
      tbl_write(T_CCFG, c, c == 9 ? CCFG_ON : 64'h0);
    end
    commit();

    foreach (carriers[k]) begin
      x = new();
      x.carrier   = carriers[k];
      x.bank      = 1;
      x.plan_idx  = k;
      x.slot      = slot;
      x.status_ok = 4'b0110;
      if (carriers[k] != 9) begin
        x.status_ok = 4'b1000;
        x.cause     = CAUSE_CTRL_MEM;
        x.dbe       = 1;
      end
      x.name = "dbe_ctx_disable";
      u_sb.expect_burst(x);
    end

    // 700 samples, inside the captures (500 to 1,731), then the errors with the beats stopped
    u_switch.ready_percent = 70;
    u_chan.flush();
    for (int c = 0; c < N_CARRIERS; c++) u_chan.weight[c] = 0;
    foreach (carriers[k]) u_chan.weight[carriers[k]] = 1;
    u_chan.noise_amp = 200;
    foreach (carriers[k])
      for (int n = 0; n < 700; n++) u_chan.push(carriers[k], u_chan.noise(), u_chan.noise());
    u_chan.start();
    u_chan.drain();
    u_chan.stop();
    wait_cycles(50);
    @(negedge clk);
    ctx_plant("ingress_ctx", 6);
    ctx_plant("seq_ctx", 20);

    // tokens find both errors; later tokens visit the carriers again before the switch
    start = cycle;
    do begin
      wait_cycles(100);
      u_apb.read(A_CNT_DBE, data);
    end while (data < 2 && cycle - start < 20_000);
    check(data == 2, $sformatf("CNT_DBE %0d before the switch, expected 2 found by tokens", data));
    wait_cycles(3000);
    u_apb.expect_read(A_CNT_FATAL, 32'd2, '1, 1'b0, "CNT_FATAL before the switch");
    u_apb.expect_read(A_CNT_DROPPED, 32'd0, '1, 1'b0, "CNT_DROPPED before the switch");
    u_timing.tick();
    wait_cycles(20);
    u_apb.expect_read(A_STATUS, 32'h1, 32'h7, 1'b0, "bank 0 active after the disabling switch");

    // carrier 9's capture runs on across the switch; carriers 6 and 20 send while disabled
    foreach (carriers[k])
      for (int n = 0; n < 1400; n++) u_chan.push(carriers[k], u_chan.noise(), u_chan.noise());
    u_chan.start();
    u_chan.drain();
    u_chan.stop();
    wait_cycles(20_000);
    u_apb.expect_read(A_CNT_CAUSE1 + 4 * (CAUSE_CTRL_MEM - 1), 32'd2, '1, 1'b0, "CNT_CAUSE6");
    u_apb.expect_read(A_CNT_CAUSE1 + 4 * (CAUSE_DISABLED - 1), 32'd0, '1, 1'b0, "CNT_CAUSE7");
    u_apb.expect_read(A_CNT_DISABLED, 32'd2800, '1, 1'b0, "CNT_DISABLED");

    // the shadow bank holds the first plan again, without carrier 6
    tbl_write(T_PLAN_INDEX, 6, 64'h0);
    tbl_write(T_CCFG, 6, 64'h0);
    slot = u_timing.next_slot;
    foreach (carriers[k]) begin
      if (carriers[k] == 6) continue;
      x = new();
      x.carrier   = carriers[k];
      x.bank      = 1;
      x.plan_idx  = k;
      x.slot      = slot;
      x.status_ok = 4'b0110;
      x.name      = "dbe_ctx_disable";
      u_sb.expect_burst(x);
    end
    commit_and_tick();
    u_chan.weight[6] = 0;
    foreach (carriers[k])
      if (carriers[k] != 6)
        for (int n = 0; n < 1900; n++) u_chan.push(carriers[k], u_chan.noise(), u_chan.noise());
    u_chan.start();
    u_chan.drain();
    u_chan.stop();
    start = cycle;
    while (u_sb.outstanding() > 0 && cycle - start < 200_000) wait_cycles(100);
    wait_cycles(2000);
    u_apb.expect_read(A_CNT_DBE, 32'd2, '1, 1'b0, "CNT_DBE at the end");
    u_apb.expect_read(A_CNT_DROPPED, 32'd2, '1, 1'b0, "CNT_DROPPED at the end");
    order_check_free("dbe_ctx_disable");
    $display("  %0d headers", u_sb.n_headers);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "dbe_ctx_disable") begin
      test_claimed = 1'b1;
      test_dbe_ctx_disable();
      test_done = 1'b1;
    end
  end

  // a double-bit error in context a of carrier 5 early in its capture, before the detection
  // request: one header of cause 6, and no cancel is left for the job. The next superframe's 127
  // short entries take every other job, so the capture after them gets the victim's job again
  // and must keep its detection result
  localparam int EARLY_CARRIER = 5;
  localparam int EARLY_SHORT = N_JOBS - 1;

  task automatic test_dbe_seq_ctx_early();
    exp_burst    x;
    logic [SLOT_W-1:0] slot;
    logic [31:0] data;
    longint      start;
    int          victim_job;
    build_reg_map();
    model_reset();
    reg_model[A_STATUS] = 32'h1;
    u_sb.model_compare = 1'b1;
    u_sb.model_mem_flags = 1'b1;
    reset_and_init();

    tbl_write(T_CODE, 0, 64'h0);
    tbl_write(T_UW, 0, 64'h0123_4567_89AB_CDEF);
    tbl_write(T_UW, 1, 64'hFEDC_BA98_7654_3210);
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, 64'h0);
      tbl_write(T_CCFG, c, c == EARLY_CARRIER ? CCFG_ON : 64'h0);
    end
    tbl_write(T_PLAN, 0, ctx_plan_entry(EARLY_CARRIER, 200, CTX_LEN));
    tbl_write(T_PLAN_INDEX, EARLY_CARRIER, {47'h0, 9'd1, 8'd0});
    reg_write(A_CTRL, CTRL_RUN);
    tb_loop_settings();
    slot = u_timing.next_slot;
    commit_and_tick();

    // the victim: one header of cause 6 with dbe, also compared with the model
    x = new();
    x.carrier   = EARLY_CARRIER;
    x.bank      = 1;
    x.plan_idx  = 0;
    x.slot      = slot;
    x.status_ok = 4'b1000;
    x.cause     = CAUSE_CTRL_MEM;
    x.dbe       = 1;
    x.name      = "dbe_seq_ctx_early";
    u_sb.expect_burst(x);

    // 60 samples into the capture (k 76, the request goes out at k 160), then the error
    u_switch.ready_percent = 100;
    u_chan.flush();
    for (int c = 0; c < N_CARRIERS; c++) u_chan.weight[c] = 0;
    u_chan.weight[EARLY_CARRIER] = 1;
    u_chan.noise_amp = 200;
    for (int n = 0; n < 260; n++) u_chan.push(EARLY_CARRIER, u_chan.noise(), u_chan.noise());
    u_chan.start();
    u_chan.drain();
    u_chan.stop();
    wait_cycles(50);
    @(negedge clk);
    ctx_plant("seq_ctx", EARLY_CARRIER);

    // samples past the planned close (1,431), so the model's record of the victim is ready
    for (int n = 0; n < 1400; n++) u_chan.push(EARLY_CARRIER, u_chan.noise(), u_chan.noise());
    u_chan.start();
    u_chan.drain();
    u_chan.stop();
    wait_cycles(20_000);
    victim_job = u_sb.grant_plan[EARLY_CARRIER] == 0 && u_sb.grant_bank[EARLY_CARRIER] == 1 ?
        u_sb.grant_job[EARLY_CARRIER] : -1;
    u_apb.expect_read(A_CNT_DBE, 32'd1, '1, 1'b0, "CNT_DBE after the error");
    u_apb.expect_read(A_CNT_CAUSE1 + 4 * (CAUSE_CTRL_MEM - 1), 32'd1, '1, 1'b0, "CNT_CAUSE6");
    check(u_sb.outstanding() == 0, "the victim's header is missing");

    // short entries two samples apart from sample 10, then a capture from sample 600
    for (int k = 0; k < EARLY_SHORT; k++)
      tbl_write(T_PLAN, k, ctx_plan_entry(EARLY_CARRIER, 10 + 2 * k, 1));
    tbl_write(T_PLAN, EARLY_SHORT, ctx_plan_entry(EARLY_CARRIER, 600, CTX_LEN));
    tbl_write(T_PLAN_INDEX, EARLY_CARRIER, {47'h0, 9'(EARLY_SHORT + 1), 8'd0});
    tbl_write(T_CCFG, EARLY_CARRIER, CCFG_ON);
    slot = u_timing.next_slot;
    for (int k = 0; k <= EARLY_SHORT; k++) begin
      x = new();
      x.carrier   = EARLY_CARRIER;
      x.bank      = 0;
      x.plan_idx  = k;
      x.slot      = slot;
      x.status_ok = k < EARLY_SHORT ? 4'b1000 : 4'b0110;
      x.cause     = k < EARLY_SHORT ? int'(CAUSE_PLAN_SHORT) : -1;
      x.name      = "dbe_seq_ctx_early";
      u_sb.expect_burst(x);
    end
    commit_and_tick();
    for (int n = 0; n < 2000; n++) u_chan.push(EARLY_CARRIER, u_chan.noise(), u_chan.noise());
    u_chan.start();
    u_chan.drain();
    u_chan.stop();
    start = cycle;
    while (u_sb.outstanding() > 0 && cycle - start < 100_000) wait_cycles(100);
    wait_cycles(2000);

    // the capture must have had the victim's job, or the test missed its window
    check(victim_job >= 0 && u_sb.grant_plan[EARLY_CARRIER] == EARLY_SHORT &&
          u_sb.grant_bank[EARLY_CARRIER] == 0 && u_sb.grant_job[EARLY_CARRIER] == victim_job,
          $sformatf("the last capture had job %0d (plan %0d), the victim job %0d",
                    u_sb.grant_job[EARLY_CARRIER], u_sb.grant_plan[EARLY_CARRIER], victim_job));
    u_apb.expect_read(A_CNT_DBE, 32'd1, '1, 1'b0, "CNT_DBE at the end");
    u_apb.expect_read(A_CNT_FATAL, 32'd1, '1, 1'b0, "CNT_FATAL at the end");
    u_apb.expect_read(A_CNT_CAUSE1 + 4 * (CAUSE_PLAN_SHORT - 1), 32'(EARLY_SHORT), '1, 1'b0, "CNT_CAUSE5");
    order_check_free("dbe_seq_ctx_early");
    $display("  victim job %0d, %0d headers", victim_job, u_sb.n_headers);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "dbe_seq_ctx_early") begin
      test_claimed = 1'b1;
      test_dbe_seq_ctx_early();
      test_done = 1'b1;
    end
  end

  // a double-bit error in the decoder's extrinsic and decision RAM while the switch holds ready
  // low and the burst buffer is full: the hit burst alone carries dbe, the buffer-full drops get
  // their headers, every other burst matches the model, and every page and job comes back
  task automatic test_dbe_stall_full();
    hdr_fields_t h[$];
    int          stall_samples;
    int          err_records;
    int          n_dbe_headers;
    int          n_full;
    logic [31:0] dbe;
    logic [31:0] fatal;
    logic [31:0] full;
    int unsigned seed;
    watchdog_limit = 3_000_000;
    if (!$value$plusargs("fault_seed=%d", seed)) seed = 32'h57a1_0001;
    void'($urandom(seed));
    fault_samples = 70_000;
    stall_samples = 62_000;
    void'($value$plusargs("stall_samples=%d", stall_samples));
    fault_planted = 0;
    fault_counted = 0;
    fault_lost    = 0;
    fork
      fault_traffic("empty_slots", 0, 1'b1);
      begin
        int          first;
        int          array;
        int          word;
        bit          counted;
        logic [31:0] count0;
        wait (u_chan.playing === 1'b1);
        u_switch.stall = 1'b1;
        fault_note_tick();
        fault_select("extrinsic");
        fault_allow(1'b1, 1'b1);

        // a burst that waits behind the stalled decoder can hold just its symbol pages, so the
        // stall lasts 13 slots to have more than 1,280 pages asked for
        first = plan_list[0].carrier;
        while (u_chan.n_beats[first] < fault_tick_beats[first] + stall_samples) wait_cycles(50);

        // a word the decoder writes while egress is held, else a decision word egress will read
        for (int n = 0; n < 4 && fault_counted == 0; n++) begin
          u_apb.read(A_CNT_DBE, count0);
          fault_pick(3000, -1, array, word);
          if (word < 0) begin
            array = 0;
            foreach (fault_arrays[a]) if (has_text(fault_arrays[a].path, "g_row[0].g_col[0]")) array = a;
            word = $urandom_range(127);
            void'(tb_snap_memory(fault_arrays[array].path, fault_arrays[array].depth));
            $display("  the decoder wrote nothing in 3,000 cycles, so a held decision word is hit");
            @(negedge clk);
          end
          fault_flip(array, word, 2, 0, fault_arrays[array].bits - 1);
          fault_planted++;
          if (n == 0) begin
            wait_cycles(2000);
            u_switch.stall = 1'b0;
          end
          fault_await(A_CNT_DBE, count0, array, word, 200_000, counted);
          if (counted) fault_counted++;
          else fault_lost++;
        end
        u_switch.stall = 1'b0;
        fault_injecting = 1'b0;
      end
    join
    fault_samples = 0;
    order_check_free("stall and full buffer");

    fault_headers(h, err_records);
    n_dbe_headers = 0;
    n_full        = 0;
    foreach (h[k]) begin
      n_dbe_headers += int'(h[k].dbe);
      if (h[k].status == ST_DROPPED) begin
        check(h[k].cause == CAUSE_BUF_FULL, $sformatf("carrier %0d plan %0d dropped with cause %0d",
                                                      h[k].carrier, h[k].plan_idx, h[k].cause));
        n_full++;
      end
    end
    u_apb.read(A_CNT_DBE, dbe);
    u_apb.read(A_CNT_FATAL, fatal);
    u_apb.read(A_CNT_CAUSE1, full);
    check(fault_counted == 1, $sformatf("no double-bit error was read (%0d planted, %0d written over first)",
                                        fault_planted, fault_lost));
    check(n_full >= 1 && full == 32'(n_full),
          $sformatf("%0d buffer-full headers, CNT_CAUSE1 %0d: the buffer never filled", n_full, full));
    check(dbe == 1 && fatal == 0, $sformatf("CNT_DBE %0d CNT_FATAL %0d after a decoder RAM error, expected 1 and 0",
                                            dbe, fatal));
    check(n_dbe_headers == 1, $sformatf("%0d headers with dbe, expected one", n_dbe_headers));
    check(err_records == 0, $sformatf("%0d records with the TUSER error bit", err_records));
    $display("  %0d headers, %0d buffer-full drops, %0d with dbe; CNT_DBE %0d", h.size(), n_full, n_dbe_headers,
             dbe);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "dbe_stall_full") begin
      test_claimed = 1'b1;
      test_dbe_stall_full();
      test_done = 1'b1;
    end
  end

  // a double-bit error in the job-table row of the third burst to close, planted once the close
  // has written the row, so that the detection result or the dispatch read of timing recovery
  // finds it: one dropped header, the error counted once, every page free after the drain, and a
  // later superframe of noise bursts gets every page it needs
  task automatic test_dbe_job_window();
    string       rows[$];
    int          job;
    int          n_closed;
    hdr_fields_t h[$];
    int          n_dropped;
    logic [31:0] dbe;
    logic [31:0] fatal;
    logic [63:0] plan[$];
    logic [SLOT_W-1:0] slot;
    int          carriers[$];
    job = -1;
    u_sb.model_mem_flags = 1'b0;
    fork
      test_traffic("multi_carrier", 1'b0);
      begin
        longint start;
        wait (u_chan.playing === 1'b1);
        find_memories();
        for (int c = 0; c < 4; c++)
          foreach (memories[k])
            if (has_text(memories[k], "u_job_ram") && has_text(memories[k], $sformatf("g_col[%0d]", c)))
              rows.push_back(memories[k]);
        check(rows.size() == 4, $sformatf("%0d job table arrays, expected 4", rows.size()));
        for (int c = 0; c < N_CARRIERS; c++)
          for (int k = 0; k < u_sb.exp_q[c].size(); k++) begin
            u_sb.exp_q[c][k].status_ok = 4'b1111;
            u_sb.exp_q[c][k].cause = -1;
            u_sb.exp_q[c][k].dbe = -1;
          end
        n_closed = 0;
        start = cycle;
        while (n_closed < 3 && cycle - start < 400_000) begin
          @(negedge clk);
          if (u_dut.job_close.valid === 1'b1 && u_dut.job_close.aborted === 1'b0) begin
            n_closed++;
            job = int'(u_dut.job_close.job);
          end
        end
        if (n_closed == 3 && rows.size() > 0) begin
          bit written;
          foreach (rows[c]) void'(tb_snap_memory(rows[c], N_JOBS));
          start   = cycle;
          written = 1'b0;
          do begin
            @(negedge clk);
            foreach (rows[c]) if (tb_word_changed(rows[c], job) == 1) written = 1'b1;
          end while (!written && cycle - start < 200);
          check(cycle - start < 200, $sformatf("row of job %0d not written after its close", job));
          flip_mem_bit(rows[0], job, 5);
          flip_mem_bit(rows[0], job, 37);
          $display("  double-bit error in the row of job %0d, %0d cycles after its close", job,
                   cycle - start);
        end else begin
          job = -1;
        end
      end
    join
    check(job >= 0, "no close to aim at");
    check(u_sb.outstanding() == 0, $sformatf("%0d headers missing", u_sb.outstanding()));

    qdata_headers(h);
    n_dropped = 0;
    foreach (h[k]) begin
      if (h[k].status == ST_DROPPED) begin
        check(h[k].cause == CAUSE_CTRL_MEM && h[k].dbe === 1'b1 && h[k].payload_bytes == 0,
              $sformatf("carrier %0d plan %0d dropped with cause %0d dbe %b", h[k].carrier, h[k].plan_idx,
                        h[k].cause, h[k].dbe));
        n_dropped++;
      end else begin
        check(h[k].status == ST_DECODED && h[k].dbe === 1'b0,
              $sformatf("carrier %0d plan %0d status %0d dbe %b", h[k].carrier, h[k].plan_idx, h[k].status,
                        h[k].dbe));
      end
    end
    check(h.size() == 8 && n_dropped == 1, $sformatf("%0d headers, %0d dropped, expected 8 and 1", h.size(),
                                                      n_dropped));
    u_apb.read(A_CNT_DBE, dbe);
    u_apb.read(A_CNT_FATAL, fatal);
    check(dbe == 32'd1 && fatal == 32'd1, $sformatf("CNT_DBE %0d, CNT_FATAL %0d, expected 1 and 1", dbe, fatal));
    u_apb.expect_read(A_CNT_SBE, 32'h0, '1, 1'b0, "CNT_SBE");
    wait_cycles(4000);
    order_check_free("dbe_job_window");

    // a superframe of long noise bursts on four carriers, two each, in the other bank
    order_tables();
    carriers = '{0, 7, 18, 31};
    foreach (carriers[k]) begin
      plan.push_back(order_entry(carriers[k], 100 + 10 * k, 2240, 0, 0, k % 4));
      plan.push_back(order_entry(carriers[k], 4700 + 10 * k, 2240, 0, 0, (k + 1) % 4));
    end
    foreach (plan[k]) tbl_write(T_PLAN, k, plan[k]);
    for (int c = 0; c < N_CARRIERS; c++) begin
      tbl_write(T_PLAN_INDEX, c, 64'h0);
      tbl_write(T_CCFG, c, 64'h0);
    end
    foreach (carriers[k]) begin
      tbl_write(T_PLAN_INDEX, carriers[k], {47'h0, 9'd2, 8'(2 * k)});
      tbl_write(T_CCFG, carriers[k], CCFG_ON);
    end
    commit();
    slot = u_timing.next_slot;
    sweep_switch_tick();
    foreach (plan[k])
      u_sb.expect_burst(order_expect(int'(plan[k][4:0]), 1, k, slot, plan[k], 4'b0110, -1, "after the drain"));
    u_chan.noise_amp = 200;
    order_noise(carriers, 9500);
    order_wait_headers(300_000, "noise after the drain");
    u_apb.expect_read(A_CNT_CAUSE1, 32'h0, '1, 1'b0, "no buffer-full drop after the drain");
    u_apb.expect_read(A_CNT_DBE, 32'h1, '1, 1'b0, "CNT_DBE after the noise");
    order_check_free("dbe_job_window after the noise");
    $display("  %0d headers", u_sb.n_headers);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "dbe_job_window") begin
      test_claimed = 1'b1;
      test_dbe_job_window();
      test_done = 1'b1;
    end
  end
