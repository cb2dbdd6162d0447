  // errors in the flop queues under traffic

  localparam int Q_TR_TAG = 0;
  localparam int Q_TR_DEST = 1;
  localparam int Q_CR_TAG = 2;
  localparam int Q_CR_SYM = 3;
  localparam int Q_UW_REQ = 4;
  localparam int Q_RD_DET = 5;
  localparam int Q_RD_TR = 6;
  localparam int Q_RD_CR = 7;
  localparam int Q_WR_DATA = 8;
  localparam int Q_WR_ADDR = 9;
  localparam int N_QUEUES = 10;

  // the entry array of each queue as the injector names it
  function automatic string queue_array(input int q);
    case (q)
      Q_TR_TAG:  return "u_timing_recovery.u_tag_queue.g_word";
      Q_TR_DEST: return "u_timing_recovery.u_word_dest.g_word";
      Q_CR_TAG:  return "u_reader.u_tags.u_fifo.mem";
      Q_CR_SYM:  return "u_carrier_recovery.u_output.u_symbols.u_fifo.mem";
      Q_UW_REQ:  return "u_uw_correlator.u_queue.u_fifo.mem";
      Q_RD_DET:  return "g_rq[0].u_rq.u_fifo.mem";
      Q_RD_TR:   return "g_rq[1].u_rq.u_fifo.mem";
      Q_RD_CR:   return "g_rq[2].u_rq.u_fifo.mem";
      Q_WR_DATA: return "u_port.u_wq.u_fifo.mem";
      default:   return "u_port.u_wq_addr.u_fifo.mem";
    endcase
  endfunction

  // words held and the index of the head word
  function automatic void queue_state(input int q, output int count, output int head);
    case (q)
      Q_TR_TAG: begin
        count = int'(u_dut.u_timing_recovery.u_tag_queue.ptr_r.count);
        head  = int'(u_dut.u_timing_recovery.u_tag_queue.ptr_r.rd_ptr);
      end
      Q_TR_DEST: begin
        count = int'(u_dut.u_timing_recovery.u_word_dest.ptr_r.count);
        head  = int'(u_dut.u_timing_recovery.u_word_dest.ptr_r.rd_ptr);
      end
      Q_CR_TAG: begin
        count = int'(u_dut.u_carrier_recovery.u_reader.u_tags.ptr_r.count);
        head  = int'(u_dut.u_carrier_recovery.u_reader.u_tags.ptr_r.rd_ptr);
      end
      Q_CR_SYM: begin
        count = int'(u_dut.u_carrier_recovery.u_output.u_symbols.u_fifo.count_r);
        head  = int'(u_dut.u_carrier_recovery.u_output.u_symbols.u_fifo.rd_ptr_r);
      end
      Q_UW_REQ: begin
        count = int'(u_dut.u_burst_detector.u_uw_correlator.u_queue.u_fifo.count_r);
        head  = int'(u_dut.u_burst_detector.u_uw_correlator.u_queue.u_fifo.rd_ptr_r);
      end
      Q_RD_DET: begin
        count = int'(u_dut.u_burst_buffer.u_port.g_rq[0].u_rq.u_fifo.count_r);
        head  = int'(u_dut.u_burst_buffer.u_port.g_rq[0].u_rq.u_fifo.rd_ptr_r);
      end
      Q_RD_TR: begin
        count = int'(u_dut.u_burst_buffer.u_port.g_rq[1].u_rq.u_fifo.count_r);
        head  = int'(u_dut.u_burst_buffer.u_port.g_rq[1].u_rq.u_fifo.rd_ptr_r);
      end
      Q_RD_CR: begin
        count = int'(u_dut.u_burst_buffer.u_port.g_rq[2].u_rq.u_fifo.count_r);
        head  = int'(u_dut.u_burst_buffer.u_port.g_rq[2].u_rq.u_fifo.rd_ptr_r);
      end
      Q_WR_DATA: begin
        count = int'(u_dut.u_burst_buffer.u_port.u_wq.u_fifo.count_r);
        head  = int'(u_dut.u_burst_buffer.u_port.u_wq.u_fifo.rd_ptr_r);
      end
      default: begin
        count = int'(u_dut.u_burst_buffer.u_port.u_wq_addr.u_fifo.count_r);
        head  = int'(u_dut.u_burst_buffer.u_port.u_wq_addr.u_fifo.rd_ptr_r);
      end
    endcase
  endfunction

  // one copy of one word of a triplicated queue, as a register vector
  function automatic string queue_copy_path(input int q, input int word, input int copy);
    string name;
    int    n;
    name = $sformatf("%s[%0d].u_word.g_copy[%0d].u_copy.q_r", queue_array(q), word, copy);
    n    = tb_find_memories("q_r");
    for (int k = 0; k < n; k++) if (has_text(tb_memory_path(k), name)) return tb_memory_path(k);
    error($sformatf("no queue copy %s", name));
    return "";
  endfunction

  function automatic string queue_path(input int q);
    foreach (memories[k]) if (has_text(memories[k], queue_array(q))) return memories[k];
    error($sformatf("no queue array %s", queue_array(q)));
    return "";
  endfunction

  // data bits of a word of total bits: the check bits sit above them
  function automatic int queue_data_bits(input int total);
    for (int w = 1; w < total; w++) if (w + secded_check_w(w) == total) return w;
    return -1;
  endfunction

  // burst 1000 + 100 x carrier + k is the k-th of its carrier, counted as timing recovery
  // takes them (plan order)
  int queue_lane_burst[N_TR_LANES];
  int queue_lane_job[N_TR_LANES];
  int queue_job_burst[int];
  int queue_taken[N_CARRIERS];
  int queue_wr_job;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      foreach (queue_taken[c]) queue_taken[c] = 0;
    end else if (u_dut.tr_job.valid === 1'b1 && u_dut.tr_job_ready === 1'b1) begin
      int id;
      id = 1000 + int'(u_dut.tr_job.carrier) * 100 + queue_taken[int'(u_dut.tr_job.carrier)];
      queue_taken[int'(u_dut.tr_job.carrier)]++;
      queue_lane_burst[int'(u_dut.u_timing_recovery.idle_lane)] = id;
      queue_lane_job[int'(u_dut.u_timing_recovery.idle_lane)] = int'(u_dut.tr_job.job);
      queue_job_burst[int'(u_dut.tr_job.job)] = id;
    end
  end

  // the job of the symbol word that the buffer's write queue took last
  always @(posedge clk) begin
    if (rst_n === 1'b1 && u_dut.tr_wr.valid === 1'b1 && u_dut.tr_wr_ready === 1'b1)
      queue_wr_job = queue_lane_job[int'(u_dut.u_timing_recovery.wq_lane)];
  end

  // the rin store group of a decoder engine that the next load of the given group writes,
  // returned right after the write so that the engine's output stage reads a planted error
  // once; returns the array index and the job
  task automatic wait_rin_load(input int engine, input int group, input longint limit,
                               output string path, output int index, output int job);
    longint start;
    path  = "";
    index = -1;
    job   = -1;
    foreach (memories[k])
      if (has_text(memories[k], $sformatf("g_engine[%0d].u_siso.mem", engine))) path = memories[k];
    check(path != "", $sformatf("no rin store array of engine %0d", engine));
    if (path == "") return;
    start = cycle;
    do @(negedge clk);
    while (!(u_dut.u_tpc_decoder.ld_valid === 1'b1 && int'(u_dut.u_tpc_decoder.ld_group) == group)
           && cycle - start < limit);
    if (u_dut.u_tpc_decoder.ld_valid !== 1'b1) return;
    index = int'(u_dut.u_tpc_decoder.ld_bank) * 16 + int'(u_dut.u_tpc_decoder.ld_group);
    job   = int'(u_dut.u_tpc_decoder.u_seq.ld_tag.job);
    @(negedge clk);
  endtask

  // waits for the queue to hold a word and returns its head, or -1 after the limit
  task automatic wait_queue_word(input int q, input longint limit, output int head);
    int     count;
    longint start;
    start = cycle;
    head  = -1;
    forever begin
      @(negedge clk);
      queue_state(q, count, head);
      if (count > 0) return;
      if (cycle - start >= limit) begin
        head = -1;
        return;
      end
    end
  endtask

  // waits until the word at head has been read
  task automatic wait_queue_pop(input int q, input int head);
    int     count;
    int     now;
    longint start;
    start = cycle;
    do begin
      @(posedge clk);
      queue_state(q, count, now);
    end while ((now == head) && (count > 0) && (cycle - start < 200_000));
    check(cycle - start < 200_000, $sformatf("queue %0d kept its head word", q));
  endtask

  // single-bit errors planted in the head words of the queues of one unit, one at a time
  // so that no two of them are reported in the same cycle
  task automatic plant_queue_sbe(input int first, input int last, input int per_queue,
                                 ref int planted[N_QUEUES]);
    for (int q = first; q <= last; q++) begin
      string path;
      int    bits;
      int    head;
      path = queue_path(q);
      if (path == "") continue;
      bits = tb_word_bits(path, 0);
      for (int n = 0; n < per_queue; n++) begin
        wait_queue_word(q, 400_000, head);
        if (head < 0) break;
        flip_mem_bit(path, head, (7 * n + 3 * q + 1) % bits);
        planted[q]++;
        wait_queue_pop(q, head);
      end
    end
  endtask

  // two single-bit errors in every queue of this list and in the rin store of two decoder
  // engines during the multi-carrier case: every record matches the C model and CNT_SBE counts
  // each planted error once
  task automatic test_queue_sbe();
    int          planted[N_QUEUES];
    int          rin_planted;
    int          total;
    logic [31:0] sbe;
    foreach (planted[q]) planted[q] = 0;
    rin_planted = 0;
    fork
      test_traffic("multi_carrier", 1'b1);
      begin
        wait (u_chan.playing === 1'b1);
        find_memories();
        fork
          plant_queue_sbe(Q_CR_SYM, Q_CR_SYM, 2, planted);
          plant_queue_sbe(Q_UW_REQ, Q_UW_REQ, 2, planted);
          plant_queue_sbe(Q_RD_DET, Q_WR_ADDR, 2, planted);
          for (int n = 0; n < 2; n++) begin
            string path;
            int    index;
            int    job;
            wait_cycles(3000);
            wait_rin_load(n, 7 * n, 400_000, path, index, job);
            if (index >= 0) begin
              flip_mem_bit(path, index, 5 + 11 * n);
              rin_planted++;
            end
          end
        join
      end
    join
    check(rin_planted == 2, $sformatf("%0d errors planted in the rin stores, expected 2",
                                      rin_planted));
    total = rin_planted;
    $display("  rin stores: %0d single-bit errors planted", rin_planted);
    foreach (planted[q]) begin
      // the read tags and word destinations of timing and carrier recovery are
      // triplicated and have no code
      if (q == Q_CR_TAG || q == Q_TR_TAG || q == Q_TR_DEST) continue;
      $display("  %s: %0d single-bit errors planted", queue_array(q), planted[q]);
      check(planted[q] == 2, $sformatf("%s held data %0d times, expected 2", queue_array(q),
                                       planted[q]));
      total += planted[q];
    end
    u_apb.read(A_CNT_SBE, sbe);
    check(sbe == 32'(total), $sformatf("CNT_SBE %0d, %0d errors planted and read", sbe, total));
    u_apb.expect_read(A_CNT_DBE, 32'h0, '1, 1'b0, "CNT_DBE after single-bit errors");
    u_apb.expect_read(A_CNT_FATAL, 32'h0, '1, 1'b0, "CNT_FATAL after single-bit errors");
    $display("  CNT_SBE %0d for %0d planted errors", sbe, total);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "queue_sbe") begin
      test_claimed = 1'b1;
      test_queue_sbe();
      test_done = 1'b1;
    end
  end

  // two check bits of a head word flipped: the decoder reports a double-bit error and the
  // word's data bits stay as written
  function automatic void plant_queue_dbe(input int q, input int head);
    string path;
    int    data_bits;
    path      = queue_path(q);
    data_bits = queue_data_bits(tb_word_bits(path, 0));
    flip_mem_bit(path, head, data_bits);
    flip_mem_bit(path, head, data_bits + 1);
  endfunction

  // one double-bit error in each queue class during the multi-carrier case, each on a burst of
  // its own: a carrier recovery symbol and a decoder rin store group (data class) and a word
  // read request of carrier recovery (request class, fatal), and the two lane bits of a timing
  // recovery tag flipped in one copy (tag class, masked by the vote); the three
  // bursts of the coded queues alone carry dbe, the others, the tag's burst among them, decode
  // and match the C model
  task automatic test_queue_dbe();
    int          victim[4];
    int          head;
    int          job;
    int          seen[int];
    hdr_fields_t h[$];
    int          start;
    logic [31:0] dbe;
    logic [31:0] fatal;
    logic [31:0] sbe;
    logic [31:0] irq_status;
    logic [31:0] tmr;
    int          n_flagged;
    foreach (victim[k]) victim[k] = -1;
    u_sb.model_mem_flags = 1'b0;
    fork
      test_traffic("multi_carrier", 1'b0);
      begin
        string path;
        wait (u_chan.playing === 1'b1);
        find_memories();
        for (int c = 0; c < N_CARRIERS; c++)
          for (int k = 0; k < u_sb.exp_q[c].size(); k++) u_sb.exp_q[c][k].dbe = -1;

        // tag class: both lane bits of the head tag in copy 0
        wait_queue_word(Q_TR_TAG, 400_000, head);
        if (head >= 0) begin
          int lane;
          int status_high;
          int status_low;
          lane = int'(u_dut.u_timing_recovery.tag_out[3:2]);
          victim[0] = queue_lane_burst[lane];
          upset_copy_bit(queue_copy_path(Q_TR_TAG, head, 0), 3, status_high);
          upset_copy_bit(queue_copy_path(Q_TR_TAG, head, 0), 2, status_low);
          if (status_high != 0 || status_low != 0) error("cannot flip the timing recovery tag copies");
          wait_queue_pop(Q_TR_TAG, head);
        end

        // data class: a symbol of the burst in carrier recovery, which holds one burst
        do begin
          wait_queue_word(Q_CR_SYM, 400_000, head);
          if (head < 0) break;
          job = int'(u_dut.u_carrier_recovery.ctrl_r.job);
        end while (queue_job_burst[job] == victim[0]);
        if (head >= 0) begin
          victim[1] = queue_job_burst[job];
          plant_queue_dbe(Q_CR_SYM, head);
          wait_queue_pop(Q_CR_SYM, head);
        end

        // request class: a word request of carrier recovery for another burst
        path = queue_path(Q_RD_CR);
        do begin
          wait_queue_word(Q_RD_CR, 400_000, head);
          if (head < 0) break;
          job = int'(u_dut.u_carrier_recovery.ctrl_r.job);
        end while (queue_job_burst[job] == victim[0] || queue_job_burst[job] == victim[1]
                   || tb_get_bit(path, head, WORD_ADDR_W) != 0);
        if (head >= 0) begin
          victim[2] = queue_job_burst[job];
          plant_queue_dbe(Q_RD_CR, head);
          wait_queue_pop(Q_RD_CR, head);
        end

        // data class: a rin store group of engine 1 loaded for a fourth burst
        begin
          int index;
          int data_bits;
          do begin
            wait_rin_load(1, 5, 400_000, path, index, job);
            if (index < 0) break;
          end while (queue_job_burst[job] == victim[0] || queue_job_burst[job] == victim[1]
                     || queue_job_burst[job] == victim[2]);
          if (index >= 0) begin
            victim[3] = queue_job_burst[job];
            data_bits = queue_data_bits(tb_word_bits(path, 0));
            flip_mem_bit(path, index, data_bits);
            flip_mem_bit(path, index, data_bits + 1);
          end
        end
        $display("  double-bit errors on bursts %0d (tag), %0d (symbol), %0d (request), %0d (rin store)",
                 victim[0], victim[1], victim[2], victim[3]);
      end
    join
    foreach (victim[k]) check(victim[k] >= 0, $sformatf("queue class %0d held no word", k));

    // headers in the order sent, each named like the victims
    start = 0;
    for (int k = 0; k < u_switch.beats.size(); k++) begin
      if (k == start && k + 3 < u_switch.beats.size())
        h.push_back(u_sb.decode_header(u_switch.beats[k].data, u_switch.beats[k + 1].data,
                                       u_switch.beats[k + 2].data, u_switch.beats[k + 3].data));
      if (u_switch.beats[k].last) start = k + 1;
    end
    check(h.size() == 8, $sformatf("%0d headers, expected 8", h.size()));
    n_flagged = 0;
    foreach (h[k]) begin
      int id;
      bit hit;
      id = 1000 + int'(h[k].carrier) * 100;
      if (seen.exists(int'(h[k].carrier))) id += seen[int'(h[k].carrier)];
      seen[int'(h[k].carrier)] = id % 100 + 1;
      hit = (id == victim[1]) || (id == victim[2]) || (id == victim[3]);
      check(h[k].dbe === hit, $sformatf("burst %0d: dbe %b, coded queue error planted on it %b", id,
                                        h[k].dbe, hit));
      check(h[k].status != ST_DROPPED, $sformatf("burst %0d dropped", id));
      if (!hit)
        check(h[k].status == ST_DECODED, $sformatf("burst %0d status %0d, expected decoded", id,
                                                   h[k].status));
      if (h[k].dbe === 1'b1) n_flagged++;
    end
    u_apb.read(A_CNT_DBE, dbe);
    u_apb.read(A_CNT_FATAL, fatal);
    u_apb.read(A_CNT_SBE, sbe);
    u_apb.read(A_CNT_TMR, tmr);
    u_apb.read(A_IRQ_STATUS, irq_status);
    check(dbe == 32'd3, $sformatf("CNT_DBE %0d after three double-bit errors in coded queues", dbe));
    check(fatal == 32'd1, $sformatf("CNT_FATAL %0d after one read request error", fatal));
    check(sbe == 32'd0, $sformatf("CNT_SBE %0d", sbe));
    check(tmr == 32'd1, $sformatf("CNT_TMR %0d after two bits of one tag copy", tmr));
    check(irq_status[IRQ_DBE] === 1'b1 && irq_status[IRQ_FATAL] === 1'b1,
          $sformatf("IRQ_STATUS 0x%03h without DBE and FATAL", irq_status));
    $display("  %0d headers with dbe, CNT_DBE %0d, CNT_FATAL %0d, CNT_TMR %0d", n_flagged, dbe, fatal,
             tmr);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "queue_dbe") begin
      test_claimed = 1'b1;
      test_queue_dbe();
      test_done = 1'b1;
    end
  end

  // two data bits flipped in a queued carrier recovery symbol (one of I, one of Q) and in a
  // queued word read request of carrier recovery (two address bits), each on a burst of its own:
  // both bursts carry dbe and are not dropped, the others decode and match the C model, and
  // only the request error is fatal
  task automatic test_queue_dbe_data();
    int          victim[2];
    int          head;
    int          job;
    int          seen[int];
    hdr_fields_t h[$];
    int          start;
    int          q_lo;
    dm_sym_t     symbol;
    logic [31:0] dbe;
    logic [31:0] fatal;
    logic [31:0] sbe;
    logic [31:0] irq_status;
    foreach (victim[k]) victim[k] = -1;
    q_lo = $bits(symbol.noise_mant) + $bits(symbol.noise_shift);
    u_sb.model_mem_flags = 1'b0;
    fork
      test_traffic("multi_carrier", 1'b0);
      begin
        string path;
        wait (u_chan.playing === 1'b1);
        find_memories();
        for (int c = 0; c < N_CARRIERS; c++)
          for (int k = 0; k < u_sb.exp_q[c].size(); k++) u_sb.exp_q[c][k].dbe = -1;

        // symbol data: the second bit from the top of Q and of I
        wait_queue_word(Q_CR_SYM, 400_000, head);
        if (head >= 0) begin
          job       = int'(u_dut.u_carrier_recovery.ctrl_r.job);
          victim[0] = queue_job_burst[job];
          path      = queue_path(Q_CR_SYM);
          flip_mem_bit(path, head, q_lo + SYM_W - 2);
          flip_mem_bit(path, head, q_lo + 2 * SYM_W - 2);
          wait_queue_pop(Q_CR_SYM, head);
        end

        // request data: the two lowest address bits of a word request for another burst
        path = queue_path(Q_RD_CR);
        do begin
          wait_queue_word(Q_RD_CR, 400_000, head);
          if (head < 0) break;
          job = int'(u_dut.u_carrier_recovery.ctrl_r.job);
        end while (queue_job_burst[job] == victim[0] || tb_get_bit(path, head, WORD_ADDR_W) != 0);
        if (head >= 0) begin
          victim[1] = queue_job_burst[job];
          flip_mem_bit(path, head, 0);
          flip_mem_bit(path, head, 1);
          wait_queue_pop(Q_RD_CR, head);
        end
        $display("  double-bit errors in the data of a symbol of burst %0d and a request of burst %0d",
                 victim[0], victim[1]);
      end
    join
    foreach (victim[k]) check(victim[k] >= 0, $sformatf("queue %0d held no word", k));

    start = 0;
    for (int k = 0; k < u_switch.beats.size(); k++) begin
      if (k == start && k + 3 < u_switch.beats.size())
        h.push_back(u_sb.decode_header(u_switch.beats[k].data, u_switch.beats[k + 1].data,
                                       u_switch.beats[k + 2].data, u_switch.beats[k + 3].data));
      if (u_switch.beats[k].last) start = k + 1;
    end
    check(h.size() == 8, $sformatf("%0d headers, expected 8", h.size()));
    foreach (h[k]) begin
      int id;
      bit hit;
      id = 1000 + int'(h[k].carrier) * 100;
      if (seen.exists(int'(h[k].carrier))) id += seen[int'(h[k].carrier)];
      seen[int'(h[k].carrier)] = id % 100 + 1;
      hit = (id == victim[0]) || (id == victim[1]);
      check(h[k].dbe === hit, $sformatf("burst %0d: dbe %b, planted on it %b", id, h[k].dbe, hit));
      check(h[k].status != ST_DROPPED, $sformatf("burst %0d dropped", id));
      if (!hit)
        check(h[k].status == ST_DECODED, $sformatf("burst %0d status %0d, expected decoded", id, h[k].status));
    end
    u_apb.read(A_CNT_DBE, dbe);
    u_apb.read(A_CNT_FATAL, fatal);
    u_apb.read(A_CNT_SBE, sbe);
    u_apb.read(A_IRQ_STATUS, irq_status);
    check(dbe == 32'd2, $sformatf("CNT_DBE %0d after two double-bit errors", dbe));
    check(fatal == 32'd1, $sformatf("CNT_FATAL %0d after data errors in a symbol and a request", fatal));
    check(sbe == 32'd0, $sformatf("CNT_SBE %0d", sbe));
    check(irq_status[IRQ_DBE] === 1'b1 && irq_status[IRQ_FATAL] === 1'b1,
          $sformatf("IRQ_STATUS 0x%03h, expected DBE and FATAL", irq_status));
    order_check_free("queue_dbe_data");
    $display("  CNT_DBE %0d, CNT_FATAL %0d", dbe, fatal);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "queue_dbe_data") begin
      test_claimed = 1'b1;
      test_queue_dbe_data();
      test_done = 1'b1;
    end
  end

  // double-bit errors in the data bits of request, tag, key and event words

  typedef struct {
    int    flip_lo;
    int    flip_hi;
    int    need_bit;
    int    need_value;
    int    skip;
    int    n_dropped;
    int    n_flagged;
    int    n_failed;
    int    fatal;
    bit    zero_figures;
    bit    model_off;
    int    model_memory;
    bit    symbol_word;
  } qdata_case_t;

  int qdata_victim;

  // the arrays of one queue class: each path holds every part
  function automatic void qdata_paths(input string parts[$], ref string paths[$]);
    paths.delete();
    foreach (memories[k]) begin
      bit hit;
      hit = 1'b1;
      foreach (parts[p]) if (!has_text(memories[k], parts[p])) hit = 1'b0;
      if (hit) paths.push_back(memories[k]);
    end
  endfunction

  function automatic int qdata_depth(input string path);
    int depth;
    depth = 0;
    while (tb_word_bits(path, depth) > 0) depth++;
    return depth;
  endfunction

  // flips two data bits of the next word written to one of the arrays whose need bit holds need
  // value, after skipping as many such words, in the cycle it is written so that it is read with
  // the error
  task automatic qdata_plant(input string paths[$], input qdata_case_t q, input longint limit,
                             output string path, output int word);
    longint start;
    int     skipped;
    word    = -1;
    path    = "";
    skipped = 0;
    foreach (paths[k]) void'(tb_snap_memory(paths[k], qdata_depth(paths[k])));
    start = cycle;
    while (cycle - start < limit) begin
      @(negedge clk);
      foreach (paths[k]) begin
        int w;
        w = tb_changed_word(paths[k], 0);
        if (w < 0 || word >= 0) continue;
        if (q.need_bit >= 0 && tb_get_bit(paths[k], w, q.need_bit) != q.need_value) continue;
        if (skipped < q.skip) begin
          skipped++;
          continue;
        end
        flip_mem_bit(paths[k], w, q.flip_lo);
        flip_mem_bit(paths[k], w, q.flip_hi);
        if (q.model_memory == FAULT_MODEL_SYM_WORD) u_model_mon.note_fault(q.model_memory, queue_wr_job, 2);
        else if (q.model_memory >= 0) u_model_mon.note_fault(q.model_memory, w, 2);
        if (q.symbol_word) qdata_victim = queue_job_burst[queue_wr_job];
        path = paths[k];
        word = w;
      end
      if (word >= 0) return;
    end
  endtask

  function automatic void qdata_headers(ref hdr_fields_t h[$]);
    int start;
    start = 0;
    for (int k = 0; k < u_switch.beats.size(); k++) begin
      if (k == start && k + 3 < u_switch.beats.size())
        h.push_back(u_sb.decode_header(u_switch.beats[k].data, u_switch.beats[k + 1].data,
                                       u_switch.beats[k + 2].data, u_switch.beats[k + 3].data));
      if (u_switch.beats[k].last) start = k + 1;
    end
  endfunction

  // arrays, the two data bits, a bit the word must hold, and the outcome of each test
  function automatic bit qdata_case(input string name, output qdata_case_t q, output string parts[$]);
    q = '{flip_lo: 0, flip_hi: 1, need_bit: -1, need_value: 0, skip: 1, n_dropped: 0,
          n_flagged: 0, n_failed: 0, fatal: 1, zero_figures: 0, model_off: 0, model_memory: -1,
          symbol_word: 0};
    parts.delete();
    case (name)
      // link read of timing recovery, two address bits: answered with dbe, burst dropped
      "qdata_rd_link_tr": begin
        parts = '{"u_port.g_rq[1].u_rq.u_fifo.mem"};
        q.need_bit = WORD_ADDR_W;
        q.need_value = 1;
        q.n_dropped = 1;
      end
      // link read of carrier recovery, the link flag and an address bit
      "qdata_rd_link_cr": begin
        parts = '{"u_port.g_rq[2].u_rq.u_fifo.mem"};
        q.need_bit = WORD_ADDR_W;
        q.need_value = 1;
        q.flip_hi = WORD_ADDR_W;
        q.n_dropped = 1;
        q.zero_figures = 1;
      end
      // word read of timing recovery, the link flag and an address bit: the word comes with dbe
      "qdata_rd_flag_tr": begin
        parts = '{"u_port.g_rq[1].u_rq.u_fifo.mem"};
        q.need_bit = WORD_ADDR_W;
        q.need_value = 0;
        q.flip_lo = 1;
        q.flip_hi = WORD_ADDR_W;
        q.n_flagged = 1;
      end
      // symbol write address: the word goes to the address of the key word, marked, so its burst
      // decodes with dbe, which the model is told of through the job of the word
      "qdata_wr_addr": begin
        parts = '{"u_port.u_wq_addr.u_fifo.mem"};
        q.n_flagged = 1;
        q.fatal = 0;
        q.model_memory = FAULT_MODEL_SYM_WORD;
        q.symbol_word = 1;
      end
      // symbol write data: the word is written marked with its broken data, so its burst carries dbe
      // and may fail its CRC, and the records after the error are held to the plan
      "qdata_wr_data": begin
        parts = '{"u_port.u_wq.u_fifo.mem"};
        q.n_flagged = 1;
        q.fatal = 0;
        q.model_off = 1;
        q.symbol_word = 1;
      end
      // detection request word: answered without reads as lost, one drop
      "qdata_uw_req": begin
        parts = '{"u_uw_correlator.u_queue.u_fifo.mem"};
        q.skip = 2;
        q.n_dropped = 1;
        q.model_memory = FAULT_MODEL_UW_REQ;
      end
      // detection tag word: served from the request word, counted only
      "qdata_uw_tag": begin
        parts = '{"u_uw_correlator.u_tag.u_fifo.mem"};
        q.skip = 2;
        q.fatal = 0;
        q.model_memory = FAULT_MODEL_UW_TAG;
      end
      // a link write of the capture side: the link is written with an uncorrectable code, and the
      // burst whose chain holds it is dropped when timing recovery reads it
      "qdata_link_wr": begin
        parts = '{"u_link_queues.u_lwr_fe.u_fifo.mem"};
        q.flip_hi = PAGE_W;
        q.n_dropped = 1;
      end
      // a queued free of any source: the free is dropped and its pages reclaimed
      "qdata_free": begin
        parts = '{"u_link_queues.g_free[", "u_free.u_fifo.mem"};
        q.skip = 2;
      end
      // events of the job table, each lost to its job: one drop
      "qdata_ev_snap", "qdata_ev_close", "qdata_ev_det", "qdata_ev_tr", "qdata_ev_cr": begin
        parts = '{$sformatf("u_events.u_%s_q.u_fifo.mem", name.substr(9, name.len() - 1))};
        q.skip = 2;
        q.n_dropped = 1;
        q.zero_figures = name == "qdata_ev_cr";
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // one double-bit error in the data bits of a queued word during the multi_carrier case: no
  // stall, exactly the outcome of the queue's row in the specification, the error counted once,
  // and every page and job free after the drain
  task automatic test_queue_data(input string name);
    qdata_case_t q;
    string       parts[$];
    string       paths[$];
    string       path;
    int          word;
    hdr_fields_t h[$];
    int          n_dropped;
    int          n_flagged;
    int          n_failed;
    int          seen[int];
    logic [31:0] dbe;
    logic [31:0] fatal;
    logic [31:0] sbe;
    logic [31:0] dropped;
    void'(qdata_case(name, q, parts));
    word = -1;
    qdata_victim = -1;

    // the model is told of errors in the correlator's words and the symbol write addresses, so those
    // tests compare every record in full and the unit boundaries too
    u_sb.model_mem_flags = q.model_memory >= 0;
    fork
      test_traffic("multi_carrier", 1'b0);
      begin
        wait (u_chan.playing === 1'b1);
        find_memories();
        qdata_paths(parts, paths);
        check(paths.size() > 0, $sformatf("no queue array %s", parts[0]));
        for (int c = 0; c < N_CARRIERS; c++)
          for (int k = 0; k < u_sb.exp_q[c].size(); k++) begin
            u_sb.exp_q[c][k].status_ok = 4'b1111;
            u_sb.exp_q[c][k].cause = -1;
            u_sb.exp_q[c][k].dbe = -1;
            u_sb.exp_q[c][k].lost = -1;
          end
        if (paths.size() > 0) begin
          qdata_plant(paths, q, 400_000, path, word);
          if (q.model_off) u_sb.model_compare = 1'b0;
          $display("  double-bit error in %s[%0d], bits %0d and %0d", path, word, q.flip_lo, q.flip_hi);
        end
      end
    join
    check(word >= 0, $sformatf("%s: no word planted", name));
    check(u_sb.outstanding() == 0, $sformatf("%0d headers missing", u_sb.outstanding()));

    // the victim against the queue's row, every other burst decoded without a flag
    qdata_headers(h);
    n_dropped = 0;
    n_flagged = 0;
    n_failed  = 0;
    foreach (h[k]) begin
      int id;
      id = 1000 + int'(h[k].carrier) * 100;
      if (seen.exists(int'(h[k].carrier))) id += seen[int'(h[k].carrier)];
      seen[int'(h[k].carrier)] = id % 100 + 1;
      if (q.symbol_word)
        check(h[k].dbe === (id == qdata_victim), $sformatf("burst %0d: dbe %b, its symbol word was hit %b", id,
                                                           h[k].dbe, id == qdata_victim));
      if (h[k].status == ST_DROPPED) begin
        check(h[k].cause == CAUSE_CTRL_MEM && h[k].dbe === 1'b1 && h[k].lost === 1'b0,
              $sformatf("carrier %0d plan %0d dropped with cause %0d dbe %b lost %b", h[k].carrier,
                        h[k].plan_idx, h[k].cause, h[k].dbe, h[k].lost));
        if (q.zero_figures)
          check(h[k].timing_offset == 0 && h[k].freq_offset == 0 && h[k].esn0 == 0,
              $sformatf("carrier %0d plan %0d dropped with figures", h[k].carrier, h[k].plan_idx));
        n_dropped++;
      end else if (h[k].dbe === 1'b1) begin
        n_flagged++;
      end else if (h[k].status != ST_DECODED) begin
        n_failed++;
      end
    end
    check(h.size() == 8, $sformatf("%0d headers, expected 8", h.size()));
    check(n_dropped == q.n_dropped && n_flagged == q.n_flagged && n_failed <= q.n_failed,
          $sformatf("%0d dropped, %0d flagged, %0d failed, expected %0d, %0d and at most %0d", n_dropped,
                    n_flagged, n_failed, q.n_dropped, q.n_flagged, q.n_failed));

    // counts, then the reclaim walk after the drain
    u_apb.read(A_CNT_DBE, dbe);
    u_apb.read(A_CNT_FATAL, fatal);
    u_apb.read(A_CNT_SBE, sbe);
    u_apb.read(A_CNT_DROPPED, dropped);
    check(dbe == 32'd1 && fatal == 32'(q.fatal) && sbe == 32'd0,
          $sformatf("CNT_DBE %0d, CNT_FATAL %0d, CNT_SBE %0d, expected 1, %0d and 0", dbe, fatal, sbe, q.fatal));
    check(dropped == 32'(n_dropped), $sformatf("CNT_DROPPED %0d for %0d dropped headers", dropped, n_dropped));
    u_apb.expect_read(A_CNT_CAUSE1, 32'h0, '1, 1'b0, "no buffer-full drop");
    wait_cycles(4000);
    order_check_free(name);
    $display("  %0d dropped, %0d flagged, %0d failed, CNT_DBE %0d, CNT_FATAL %0d", n_dropped, n_flagged,
             n_failed, dbe, fatal);
  endtask

  initial begin
    qdata_case_t q;
    string       parts[$];
    wait (test_started);
    if (qdata_case(test_name, q, parts)) begin
      test_claimed = 1'b1;
      test_queue_data(test_name);
      test_done = 1'b1;
    end
  end
