package tnd_eg_pkg;

  import tnd_pkg::*;

  localparam int BYTES_W = 12;
  localparam int BEATS_W = 7;
  localparam int BITS_W = 12;
  localparam logic [CRC_W-1:0] CRC_RESIDUE = 32'hDEBB_20E3;

  // one header and its payload, from the front to the stream
  typedef struct packed {
    eg_job_t            job;
    burst_status_e      status;
    logic               crc_ok;
    logic [ITER_W-1:0]  iterations;
    logic               dbe;
    logic [BYTES_W-1:0] payload_bytes;
    logic [BEATS_W-1:0] beats;
  } eg_rec_t;

  // fields of a record that steer the stream, held in triplicated registers
  typedef struct packed {
    burst_status_e      status;
    drop_cause_e        cause;
    logic [BYTES_W-1:0] payload_bytes;
    logic [BEATS_W-1:0] beats;
  } eg_steer_t;

  // fields that name the burst of a record, held in triplicated registers
  typedef struct packed {
    logic [CARRIER_W-1:0]  carrier;
    logic                  bank;
    logic [PLAN_IDX_W-1:0] plan_idx;
    logic [SLOT_W-1:0]     slot;
  } eg_id_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic eg_id_t job_id(input eg_job_t job);
    eg_id_t id;
    id.carrier  = job.carrier;
    id.bank     = job.bank;
    id.plan_idx = job.plan_idx;
    id.slot     = job.slot;
    return id;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic eg_job_t job_with_id(input eg_job_t job, input eg_id_t id);
    eg_job_t out;
    out          = job;
    out.carrier  = id.carrier;
    out.bank     = id.bank;
    out.plan_idx = id.plan_idx;
    out.slot     = id.slot;
    return out;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic eg_steer_t rec_steer(input eg_rec_t rec);
    eg_steer_t steer;
    steer.status        = rec.status;
    steer.cause         = rec.job.cause;
    steer.payload_bytes = rec.payload_bytes;
    steer.beats         = rec.beats;
    return steer;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic eg_rec_t rec_with_steer(input eg_rec_t rec, input eg_steer_t steer);
    eg_rec_t out;
    out               = rec;
    out.status        = steer.status;
    out.job.cause     = steer.cause;
    out.payload_bytes = steer.payload_bytes;
    out.beats         = steer.beats;
    return out;
  endfunction

  // the beat count travels in the record but is not part of the header
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [HDR_BEATS-1:0][AXO_W-1:0] header_beats(input eg_rec_t rec);
    hdr_t hdr;
    hdr               = '0;
    hdr.carrier       = rec.job.carrier;
    hdr.plan_idx      = rec.job.plan_idx;
    hdr.bank          = rec.job.bank;
    hdr.modulation    = rec.job.modulation;
    hdr.code          = rec.job.code;
    hdr.uw            = rec.job.uw;
    hdr.status        = rec.status;
    hdr.cause         = rec.job.cause;
    hdr.iterations    = rec.iterations;
    hdr.crc_ok        = rec.crc_ok;
    hdr.step          = rec.job.step;
    hdr.spacing       = rec.job.spacing;
    hdr.sbe           = rec.job.sbe;
    hdr.dbe           = rec.dbe;
    hdr.lost          = rec.job.lost;
    hdr.payload_bytes = rec.payload_bytes;
    hdr.magic         = HDR_MAGIC;
    hdr.slot          = rec.job.slot;
    hdr.timing_offset = rec.job.timing_offset;
    hdr.freq_offset   = rec.job.freq_offset;
    hdr.esn0          = rec.job.esn0;
    hdr.gain          = rec.job.snap.gain;
    hdr.notch0        = rec.job.snap.notch[0];
    hdr.notch1        = rec.job.snap.notch[1];
    return hdr;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
