module tnd_sequencer
  import tnd_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_tick,
    input logic        [ SLOT_W-1:0] i_slot,
    input logic                      i_plan_bank,
    input code_entry_t [N_CODES-1:0] i_code_table,
    input cfg_t                      i_cfg,

    // front-end pipeline
    input  fe_entry_t                                    i_s1_entry,
    input  carrier_cfg_t                                 i_s1_ccfg,
    input  logic                                         i_s1_ccfg_dbe,
    input  logic                                         i_s3_ctx_dbe,
    output logic                                         o_s4_capture_open,
    output logic                                         o_s4_capture_first,
    input  entry_t                                       i_s7_sample,
    input  logic         [ GAIN_W-1:0]                   i_s7_gain,
    input  notch_state_t [N_NOTCH-1:0]                   i_s7_notch,
    input  logic         [N_NOTCH-1:0][NOTCH_FRAC_W-1:0] i_s7_notch_frac,
    input  carrier_evt_t                                 i_spacing,

    // burst buffer
    output buf_wr_t                  o_buf_wr,
    output logic                     o_page_req,
    input  logic                     i_page_gnt,
    input  logic        [PAGE_W-1:0] i_page,
    output link_wr_t                 o_link_wr,
    output chain_free_t              o_chain_free,
    output job_req_t                 o_job_req,
    input  job_rsp_t                 i_job_rsp,
    output job_snap_t                o_job_snap,
    output job_close_t               o_job_close,

    // plan store
    output logic                         o_plan_rd_en,
    output logic                         o_plan_rd_bank,
    output logic        [PLAN_IDX_W-1:0] o_plan_rd_addr,
    input  plan_entry_t                  i_plan_entry,
    input  logic                         i_plan_sbe,
    input  logic                         i_plan_dbe,
    output logic                         o_idx_bank,
    output logic        [ CARRIER_W-1:0] o_idx_carrier,
    input  plan_index_t                  i_idx,

    // uw correlator
    output det_req_t o_det_req,
    input  det_rsp_t i_det,
    output det_rsp_t o_det,

    output prot_evt_t o_prot,
    output logic      o_init_done
);

  localparam int K_W = LEN_W + 1;
  localparam int RING_W = 5;
  localparam int FCAUSE_W = 3;
  localparam int GAP_MAX = 32;
  localparam int LATE_MAX = 15;
  localparam int SNAP_K = WINDOW_HALF + 2 * UW_LEN;
  localparam int DET_K = DET_ENTRIES;
  localparam int INIT_W = CARRIER_W + 1;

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

  typedef struct packed {
    logic [JOB_W-1:0]  job;
    logic [PAGE_W-1:0] head;
    logic [PAGE_W-1:0] cur;
    logic [WORD_W-1:0] ring;
  } ctx_s_t;

  localparam int A_W = $bits(ctx_a_t);
  localparam int C_W = $bits(ctx_c_t);
  localparam int S_W = $bits(ctx_s_t);
  localparam int A_CHECK_W = secded_check_w(A_W);
  localparam int C_CHECK_W = secded_check_w(C_W);

  localparam ctx_a_t A_INIT = '{k: K_W'(GAP_MAX), default: '0};

  // a lost context walks no entry until the next tick
  localparam ctx_a_t A_LOST = '{k: K_W'(GAP_MAX), pos: '1, default: '0};

  // one entry's state down the pipeline; fields fill in stage by stage
  typedef struct packed {
    logic                                 visit;
    logic sample;
    logic                                 disabled;
    logic                                 ctrl_dbe;
    logic                                 a_lost;
    logic                                 ctx_dbe;
    logic                                 ctx_abort;
    logic                                 held;
    logic [CARRIER_W-1:0]                 carrier;
    logic                                 restart;
    logic                                 bank;
    logic [SLOT_W-1:0]                    slot;
    logic                                 spacing;
    ctx_a_t                               a;
    logic                                 has_entry;
    logic [PLAN_CNT_W-1:0]                count;
    logic                                 flush_drop;
    logic                                 flush_end;
    logic                                 fetch;
    logic                                 due;
    logic                                 overlap;
    logic [RING_W-1:0]                    late;
    logic [PLAN_IDX_W-1:0]                plan_addr;
    plan_entry_t                          entry;
    ctx_c_t                               c;
    logic                                 plan_dbe;
    logic                                 open_now;
    logic                                 plan_err;
    drop_cause_e                          cause;
    logic                                 in_cap;
    logic [K_W-1:0]                       k;
    logic                                 closing;
    logic                                 dis_close;
    logic                                 invalid;
    logic                                 unsorted;
    logic [FCAUSE_W-1:0]                  fcause;
    ctx_s_t                               s;
    logic                                 s_sbe;
    logic                                 s_dbe;
    logic                                 job_gnt;
    logic [JOB_W-1:0]                     job;
    logic                                 abort_nd;
    logic                                 need_page;
    entry_t                               sample_value;
    logic [GAIN_W-1:0]                    gain;
    notch_state_t [N_NOTCH-1:0]           notch;
    logic [N_NOTCH-1:0][NOTCH_FRAC_W-1:0] notch_frac;
  } pipe_t;

  typedef struct packed {
    logic             valid;
    logic [JOB_W-1:0] job;
  } pend_abort_t;

  // one record for every stage; the late stages leave early fields unread
  /* verilator lint_off UNUSEDSIGNAL */
  pipe_t p1, p2, p3, p4, p5, p6, p7, p8;
  pipe_t p2_nxt, p3_nxt, p7_in, p7_nxt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [         2*IN_W-1:0] unused_s1_sample;
  logic [         CCFG_W-2:0] unused_s1_ccfg;
  logic [OFFSET_W+FREQ_W+1:0] unused_det;
  logic                       init_done;
  logic [INIT_W-1:0] init_cnt_nxt, init_cnt_r;
  logic [N_CARRIERS-1:0] restart_nxt, restart_r;
  logic [SLOT_W-1:0] slot_d_r, slot_prev_r;
  burst_cfg_t cfg_now;
  dec_cfg_t dec_now;
  burst_cfg_t cfg_old_r;
  dec_cfg_t dec_old_r;
  code_entry_t [N_CODES-1:0] code_old_r;
  code_entry_t [N_CODES-1:0] code_geo;
  code_entry_t code_job;
  logic flush_now;
  logic [N_CARRIERS-1:0] pend_sp_nxt, pend_sp_r;
  pend_abort_t [N_CARRIERS-1:0] pend_ab_nxt, pend_ab_r;
  pend_abort_t [N_CARRIERS-1:0] cancel_nxt, cancel_r;
  pend_abort_t [N_CARRIERS-1:0] seen_nxt, seen_r;
  det_rsp_t        det;
  logic            det_cancel;
  logic            det_out;
  logic            cancel_set;
  logic     [10:0] tmr_err;
  logic            ctx_dbe_now;
  logic            held_now;
  logic [N_CARRIERS-1:0] pend_dbe_nxt, pend_dbe_r;

  logic   [A_W+A_CHECK_W-1:0] a_rd_row;
  logic   [    A_CHECK_W-1:0] a_wr_check;
  ctx_a_t                     a_rd;
  ctx_a_t                     a_base;
  ctx_a_t                     a_norm;
  ctx_a_t                     a_new;
  ctx_a_t                     a_wr;
  logic                       a_we;
  logic   [    CARRIER_W-1:0] a_waddr;
  logic a_sbe, a_dbe;

  logic   [C_W+C_CHECK_W-1:0] c_rd_row;
  logic   [    C_CHECK_W-1:0] c_wr_check;
  ctx_c_t                     c_rd;
  ctx_c_t                     c_new;
  ctx_c_t                     c_wr;
  logic                       c_we;
  logic   [    CARRIER_W-1:0] c_waddr;
  logic c_sbe, c_dbe;
  logic                   c_rd_en_r;

  logic   [      S_W-1:0] s_rd;
  ctx_s_t                 s_new;
  ctx_s_t                 s_wr;
  logic                   s_we;
  logic   [CARRIER_W-1:0] s_waddr;
  logic s_sbe, s_dbe;
  logic     [ WORD_W-1:0] ring_ins;
  logic     [ WORD_W-1:0] word;

  logic                   geo_bad_code;
  logic     [  LEN_W-1:0] geo_n_data;
  logic     [  LEN_W-1:0] geo_n_symbols;

  logic     [START_W-1:0] lateness;
  logic                   plan_used;
  logic     [    K_W-1:0] close_k;
  job_req_t               job_req_nxt;
  logic                   storing_mid;
  logic                   page_gnt;
  logic                   page_fail_mid;
  logic                   storing_now;
  logic                   det_req_now;
  logic     [ PAGE_W-1:0] word_page;
  logic     [N_NOTCH-1:0] engaged_now;
  logic                   step_now;

  // registered outputs of stage 9
  typedef struct packed {
    logic                 c_we;
    logic                 s_we;
    logic [CARRIER_W-1:0] carrier;
    ctx_c_t               c;
    ctx_s_t               s;
    buf_wr_t              buf_wr;
    link_wr_t             link_wr;
    chain_free_t          chain_free;
    job_snap_t            job_snap;
    job_close_t           job_close;
    det_req_t             det_req;
  } out_t;

  out_t out_nxt, out_r;
  job_req_t job_req_r;

  // initialization walk
  assign init_done    = (init_cnt_r == INIT_W'(N_CARRIERS));
  assign init_cnt_nxt = init_done ? init_cnt_r : init_cnt_r + 1'b1;

  tnd_tmr_reg #(
      .WIDTH(INIT_W)
  ) u_init_cnt_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (init_cnt_nxt),
      .o_q    (init_cnt_r),
      .o_err  (tmr_err[0])
  );

  assign o_init_done = init_done;

  // restart flags, set for every carrier at the tick and taken by its next sample
  always_comb begin
    restart_nxt = restart_r;
    if (p1.restart) restart_nxt[p1.carrier] = 1'b0;
    if (i_tick) restart_nxt = '1;
  end

  tnd_tmr_reg #(
      .WIDTH(N_CARRIERS)
  ) u_restart_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (restart_nxt),
      .o_q    (restart_r),
      .o_err  (tmr_err[1])
  );

  // slot and burst settings of the superframe before the tick
  tnd_tmr_reg #(
      .WIDTH(SLOT_W)
  ) u_slot_d_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (i_slot),
      .o_q    (slot_d_r),
      .o_err  (tmr_err[6])
  );

  tnd_tmr_reg #(
      .WIDTH(SLOT_W)
  ) u_slot_prev_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_tick),
      .i_d    (slot_d_r),
      .o_q    (slot_prev_r),
      .o_err  (tmr_err[7])
  );

  assign cfg_now = burst_cfg_of(i_cfg);
  assign dec_now = dec_cfg_of(i_cfg);

  tnd_tmr_reg #(
      .WIDTH($bits(burst_cfg_t) + $bits(dec_cfg_t))
  ) u_cfg_old_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_tick),
      .i_d    ({cfg_now, dec_now}),
      .o_q    ({cfg_old_r, dec_old_r}),
      .o_err  (tmr_err[8])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(code_entry_t) * N_CODES)
  ) u_code_old_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_tick),
      .i_d    (i_code_table),
      .o_q    (code_old_r),
      .o_err  (tmr_err[9])
  );

  // stage 1
  always_comb begin
    p1          = '0;
    p1.visit    = i_s1_entry.valid && init_done;
    p1.sample   = p1.visit && !i_s1_entry.token && i_s1_ccfg.enable;
    p1.disabled = p1.visit && !i_s1_ccfg.enable;
    p1.ctrl_dbe = p1.visit && i_s1_ccfg_dbe;
    p1.carrier  = i_s1_entry.carrier;
    p1.restart  = p1.sample && restart_r[i_s1_entry.carrier];
    p1.bank     = i_plan_bank;
    p1.slot     = i_slot;
    p1.spacing  = p1.sample && pend_sp_r[i_s1_entry.carrier];
  end

  assign unused_s1_sample = {i_s1_entry.i, i_s1_entry.q};
  assign unused_s1_ccfg   = i_s1_ccfg[CCFG_W-1:1];
  assign unused_det       = {det.offset, det.coarse_freq, det.sbe, det.dbe};

  // pending spacing flags, taken by the next sample
  always_comb begin
    pend_sp_nxt = pend_sp_r;
    if (p1.spacing) pend_sp_nxt[p1.carrier] = 1'b0;
    if (i_spacing.valid) pend_sp_nxt[i_spacing.carrier] = 1'b1;
  end

  tnd_tmr_reg #(
      .WIDTH(N_CARRIERS)
  ) u_pend_sp_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (pend_sp_nxt),
      .o_q    (pend_sp_r),
      .o_err  (tmr_err[2])
  );

  // context a: walk and capture counters
  tnd_rf2p #(
      .DEPTH(N_CARRIERS),
      .WIDTH(A_W + A_CHECK_W),
      .MACRO("fakeregfile_32x46")
  ) u_ctx_a (
      .i_clk  (i_clk),
      .i_re   (p1.visit),
      .i_raddr(p1.carrier),
      .o_rdata(a_rd_row),
      .i_we   (a_we),
      .i_waddr(a_waddr),
      .i_wdata({a_wr_check, a_wr})
  );

  tnd_secded_dec #(
      .DATA_W(A_W)
  ) u_a_dec (
      .i_data (a_rd_row[A_W-1:0]),
      .i_check(a_rd_row[A_W+A_CHECK_W-1:A_W]),
      .o_data (a_rd),
      .o_sbe  (a_sbe),
      .o_dbe  (a_dbe)
  );

  tnd_secded_enc #(
      .DATA_W(A_W)
  ) u_a_enc (
      .i_data (a_wr),
      .o_check(a_wr_check)
  );

  // stage 2: restart, flush of entries not reached, plan read
  assign a_base    = (p2.visit && a_dbe) ? A_LOST : a_rd;
  assign flush_now = p2.sample && (a_base.flush || (p2.restart && a_base.more));

  always_comb begin
    a_norm      = a_base;
    a_norm.bank = (p2.sample && !flush_now) ? p2.bank : a_base.bank;
    if (p2.restart) a_norm.counter = '0;
    if (p2.restart && !flush_now) begin
      a_norm.pos     = '0;
      a_norm.fetched = 1'b0;
    end
    if (flush_now) begin
      a_norm.flush   = 1'b1;
      a_norm.fetched = 1'b0;
    end
  end

  assign o_idx_bank    = a_norm.bank;
  assign o_idx_carrier = p2.carrier;

  // the entry at pos is read on every sample; stage 3 decides whether it is used
  always_comb begin
    p2_nxt            = p2;
    p2_nxt.a          = a_norm;
    p2_nxt.a_lost     = p2.visit && a_dbe;
    p2_nxt.count      = i_idx.count;
    p2_nxt.has_entry  = p2.sample && (a_norm.pos < i_idx.count);
    p2_nxt.fetch      = p2_nxt.has_entry && !a_norm.fetched && !flush_now;
    p2_nxt.flush_drop = flush_now && p2_nxt.has_entry;
    p2_nxt.flush_end  = flush_now && ((a_norm.pos + 1'b1) >= i_idx.count);
    p2_nxt.plan_addr  = i_idx.first + a_norm.pos[PLAN_IDX_W-1:0];
  end

  assign o_plan_rd_en   = p2_nxt.has_entry;
  assign o_plan_rd_bank = a_norm.bank;
  assign o_plan_rd_addr = p2_nxt.plan_addr;

  // context c: capture parameters and flags, flops
  tnd_rf2p #(
      .DEPTH(N_CARRIERS),
      .WIDTH(C_W + C_CHECK_W),
      .MACRO("flops")
  ) u_ctx_c (
      .i_clk  (i_clk),
      .i_re   (p2.visit),
      .i_raddr(p2.carrier),
      .o_rdata(c_rd_row),
      .i_we   (c_we),
      .i_waddr(c_waddr),
      .i_wdata({c_wr_check, c_wr})
  );

  tnd_secded_dec #(
      .DATA_W(C_W)
  ) u_c_dec (
      .i_data (c_rd_row[C_W-1:0]),
      .i_check(c_rd_row[C_W+C_CHECK_W-1:C_W]),
      .o_data (c_rd),
      .o_sbe  (c_sbe),
      .o_dbe  (c_dbe)
  );

  tnd_secded_enc #(
      .DATA_W(C_W)
  ) u_c_enc (
      .i_data (c_wr),
      .o_check(c_wr_check)
  );

  // stage 3: due and overlap tests, open or plan error
  assign close_k  = {c_rd.length, 1'b0} + K_W'(2 * WINDOW_HALF - 1);

  assign lateness = p3.a.counter - p3.a.start;

  // a context double-bit error aborts the open capture at the carrier's next sample, because
  // the write of a token is lost when a sample follows it closely; context c tells whether a
  // capture is open once context a is lost
  assign ctx_dbe_now = p3.a_lost || (p3.visit && i_s3_ctx_dbe);
  assign held_now    = p3.a.open || c_rd.live;

  // a disabled visit takes the pending abort too, so the capture it closes keeps cause 6
  always_comb begin
    pend_dbe_nxt = pend_dbe_r;
    if (p3.sample || p3.disabled) pend_dbe_nxt[p3.carrier] = 1'b0;
    else if (ctx_dbe_now && held_now) pend_dbe_nxt[p3.carrier] = 1'b1;
  end

  tnd_tmr_reg #(
      .WIDTH(N_CARRIERS)
  ) u_pend_dbe_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (pend_dbe_nxt),
      .o_q    (pend_dbe_r),
      .o_err  (tmr_err[10])
  );

  always_comb begin
    p3_nxt = p3;
    p3_nxt.ctx_dbe = p3.sample && (ctx_dbe_now || pend_dbe_r[p3.carrier]);
    p3_nxt.ctx_abort = p3_nxt.ctx_dbe && held_now;
    p3_nxt.held = held_now;
    p3_nxt.ctrl_dbe = p3.ctrl_dbe || (p3.disabled && (ctx_dbe_now || pend_dbe_r[p3.carrier]));
    // an entry fetched with a double-bit error acts at once, because its start is unknown
    p3_nxt.due = p3.sample && p3.a.fetched
               && ((p3.a.counter >= p3.a.start) || (p3.a.fcause == FC_CTRL));
    p3_nxt.late = lateness[RING_W-1:0];
    p3_nxt.overlap  = p3.a.open || (lateness > START_W'(LATE_MAX))
                    || (p3.a.k <= K_W'(WINDOW_HALF) + K_W'(lateness[RING_W-1:0]));
    p3_nxt.entry = i_plan_entry;
    p3_nxt.plan_dbe = i_plan_dbe;
    p3_nxt.c = c_rd;
    p3_nxt.cause = CAUSE_NONE;
    case (p3.a.fcause)
      FC_INVALID:  p3_nxt.cause = CAUSE_PLAN_BAD;
      FC_UNSORTED: p3_nxt.cause = CAUSE_PLAN_UNSORTED;
      FC_SHORT:    p3_nxt.cause = CAUSE_PLAN_SHORT;
      FC_CTRL:     p3_nxt.cause = CAUSE_CTRL_MEM;
      default: begin
        if (i_plan_dbe || p3_nxt.ctx_dbe) begin
          p3_nxt.cause = CAUSE_CTRL_MEM;
        end else if (p3_nxt.overlap) begin
          p3_nxt.cause = CAUSE_PLAN_OVERLAP;
        end
      end
    endcase
    if (p3.flush_drop) p3_nxt.cause = CAUSE_NOT_REACHED;
    p3_nxt.open_now = p3_nxt.due && (p3_nxt.cause == CAUSE_NONE);
    p3_nxt.plan_err = (p3_nxt.due && (p3_nxt.cause != CAUSE_NONE)) || p3.flush_drop;
    p3_nxt.in_cap = p3.sample && ((p3.a.open && !p3_nxt.ctx_abort) || p3_nxt.open_now);
    p3_nxt.k = p3.a.open ? p3.a.k : K_W'(WINDOW_HALF) + K_W'(p3_nxt.late);
    p3_nxt.closing = p3.sample && p3.a.open && (p3.a.k == close_k) && !p3_nxt.ctx_abort;
    p3_nxt.dis_close = p3.disabled && held_now;
    p3_nxt.invalid   = (i_plan_entry.modulation == MOD_W'(MOD_RSVD))
                     || (i_plan_entry.length > LEN_W'(MAX_BURST));
    p3_nxt.unsorted = (p3.a.pos != '0) && (i_plan_entry.start <= p3.a.start);
  end

  assign o_s4_capture_open = p4.in_cap;
  assign o_s4_capture_first = p4.open_now;

  // stages 4 to 6: burst geometry, from the code table active when the sample entered
  assign code_geo = (p4.bank == i_plan_bank) ? i_code_table : code_old_r;

  tnd_burst_geometry u_geometry (
      .i_clk       (i_clk),
      .i_code_table(code_geo),
      .i_modulation(p4.entry.modulation),
      .i_code      (p4.entry.code),
      .o_bad_code  (geo_bad_code),
      .o_n_data    (geo_n_data),
      .o_n_symbols (geo_n_symbols)
  );

  assign code_job = (p6.bank == i_plan_bank) ? i_code_table[p6.entry.code]
                                              : code_old_r[p6.entry.code];

  always_comb begin
    job_req_nxt           = '0;
    job_req_nxt.valid     = p6.open_now || p6.plan_err;
    job_req_nxt.carrier   = p6.carrier;
    job_req_nxt.bank      = p6.a.bank;
    job_req_nxt.plan_idx  = p6.plan_addr;
    job_req_nxt.slot      = p6.flush_drop ? slot_prev_r : p6.slot;
    job_req_nxt.entry     = p6.entry;
    job_req_nxt.n_symbols = p6.plan_err ? '0 : geo_n_symbols;
    job_req_nxt.n_data    = p6.plan_err ? '0 : geo_n_data;
    job_req_nxt.drop      = p6.plan_err;
    job_req_nxt.cause     = p6.cause;
    if (p6.open_now) begin
      job_req_nxt.cfg = (p6.bank == i_plan_bank) ? cfg_now : cfg_old_r;
      job_req_nxt.dec = (p6.bank == i_plan_bank) ? dec_now : dec_old_r;
      job_req_nxt.cfg.code_entry = code_job;
      job_req_nxt.dec.code_entry = code_job;
    end
  end

  // fetch checks in priority order
  function automatic logic [FCAUSE_W-1:0] fetch_cause(input logic plan_dbe, input logic invalid,
                                                      input logic unsorted, input logic short_len);
    if (plan_dbe) return FC_CTRL;
    if (invalid) return FC_INVALID;
    if (unsorted) return FC_UNSORTED;
    if (short_len) return FC_SHORT;
    return FC_NONE;
  endfunction

  // stage 7: staging word, job grant, pending abort
  tnd_staging_ring #(
      .DATA_W(S_W)
  ) u_staging (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rd_en     (p6.visit),
      .i_rd_carrier(p6.carrier),
      .o_rd_data   (s_rd),
      .o_rd_sbe    (s_sbe),
      .o_rd_dbe    (s_dbe),
      .i_wr_en     (s_we),
      .i_wr_carrier(s_waddr),
      .i_wr_data   (s_wr),
      .i_ring      (p8.s.ring),
      .i_insert    (p8.sample),
      .i_ring_pos  (p8.a.ring_pos),
      .i_sample    (p8.sample_value),
      .i_rotate    (p8.a.ring_pos - p8.k[RING_W-1:0]),
      .o_ring      (ring_ins),
      .o_word      (word)
  );

  always_comb begin
    p7_nxt = p7;
    p7_nxt.s = ctx_s_t'(s_rd);
    p7_nxt.s_sbe = s_sbe;
    p7_nxt.s_dbe = s_dbe;
    p7_nxt.job_gnt = p7.open_now && i_job_rsp.gnt;
    p7_nxt.job = i_job_rsp.job;
    p7_nxt.abort_nd     = p7.sample && p7.a.open && !p7.ctx_abort && p7.c.job_ok && !p7.c.aborted
                        && pend_ab_r[p7.carrier].valid
                        && (pend_ab_r[p7.carrier].job == p7_nxt.s.job);
    p7_nxt.need_page    = p7_nxt.job_gnt
                        || (p7.sample && p7.a.open && !p7.ctx_abort && p7.c.job_ok && !p7.c.aborted
                            && !p7_nxt.abort_nd && (p7.k >= K_W'(PAGE_ENTRIES))
                            && (p7.k[5:0] == '0));
    p7_nxt.sample_value = i_s7_sample;
    p7_nxt.gain = i_s7_gain;
    p7_nxt.notch = i_s7_notch;
    p7_nxt.notch_frac = i_s7_notch_frac;
  end

  // a result still due for a capture aborted after its request is dropped here, so
  // the buffer never sees a result after an aborted close
  assign det_cancel = i_det.valid && cancel_r[i_det.carrier].valid
                    && (cancel_r[i_det.carrier].job == i_det.job);

  always_comb begin
    det       = i_det;
    det.valid = i_det.valid && !det_cancel;
  end

  assign o_det = det;

  always_comb begin
    cancel_nxt = cancel_r;
    seen_nxt   = seen_r;
    if (det_cancel) cancel_nxt[i_det.carrier].valid = 1'b0;
    if (det.valid) begin
      seen_nxt[det.carrier].valid = 1'b1;
      seen_nxt[det.carrier].job   = det.job;
    end
    if (p8.open_now) seen_nxt[p8.carrier].valid = 1'b0;
    if (cancel_set) begin
      cancel_nxt[p8.carrier].valid = 1'b1;
      cancel_nxt[p8.carrier].job   = p8.s.job;
    end
  end

  tnd_tmr_reg #(
      .WIDTH($bits(pend_abort_t) * N_CARRIERS)
  ) u_cancel_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (cancel_nxt),
      .o_q    (cancel_r),
      .o_err  (tmr_err[4])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(pend_abort_t) * N_CARRIERS)
  ) u_seen_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (seen_nxt),
      .o_q    (seen_r),
      .o_err  (tmr_err[5])
  );

  // pending not-detected aborts, consumed by the next sample of the carrier; a token
  // must not act, because a sample that follows it closely writes back after it
  always_comb begin
    pend_ab_nxt = pend_ab_r;
    if (p7.sample) pend_ab_nxt[p7.carrier].valid = 1'b0;
    if (det.valid && !det.detected) begin
      pend_ab_nxt[det.carrier].valid = 1'b1;
      pend_ab_nxt[det.carrier].job   = det.job;
    end
  end

  tnd_tmr_reg #(
      .WIDTH($bits(pend_abort_t) * N_CARRIERS)
  ) u_pend_ab_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (pend_ab_nxt),
      .o_q    (pend_ab_r),
      .o_err  (tmr_err[3])
  );

  // stage 8: page grant, context a write, ring insert
  assign o_page_req = p8.need_page;
  assign page_gnt   = p8.need_page && i_page_gnt;

  always_comb begin
    a_new = p8.a;
    if (p8.sample) begin
      a_new.counter  = (p8.a.counter == '1) ? p8.a.counter : p8.a.counter + 1'b1;
      a_new.ring_pos = p8.a.ring_pos + 1'b1;
      if (p8.fetch) begin
        a_new.start   = (p8.fcause == FC_CTRL) ? p8.a.start : p8.entry.start;
        a_new.fetched = 1'b1;
        a_new.fcause  = p8.fcause;
      end
      if (p8.due || p8.flush_drop) begin
        a_new.pos     = p8.a.pos + 1'b1;
        a_new.fetched = 1'b0;
      end
      a_new.more = (a_new.pos < p8.count);
      if (p8.flush_end) begin
        a_new.flush   = 1'b0;
        a_new.pos     = '0;
        a_new.fetched = 1'b0;
        a_new.more    = 1'b1;
        a_new.bank    = p8.bank;
      end
      if (p8.open_now) begin
        a_new.open = 1'b1;
        a_new.k    = p8.k + 1'b1;
      end else if (p8.a.open) begin
        a_new.open = !p8.closing;
        a_new.k    = p8.closing ? K_W'(1) : p8.k + 1'b1;
      end else begin
        a_new.k = (p8.a.k >= K_W'(GAP_MAX)) ? K_W'(GAP_MAX) : p8.a.k + 1'b1;
      end
    end
    if (p8.dis_close || p8.ctx_abort) begin
      a_new.open = 1'b0;
      a_new.k    = K_W'(1);
    end
  end

  assign a_we = !init_done || p8.visit;
  assign a_waddr = init_done ? p8.carrier : init_cnt_r[CARRIER_W-1:0];
  assign a_wr = init_done ? a_new : A_INIT;

  // capture actions of this visit, registered into stage 9
  assign storing_mid = p8.held && p8.c.job_ok && !p8.c.aborted && !p8.abort_nd;
  assign page_fail_mid = p8.need_page && !i_page_gnt && !p8.open_now;

  // abort of a capture whose detection request is out and not yet answered; context c keeps
  // the request's mark, because k is gone once context a is lost
  assign det_req_now = p8.in_cap && !p8.open_now && storing_now && (p8.k == K_W'(DET_K));
  assign det_out = p8.c.det_sent
                 && !(seen_r[p8.carrier].valid && (seen_r[p8.carrier].job == p8.s.job))
                 && !(det.valid && (det.carrier == p8.carrier) && (det.job == p8.s.job));
  assign cancel_set = det_out && (page_fail_mid || ((p8.dis_close || p8.ctx_abort) && storing_mid));
  assign storing_now = p8.open_now ? page_gnt : (storing_mid && !page_fail_mid);
  assign word_page = page_gnt ? i_page : p8.s.cur;
  assign engaged_now = {p8.notch[1].engaged, p8.notch[0].engaged};
  assign step_now      = p8.in_cap && !p8.open_now && (p8.c.step_off == '0)
                       && (engaged_now != p8.c.engaged);

  always_comb begin
    c_new = p8.c;
    if (p8.open_now) begin
      c_new         = '0;
      c_new.length  = p8.entry.length;
      c_new.uw      = p8.entry.uw;
      c_new.job_ok  = p8.job_gnt;
      c_new.aborted = p8.job_gnt && !page_gnt;
      c_new.full    = p8.job_gnt && !page_gnt;
      c_new.spacing = p8.spacing;
      c_new.engaged = engaged_now;
      c_new.sbe     = p8.s_sbe;
      c_new.dbe     = p8.s_dbe;
    end else if (p8.a.open) begin
      if (step_now) c_new.step_off = p8.k - K_W'(WINDOW_HALF);
      if (page_gnt && (p8.k == K_W'(PAGE_ENTRIES))) c_new.page1 = i_page;
      c_new.aborted  = p8.c.aborted || p8.abort_nd || page_fail_mid;
      c_new.full     = p8.c.full || page_fail_mid;
      c_new.spacing  = p8.c.spacing || p8.spacing;
      c_new.sbe      = p8.c.sbe || p8.s_sbe;
      c_new.dbe      = p8.c.dbe || p8.s_dbe;
      c_new.det_sent = p8.c.det_sent || det_req_now;
    end

    // a token leaves the capture as it is, also when an earlier token has lost context a
    if ((p8.a_lost || !p8.sample) && !p8.ctx_abort && !p8.dis_close) c_new.live = p8.c.live;
    else c_new.live = a_new.open;
  end

  always_comb begin
    s_new      = p8.s;
    s_new.ring = ring_ins;
    if (p8.job_gnt) s_new.job = p8.job;
    if (p8.open_now && page_gnt) s_new.head = i_page;
    if (page_gnt) s_new.cur = i_page;
  end

  always_comb begin
    out_nxt = '0;
    out_nxt.c_we = p8.visit;
    out_nxt.s_we = p8.visit;
    out_nxt.carrier = p8.carrier;
    out_nxt.c = c_new;
    out_nxt.s = s_new;

    out_nxt.buf_wr.valid = p8.in_cap && storing_now && ((p8.k[RING_W-1:0] == '1) || p8.closing);
    out_nxt.buf_wr.addr = {word_page, p8.k[RING_W]};
    out_nxt.buf_wr.data = word;

    out_nxt.link_wr.valid = page_gnt && !p8.open_now;
    out_nxt.link_wr.page = p8.s.cur;
    out_nxt.link_wr.next = i_page;

    out_nxt.chain_free.valid = p8.abort_nd || page_fail_mid
                             || ((p8.dis_close || p8.ctx_abort) && storing_mid);
    out_nxt.chain_free.head = p8.s.head;
    out_nxt.chain_free.tail = p8.s.cur;

    out_nxt.job_snap.valid = p8.in_cap && !p8.open_now && p8.c.job_ok && (p8.k == K_W'(SNAP_K));
    out_nxt.job_snap.job = p8.s.job;
    out_nxt.job_snap.snap.notch = p8.notch;
    out_nxt.job_snap.snap.notch_frac = p8.notch_frac;
    out_nxt.job_snap.snap.gain = p8.gain;

    out_nxt.det_req.valid = det_req_now;
    out_nxt.det_req.job = p8.s.job;
    out_nxt.det_req.carrier = p8.carrier;
    out_nxt.det_req.uw = p8.c.uw;
    out_nxt.det_req.page[0] = p8.s.head;
    out_nxt.det_req.page[1] = p8.c.page1;
    out_nxt.det_req.page[2] = p8.s.cur;

    out_nxt.job_close.valid = (p8.closing || p8.dis_close || p8.ctx_abort) && p8.c.job_ok;
    out_nxt.job_close.job = p8.s.job;
    out_nxt.job_close.aborted = c_new.aborted || p8.dis_close || p8.ctx_abort;
    out_nxt.job_close.cause       = ((p8.dis_close && p8.ctrl_dbe) || p8.ctx_abort) ? CAUSE_CTRL_MEM
                                  : c_new.full ? CAUSE_BUF_FULL
                                  : p8.dis_close ? CAUSE_DISABLED : CAUSE_NONE;
    out_nxt.job_close.head = out_nxt.job_close.aborted ? '0 : p8.s.head;
    out_nxt.job_close.tail = out_nxt.job_close.aborted ? '0 : word_page;
    out_nxt.job_close.spacing = c_new.spacing;
    out_nxt.job_close.step = (c_new.step_off != '0);
    out_nxt.job_close.step_offset = c_new.step_off;
    out_nxt.job_close.sbe = c_new.sbe;
    out_nxt.job_close.dbe = c_new.dbe || (p8.dis_close && p8.ctrl_dbe) || p8.ctx_abort;
  end

  // stage 9: outputs, context c and staging writes
  assign o_buf_wr     = out_r.buf_wr;
  assign o_link_wr    = out_r.link_wr;
  assign o_chain_free = out_r.chain_free;
  assign o_job_snap   = out_r.job_snap;
  assign o_job_close  = out_r.job_close;
  assign o_det_req    = out_r.det_req;
  assign o_job_req    = job_req_r;

  assign c_we         = !init_done || out_r.c_we;
  assign c_waddr      = init_done ? out_r.carrier : init_cnt_r[CARRIER_W-1:0];
  assign c_wr         = init_done ? out_r.c : '0;
  assign s_we         = !init_done || out_r.s_we;
  assign s_waddr      = init_done ? out_r.carrier : init_cnt_r[CARRIER_W-1:0];
  assign s_wr         = init_done ? out_r.s : '0;

  // pipeline registers
  always_comb begin
    p7_in = p6;
    p7_in.fcause = fetch_cause(p6.plan_dbe, p6.invalid || geo_bad_code, p6.unsorted,
                               p6.entry.length < geo_n_symbols);
  end

  // control fields of stale entries must not act after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r     <= '0;
      job_req_r <= '0;
    end else begin
      out_r     <= out_nxt;
      job_req_r <= job_req_nxt;
    end
  end

  // the records carry context state, so they are kept in three copies and voted at every stage
  localparam int PIPE_W = $bits(pipe_t);

  pipe_t       pipe_d    [2:8];
  pipe_t       pipe_q    [  3] [2:8];
  pipe_t       pipe_v    [2:8];
  logic  [8:2] pipe_diff;
  logic        pipe_err;

  assign pipe_d[2] = p1;
  assign pipe_d[3] = p2_nxt;
  assign pipe_d[4] = p3_nxt;
  assign pipe_d[5] = p4;
  assign pipe_d[6] = p5;
  assign pipe_d[7] = p7_in;
  assign pipe_d[8] = p7_nxt;

  for (genvar c = 0; c < 3; c++) begin : g_pipe_copy
    for (genvar s = 2; s <= 8; s++) begin : g_pipe_stage
      tnd_tmr_copy #(
          .WIDTH(PIPE_W)
      ) u_pipe (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_d    (pipe_d[s]),
          .o_q    (pipe_q[c][s])
      );
    end
  end

  for (genvar s = 2; s <= 8; s++) begin : g_pipe_vote
    assign pipe_v[s]    = (pipe_q[0][s] & pipe_q[1][s]) | (pipe_q[1][s] & pipe_q[2][s])
                        | (pipe_q[0][s] & pipe_q[2][s]);
    assign pipe_diff[s] = (pipe_q[0][s] != pipe_q[1][s]) || (pipe_q[1][s] != pipe_q[2][s]);
  end

  assign pipe_err = |pipe_diff;
  assign p2 = pipe_v[2];
  assign p3 = pipe_v[3];
  assign p4 = pipe_v[4];
  assign p5 = pipe_v[5];
  assign p6 = pipe_v[6];
  assign p7 = pipe_v[7];
  assign p8 = pipe_v[8];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_rd_en_r <= 1'b0;
    end else begin
      c_rd_en_r <= p2.visit;
    end
  end

  // protection
  assign o_prot.tmr_err = |tmr_err || pipe_err;
  assign plan_used = p3.fetch || p3_nxt.due || p3.flush_drop;
  assign o_prot.sbe     = (p2.visit && a_sbe) || (c_rd_en_r && c_sbe) || s_sbe
                        || (plan_used && i_plan_sbe);
  assign o_prot.dbe     = (p2.visit && a_dbe) || (c_rd_en_r && c_dbe) || s_dbe
                        || (plan_used && i_plan_dbe);
  assign o_prot.fatal = (p2.visit && a_dbe) || (c_rd_en_r && c_dbe) || (plan_used && i_plan_dbe);

`ifndef SYNTHESIS
  a_no_visit_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done |-> !p2.visit);
  a_one_open_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(p4.open_now && p4.plan_err));
  a_first_is_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                        o_s4_capture_first |-> o_s4_capture_open);
  a_job_gnt_on_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p8.job_gnt |-> p8.open_now);
  a_word_page_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_buf_wr.valid && o_chain_free.valid));
  a_link_or_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                        !(o_link_wr.valid && o_chain_free.valid));
  a_close_not_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(p8.closing && p8.open_now));
  a_capture_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                        (p8.in_cap && !p8.open_now)
                        |-> (p8.k <= {p8.c.length, 1'b0} + K_W'(2 * WINDOW_HALF - 1)));
`endif

endmodule
