package tnd_buffer_pkg;

  import tnd_pkg::*;

  // several fields are reused once their first reader has taken them:
  // cfg.tr_loop holds the timing loop shifts until timing recovery, then the timing offset;
  // short_field holds the detector offset until timing recovery, then Es/N0;
  // freq holds the coarse frequency until carrier recovery, then its offset;
  // head holds the sample chain head until timing recovery, then the symbol chain head
  typedef struct packed {
    burst_cfg_t            cfg;
    burst_status_e         status;
    drop_cause_e           cause;
    logic                  sbe;
    logic                  dbe;
    logic [CARRIER_W-1:0]  carrier;
    logic                  bank;
    logic [PLAN_IDX_W-1:0] plan_idx;
    logic [SLOT_W-1:0]     slot;
    mod_e                  modulation;
    logic [CODE_W-1:0]     code;
    logic [UW_IDX_W-1:0]   uw;
    logic [LEN_W-1:0]      n_data;
    logic [LEN_W-1:0]      n_symbols;
    fe_snap_t              snap;
    logic                  step;
    logic [LEN_W:0]        step_offset;
    logic                  spacing;
    logic [PAGE_W-1:0]     head;
    logic [PAGE_W-1:0]     tail;
    logic [ESN0_W-1:0]     short_field;
    logic [UW_FRAC_W-1:0]  uw_frac;
    logic [FREQ_W-1:0]     freq;
  } job_row_t;

  // burst identity, kept apart from the job row for the header of a row with a double error
  typedef struct packed {
    logic [CARRIER_W-1:0]  carrier;
    logic                  bank;
    logic [PLAN_IDX_W-1:0] plan_idx;
    logic [SLOT_W-1:0]     slot;
  } burst_id_t;

  localparam int BURST_ID_W = $bits(burst_id_t);
  localparam int BURST_ID_CHECK_W = secded_check_w(BURST_ID_W);

  // job table row, one SECDED codeword
  localparam int JOB_DATA_W = $bits(job_row_t);
  localparam int JOB_CHECK_W = secded_check_w(JOB_DATA_W);
  localparam int JOB_ROW_W = JOB_DATA_W + JOB_CHECK_W;

  // order queue nodes: jobs first, then drop run records, one a carrier and the one egress
  // may be copying
  localparam int N_RUNS = N_CARRIERS + 1;
  localparam int RUN_W = 6;
  localparam int N_NODES = N_JOBS + N_RUNS;
  localparam int NODE_W = 8;

  // trailer of a node: the dropped bursts that follow its header in its own superframe (a),
  // then every entry of superframes first to last-1 after it, then count_b entries from
  // first_b of superframe last. a run exists while last is nonzero
  localparam int TRAIL_COUNT_W = PLAN_CNT_W;
  localparam int RUN_DIST_W = 8;

  // plan banks of the last superframes, for the headers of a run
  localparam int HIST_W = 10;
  localparam int HIST_DEPTH = 1 << HIST_W;

  typedef struct packed {
    logic                     lost;
    logic [TRAIL_COUNT_W-1:0] count_a;
    logic [RUN_DIST_W-1:0]    first;
    logic [RUN_DIST_W-1:0]    last;
    logic [TRAIL_COUNT_W-1:0] count_b;
    logic                     bank_b;
    logic [PLAN_IDX_W-1:0]    first_b;
  } trail_t;

  localparam int TRAIL_W = $bits(trail_t);
  localparam int TRAIL_CHECK_W = secded_check_w(TRAIL_W);

  // buffer port clients
  localparam int N_RD_CLIENTS = 3;
  localparam int CL_DET = 0;
  localparam int CL_TR = 1;
  localparam int CL_CR = 2;

  // row readers of the job table
  localparam int N_ROW_READERS = 3;
  localparam int RR_TR = 0;
  localparam int RR_CR = 1;
  localparam int RR_EG = 2;

  // flags of each job
  localparam int FL_CLOSED = 0;  // close applied, or dropped at the request
  localparam int FL_DET = 1;  // detector result applied
  localparam int FL_GO = 2;  // unique word detected
  localparam int FL_SKIP = 3;  // dropped, aborted or not detected
  localparam int FL_CHAIN = 4;  // sample chain held for the buffer to free
  localparam int FL_TR = 5;  // timing result applied
  localparam int FL_CR = 6;  // carrier result applied
  localparam int FL_CRD = 7;  // handed to carrier recovery
  localparam int FL_CTRL = 8;  // control memory error
  localparam int FL_DUE = 9;  // closed normally, so a detector result will come
  localparam int FL_STALL = 10;  // ended by a watchdog
  localparam int FL_GEN = 11;  // generation, kept across uses
  localparam int FL_WR_LOST = 12;  // a symbol write was dropped while the job was in timing recovery
  localparam int N_FLAGS = 13;

  // watchdogs of the timing cursor, the carrier cursor and the egress head
  localparam int WD_TR = 0;
  localparam int WD_CR = 1;
  localparam int WD_EG = 2;

  // row operations of the job table engine
  typedef enum logic [2:0] {
    OP_SNAP,
    OP_CLOSE,
    OP_DET,
    OP_TR,
    OP_CR,
    OP_READ
  } eng_op_e;

  // protection events of one block of the unit in one cycle, as counts
  localparam int PCNT_W = 4;

  typedef struct packed {
    logic              tmr_err;
    logic [PCNT_W-1:0] sbe;
    logic [PCNT_W-1:0] dbe;
    logic [PCNT_W-1:0] fatal;
  } prot_cnt_t;

  function automatic logic [PCNT_W-1:0] count_ones(input logic [6:0] bits);
    logic [PCNT_W-1:0] n;
    n = '0;
    for (int k = 0; k < 7; k++) n = n + PCNT_W'(bits[k]);
    return n;
  endfunction

  localparam int PAGE_CHECK_W = secded_check_w(PAGE_W);
  localparam int LINK_W = PAGE_W + PAGE_CHECK_W;
  localparam int WORD_CHECK_W = secded_check_w(WORD_W);

endpackage
