package tnd_seq_pkg;
  import tnd_pkg::*;

  localparam int K_W = LEN_W + 1;
  localparam int RING_W = 5;
  localparam int FCAUSE_W = 3;
  localparam int GAP_MAX = 32;
  localparam int LATE_MAX = 15;
  localparam int SNAP_K = WINDOW_HALF + 2 * UW_LEN;
  localparam int DET_K = DET_ENTRIES;

  localparam logic [FCAUSE_W-1:0] FC_NONE = 3'd0;
  localparam logic [FCAUSE_W-1:0] FC_INVALID = 3'd1;
  localparam logic [FCAUSE_W-1:0] FC_UNSORTED = 3'd2;
  localparam logic [FCAUSE_W-1:0] FC_SHORT = 3'd3;
  localparam logic [FCAUSE_W-1:0] FC_CTRL = 3'd4;

  typedef struct packed {
    logic [START_W-1:0]    counter;
    logic                  bank;
    logic                  more;
    logic                  flush;
    logic [PLAN_CNT_W-1:0] pos;
    logic [START_W-1:0]    start;
    logic [RING_W-1:0]     ring_pos;
    logic [K_W-1:0]        k;
    logic                  open;
    logic                  fetched;
    logic                  fetch_sbe;
    logic [FCAUSE_W-1:0]   fcause;
  } ctx_a_t;

  typedef struct packed {
    logic [LEN_W-1:0]    length;
    logic [UW_IDX_W-1:0] uw;
    logic [K_W-1:0]      step_off;
    logic [PAGE_W-1:0]   page1;
    logic                job_ok;
    logic                aborted;
    logic                full;
    logic                spacing;
    logic [N_NOTCH-1:0]  engaged;
    logic                sbe;
    logic                dbe;
    logic                det_sent;
    logic                live;
  } ctx_c_t;

  // ownership bits of context c, kept again under a code of their own
  typedef struct packed {
    logic job_ok;
    logic aborted;
    logic det_sent;
    logic live;
  } ctx_own_t;

  typedef struct packed {
    logic [JOB_W-1:0]  job;
    logic [PAGE_W-1:0] head;
    logic [PAGE_W-1:0] cur;
  } ctx_s_t;

  // staging row: context s and the ring of the last 32 samples
  typedef struct packed {
    ctx_s_t            s;
    logic [WORD_W-1:0] ring;
  } staging_t;

  localparam ctx_a_t A_INIT = '{k: K_W'(GAP_MAX), default: '0};

  // a lost context walks no entry until the next tick
  localparam ctx_a_t A_LOST = '{k: K_W'(GAP_MAX), pos: '1, default: '0};

  // plan fields that stages 7 and 8 write into the contexts
  typedef struct packed {
    logic [UW_IDX_W-1:0] uw;
    logic [LEN_W-1:0]    length;
    logic [START_W-1:0]  start;
  } plan_ctx_t;

  // stage records; a field enters in the stage that computes it and leaves after its last reader
  typedef struct packed {
    logic                 visit;
    logic sample;
    logic                 disabled;
    logic                 ctrl_dbe;
    logic [CARRIER_W-1:0] carrier;
    logic                 restart;
    logic                 cut;
    logic                 after_cut;
    logic                 ended;
    logic                 bank;
    logic [SLOT_W-1:0]    slot;
    logic                 spacing;
  } stage2_t;

  typedef struct packed {
    logic                  visit;
    logic sample;
    logic                  disabled;
    logic                  ctrl_dbe;
    logic [CARRIER_W-1:0]  carrier;
    logic                  cut;
    logic                  after_cut;
    logic                  ended;
    logic                  bank;
    logic [SLOT_W-1:0]     slot;
    logic                  spacing;
    ctx_a_t                a;
    logic                  a_lost;
    logic [PLAN_CNT_W-1:0] count;
    logic                  fetch;
    logic [PLAN_IDX_W-1:0] plan_addr;
  } stage3_t;

  // stages 4 to 6
  typedef struct packed {
    logic                  visit;
    logic sample;
    logic                  ctrl_dbe;
    logic [CARRIER_W-1:0]  carrier;
    logic                  bank;
    logic [SLOT_W-1:0]     slot;
    logic                  spacing;
    ctx_a_t                a;
    logic                  a_lost;
    logic [PLAN_CNT_W-1:0] count;
    logic                  fetch;
    logic [PLAN_IDX_W-1:0] plan_addr;
    logic                  ctx_abort;
    logic                  held;
    logic                  due;
    plan_entry_t           entry;
    ctx_c_t                c;
    logic                  plan_sbe;
    logic                  plan_dbe;
    logic                  open_now;
    logic                  plan_err;
    drop_cause_e           cause;
    logic                  in_cap;
    logic [K_W-1:0]        k;
    logic                  closing;
    logic                  dis_close;
    logic                  cut;
    logic                  ended;
    logic                  invalid;
    logic                  unsorted;
  } stage4_t;

  typedef struct packed {
    logic                  visit;
    logic sample;
    logic                  ctrl_dbe;
    logic [CARRIER_W-1:0]  carrier;
    logic                  spacing;
    ctx_a_t                a;
    logic                  a_lost;
    logic [PLAN_CNT_W-1:0] count;
    logic                  fetch;
    logic                  ctx_abort;
    logic                  held;
    logic                  due;
    plan_ctx_t             entry;
    ctx_c_t                c;
    logic                  open_now;
    logic                  in_cap;
    logic [K_W-1:0]        k;
    logic                  closing;
    logic                  dis_close;
    logic                  cut;
    logic                  ended;
    logic [FCAUSE_W-1:0]   fcause;
    logic                  plan_sbe;
    logic                  s_stale;
  } stage7_t;

  typedef struct packed {
    logic                  visit;
    logic sample;
    logic                  ctrl_dbe;
    logic [CARRIER_W-1:0]  carrier;
    logic                  spacing;
    ctx_a_t                a;
    logic                  a_lost;
    logic [PLAN_CNT_W-1:0] count;
    logic                  fetch;
    logic                  ctx_abort;
    logic                  held;
    logic                  due;
    plan_ctx_t             entry;
    ctx_c_t                c;
    logic                  open_now;
    logic                  in_cap;
    logic [K_W-1:0]        k;
    logic                  closing;
    logic                  dis_close;
    logic                  cut;
    logic                  ended;
    logic [FCAUSE_W-1:0]   fcause;
    logic                  plan_sbe;
    ctx_s_t                s;
    logic                  s_sbe;
    logic                  s_dbe;
    logic                  job_gnt;
    logic [JOB_W-1:0]      job;
    logic                  abort_nd;
    logic                  need_page;
  } stage8_t;

  // sample data of stage 8, kept in one copy
  typedef struct packed {
    logic [WORD_W-1:0]                    ring;
    entry_t                               sample_value;
    logic [GAIN_W-1:0]                    gain;
    notch_state_t [N_NOTCH-1:0]           notch;
    logic [N_NOTCH-1:0][NOTCH_FRAC_W-1:0] notch_frac;
  } sample8_t;

  typedef struct packed {
    logic             valid;
    logic [JOB_W-1:0] job;
    logic             gen;
  } pend_abort_t;

  // error counts of one cycle
  localparam int EVT_W = 3;

  typedef struct packed {
    logic             tmr_err;
    logic [EVT_W-1:0] sbe;
    logic [EVT_W-1:0] dbe;
    logic [EVT_W-1:0] fatal;
  } seq_prot_t;

  // code bits of the context c row and the staging word, computed in stage 8
  localparam int C_CODE_W = secded_check_w(
      $bits(ctx_c_t)
  ) + $bits(
      ctx_own_t
  ) + secded_check_w(
      $bits(ctx_own_t)
  );
  localparam int S_CHECK_W = secded_check_w($bits(staging_t));

  // stage 9 write control, voted
  typedef struct packed {
    logic                 c_we;
    logic                 s_we;
    logic                 s_err;
    logic [CARRIER_W-1:0] carrier;
    ctx_own_t             own;
  } wr_ctl_t;

  // registered outputs of stage 9
  typedef struct packed {
    logic                 c_we;
    logic                 s_we;
    logic                 s_err;
    logic [CARRIER_W-1:0] carrier;
    ctx_c_t               c;
    staging_t             s;
    buf_wr_t              buf_wr;
    link_wr_t             link_wr;
    chain_free_t          chain_free;
    job_snap_t            job_snap;
    job_close_t           job_close;
    det_req_t             det_req;
  } out_t;


  // fetch checks in priority order
  function automatic logic [FCAUSE_W-1:0] fetch_cause(input logic plan_dbe, input logic invalid,
                                                      input logic unsorted, input logic short_len);
    if (plan_dbe) return FC_CTRL;
    if (invalid) return FC_INVALID;
    if (unsorted) return FC_UNSORTED;
    if (short_len) return FC_SHORT;
    return FC_NONE;
  endfunction

endpackage
