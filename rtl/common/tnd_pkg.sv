package tnd_pkg;

  // carriers and samples
  localparam int N_CARRIERS = 32;
  localparam int CARRIER_W = 5;
  localparam int IN_W = 12;
  localparam int ENTRY_W = 8;
  localparam int MIN_SPACING = 8;

  // superframe and time plan
  localparam int SLOT_W = 32;
  localparam int START_W = 24;
  localparam int LEN_W = 12;
  localparam int MOD_W = 2;
  localparam int CODE_W = 3;
  localparam int UW_IDX_W = 2;
  localparam int PLAN_DEPTH = 256;
  localparam int PLAN_IDX_W = 8;
  localparam int PLAN_CNT_W = 9;
  localparam int N_CODES = 8;
  localparam int N_UWS = 4;

  // burst format in symbols
  localparam int UW_LEN = 64;
  localparam int PILOT_LEN = 16;
  localparam int PILOT_PERIOD = 256;
  localparam int MIN_GUARD = 16;
  localparam int MAX_BURST = 2560;
  localparam int WINDOW_HALF = 16;
  localparam int N_OFFSETS = 2 * WINDOW_HALF + 1;
  localparam int DET_ENTRIES = 2 * UW_LEN + 2 * WINDOW_HALF;

  // burst buffer
  localparam int WORD_ENTRIES = 32;
  localparam int WORD_W = WORD_ENTRIES * 2 * ENTRY_W;
  localparam int BUF_WORDS = 2560;
  localparam int WORD_ADDR_W = 12;
  localparam int PAGE_WORDS = 2;
  localparam int PAGE_ENTRIES = PAGE_WORDS * WORD_ENTRIES;
  localparam int N_PAGES = 1280;
  localparam int PAGE_W = 11;
  localparam int PREFETCH_DEPTH = 64;
  localparam int N_JOBS = 128;
  localparam int JOB_W = 7;
  localparam int N_TR_LANES = 4;
  localparam int DROP_RUN_W = 4;
  localparam int N_WDOGS = 3;
  localparam int WDOG_W = 16;

  // soft decisions and codes
  localparam int LLR_W = 5;
  localparam int LLR_MAX = 15;
  localparam int TILE_DIM = 4;
  localparam int TILE_LLRS = TILE_DIM * TILE_DIM;
  localparam int TILE_W = TILE_LLRS * LLR_W;
  localparam int TILE_ADDR_W = 8;
  localparam int MAX_CW_DIM = 64;
  localparam int N_HALF_ITER = 8;
  localparam int ITER_W = 3;
  localparam int ALPHA_W = 6;
  localparam int BETA_W = 6;

  // notch
  localparam int N_NOTCH = 2;
  localparam int KSEL_W = 2;
  localparam int NOTCH_BIN_W = 6;
  localparam int NOTCH_FRAC_W = 10;
  localparam int THETA_W = 24;
  localparam int GAIN_W = 8;

  // output
  localparam int AXO_W = 64;
  localparam int HDR_BEATS = 4;
  localparam int CRC_W = 32;

  // apb and tables
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;
  localparam int TBL_ADDR_W = 12;
  localparam int TBL_DATA_W = 64;
  localparam int CNT_W = 32;

  // secded check width for a data width (extended hamming)
  function automatic int secded_check_w(input int data_w);
    int r;
    r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    return r + 1;
  endfunction

  // check bits a word is rewritten with, xored, when it cannot be repaired: every hamming bit,
  // and the parity bit when that makes the count odd. The syndrome is then all ones with odd
  // parity, which no single or double error of a word gives as long as the hamming positions
  // stop below it
  function automatic logic [15:0] secded_mark(input int data_w);
    int          ham_w;
    logic [15:0] mark;
    ham_w = secded_check_w(data_w) - 1;
    mark  = '0;
    for (int c = 0; c < ham_w; c++) mark[c] = 1'b1;
    mark[ham_w] = (ham_w % 2) == 0;
    return mark;
  endfunction

  typedef enum logic [MOD_W-1:0] {
    MOD_QPSK   = 2'd0,
    MOD_8PSK   = 2'd1,
    MOD_16APSK = 2'd2,
    MOD_RSVD   = 2'd3
  } mod_e;

  typedef enum logic [2:0] {
    ST_DECODED      = 3'd0,
    ST_CRC_FAIL     = 3'd1,
    ST_NOT_DETECTED = 3'd2,
    ST_DROPPED      = 3'd3
  } burst_status_e;

  typedef enum logic [3:0] {
    CAUSE_NONE          = 4'd0,
    CAUSE_BUF_FULL      = 4'd1,
    CAUSE_NO_JOB        = 4'd2,
    CAUSE_PLAN_OVERLAP  = 4'd3,
    CAUSE_PLAN_UNSORTED = 4'd4,
    CAUSE_PLAN_SHORT    = 4'd5,
    CAUSE_CTRL_MEM      = 4'd6,
    CAUSE_DISABLED      = 4'd7,
    CAUSE_PLAN_BAD      = 4'd8,
    CAUSE_NOT_REACHED   = 4'd9,
    CAUSE_NO_SAMPLE     = 4'd10,
    CAUSE_STALLED       = 4'd11
  } drop_cause_e;

  localparam int N_CAUSES = 9;

  // time plan entry, 48 data bits
  typedef struct packed {
    logic [1:0]           rsvd;
    logic [UW_IDX_W-1:0]  uw;
    logic [CODE_W-1:0]    code;
    logic [MOD_W-1:0]     modulation;
    logic [LEN_W-1:0]     length;
    logic [START_W-1:0]   start;
    logic [CARRIER_W-1:0] carrier;
  } plan_entry_t;

  localparam int PLAN_ENTRY_W = $bits(plan_entry_t);

  // per-carrier index of one plan bank
  typedef struct packed {
    logic [PLAN_CNT_W-1:0] count;
    logic [PLAN_IDX_W-1:0] first;
  } plan_index_t;

  // code table entry
  typedef struct packed {
    logic       long_code;
    logic [5:0] short_rows;
    logic [5:0] short_cols;
  } code_entry_t;

  // carrier configuration, 39 data bits
  typedef struct packed {
    logic [11:0]               rsvd;
    logic [GAIN_W-1:0]         agc_init_gain;
    logic [GAIN_W-1:0]         agc_target;
    logic [3:0]                mu_shift;
    logic [N_NOTCH*KSEL_W-1:0] notch_ksel;
    logic [N_NOTCH-1:0]        notch_enable;
    logic                      enable;
  } carrier_cfg_t;

  localparam int CCFG_W = $bits(carrier_cfg_t);

  // global configuration, active copy after the shadow switch
  typedef struct packed {
    logic                           run;
    logic                           early_stop;
    logic [ITER_W-1:0]              max_iter;
    logic [N_HALF_ITER*ALPHA_W-1:0] alpha;
    logic [N_HALF_ITER*BETA_W-1:0]  beta;
    logic [7:0]                     uw_threshold;
    logic [7:0]                     ring_ratio;
    logic [7:0]                     notch_conv_engage;
    logic [7:0]                     notch_conv_release;
    logic [3:0]                     notch_pwr_engage;
    logic [3:0]                     notch_pwr_release;
    logic [7:0]                     notch_hold;
    logic [3:0]                     agc_shift;
    logic [3:0]                     tr_kp_shift;
    logic [3:0]                     tr_ki_shift;
    logic [3:0]                     cr_kp_shift;
    logic [3:0]                     cr_ki_shift;
    logic [3:0]                     tr_kp2_shift;
    logic [3:0]                     tr_ki2_shift;
    logic [7:0]                     scrub_interval;
    logic                           scrub_enable;
  } cfg_t;

  // settings copied into a job at its window open
  typedef struct packed {
    code_entry_t                    code_entry;
    logic [ITER_W-1:0]              max_iter;
    logic                           early_stop;
    logic [N_HALF_ITER*ALPHA_W-1:0] alpha;
    logic [N_HALF_ITER*BETA_W-1:0]  beta;
  } dec_cfg_t;

  // loop shifts of timing recovery, the second pair for the averaging window
  typedef struct packed {
    logic [3:0] kp_shift;
    logic [3:0] ki_shift;
    logic [3:0] kp2_shift;
    logic [3:0] ki2_shift;
  } tr_loop_t;

  typedef struct packed {
    code_entry_t code_entry;
    tr_loop_t    tr_loop;
    logic [3:0]  cr_kp_shift;
    logic [3:0]  cr_ki_shift;
    logic [7:0]  ring_ratio;
  } burst_cfg_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic burst_cfg_t burst_cfg_of(input cfg_t cfg);
    burst_cfg_t b;
    b.code_entry = '0;
    b.tr_loop.kp_shift = cfg.tr_kp_shift;
    b.tr_loop.ki_shift = cfg.tr_ki_shift;
    b.tr_loop.kp2_shift = cfg.tr_kp2_shift;
    b.tr_loop.ki2_shift = cfg.tr_ki2_shift;
    b.cr_kp_shift = cfg.cr_kp_shift;
    b.cr_ki_shift = cfg.cr_ki_shift;
    b.ring_ratio = cfg.ring_ratio;
    return b;
  endfunction

  function automatic dec_cfg_t dec_cfg_of(input cfg_t cfg);
    dec_cfg_t d;
    d.code_entry = '0;
    d.max_iter   = cfg.max_iter;
    d.early_stop = cfg.early_stop;
    d.alpha      = cfg.alpha;
    d.beta       = cfg.beta;
    return d;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // front-end pipeline entry, registered by ingress into stage 1
  typedef struct packed {
    logic                   valid;
    logic                   token;
    logic [CARRIER_W-1:0]   carrier;
    logic signed [IN_W-1:0] i;
    logic signed [IN_W-1:0] q;
  } fe_entry_t;

  // visit beside a beat, for the sequencer only
  typedef struct packed {
    logic                 valid;
    logic                 enable;
    logic                 lost;
    logic [CARRIER_W-1:0] carrier;
  } side_visit_t;

  localparam int FE_ST_READ = 1;
  localparam int FE_ST_CTX = 2;
  localparam int FE_ST_POWER = 3;
  localparam int FE_ST_SEQ = 4;
  localparam int FE_ST_NOTCH = 5;
  localparam int FE_ST_AGC = 7;
  localparam int FE_ST_WRITE = 8;

  localparam int NOTCH_OUT_W = 14;

  typedef struct packed {
    logic signed [NOTCH_OUT_W-1:0] i;
    logic signed [NOTCH_OUT_W-1:0] q;
    logic [N_NOTCH-1:0]            engaged;
    logic                          engage_event;
  } fe_notch_out_t;

  typedef struct packed {
    logic signed [ENTRY_W-1:0] i;
    logic signed [ENTRY_W-1:0] q;
  } entry_t;

  typedef struct packed {
    logic                   engaged;
    logic [KSEL_W-1:0]      ksel;
    logic [NOTCH_BIN_W-1:0] bin;
  } notch_state_t;

  typedef struct packed {
    logic [N_NOTCH-1:0][NOTCH_FRAC_W-1:0] notch_frac;
    notch_state_t [N_NOTCH-1:0]           notch;
    logic [GAIN_W-1:0]                    gain;
  } fe_snap_t;

  typedef struct packed {
    logic                 valid;
    logic [CARRIER_W-1:0] carrier;
  } carrier_evt_t;

  // buffer word write and read
  typedef struct packed {
    logic                   valid;
    logic [WORD_ADDR_W-1:0] addr;
    logic [WORD_W-1:0]      data;
  } buf_wr_t;

  typedef struct packed {
    logic                   valid;
    logic                   link;
    logic [WORD_ADDR_W-1:0] addr;
  } buf_rd_req_t;

  typedef struct packed {
    logic              valid;
    logic [WORD_W-1:0] data;
    logic [PAGE_W-1:0] next;
    logic              sbe;
    logic              dbe;
  } buf_rd_rsp_t;

  typedef struct packed {
    logic              valid;
    logic [PAGE_W-1:0] page;
    logic [PAGE_W-1:0] next;
  } link_wr_t;

  typedef struct packed {
    logic              valid;
    logic [PAGE_W-1:0] head;
    logic [PAGE_W-1:0] tail;
  } chain_free_t;

  // jobs
  typedef struct packed {
    logic                  valid;
    logic [CARRIER_W-1:0]  carrier;
    logic                  bank;
    logic [PLAN_IDX_W-1:0] plan_idx;
    logic [SLOT_W-1:0]     slot;
    plan_entry_t           entry;
    logic [LEN_W-1:0]      n_symbols;
    logic [LEN_W-1:0]      n_data;
    logic                  drop;
    drop_cause_e           cause;
    burst_cfg_t            cfg;
    dec_cfg_t              dec;
  } job_req_t;

  typedef struct packed {
    logic             gnt;
    logic [JOB_W-1:0] job;
    logic             gen;
  } job_rsp_t;

  typedef struct packed {
    logic             valid;
    logic [JOB_W-1:0] job;
    logic             gen;
    fe_snap_t         snap;
  } job_snap_t;

  typedef struct packed {
    logic              valid;
    logic [JOB_W-1:0]  job;
    logic              gen;
    logic              aborted;
    drop_cause_e       cause;
    logic [PAGE_W-1:0] head;
    logic [PAGE_W-1:0] tail;
    logic              spacing;
    logic              step;
    logic [LEN_W:0]    step_offset;
    logic              sbe;
    logic              dbe;
  } job_close_t;

  // uw detection
  localparam int OFFSET_W = 6;
  localparam int UW_FRAC_W = 8;
  localparam int FREQ_W = 16;

  typedef struct packed {
    logic                   valid;
    logic [JOB_W-1:0]       job;
    logic                   gen;
    logic [CARRIER_W-1:0]   carrier;
    logic [UW_IDX_W-1:0]    uw;
    logic [2:0][PAGE_W-1:0] page;
  } det_req_t;

  typedef struct packed {
    logic                        valid;
    logic [JOB_W-1:0]            job;
    logic                        gen;
    logic [CARRIER_W-1:0]        carrier;
    logic                        detected;
    logic signed [OFFSET_W-1:0]  offset;
    logic signed [UW_FRAC_W-1:0] frac;
    logic signed [FREQ_W-1:0]    coarse_freq;
    logic                        sbe;
    logic                        dbe;
    logic                        lost;
  } det_rsp_t;

  // timing recovery
  localparam int TOFF_W = 16;

  typedef struct packed {
    logic                        valid;
    logic [JOB_W-1:0]            job;
    logic                        gen;
    logic [CARRIER_W-1:0]        carrier;
    mod_e                        modulation;
    logic [CODE_W-1:0]           code;
    logic [LEN_W-1:0]            n_symbols;
    logic [PAGE_W-1:0]           head;
    logic [PAGE_W-1:0]           tail;
    logic signed [OFFSET_W-1:0]  offset;
    logic signed [UW_FRAC_W-1:0] frac;
    logic signed [FREQ_W-1:0]    coarse_freq;
    fe_snap_t                    snap;
    logic [3:0]                  kp_shift;
    logic [3:0]                  ki_shift;
    logic [3:0]                  kp2_shift;
    logic [3:0]                  ki2_shift;
  } tr_job_t;

  // ctrl: a page link read for the burst had an uncorrectable error
  typedef struct packed {
    logic                     valid;
    logic [JOB_W-1:0]         job;
    logic                     gen;
    logic [PAGE_W-1:0]        head;
    logic [PAGE_W-1:0]        tail;
    logic signed [TOFF_W-1:0] timing_offset;
    logic                     sbe;
    logic                     dbe;
    logic                     ctrl;
  } tr_rsp_t;

  // carrier recovery, demapper and codeword assembly
  localparam int ESN0_W = 8;
  localparam int SYM_W = 10;

  typedef struct packed {
    logic                     valid;
    logic [JOB_W-1:0]         job;
    logic                     gen;
    mod_e                     modulation;
    logic [CODE_W-1:0]        code;
    logic [UW_IDX_W-1:0]      uw;
    logic [LEN_W-1:0]         n_data;
    logic [PAGE_W-1:0]        head;
    logic signed [FREQ_W-1:0] coarse_freq;
    logic                     step;
    logic [LEN_W:0]           step_offset;
    burst_cfg_t               cfg;
  } cr_job_t;

  // ctrl as for timing recovery
  typedef struct packed {
    logic                     valid;
    logic [JOB_W-1:0]         job;
    logic                     gen;
    logic [ESN0_W-1:0]        esn0;
    logic signed [FREQ_W-1:0] freq_offset;
    logic                     sbe;
    logic                     dbe;
    logic                     ctrl;
  } cr_rsp_t;

  typedef struct packed {
    logic                    valid;
    logic                    first;
    logic                    last;
    logic [JOB_W-1:0]        job;
    mod_e                    modulation;
    logic [CODE_W-1:0]       code;
    logic signed [SYM_W-1:0] i;
    logic signed [SYM_W-1:0] q;
    logic [4:0]              noise_shift;
    logic [3:0]              noise_mant;
    logic [7:0]              ring_ratio;
  } dm_sym_t;

  typedef struct packed {
    logic                  valid;
    logic                  first;
    logic                  last;
    logic [JOB_W-1:0]      job;
    logic [CODE_W-1:0]     code;
    logic [2:0]            n_bits;
    logic [3:0][LLR_W-1:0] llr;
  } llr_beat_t;

  typedef struct packed {
    logic              valid;
    logic              half;
    logic [JOB_W-1:0]  job;
    logic [CODE_W-1:0] code;
    logic              dbe;
    dec_cfg_t          dec;
  } cw_desc_t;

  typedef struct packed {
    logic             valid;
    logic [JOB_W-1:0] job;
    dec_cfg_t         dec;
  } dec_wr_t;

  typedef struct packed {
    logic              valid;
    logic [JOB_W-1:0]  job;
    logic [ITER_W-1:0] iterations;
    logic              sbe;
    logic              dbe;
    logic              ctrl;
  } dec_done_t;

  // egress
  typedef struct packed {
    logic                     valid;
    logic [JOB_W-1:0]         job;
    logic [CARRIER_W-1:0]     carrier;
    logic                     bank;
    logic [PLAN_IDX_W-1:0]    plan_idx;
    logic [SLOT_W-1:0]        slot;
    mod_e                     modulation;
    logic [CODE_W-1:0]        code;
    code_entry_t              code_entry;
    logic [UW_IDX_W-1:0]      uw;
    burst_status_e            status;
    drop_cause_e              cause;
    logic                     payload;
    fe_snap_t                 snap;
    logic                     step;
    logic                     spacing;
    logic signed [TOFF_W-1:0] timing_offset;
    logic signed [FREQ_W-1:0] freq_offset;
    logic [ESN0_W-1:0]        esn0;
    logic                     sbe;
    logic                     dbe;
    logic                     lost;
  } eg_job_t;

  typedef struct packed {
    logic          valid;
    burst_status_e status;
    drop_cause_e   cause;
  } hdr_evt_t;

  // header, four beats, beat 0 in bits 63:0 goes first
  typedef struct packed {
    // beat 3
    logic [31:0]              rsvd3_hi;
    logic [6:0]               rsvd3_n1;
    notch_state_t             notch1;
    logic [6:0]               rsvd3_n0;
    notch_state_t             notch0;
    // beat 2
    logic [15:0]              rsvd2;
    logic [GAIN_W-1:0]        gain;
    logic [ESN0_W-1:0]        esn0;
    logic signed [FREQ_W-1:0] freq_offset;
    logic signed [TOFF_W-1:0] timing_offset;
    // beat 1
    logic [31:0]              rsvd1;
    logic [SLOT_W-1:0]        slot;
    // beat 0
    logic [7:0]               magic;
    logic [11:0]              payload_bytes;
    logic [2:0]               rsvd0_flags;
    logic                     lost;
    logic                     dbe;
    logic                     sbe;
    logic                     spacing;
    logic                     step;
    logic                     crc_ok;
    logic [ITER_W-1:0]        iterations;
    logic [3:0]               cause;
    logic                     rsvd0_status;
    logic [2:0]               status;
    logic [UW_IDX_W-1:0]      uw;
    logic [CODE_W-1:0]        code;
    logic [MOD_W-1:0]         modulation;
    logic                     bank;
    logic [PLAN_IDX_W-1:0]    plan_idx;
    logic [2:0]               rsvd0_carrier;
    logic [CARRIER_W-1:0]     carrier;
  } hdr_t;

  localparam logic [7:0] HDR_MAGIC = 8'hA5;

  // table access bus
  typedef enum logic [3:0] {
    TBL_PLAN       = 4'd0,
    TBL_PLAN_INDEX = 4'd1,
    TBL_CODE       = 4'd2,
    TBL_UW         = 4'd3,
    TBL_BIAS       = 4'd4,
    TBL_CCFG       = 4'd5,
    TBL_JOB        = 4'd6
  } table_e;

  typedef struct packed {
    logic                  valid;
    logic                  write;
    table_e                table_id;
    logic [TBL_ADDR_W-1:0] addr;
    logic [TBL_DATA_W-1:0] wdata;
  } tbus_req_t;

  typedef struct packed {
    logic                  ack;
    logic                  err;
    logic [TBL_DATA_W-1:0] rdata;
  } tbus_rsp_t;

  // protection events from one unit, pulses
  typedef struct packed {
    logic tmr_err;
    logic sbe;
    logic dbe;
    logic fatal;
  } prot_evt_t;

  // front-end events counted by control
  typedef struct packed {
    logic spacing;
    logic disabled;
  } fe_evt_t;

  // scrubber visits, one word of one memory at a time
  localparam int SCRUB_ADDR_W = 12;
  localparam int N_SCRUB = 8;
  localparam int SC_BUFFER = 0;
  localparam int SC_LINK = 1;
  localparam int SC_CCFG = 2;
  localparam int SC_JOB = 3;
  localparam int SC_PLAN = 4;
  localparam int SC_XW = 5;
  localparam int SC_PAYLOAD = 6;
  localparam int SC_LLR = 7;

  typedef struct packed {
    logic                    valid;
    logic [SCRUB_ADDR_W-1:0] addr;
  } scrub_req_t;

endpackage
