module tnd_sequencer
  import tnd_pkg::*;
  import tnd_seq_pkg::*;
#(
    parameter int CARRIERS = N_CARRIERS
) (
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
    input  side_visit_t                                  i_side,
    output logic                                         o_side_ready,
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
    input  logic                         i_plan_marked,
    output logic                         o_idx_bank,
    output logic        [ CARRIER_W-1:0] o_idx_carrier,
    input  plan_index_t                  i_idx,
    output logic                         o_sweep_idx_bank,
    output logic        [ CARRIER_W-1:0] o_sweep_idx_carrier,
    input  plan_index_t                  i_sweep_idx,
    output logic                         o_plan_hold,
    output logic                         o_plan_hold_bank,

    // uw correlator
    output det_req_t o_det_req,
    input  det_rsp_t i_det,
    output det_rsp_t o_det,

    output seq_prot_t o_prot,
    output logic      o_init_done
);
  localparam int INIT_W = CARRIER_W + 1;
  localparam int A_W = $bits(ctx_a_t);
  localparam int S_W = $bits(staging_t);
  localparam int A_CHECK_W = secded_check_w(A_W);

  /* verilator lint_off UNUSEDSIGNAL */
  stage2_t p1, p2;
  stage3_t p2_nxt, p3;
  stage4_t p3_nxt, p4, p5, p6;
  stage7_t p7_in, p7;
  stage8_t p7_nxt, p8;
  sample8_t data7_nxt, data8;
  /* verilator lint_on UNUSEDSIGNAL */
  logic init_done;
  logic init_done_nxt;
  logic [INIT_W-1:0] init_cnt_nxt, init_cnt_r;
  logic [SLOT_W-1:0] slot_d_r, slot_prev_r;
  burst_cfg_t                      cfg_now;
  dec_cfg_t                        dec_now;
  burst_cfg_t                      cfg_old_r;
  dec_cfg_t                        dec_old_r;
  code_entry_t [      N_CODES-1:0] code_old_r;
  code_entry_t [      N_CODES-1:0] code_geo;
  code_entry_t                     code_job;
  logic        [              5:0] tmr_err;
  logic                            walk_tmr_err;
  logic                            capture_tmr_err;

  logic        [A_W+A_CHECK_W-1:0] a_rd_row;
  logic        [    A_CHECK_W-1:0] a_wr_check;
  ctx_a_t                          a_rd;
  ctx_a_t                          a_new;
  ctx_a_t                          a_wr;
  logic                            a_we;
  logic        [    CARRIER_W-1:0] a_waddr;
  logic a_sbe, a_dbe;

  ctx_c_t                 c_row;
  ctx_c_t                 c_rd;
  ctx_c_t                 c_wr;
  logic                   c_we;
  logic   [CARRIER_W-1:0] c_waddr;
  logic                   c_lost;
  logic                   ctx_c_tmr_err;
  logic c_sbe, c_dbe;
  logic own_sbe, own_dbe;
  ctx_own_t [CARRIERS-1:0] own_nxt, own_r;
  ctx_own_t                 own_rd_r;
  logic     [          1:0] own_tmr_err;

  staging_t                 s_rd;
  staging_t                 s_wr;
  logic                     s_we;
  logic     [CARRIER_W-1:0] s_waddr;
  logic s_sbe, s_dbe;
  logic      [    WORD_W-1:0] ring_ins;
  logic      [    WORD_W-1:0] word;

  logic                       geo_bad_code;
  logic      [     LEN_W-1:0] geo_n_data;
  logic      [     LEN_W-1:0] geo_n_symbols;

  logic                       plan_sbe_new;
  logic                       walk_found;
  logic                       plan_dbe_new;
  job_req_t                   job_req_nxt;
  job_req_t                   pipe_req;
  job_req_t                   sweep_req;
  logic                       pipe_rd_en;
  logic                       pipe_rd_bank;
  logic      [PLAN_IDX_W-1:0] pipe_rd_addr;
  logic                       sweep_rd_en;
  logic                       sweep_rd_bank;
  logic      [PLAN_IDX_W-1:0] sweep_rd_addr;
  logic      [  CARRIERS-1:0] silent;
  logic      [  CARRIERS-1:0] hold;
  logic                       walk_we;
  logic                       cut_done;
  logic                       sweep_busy;
  prot_evt_t                  sweep_prot;
  logic                       s_stale;
  logic                       s_sbe_used;
  logic                       s_dbe_used;
  logic      [           9:2] pipe_err;
  seq_prot_t                  prot_nxt;
  seq_prot_t                  prot_r;
  sample8_t                   data8_r;

  out_t                       out_nxt;
  out_t                       out_sel;
  /* verilator lint_off UNUSEDSIGNAL */
  out_t                       out_r;
  /* verilator lint_on UNUSEDSIGNAL */
  wr_ctl_t wr_ctl_nxt, wr_ctl_r;
  logic [C_CODE_W-1:0] c_code_nxt, c_code_r;
  logic [S_CHECK_W-1:0] s_check_nxt, s_check_r;
  logic [C_CODE_W-1:0] c_wcode;
  logic [S_CHECK_W-1:0] s_wcheck;
  staging_t s_code_base;
  staging_t s_code_delta;
  logic [S_CHECK_W-1:0] s_check_base;
  logic [S_CHECK_W-1:0] s_check_delta;
  job_req_t job_req_r;

  // initialization walk
  assign init_cnt_nxt  = init_done ? init_cnt_r : init_cnt_r + 1'b1;
  assign init_done_nxt = (init_cnt_nxt == INIT_W'(N_CARRIERS));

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

  // a voted flag drives the port, so the count compare stays off the path into control
  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_init_done_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (init_done_nxt),
      .o_q    (init_done),
      .o_err  (tmr_err[5])
  );

  assign o_init_done = init_done;

  // slot and burst settings of the superframe before the tick
  tnd_tmr_reg #(
      .WIDTH(SLOT_W)
  ) u_slot_d_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (i_slot),
      .o_q    (slot_d_r),
      .o_err  (tmr_err[1])
  );

  tnd_tmr_reg #(
      .WIDTH(SLOT_W)
  ) u_slot_prev_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_tick),
      .i_d    (slot_d_r),
      .o_q    (slot_prev_r),
      .o_err  (tmr_err[2])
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
      .o_err  (tmr_err[3])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(code_entry_t) * N_CODES)
  ) u_code_old_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_tick),
      .i_d    (i_code_table),
      .o_q    (code_old_r),
      .o_err  (tmr_err[4])
  );

  // side visits
  logic                        side_visit;
  logic                        side_close;
  logic        [CARRIER_W-1:0] side_carrier;
  pend_abort_t                 side_cancel;
  job_close_t                  close_held_nxt;
  job_close_t                  close_held_r;
  logic                        close_held_err;
  logic                        side_free_busy;
  job_close_t                  side_job_close;
  chain_free_t                 side_chain_free;
  logic                        side_c_re;
  logic        [CARRIER_W-1:0] side_c_raddr;
  ctx_c_t                      side_c;
  logic                        side_c_lost;
  logic                        side_tmr_err;
  logic        [ CARRIERS-1:0] cut_flags;
  logic        [ CARRIERS-1:0] ended_flags;
  logic        [ CARRIERS-1:0] pend_dbe_flags;
  logic        [ CARRIERS-1:0] gen_flags;
  pend_abort_t [ CARRIERS-1:0] seen_flags;
  logic        [ CARRIERS-1:0] stage_sbe_flags;
  logic        [ CARRIERS-1:0] stage_dbe_flags;
  logic                        ended_done;

  // stages 1 to 3: plan walk
  assign cut_done   = p8.visit && p8.cut;
  assign ended_done = p8.visit && p8.ended;

  tnd_seq_walk #(
      .CARRIERS(CARRIERS)
  ) u_walk (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tick        (i_tick),
      .i_slot        (i_slot),
      .i_plan_bank   (i_plan_bank),
      .i_init_done   (init_done),
      .i_s1_entry    (i_s1_entry),
      .i_s1_ccfg     (i_s1_ccfg),
      .i_s1_ccfg_dbe (i_s1_ccfg_dbe),
      .i_spacing     (i_spacing),
      .o_p1          (p1),
      .o_silent      (silent),
      .i_hold        (hold),
      .i_cut_done    (cut_done),
      .i_cut_carrier (p8.carrier),
      .i_side_visit  (side_visit),
      .i_side_close  (side_close),
      .i_side_carrier(side_carrier),
      .i_ended_done  (ended_done),
      .o_cut         (cut_flags),
      .o_pend_dbe    (pend_dbe_flags),
      .o_ended       (ended_flags),
      .i_p2          (p2),
      .i_a_rd        (a_rd),
      .i_a_dbe       (a_dbe),
      .o_idx_bank    (o_idx_bank),
      .o_idx_carrier (o_idx_carrier),
      .i_idx         (i_idx),
      .o_plan_rd_en  (pipe_rd_en),
      .o_plan_rd_bank(pipe_rd_bank),
      .o_plan_rd_addr(pipe_rd_addr),
      .o_p2_nxt      (p2_nxt),
      .i_p3          (p3),
      .i_c_rd        (c_rd),
      .i_c_lost      (c_lost),
      .i_plan_entry  (i_plan_entry),
      .i_plan_sbe    (i_plan_sbe),
      .i_plan_dbe    (i_plan_dbe),
      .i_s3_ctx_dbe  (i_s3_ctx_dbe),
      .o_p3_nxt      (p3_nxt),
      .o_tmr_err     (walk_tmr_err)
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


  // context c: capture parameters and flags
  tnd_seq_ctx_c #(
      .CARRIERS(CARRIERS)
  ) u_ctx_c (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_re        (p2.visit),
      .i_raddr     (p2.carrier),
      .o_c         (c_row),
      .o_lost      (c_lost),
      .i_we        (c_we),
      .i_waddr     (c_waddr),
      .i_wdata     (c_wr),
      .i_wcode     (c_wcode),
      .i_code_data (out_nxt.c),
      .o_code      (c_code_nxt),
      .i_side_re   (side_c_re),
      .i_side_raddr(side_c_raddr),
      .o_side_c    (side_c),
      .o_side_lost (side_c_lost),
      .o_c_sbe     (c_sbe),
      .o_c_dbe     (c_dbe),
      .o_own_sbe   (own_sbe),
      .o_own_dbe   (own_dbe),
      .o_tmr_err   (ctx_c_tmr_err)
  );

  // ownership bits of every row a third time, triplicated, written and read with the row; a row
  // whose two codes are both lost takes them from here, so its capture still closes its own job
  always_comb begin
    own_nxt = own_r;
    if (c_we) own_nxt[c_waddr] = init_done ? wr_ctl_r.own : '0;
  end

  tnd_tmr_reg #(
      .WIDTH($bits(ctx_own_t) * CARRIERS)
  ) u_own_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (own_nxt),
      .o_q    (own_r),
      .o_err  (own_tmr_err[0])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(ctx_own_t))
  ) u_own_rd_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (p2.visit),
      .i_d    (own_r[p2.carrier]),
      .o_q    (own_rd_r),
      .o_err  (own_tmr_err[1])
  );

  always_comb begin
    c_rd = c_row;
    if (c_lost && own_dbe) begin
      c_rd.job_ok   = own_rd_r.job_ok;
      c_rd.aborted  = own_rd_r.aborted;
      c_rd.det_sent = own_rd_r.det_sent;
      c_rd.live     = own_rd_r.live;
    end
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
    pipe_req           = '0;
    pipe_req.valid     = p6.open_now || p6.plan_err;
    pipe_req.carrier   = p6.carrier;
    pipe_req.bank      = p6.a.bank;
    pipe_req.plan_idx  = p6.plan_addr;
    pipe_req.slot      = p6.slot;
    pipe_req.entry     = p6.entry;
    pipe_req.n_symbols = p6.plan_err ? '0 : geo_n_symbols;
    pipe_req.n_data    = p6.plan_err ? '0 : geo_n_data;
    pipe_req.drop      = p6.plan_err;
    pipe_req.cause     = p6.cause;
    if (p6.open_now) begin
      pipe_req.cfg = (p6.bank == i_plan_bank) ? cfg_now : cfg_old_r;
      pipe_req.dec = (p6.bank == i_plan_bank) ? dec_now : dec_old_r;
      pipe_req.cfg.code_entry = code_job;
      pipe_req.dec.code_entry = code_job;
    end
  end

  assign job_req_nxt = pipe_req.valid ? pipe_req : sweep_req;

  // entries left at a tick
  assign walk_we = p8.sample && (a_new.pos != '1);

  tnd_seq_sweep #(
      .CARRIERS(CARRIERS)
  ) u_sweep (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tick          (i_tick),
      .i_plan_bank     (i_plan_bank),
      .i_slot_prev     (slot_prev_r),
      .i_silent        (silent),
      .i_walk_we       (walk_we),
      .i_walk_carrier  (p8.carrier),
      .i_walk_pos      (a_new.pos),
      .i_walk_more     (a_new.more),
      .i_walk_found    (walk_found),
      .o_hold          (hold),
      .o_idx_bank      (o_sweep_idx_bank),
      .o_idx_carrier   (o_sweep_idx_carrier),
      .i_idx           (i_sweep_idx),
      .i_pipe_rd       (pipe_rd_en),
      .o_rd_en         (sweep_rd_en),
      .o_rd_bank       (sweep_rd_bank),
      .o_rd_addr       (sweep_rd_addr),
      .i_plan_entry    (i_plan_entry),
      .i_plan_sbe      (i_plan_sbe),
      .i_plan_dbe      (i_plan_dbe),
      .i_plan_marked   (i_plan_marked),
      .i_pipe_req      (pipe_req.valid),
      .o_job_req       (sweep_req),
      .o_bank_hold     (o_plan_hold),
      .o_bank_hold_bank(o_plan_hold_bank),
      .o_busy          (sweep_busy),
      .o_prot          (sweep_prot)
  );

  assign o_plan_rd_en   = pipe_rd_en || sweep_rd_en;
  assign o_plan_rd_bank = pipe_rd_en ? pipe_rd_bank : sweep_rd_bank;
  assign o_plan_rd_addr = pipe_rd_en ? pipe_rd_addr : sweep_rd_addr;


  // stages 7 and 8: staging word, job grant, pages and context writes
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
      .i_wr_check  (s_wcheck),
      .i_code_data (s_code_base),
      .o_code_check(s_check_base),
      .i_ring      (data8.ring),
      .i_insert    (p8.sample),
      .i_ring_pos  (p8.a.ring_pos),
      .i_sample    (data8.sample_value),
      .i_rotate    (p8.a.ring_pos - p8.k[RING_W-1:0]),
      .o_ring      (ring_ins),
      .o_word      (word)
  );

  tnd_seq_capture #(
      .CARRIERS(CARRIERS)
  ) u_capture (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_p7          (p7),
      .i_s_rd        (s_rd.s),
      .i_s_sbe       (s_sbe),
      .i_s_dbe       (s_dbe),
      .i_job_rsp     (i_job_rsp),
      .o_p7_nxt      (p7_nxt),
      .i_det         (i_det),
      .o_det         (o_det),
      .i_p8          (p8),
      .i_data8       (data8),
      .o_page_req    (o_page_req),
      .i_page_gnt    (i_page_gnt),
      .i_page        (i_page),
      .i_ring        (ring_ins),
      .i_word        (word),
      .o_a_new       (a_new),
      .o_out_nxt     (out_nxt),
      .o_gen         (gen_flags),
      .o_seen        (seen_flags),
      .o_stage_sbe   (stage_sbe_flags),
      .o_stage_dbe   (stage_dbe_flags),
      .i_side_close  (side_close),
      .i_side_carrier(side_carrier),
      .i_side_cancel (side_cancel),
      .o_tmr_err     (capture_tmr_err)
  );

  // the job close of a side visit goes out in a cycle without a close of stage 9, and its page
  // free in one without a word write, link write or free, which stage 9 never sends together
  assign side_free_busy = out_nxt.buf_wr.valid || out_nxt.link_wr.valid || out_nxt.chain_free.valid;

  tnd_seq_side #(
      .CARRIERS(CARRIERS)
  ) u_side (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_init_done (init_done),
      .i_side      (i_side),
      .o_ready     (o_side_ready),
      .i_s_we      (s_we),
      .i_s_waddr   (s_waddr),
      .i_s_wdata   (s_wr.s),
      .o_c_re      (side_c_re),
      .o_c_raddr   (side_c_raddr),
      .i_c         (side_c),
      .i_c_lost    (side_c_lost),
      .i_own       (own_r),
      .i_cut       (cut_flags),
      .i_ended     (ended_flags),
      .i_pend_dbe  (pend_dbe_flags),
      .i_gen       (gen_flags),
      .i_seen      (seen_flags),
      .i_stage_sbe (stage_sbe_flags),
      .i_stage_dbe (stage_dbe_flags),
      .i_det       (o_det),
      .o_visit     (side_visit),
      .o_close     (side_close),
      .o_carrier   (side_carrier),
      .o_cancel    (side_cancel),
      .i_close_held(close_held_r.valid),
      .i_free_busy (side_free_busy),
      .o_job_close (side_job_close),
      .o_chain_free(side_chain_free),
      .o_tmr_err   (side_tmr_err)
  );

  // a side visit's job close goes out at once, ahead of every later event of its carrier, and a
  // stage-9 close of that cycle follows one cycle later, as do the closes behind it
  tnd_tmr_reg #(
      .WIDTH($bits(job_close_t))
  ) u_close_held_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (close_held_nxt),
      .o_q    (close_held_r),
      .o_err  (close_held_err)
  );

  always_comb begin
    out_sel = out_nxt;
    close_held_nxt = '0;
    if (side_job_close.valid) begin
      out_sel.job_close = side_job_close;
      close_held_nxt = out_nxt.job_close;
    end else if (close_held_r.valid) begin
      out_sel.job_close = close_held_r;
      close_held_nxt = out_nxt.job_close;
    end
    if (!side_free_busy) out_sel.chain_free = side_chain_free;
  end

  assign a_we = !init_done || p8.visit;
  assign a_waddr = init_done ? p8.carrier : init_cnt_r[CARRIER_W-1:0];
  assign a_wr = init_done ? a_new : A_INIT;

  // stage 9: outputs, context c and staging writes
  assign o_buf_wr = out_r.buf_wr;
  assign o_link_wr = out_r.link_wr;
  assign o_chain_free = out_r.chain_free;
  assign o_job_snap = out_r.job_snap;
  assign o_job_close = out_r.job_close;
  assign o_det_req = out_r.det_req;
  assign o_job_req = job_req_r;

  // the rows take the check bits of stage 8, so an upset of the single-copy data in
  // stage 9 is found at the next read instead of being stored as valid
  assign c_we = !init_done || wr_ctl_r.c_we;
  assign c_waddr = init_done ? wr_ctl_r.carrier : init_cnt_r[CARRIER_W-1:0];
  assign c_wr = init_done ? out_r.c : '0;
  assign c_wcode = init_done ? c_code_r : '0;
  assign s_we = !init_done || wr_ctl_r.s_we;
  assign s_waddr = init_done ? wr_ctl_r.carrier : init_cnt_r[CARRIER_W-1:0];
  assign s_wr = init_done ? out_r.s : '0;
  assign s_wcheck = init_done ? s_check_r : '0;

  // pipeline registers
  // a read that comes before the write-back of an earlier visit that found the error is
  // the same error again
  assign s_stale = p6.visit
                 && ((p7.visit && (p7.carrier == p6.carrier) && (s_sbe_used || s_dbe_used))
                     || (p8.visit && (p8.carrier == p6.carrier) && (p8.s_sbe || p8.s_dbe))
                     || (wr_ctl_r.s_we && (wr_ctl_r.carrier == p6.carrier) && wr_ctl_r.s_err));
  assign s_sbe_used = s_sbe && !p7.s_stale;
  assign s_dbe_used = s_dbe && !p7.s_stale;

  always_comb begin
    p7_in = '0;
    p7_in.visit = p6.visit;
    p7_in.sample = p6.sample;
    p7_in.ctrl_dbe = p6.ctrl_dbe;
    p7_in.carrier = p6.carrier;
    p7_in.spacing = p6.spacing;
    p7_in.a = p6.a;
    p7_in.a_lost = p6.a_lost;
    p7_in.count = p6.count;
    p7_in.fetch = p6.fetch;
    p7_in.ctx_abort = p6.ctx_abort;
    p7_in.held = p6.held;
    p7_in.due = p6.due;
    p7_in.entry = '{uw: p6.entry.uw, length: p6.entry.length, start: p6.entry.start};
    p7_in.c = p6.c;
    p7_in.open_now = p6.open_now;
    p7_in.in_cap = p6.in_cap;
    p7_in.k = p6.k;
    p7_in.closing = p6.closing;
    p7_in.dis_close = p6.dis_close;
    p7_in.cut = p6.cut;
    p7_in.ended = p6.ended;
    p7_in.plan_sbe = p6.plan_sbe;
    p7_in.s_stale = s_stale;
    p7_in.fcause = fetch_cause(p6.plan_dbe, p6.invalid || geo_bad_code, p6.unsorted,
                               p6.entry.length < geo_n_symbols);
  end

  // control fields of stale entries must not act after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r     <= '0;
      job_req_r <= '0;
      c_code_r  <= '0;
      s_check_r <= '0;
    end else begin
      out_r     <= out_sel;
      job_req_r <= job_req_nxt;
      c_code_r  <= c_code_nxt;
      s_check_r <= s_check_nxt;
    end
  end

  // the code is linear, so the pages granted in this cycle are encoded apart to keep the
  // grant off the long path through the word's encoder
  always_comb begin
    s_code_base         = out_nxt.s;
    s_code_base.s.head  = p8.s.head;
    s_code_base.s.cur   = p8.s.cur;
    s_code_delta        = '0;
    s_code_delta.s.head = out_nxt.s.s.head ^ p8.s.head;
    s_code_delta.s.cur  = out_nxt.s.s.cur ^ p8.s.cur;
  end

  tnd_secded_enc #(
      .DATA_W($bits(staging_t))
  ) u_s_delta_enc (
      .i_data (s_code_delta),
      .o_check(s_check_delta)
  );

  assign s_check_nxt = s_check_base ^ s_check_delta;

  assign wr_ctl_nxt = '{
          c_we: out_nxt.c_we,
          s_we: out_nxt.s_we,
          s_err: out_nxt.s_err,
          carrier: out_nxt.carrier,
          own: '{
              job_ok: out_nxt.c.job_ok,
              aborted: out_nxt.c.aborted,
              det_sent: out_nxt.c.det_sent,
              live: out_nxt.c.live
          }
      };

  tnd_tmr_reg #(
      .WIDTH($bits(wr_ctl_t))
  ) u_wr_ctl_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (wr_ctl_nxt),
      .o_q    (wr_ctl_r),
      .o_err  (pipe_err[9])
  );

  // stage records, voted at every stage
  tnd_tmr_reg #(
      .WIDTH($bits(stage2_t))
  ) u_pipe2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (p1),
      .o_q    (p2),
      .o_err  (pipe_err[2])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(stage3_t))
  ) u_pipe3 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (p2_nxt),
      .o_q    (p3),
      .o_err  (pipe_err[3])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(stage4_t))
  ) u_pipe4 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (p3_nxt),
      .o_q    (p4),
      .o_err  (pipe_err[4])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(stage4_t))
  ) u_pipe5 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (p4),
      .o_q    (p5),
      .o_err  (pipe_err[5])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(stage4_t))
  ) u_pipe6 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (p5),
      .o_q    (p6),
      .o_err  (pipe_err[6])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(stage7_t))
  ) u_pipe7 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (p7_in),
      .o_q    (p7),
      .o_err  (pipe_err[7])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(stage8_t))
  ) u_pipe8 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (p7_nxt),
      .o_q    (p8),
      .o_err  (pipe_err[8])
  );

  // staging ring word and front-end sample, one copy
  always_comb begin
    data7_nxt              = '0;
    data7_nxt.ring         = s_rd.ring;
    data7_nxt.sample_value = i_s7_sample;
    data7_nxt.gain         = i_s7_gain;
    data7_nxt.notch        = i_s7_notch;
    data7_nxt.notch_frac   = i_s7_notch_frac;
  end

  always_ff @(posedge i_clk) begin
    data8_r <= data7_nxt;
  end

  assign data8 = data8_r;

  // an entry error found at the fetch is not counted again at the act or by the sweep
  assign plan_sbe_new = i_plan_sbe && (p3.fetch || (p3_nxt.due && !p3.a.fetch_sbe));
  assign plan_dbe_new = i_plan_dbe && !i_plan_marked && (p3.fetch || (p3_nxt.due && (p3.a.fcause != FC_CTRL)));
  assign walk_found = a_new.fetched && (a_new.fetch_sbe || (a_new.fcause == FC_CTRL));

  // protection counts, registered so the decoders stay off the paths into control
  always_comb begin
    prot_nxt = '0;
    prot_nxt.tmr_err = |tmr_err || walk_tmr_err || capture_tmr_err || ctx_c_tmr_err || |pipe_err
                     || sweep_prot.tmr_err || |own_tmr_err || side_tmr_err
                     || close_held_err;
    prot_nxt.sbe = EVT_W'(p2.visit && a_sbe) + EVT_W'(c_sbe) + EVT_W'(own_sbe) + EVT_W'(s_sbe_used)
                 + EVT_W'(plan_sbe_new) + EVT_W'(sweep_prot.sbe);
    prot_nxt.dbe = EVT_W'(p2.visit && a_dbe) + EVT_W'(c_dbe) + EVT_W'(own_dbe) + EVT_W'(s_dbe_used)
                 + EVT_W'(plan_dbe_new) + EVT_W'(sweep_prot.dbe);
    prot_nxt.fatal = EVT_W'(p2.visit && a_dbe) + EVT_W'(c_dbe) + EVT_W'(plan_dbe_new)
                   + EVT_W'(sweep_prot.fatal);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prot_r <= '0;
    end else begin
      prot_r <= prot_nxt;
    end
  end

  assign o_prot = prot_r;

`ifndef SYNTHESIS
  a_sweep_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_req.valid |-> sweep_busy);
  a_no_visit_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done |-> !p2.visit);
  a_one_open_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(p4.open_now && p4.plan_err));
  a_first_is_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                        o_s4_capture_first |-> o_s4_capture_open);
  a_word_page_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_buf_wr.valid && o_chain_free.valid));
  // a side close never meets a held-back close, so no close is lost
  a_side_close_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                        !(side_job_close.valid && close_held_r.valid));
  a_link_or_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                        !(o_link_wr.valid && o_chain_free.valid));

  // the third copy of the ownership bits follows every row read without an error
  ctx_own_t own_of_row;

  assign own_of_row = '{
          job_ok: c_row.job_ok,
          aborted: c_row.aborted,
          det_sent: c_row.det_sent,
          live: c_row.live
      };

  a_own_third :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      p2.visit
  ) && !c_sbe && !c_dbe |-> (own_rd_r == own_of_row));
`endif

endmodule
