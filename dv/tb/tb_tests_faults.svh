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
    fault_tell_model(array, word, n_bits);
  endfunction

  // the C model takes errors in the plan banks and the carrier configuration from the planting itself
  function automatic void fault_tell_model(input int array, input int word, input int n_bits);
    string path;
    path = fault_arrays[array].path;
    for (int b = 0; b < 2; b++) begin
      if (has_text(path, "u_plan_store") && has_text(path, $sformatf("g_bank[%0d]", b)))
        u_model_mon.note_fault(0, 256 * b + word, n_bits);
      if (has_text(path, "u_ccfg_ram") && has_text(path, $sformatf("g_ccfg[%0d]", b)))
        u_model_mon.note_fault(1, 32 * b + word, n_bits);
    end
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
        if (!counted) $display("  the word was written over before any read");
        return;
      end
      if (cycle - start > limit) begin
        $display("  the word was not read within %0d cycles", limit);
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

  // memories whose planted errors the C model follows, so their tests compare every record with it
  function automatic bit fault_model_knows(input string mem);
    return mem == "plan0" || mem == "plan1" || mem == "ccfg";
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
    if (fault_model_knows(mem)) u_sb.unit_compare = 1'b1;
    fork
      fault_traffic("multi_carrier", fault_bank, 1'b0);
      begin
        fault_note_tick();
        fault_select(mem);
        if (fault_model_knows(mem)) u_sb.model_mem_flags = 1'b1;
        if (fault_fixed_words) fault_sbe_fixed(mem, n_wanted);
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
    check(sbe >= 32'(fault_counted), $sformatf("CNT_SBE %0d after %0d errors were read", sbe, fault_counted));
    check(irq_status[IRQ_SBE] === 1'b1, $sformatf("IRQ_STATUS 0x%03h without SBE", irq_status));
    check(err_records == 0, $sformatf("%0d records with the TUSER error bit", err_records));
    if (fault_kind == FM_DATA)
      check(n_sbe_headers >= 1 && n_sbe_headers <= fault_counted,
            $sformatf("%0d headers with sbe after %0d corrected errors in burst data", n_sbe_headers,
                      fault_counted));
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
    bit          skip_victim;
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
    skip_victim   = 1'b0;
    beats_at_flip = -1;
    fault_broken_page = -1;
    fault_behind      = -1;
    fault_cut_carrier = -1;
    if (fault_model_knows(mem)) u_sb.unit_compare = 1'b1;
    fork
      fault_traffic("multi_carrier", fault_bank, 1'b0);
      begin
        fault_note_tick();
        fault_select(mem);
        u_sb.expect_err_bit = fault_kind == FM_PAYLOAD;
        fault_allow(fault_kind == FM_CONTROL, fault_kind == FM_DATA);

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
          if (fault_model_knows(mem)) u_sb.model_mem_flags = 1'b1;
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

    // pages behind a broken sample link cannot be found and stay owned until reset
    if (mem == "link") begin
      owned = 0;
      lost  = 0;
      for (int p = 0; p < N_PAGES; p++) begin
        if (u_dut.u_burst_buffer.u_page_alloc.page_state[p] == 2) owned++;
        if (u_dut.u_burst_buffer.u_page_alloc.page_state[p] == 3) lost++;
      end
      check(fault_behind > 0, $sformatf("page %0d with the broken link is in no chain timing recovery took",
                                        fault_broken_page));
      check(owned == fault_behind && lost == 0,
            $sformatf("link: %0d pages owned and %0d lost at the end, expected %0d behind the link of page %0d and 0",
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
    check(dbe >= 1, $sformatf("CNT_DBE %0d after a double-bit error", dbe));
    check(irq_status[IRQ_DBE] === 1'b1, $sformatf("IRQ_STATUS 0x%03h without DBE", irq_status));
    case (fault_kind)
      FM_CONTROL: begin
        check(fatal >= 1, $sformatf("CNT_FATAL %0d after a control memory error", fatal));
        check(irq_status[IRQ_FATAL] === 1'b1, $sformatf("IRQ_STATUS 0x%03h without FATAL", irq_status));
        check(n_dropped == 1, $sformatf("%0d dropped headers, expected exactly one", n_dropped));
        u_apb.expect_read(A_CNT_CAUSE1 + 4 * (CAUSE_CTRL_MEM - 1), 32'd1, '1, 1'b0, "CNT_CAUSE6");
        check(err_records == 0, $sformatf("%0d records with the TUSER error bit", err_records));
        if (skip_victim)
          check(u_sb.n_skipped_records == 1, $sformatf("%0d records of carrier %0d plan %0d, expected one",
                                                       u_sb.n_skipped_records, u_sb.skip_carrier,
                                                       u_sb.skip_plan));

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
    fork
      fault_traffic("multi_carrier", 0, 1'b0);
      begin
        fault_note_tick();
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
                $display("  long_code and short_rows[5] flipped in row %0d at cycle %0d", job, cycle);
              end
          end else begin
            fault_flip(a, job, n_bits, 0, fault_arrays[a].bits - 1);
          end
          if (n_bits == 2) victim = job;
        end
        fault_planted = n_rows;

        // the hit burst may fail to decode with settings as read; the others must not change
        if (victim >= 0) begin
          victim_carrier = cwset_carrier[victim];
          victim_plan    = cwset_plan[victim];
          foreach (u_sb.exp_q[victim_carrier][k])
            if (u_sb.exp_q[victim_carrier][k].plan_idx == victim_plan) begin
              u_sb.exp_q[victim_carrier][k].dbe       = -1;
              u_sb.exp_q[victim_carrier][k].status_ok = u_sb.exp_q[victim_carrier][k].status_ok | 4'b0110;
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
    check(n_dropped == 0, $sformatf("%0d dropped headers after a settings error", n_dropped));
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
          wait_cycles(1 + longint'($urandom_range(32'(2 * gap - 1))));
          u    = k % units.size();
          pick = $urandom_range(copies.size() - 1);
          // the next copy of unit u from a random starting point
          c = -1;
          for (int j = 0; j < copies.size() && c < 0; j++)
            if (unit_of[(pick + j) % copies.size()] == u) c = (pick + j) % copies.size();
          bit_index = $urandom_range(tb_vector_bits(copies[c]) - 1);
          @(negedge clk);
          if (tb_flip_vector_bit(copies[c], bit_index) != 0) error($sformatf("cannot flip %s", copies[c]));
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
    check(dbe >= 1 && fatal == 0, $sformatf("CNT_DBE %0d CNT_FATAL %0d after a decoder RAM error", dbe, fatal));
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
