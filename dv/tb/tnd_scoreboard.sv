module tnd_scoreboard
  import tnd_pkg::*;
  import tnd_tb_pkg::*;
(
  input logic               i_clk,
  input logic               i_rst_n,
  input logic               i_tvalid,
  input logic               i_tready,
  input logic [AXO_W-1:0]   i_tdata,
  input logic [AXO_W/8-1:0] i_tkeep,
  input logic               i_tlast,
  input logic [1:0]         i_tuser
);

  import "DPI-C" function int tnd_model_pending(input int carrier);
  import "DPI-C" function int tnd_model_pop(input int carrier);
  import "DPI-C" function longint tnd_model_hdr(input int beat);
  import "DPI-C" function int tnd_model_n_beats();
  import "DPI-C" function longint tnd_model_beat_data(input int beat);
  import "DPI-C" function int tnd_model_last_keep();
  import "DPI-C" function int tnd_model_loose_fields();
  import "DPI-C" function int tnd_model_payload_error(input longint first, input int n);
  import "DPI-C" function int tnd_model_boundary_errors();
  import "DPI-C" function void tnd_model_boundary_finish();
  import "DPI-C" function int tnd_model_open_captures();
  import "DPI-C" function string tnd_model_boundary_message();
  import "DPI-C" function void tnd_unit_enable(input int on);
  import "DPI-C" function void tnd_unit_word(input int carrier, input bit [WORD_W-1:0] data);
  import "DPI-C" function void tnd_unit_symbol(input int job, input int i, input int q, input int noise_shift,
                                               input int noise_mant, input int last);
  import "DPI-C" function void tnd_unit_llr(input int job, input int n_bits, input int llrs, input int last);
  import "DPI-C" function void tnd_unit_done(input int job);
  import "DPI-C" function void tnd_unit_tile(input int addr, input int bits);
  import "DPI-C" function void tnd_unit_release();
  import "DPI-C" function int tnd_unit_errors();
  import "DPI-C" function int tnd_unit_bursts();
  import "DPI-C" function int tnd_unit_compared(input int unit);
  import "DPI-C" function string tnd_unit_message();

  exp_burst    exp_q[N_CARRIERS][$];
  int unsigned n_errors;
  int unsigned n_headers;
  int unsigned n_status[8];
  int unsigned n_payload_ok;
  int unsigned n_payload_checked;
  int unsigned n_err_beats;
  bit          verbose = 1'b1;
  bit          expect_err_bit = 1'b0;

  // packet in progress
  logic [AXO_W-1:0] hbeat[HDR_BEATS];
  int          hcount;
  bit          in_payload;
  byte         rx_payload[$];
  bit          err_seen;
  hdr_fields_t cur;
  exp_burst    cur_exp;
  logic [AXO_W-1:0]   rx_beats[$];
  logic [AXO_W/8-1:0] rx_last_keep;
  int          rx_err_beat;

  // payload beats on the stream since reset, and the error bit of each record compared with the model, held
  // to the model's planted payload FIFO errors at the end because the testbench names the hit beat only once
  // the design has read it
  longint      n_payload_beats = 0;
  longint      rx_first_beat;
  typedef struct {
    longint first;
    int     n;
    int     err_beat;
    string  id;
  } err_record_t;
  err_record_t err_records_q[$];

  // exact comparison with the C model, record by record
  bit          model_compare = 1'b0;
  bit          model_mem_flags = 1'b1;
  int          model_max_resource_drops = -1;
  int unsigned n_dbe_records = 0;
  int unsigned n_model_matched;
  int unsigned n_model_mismatched;
  int unsigned n_resource_drops;
  int unsigned n_model_errors;
  string       test_name;

  // a record the model cannot predict, such as the victim of a planted memory error; the test
  // holds it to the specification itself
  int          skip_carrier = -1;
  int          skip_plan = -1;
  int          skip_bank = -1;
  int          skip_job = -1;
  int unsigned n_skipped_records = 0;
  int unsigned n_skipped_model = 0;
  int unsigned n_skipped_boundary = 0;

  // latest job grant of each carrier, for a victim named after its grant
  int          grant_job[N_CARRIERS];
  int          grant_plan[N_CARRIERS];
  int          grant_bank[N_CARRIERS];

  // cause-2 headers not yet seen, counted from the refused job requests; a burst lost for want of a
  // record keeps its count, so the count is an upper bound
  int          no_job_waiting;

  // values at the unit boundaries against the model's values of the same burst
  bit          unit_compare = 1'b0;
  bit          unit_running = 1'b0;
  int unsigned n_unit_reported = 0;

  initial begin
    n_errors   = 0;
    n_headers  = 0;
    hcount     = 0;
    in_payload = 1'b0;
    err_seen   = 1'b0;
    n_payload_ok = 0;
    n_payload_checked = 0;
    n_err_beats = 0;
    foreach (n_status[k]) n_status[k] = 0;
    no_job_waiting = 0;
    foreach (grant_job[c]) begin
      grant_job[c]  = -1;
      grant_plan[c] = -1;
      grant_bank[c] = -1;
    end
    n_model_matched    = 0;
    n_model_mismatched = 0;
    n_resource_drops   = 0;
    n_model_errors     = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "reset_values";
    if ($test$plusargs("unit_compare")) unit_compare = 1'b1;
  end

  function automatic void error(input string msg);
    n_errors++;
    $display("ERROR: scoreboard %s", msg);
  endfunction

  // header beat k is bits [64k+63:64k], layout from the interface specification
  function automatic hdr_fields_t decode_header(input logic [AXO_W-1:0] b0, input logic [AXO_W-1:0] b1,
                                                input logic [AXO_W-1:0] b2,
                                                input logic [AXO_W-1:0] b3);
    hdr_fields_t h;
    h.carrier       = b0[4:0];
    h.plan_idx      = b0[15:8];
    h.bank          = b0[16];
    h.modulation    = b0[18:17];
    h.code          = b0[21:19];
    h.uw            = b0[23:22];
    h.status        = b0[26:24];
    h.cause         = b0[31:28];
    h.iterations    = b0[34:32];
    h.crc_ok        = b0[35];
    h.step          = b0[36];
    h.spacing       = b0[37];
    h.sbe           = b0[38];
    h.dbe           = b0[39];
    h.lost          = b0[40];
    h.payload_bytes = {4'h0, b0[55:44]};
    h.magic         = b0[63:56];
    h.slot          = b1[31:0];
    h.timing_offset = b2[15:0];
    h.freq_offset   = b2[31:16];
    h.esn0          = b2[39:32];
    h.gain          = b2[47:40];
    h.notch         = {b3[24:16], b3[8:0]};
    h.rsvd_ok       = b0[7:5] == 0 && b0[27] == 0 && b0[43:41] == 0 && b1[63:32] == 0 &&
                      b2[63:48] == 0 && b3[15:9] == 0 && b3[63:25] == 0;
    return h;
  endfunction

  // forget expectations and any open packet, as a reset does
  task automatic flush();
    for (int c = 0; c < N_CARRIERS; c++) exp_q[c].delete();
    hcount     = 0;
    in_payload = 1'b0;
    err_seen   = 1'b0;
  endtask

  task automatic expect_burst(input exp_burst e);
    exp_q[e.carrier].push_back(e);
  endtask

  function automatic int outstanding();
    int n;
    n = 0;
    for (int c = 0; c < N_CARRIERS; c++) n += exp_q[c].size();
    return n;
  endfunction

  function automatic void check_header(input hdr_fields_t h);
    exp_burst e;
    string    id;
    n_headers++;
    n_status[h.status]++;
    id = $sformatf("carrier %0d plan %0d bank %0d slot 0x%08h", h.carrier, h.plan_idx, h.bank, h.slot);
    if (verbose) begin
      string fields;
      string flags;
      fields = $sformatf("status %0d cause %0d crc_ok %b iter %0d bytes %0d esn0 %0d toff %0d foff %0d",
                         h.status, h.cause, h.crc_ok, h.iterations, h.payload_bytes, $signed(h.esn0),
                         $signed(h.timing_offset), $signed(h.freq_offset));
      flags = $sformatf("spacing %b step %b sbe %b dbe %b lost %b notch0 0x%03h gain %0d", h.spacing,
                        h.step, h.sbe, h.dbe, h.lost, h.notch[8:0], h.gain);
      $display("  header %s %s %s", id, fields, flags);
    end
    if (h.magic !== HDR_MAGIC) error($sformatf("header magic 0x%02h for %s", h.magic, id));
    if (!h.rsvd_ok) error($sformatf("reserved header bits set for %s", id));
    if (h.status != ST_DROPPED && h.cause != 0)
      error($sformatf("cause %0d on a header that is not dropped, %s", h.cause, id));
    if (h.status != ST_DECODED && h.status != ST_CRC_FAIL && h.iterations != 0)
      error($sformatf("iterations %0d without decoding, %s", h.iterations, id));
    if (h.status == ST_DROPPED && h.cause == CAUSE_NO_JOB && no_job_waiting > 0) no_job_waiting--;
    cur_exp = null;
    if (exp_q[h.carrier].size() == 0) begin
      error($sformatf("header without a planned burst: %s", id));
      return;
    end
    e = exp_q[h.carrier].pop_front();
    cur_exp = e;
    if (h.plan_idx != e.plan_idx[7:0] || h.bank != e.bank[0])
      error($sformatf("order: got %s, expected plan %0d bank %0d next on this carrier", id, e.plan_idx,
                      e.bank));
    if (e.check_slot && h.slot !== e.slot)
      error($sformatf("slot 0x%08h, expected 0x%08h for %s", h.slot, e.slot, id));
    if (h.modulation != e.modulation[1:0] || h.code != e.code[2:0] || h.uw != e.uw[1:0])
      error($sformatf("mod/code/uw %0d/%0d/%0d, expected %0d/%0d/%0d for %s", h.modulation, h.code,
                      h.uw, e.modulation, e.code, e.uw, id));
    if (h.status > 3 || !e.status_ok[h.status[1:0]])
      error($sformatf("status %0d not allowed (mask %b) for %s", h.status, e.status_ok, id));
    if (e.cause >= 0 && h.cause != e.cause[3:0])
      error($sformatf("cause %0d, expected %0d for %s", h.cause, e.cause, id));
    if (h.status == ST_DECODED && !h.crc_ok) error($sformatf("decoded without crc_ok for %s", id));
    if (e.spacing >= 0 && h.spacing != e.spacing[0])
      error($sformatf("spacing flag %b, expected %0d for %s", h.spacing, e.spacing, id));
    if (e.step >= 0 && h.step != e.step[0])
      error($sformatf("step flag %b, expected %0d for %s", h.step, e.step, id));
    if (e.sbe >= 0 && h.sbe != e.sbe[0])
      error($sformatf("sbe flag %b, expected %0d for %s", h.sbe, e.sbe, id));
    if (e.dbe >= 0 && h.dbe != e.dbe[0])
      error($sformatf("dbe flag %b, expected %0d for %s", h.dbe, e.dbe, id));
    if (e.notch0_engaged >= 0 && h.notch[8] != e.notch0_engaged[0])
      error($sformatf("notch 1 engaged %b, expected %0d for %s", h.notch[8], e.notch0_engaged, id));
    if (e.notch0_bin >= 0 && h.notch[8] &&
        !(h.notch[5:0] == 6'(e.notch0_bin) || h.notch[5:0] == 6'(e.notch0_bin + 1) ||
          h.notch[5:0] == 6'(e.notch0_bin - 1)))
      error($sformatf("notch 1 bin %0d, expected %0d +-1 for %s", h.notch[5:0], e.notch0_bin, id));
    if ((e.timing_sign > 0 && $signed(h.timing_offset) <= 0) ||
        (e.timing_sign < 0 && $signed(h.timing_offset) >= 0))
      error($sformatf("timing offset %0d, expected sign %0d for %s", $signed(h.timing_offset),
                      e.timing_sign, id));
    if (e.lost >= 0 && h.lost != e.lost[0])
      error($sformatf("lost flag %b, expected %0d for %s", h.lost, e.lost, id));
    if (h.status != ST_DECODED && h.payload_bytes != 0)
      error($sformatf("payload length %0d on a header-only status for %s", h.payload_bytes, id));
  endfunction

  function automatic void check_payload();
    if (cur_exp == null) return;
    if (cur.payload_bytes != rx_payload.size())
      error($sformatf("carrier %0d plan %0d: %0d payload bytes, header says %0d", cur.carrier,
                      cur.plan_idx, rx_payload.size(), cur.payload_bytes));
    if (cur_exp.have_payload && cur.status == ST_DECODED) begin
      n_payload_checked++;
      if (rx_payload.size() != cur_exp.payload.size()) begin
        error($sformatf("carrier %0d plan %0d: %0d payload bytes, expected %0d", cur.carrier,
                        cur.plan_idx, rx_payload.size(), cur_exp.payload.size()));
      end else begin
        int bad;
        bad = -1;
        foreach (rx_payload[k]) if (bad < 0 && rx_payload[k] !== cur_exp.payload[k]) bad = k;
        if (bad >= 0)
          error($sformatf("carrier %0d plan %0d: payload byte %0d is 0x%02h, expected 0x%02h",
                          cur.carrier, cur.plan_idx, bad, rx_payload[bad], cur_exp.payload[bad]));
        else n_payload_ok++;
      end
    end
  endfunction

  function automatic string model_id(input hdr_fields_t m);
    return $sformatf("test %s carrier %0d plan %0d bank %0d slot 0x%08h", test_name, m.carrier, m.plan_idx,
                     m.bank, m.slot);
  endfunction

  function automatic bit model_field(input string id, input string name, input longint model_value,
                                     input longint rtl_value);
    if (model_value == rtl_value) return 1'b0;
    n_model_errors++;
    error($sformatf("model mismatch, %s: %s model %0d rtl %0d", id, name, model_value, rtl_value));
    return 1'b1;
  endfunction

  function automatic bit is_skipped(input hdr_fields_t h);
    return int'(h.carrier) == skip_carrier && int'(h.plan_idx) == skip_plan && int'(h.bank) == skip_bank;
  endfunction

  function automatic bit has_text_at(input string text, input string part, input bit at_start);
    for (int k = 0; k + part.len() <= text.len(); k++) begin
      if (text.substr(k, k + part.len() - 1) == part) return 1'b1;
      if (at_start) return 1'b0;
    end
    return 1'b0;
  endfunction

  // boundary messages of the skipped burst: its job request and detection report by carrier and
  // plan, its close by the job it was granted, at most one close message each way
  function automatic bit is_skipped_boundary(input string message, inout int n_closes);
    if (skip_carrier < 0) return 1'b0;
    if (has_text_at(message, $sformatf("carrier %0d: ", skip_carrier), 1'b1) &&
        has_text_at(message, $sformatf("plan %0d bank %0d ", skip_plan, skip_bank), 1'b0))
      return 1'b1;
    if (skip_job >= 0 && n_closes < 2 && has_text_at(message, $sformatf("job %0d: ", skip_job), 1'b1)) begin
      n_closes++;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // the record just completed against the model's next record of its carrier
  function automatic void compare_model();
    logic [AXO_W-1:0] mbeat[HDR_BEATS];
    hdr_fields_t m;
    string       id;
    bit          bad;
    int          n_beats;
    int          keep;
    int          loose;
    if (!model_compare) return;
    if (is_skipped(cur)) begin
      n_skipped_records++;
      return;
    end
    if (tnd_model_pending(int'(cur.carrier)) == 0) begin
      n_model_errors++;
      n_model_mismatched++;
      error($sformatf("model mismatch, test %s carrier %0d plan %0d bank %0d slot 0x%08h: rtl record status %0d cause %0d without a model record",
                      test_name, cur.carrier, cur.plan_idx, cur.bank, cur.slot, cur.status, cur.cause));
      return;
    end
    void'(tnd_model_pop(int'(cur.carrier)));
    for (int k = 0; k < HDR_BEATS; k++) mbeat[k] = tnd_model_hdr(k);
    m   = decode_header(mbeat[0], mbeat[1], mbeat[2], mbeat[3]);

    // the model's record of the skipped burst, when a later burst of its carrier follows it
    if (is_skipped(m) && n_skipped_model == 0 && tnd_model_pending(int'(cur.carrier)) > 0) begin
      n_skipped_model++;
      void'(tnd_model_pop(int'(cur.carrier)));
      for (int k = 0; k < HDR_BEATS; k++) mbeat[k] = tnd_model_hdr(k);
      m = decode_header(mbeat[0], mbeat[1], mbeat[2], mbeat[3]);
    end
    id  = model_id(m);
    bad = 1'b0;

    // fields copied from the plan
    bad |= model_field(id, "carrier", m.carrier, cur.carrier);
    bad |= model_field(id, "plan_idx", m.plan_idx, cur.plan_idx);
    bad |= model_field(id, "bank", m.bank, cur.bank);

    // a plan entry read with a double-bit error may give its fields as read, which the model cannot know
    loose = tnd_model_loose_fields();
    if (!loose[0] && !loose[1]) begin
      bad |= model_field(id, "modulation", m.modulation, cur.modulation);
      bad |= model_field(id, "code", m.code, cur.code);
      bad |= model_field(id, "uw", m.uw, cur.uw);
    end
    if (!loose[1]) bad |= model_field(id, "slot", m.slot, cur.slot);
    bad |= model_field(id, "magic", m.magic, cur.magic);
    bad |= model_field(id, "model reserved bits clear", m.rsvd_ok, 1);

    // buffer full and no job come from the design's grants, which the model follows
    if (cur.status == ST_DROPPED && (cur.cause == CAUSE_BUF_FULL || cur.cause == CAUSE_NO_JOB)) n_resource_drops++;

    // data read with an uncorrectable error shapes every figure after it, so such a record is
    // held to its plan fields only in the tests that plant memory errors
    if (!model_mem_flags && cur.dbe) begin
      n_dbe_records++;
      if (bad) n_model_mismatched++;
      else n_model_matched++;
      return;
    end

    bad |= model_field(id, "status", m.status, cur.status);
    bad |= model_field(id, "cause", m.cause, cur.cause);
    bad |= model_field(id, "iterations", m.iterations, cur.iterations);
    bad |= model_field(id, "crc_ok", m.crc_ok, cur.crc_ok);
    if (!loose[1]) begin
      bad |= model_field(id, "step", m.step, cur.step);
      bad |= model_field(id, "spacing", m.spacing, cur.spacing);
    end
    if (model_mem_flags) begin
      if (!loose[1]) bad |= model_field(id, "sbe", m.sbe, cur.sbe);
      bad |= model_field(id, "dbe", m.dbe, cur.dbe);
      bad |= model_field(id, "lost", m.lost, cur.lost);
    end
    bad |= model_field(id, "payload_bytes", m.payload_bytes, cur.payload_bytes);
    bad |= model_field(id, "timing_offset", $signed(m.timing_offset), $signed(cur.timing_offset));
    bad |= model_field(id, "freq_offset", $signed(m.freq_offset), $signed(cur.freq_offset));
    bad |= model_field(id, "esn0", $signed(m.esn0), $signed(cur.esn0));
    if (!loose[1]) begin
      bad |= model_field(id, "gain", m.gain, cur.gain);
      bad |= model_field(id, "notch0", m.notch[8:0], cur.notch[8:0]);
      bad |= model_field(id, "notch1", m.notch[17:9], cur.notch[17:9]);
    end

    // payload beats: count (tlast placement), data, keep of the last beat
    n_beats = tnd_model_n_beats();
    if (model_field(id, "payload beats", n_beats, rx_beats.size())) bad = 1'b1;
    else begin
      for (int k = 0; k < n_beats; k++) begin
        logic [AXO_W-1:0] expected;
        expected = tnd_model_beat_data(k);
        if (expected !== rx_beats[k]) begin
          n_model_errors++;
          error($sformatf("model mismatch, %s: payload beat %0d model 0x%016h rtl 0x%016h", id, k, expected,
                          rx_beats[k]));
          bad = 1'b1;
          break;
        end
      end
      keep = tnd_model_last_keep();
      if (n_beats > 0) bad |= model_field(id, "last tkeep", keep, rx_last_keep);
      if (model_mem_flags && n_beats > 0) err_records_q.push_back('{rx_first_beat, n_beats, rx_err_beat, id});
    end
    if (bad) n_model_mismatched++;
    else n_model_matched++;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      hcount     <= 0;
      in_payload <= 1'b0;
      err_seen   <= 1'b0;
      n_payload_beats = 0;
      err_records_q.delete();
    end else if (i_tvalid === 1'b1 && i_tready === 1'b1) begin
      if (i_tuser[1]) n_err_beats++;
      if (!in_payload) begin
        // header beat
        if (i_tuser[0] !== 1'b1) error($sformatf("beat %0d of a header without tuser[0]", hcount));
        if (i_tuser[1] !== 1'b0) error("error bit on a header beat");
        if (i_tkeep !== '1) error($sformatf("header beat tkeep 0x%02h", i_tkeep));
        hbeat[hcount] = i_tdata;
        if (hcount == HDR_BEATS - 1) begin
          cur = decode_header(hbeat[0], hbeat[1], hbeat[2], hbeat[3]);
          check_header(cur);
          rx_payload.delete();
          err_seen = 1'b0;
          rx_beats.delete();
          rx_err_beat   = -1;
          rx_first_beat = n_payload_beats;
          if (i_tlast) begin
            hcount <= 0;
            if (cur.payload_bytes != 0)
              error($sformatf("tlast on the header but %0d payload bytes announced", cur.payload_bytes));
            compare_model();
          end else begin
            hcount     <= 0;
            in_payload <= 1'b1;
            if (cur.payload_bytes == 0) error("payload follows a header announcing none");
          end
        end else begin
          if (i_tlast) begin
            error($sformatf("tlast on header beat %0d", hcount));
            hcount <= 0;
          end else hcount <= hcount + 1;
        end
      end else begin
        // payload beat, bytes in tkeep order from byte 0
        if (i_tuser[0] !== 1'b0) error("header flag on a payload beat");
        if (err_seen && !i_tuser[1]) error("error bit not held to tlast");
        if (i_tuser[1] && rx_err_beat < 0) rx_err_beat = rx_beats.size();
        if (i_tuser[1]) err_seen = 1'b1;
        n_payload_beats++;
        if (!i_tlast && i_tkeep !== '1) error($sformatf("partial tkeep 0x%02h before tlast", i_tkeep));
        for (int k = 0; k < AXO_W / 8; k++) begin
          if (i_tkeep[k]) rx_payload.push_back(i_tdata[8*k+:8]);
          else if (k < AXO_W / 8 - 1 && i_tkeep[k+1]) error("tkeep not contiguous from byte 0");
        end
        rx_beats.push_back(i_tdata);
        if (i_tlast) begin
          in_payload <= 1'b0;
          rx_last_keep = i_tkeep;
          check_payload();
          compare_model();
        end
      end
    end
  end

  // job granted to the skipped burst, also on a drop request, whose header takes a job too
  always @(posedge i_clk) begin
    job_req_t request;
    job_rsp_t response;
    request  = tb_top.u_dut.job_req;
    response = tb_top.u_dut.job_rsp;
    if (skip_carrier >= 0 && request.valid === 1'b1 && response.gnt === 1'b1 &&
        int'(request.carrier) == skip_carrier && int'(request.plan_idx) == skip_plan &&
        int'(request.bank) == skip_bank)
      skip_job <= int'(response.job);
    if (request.valid === 1'b1 && response.gnt === 1'b1) begin
      grant_job[request.carrier]  <= int'(response.job);
      grant_plan[request.carrier] <= int'(request.plan_idx);
      grant_bank[request.carrier] <= int'(request.bank);
    end
  end

  always @(posedge i_clk) begin
    job_req_t request;
    job_rsp_t response;
    request  = tb_top.u_dut.job_req;
    response = tb_top.u_dut.job_rsp;
    if (!i_rst_n) begin
      no_job_waiting = 0;
    end else if (request.valid === 1'b1 && response.gnt !== 1'b1) begin
      no_job_waiting++;
    end
  end

  // skip a burst whose job may already be granted
  function automatic void skip_burst(input int carrier, input int plan, input int bank);
    skip_carrier = carrier;
    skip_plan    = plan;
    skip_bank    = bank;
    if (grant_plan[carrier] == plan && grant_bank[carrier] == bank) skip_job = grant_job[carrier];
  endfunction

  // stage-1 entries, so a capture word written in stage 9 is known by its carrier
  localparam int WORD_STAGE = 8;
  localparam int TILE_DELAY = 2;
  logic [CARRIER_W:0]  s1_pipe[WORD_STAGE];
  logic                tile_pipe_en[TILE_DELAY];
  logic [TILE_ADDR_W-1:0] tile_pipe_addr[TILE_DELAY];

  always @(posedge i_clk) begin
    fe_entry_t   entry;
    buf_wr_t     word;
    dm_sym_t     symbol;
    llr_beat_t   beat;
    dec_done_t   done;
    string       message;
    if (unit_compare && !unit_running) begin
      tnd_unit_enable(1);
      unit_running = 1'b1;
    end
    entry  = tb_top.u_dut.s1_entry;
    word   = tb_top.u_dut.fe_wr;
    symbol = tb_top.u_dut.dm_sym;
    beat   = tb_top.u_dut.llr;
    done   = tb_top.u_dut.dec_done;
    if (i_rst_n !== 1'b1 || !unit_running) begin
      foreach (s1_pipe[k]) s1_pipe[k] <= '0;
      foreach (tile_pipe_en[k]) tile_pipe_en[k] <= 1'b0;
    end else begin
      if (word.valid === 1'b1) begin
        if (s1_pipe[WORD_STAGE-1][CARRIER_W]) tnd_unit_word(int'(s1_pipe[WORD_STAGE-1][CARRIER_W-1:0]), word.data);
        else error($sformatf("unit probe: buffer word to 0x%03h without a sample in stage 1 eight cycles before",
                             word.addr));
      end
      if (symbol.valid === 1'b1 && tb_top.u_dut.dm_sym_ready === 1'b1)
        tnd_unit_symbol(int'(symbol.job), int'(symbol.i), int'(symbol.q), int'(symbol.noise_shift),
                        int'(symbol.noise_mant), int'(symbol.last));
      if (beat.valid === 1'b1 && tb_top.u_dut.llr_ready === 1'b1)
        tnd_unit_llr(int'(beat.job), int'(beat.n_bits), int'(beat.llr), int'(beat.last));
      if (done.valid === 1'b1 && tb_top.u_dut.dec_done_ready === 1'b1) tnd_unit_done(int'(done.job));
      if (tile_pipe_en[TILE_DELAY-1])
        tnd_unit_tile(int'(tile_pipe_addr[TILE_DELAY-1]), int'(tb_top.u_dut.hd_rd_data));
      if (tb_top.u_dut.hd_release === 1'b1) tnd_unit_release();

      s1_pipe[0] <= {entry.valid === 1'b1 && entry.token === 1'b0, entry.carrier};
      for (int k = 1; k < WORD_STAGE; k++) s1_pipe[k] <= s1_pipe[k-1];
      tile_pipe_en[0]   <= tb_top.u_dut.hd_rd_en === 1'b1;
      tile_pipe_addr[0] <= tb_top.u_dut.hd_rd_addr;
      for (int k = 1; k < TILE_DELAY; k++) begin
        tile_pipe_en[k]   <= tile_pipe_en[k-1];
        tile_pipe_addr[k] <= tile_pipe_addr[k-1];
      end
    end
    for (message = tnd_unit_message(); message != ""; message = tnd_unit_message()) begin
      n_unit_reported++;
      error($sformatf("test %s: %s", test_name, message));
    end
  end

  // every planned burst has its header and no packet is open
  task automatic final_check();
    for (int c = 0; c < N_CARRIERS; c++) begin
      foreach (exp_q[c][k])
        error($sformatf("no header for carrier %0d plan %0d bank %0d (%s)", c, exp_q[c][k].plan_idx,
                        exp_q[c][k].bank, exp_q[c][k].name));
    end
    if (in_payload || hcount != 0) error("packet still open at the end");
    if (model_compare) begin
      tnd_model_boundary_finish();
      if (tnd_model_open_captures() != 0)
        $display("  model: %0d captures still open at the end", tnd_model_open_captures());
      for (int c = 0; c < N_CARRIERS; c++) begin
        while (tnd_model_pending(c) > 0) begin
          logic [AXO_W-1:0] mbeat[HDR_BEATS];
          hdr_fields_t m;
          void'(tnd_model_pop(c));
          for (int k = 0; k < HDR_BEATS; k++) mbeat[k] = tnd_model_hdr(k);
          m = decode_header(mbeat[0], mbeat[1], mbeat[2], mbeat[3]);
          if (is_skipped(m) && n_skipped_model == 0) begin
            n_skipped_model++;
            continue;
          end
          n_model_errors++;
          error($sformatf("model record never seen, %s: status %0d cause %0d", model_id(m), m.status, m.cause));
        end
      end
      foreach (err_records_q[k]) begin
        int expected;
        expected = tnd_model_payload_error(err_records_q[k].first, err_records_q[k].n);
        if (expected != err_records_q[k].err_beat) begin
          n_model_errors++;
          error($sformatf("model mismatch, %s: first payload beat with the error bit model %0d rtl %0d (-1 none)",
                          err_records_q[k].id, expected, err_records_q[k].err_beat));
        end
      end
      if (model_max_resource_drops >= 0 && n_resource_drops > model_max_resource_drops)
        error($sformatf("%0d buffer-full or no-job drops, at most %0d allowed", n_resource_drops,
                        model_max_resource_drops));
      $display("  model: %0d records matched, %0d mismatched, %0d resource drops, %0d with dbe, %0d payloads held to the error bit",
               n_model_matched, n_model_mismatched, n_resource_drops, n_dbe_records, err_records_q.size());
      if (tnd_model_boundary_errors() != 0) begin
        string message;
        string messages[$];
        int    n_closes;
        int    n_left;
        n_closes = 0;
        n_left   = tnd_model_boundary_errors();
        for (message = tnd_model_boundary_message(); message != ""; message = tnd_model_boundary_message())
          messages.push_back(message);
        foreach (messages[k])
          if (is_skipped_boundary(messages[k], n_closes)) begin
            n_skipped_boundary++;
            n_left--;
            messages[k] = {messages[k], " (skipped burst)"};
          end
        if (n_left > 0) begin
          string first;
          first = "";
          foreach (messages[k])
            if (first == "" && !has_text_at(messages[k], "(skipped burst)", 1'b0)) first = messages[k];
          error($sformatf("%0d job requests, closes or detection reports of the design differ from the model's, first: %s",
                          n_left, first == "" ? "not kept" : first));
        end
        foreach (messages[k]) $display("  boundary: %s", messages[k]);
      end
      if (skip_carrier >= 0)
        $display("  model: carrier %0d plan %0d bank %0d skipped, %0d records, %0d model records, %0d boundary messages",
                 skip_carrier, skip_plan, skip_bank, n_skipped_records, n_skipped_model, n_skipped_boundary);
    end
    if (unit_running) begin
      if (tnd_unit_errors() > n_unit_reported)
        error($sformatf("%0d further unit mismatches", tnd_unit_errors() - n_unit_reported));
      $display("  units: %0d bursts followed, %0d entries, %0d symbols, %0d llrs, %0d decisions compared, %0d mismatches",
               tnd_unit_bursts(), tnd_unit_compared(0), tnd_unit_compared(1), tnd_unit_compared(2),
               tnd_unit_compared(3), tnd_unit_errors());
    end
    if (!expect_err_bit && n_err_beats != 0)
      error($sformatf("%0d payload beats with the error bit", n_err_beats));
  endtask

endmodule
