module tnd_burst_detector
  import tnd_pkg::*;
  import tnd_seq_pkg::*;
#(
    parameter int CARRIERS = N_CARRIERS,
    parameter int OFFSETS  = N_OFFSETS
) (
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input cfg_t                                    i_cfg,
    input logic                                    i_tick,
    input logic        [ SLOT_W-1:0]               i_slot,
    input logic                                    i_plan_bank,
    input code_entry_t [N_CODES-1:0]               i_code_table,
    input logic        [  N_UWS-1:0][2*UW_LEN-1:0] i_uw_table,

    // front-end pipeline
    input  fe_entry_t                                    i_s1_entry,
    input  carrier_cfg_t                                 i_s1_ccfg,
    input  logic                                         i_s1_ccfg_dbe,
    input  side_visit_t                                  i_side,
    output logic                                         o_side_ready,
    input  logic                                         i_s3_ingress_dbe,
    input  logic                                         i_s3_notch_dbe,
    output logic                                         o_s4_capture_open,
    output logic                                         o_s4_capture_first,
    input  entry_t                                       i_s7_sample,
    input  logic         [ GAIN_W-1:0]                   i_s7_gain,
    input  notch_state_t [N_NOTCH-1:0]                   i_s7_notch,
    input  logic         [N_NOTCH-1:0][NOTCH_FRAC_W-1:0] i_s7_notch_frac,
    input  carrier_evt_t                                 i_spacing,

    // burst buffer: capture writes, pages and jobs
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

    // burst buffer: uw window reads and result
    output buf_rd_req_t o_rd,
    input  logic        i_rd_ready,
    input  buf_rd_rsp_t i_rd,
    output det_rsp_t    o_det,

    output det_req_t o_uw_take,

    // plan tables
    input  tbus_req_t i_tbus,
    output tbus_rsp_t o_tbus_rsp,

    // plan entries of the buffer's dropped headers, and the banks they hold
    input  logic                         i_eg_plan_rd_req,
    input  logic                         i_eg_plan_rd_bank,
    input  logic        [PLAN_IDX_W-1:0] i_eg_plan_rd_addr,
    output logic                         o_eg_plan_rd_gnt,
    output logic                         o_eg_plan_rd_valid,
    output plan_entry_t                  o_eg_plan_rd_entry,
    output logic                         o_eg_plan_rd_dbe,
    input  logic        [           1:0] i_drop_hold,
    input  logic                         i_eg_idx_bank,
    input  logic        [ CARRIER_W-1:0] i_eg_idx_carrier,
    output plan_index_t                  o_eg_idx,

    // scrub visits of the plan banks
    input  scrub_req_t i_scrub_plan,
    output logic       o_scrub_plan_done,
    output prot_evt_t  o_scrub_evt,

    output prot_evt_t o_prot,
    output logic      o_init_done
);

  plan_entry_t                  plan_entry;
  logic                         plan_rd_en;
  logic                         plan_rd_bank;
  logic        [PLAN_IDX_W-1:0] plan_rd_addr;
  logic                         plan_sbe;
  logic                         plan_dbe;
  logic                         plan_marked;
  logic                         idx_bank;
  logic        [ CARRIER_W-1:0] idx_carrier;
  plan_index_t                  idx;
  logic                         sweep_idx_bank;
  logic        [ CARRIER_W-1:0] sweep_idx_carrier;
  plan_index_t                  sweep_idx;
  logic                         plan_hold;
  logic                         plan_hold_bank;
  det_req_t                     det_req;
  det_rsp_t                     det;
  seq_prot_t                    seq_prot;
  prot_evt_t                    plan_prot;
  prot_evt_t                    corr_prot;
  logic                         plan_init_done;
  logic                         seq_init_done;

  tnd_plan_store #(
      .CARRIERS(CARRIERS)
  ) u_plan_store (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_plan_bank        (i_plan_bank),
      .i_rd_en            (plan_rd_en),
      .i_rd_bank          (plan_rd_bank),
      .i_rd_addr          (plan_rd_addr),
      .o_rd_entry         (plan_entry),
      .o_rd_sbe           (plan_sbe),
      .o_rd_dbe           (plan_dbe),
      .o_rd_marked        (plan_marked),
      .i_idx_bank         (idx_bank),
      .i_idx_carrier      (idx_carrier),
      .i_sweep_idx_bank   (sweep_idx_bank),
      .i_sweep_idx_carrier(sweep_idx_carrier),
      .o_sweep_idx        (sweep_idx),
      .i_eg_idx_bank      (i_eg_idx_bank),
      .i_eg_idx_carrier   (i_eg_idx_carrier),
      .o_eg_idx           (o_eg_idx),
      .i_hold             (plan_hold),
      .i_hold_bank        (plan_hold_bank),
      .i_drop_hold        (i_drop_hold),
      .i_eg_rd_req        (i_eg_plan_rd_req),
      .i_eg_rd_bank       (i_eg_plan_rd_bank),
      .i_eg_rd_addr       (i_eg_plan_rd_addr),
      .o_eg_rd_gnt        (o_eg_plan_rd_gnt),
      .o_eg_rd_valid      (o_eg_plan_rd_valid),
      .o_eg_rd_entry      (o_eg_plan_rd_entry),
      .o_eg_rd_dbe        (o_eg_plan_rd_dbe),
      .o_idx              (idx),
      .i_tbus             (i_tbus),
      .o_tbus_rsp         (o_tbus_rsp),
      .i_scrub            (i_scrub_plan),
      .o_scrub_done       (o_scrub_plan_done),
      .o_scrub_evt        (o_scrub_evt),
      .o_prot             (plan_prot),
      .o_init_done        (plan_init_done)
  );

  tnd_sequencer #(
      .CARRIERS(CARRIERS)
  ) u_sequencer (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_tick             (i_tick),
      .i_slot             (i_slot),
      .i_plan_bank        (i_plan_bank),
      .i_code_table       (i_code_table),
      .i_cfg              (i_cfg),
      .i_s1_entry         (i_s1_entry),
      .i_s1_ccfg          (i_s1_ccfg),
      .i_s1_ccfg_dbe      (i_s1_ccfg_dbe),
      .i_side             (i_side),
      .o_side_ready       (o_side_ready),
      .i_s3_ctx_dbe       (i_s3_ingress_dbe || i_s3_notch_dbe),
      .o_s4_capture_open  (o_s4_capture_open),
      .o_s4_capture_first (o_s4_capture_first),
      .i_s7_sample        (i_s7_sample),
      .i_s7_gain          (i_s7_gain),
      .i_s7_notch         (i_s7_notch),
      .i_s7_notch_frac    (i_s7_notch_frac),
      .i_spacing          (i_spacing),
      .o_buf_wr           (o_buf_wr),
      .o_page_req         (o_page_req),
      .i_page_gnt         (i_page_gnt),
      .i_page             (i_page),
      .o_link_wr          (o_link_wr),
      .o_chain_free       (o_chain_free),
      .o_job_req          (o_job_req),
      .i_job_rsp          (i_job_rsp),
      .o_job_snap         (o_job_snap),
      .o_job_close        (o_job_close),
      .o_plan_rd_en       (plan_rd_en),
      .o_plan_rd_bank     (plan_rd_bank),
      .o_plan_rd_addr     (plan_rd_addr),
      .i_plan_entry       (plan_entry),
      .i_plan_sbe         (plan_sbe),
      .i_plan_dbe         (plan_dbe),
      .i_plan_marked      (plan_marked),
      .o_idx_bank         (idx_bank),
      .o_idx_carrier      (idx_carrier),
      .o_sweep_idx_bank   (sweep_idx_bank),
      .o_sweep_idx_carrier(sweep_idx_carrier),
      .i_sweep_idx        (sweep_idx),
      .o_plan_hold        (plan_hold),
      .o_plan_hold_bank   (plan_hold_bank),
      .i_idx              (idx),
      .o_det_req          (det_req),
      .i_det              (det),
      .o_det              (o_det),
      .o_prot             (seq_prot),
      .o_init_done        (seq_init_done)
  );

  tnd_uw_correlator #(
      .OFFSETS(OFFSETS)
  ) u_uw_correlator (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_uw_threshold(i_cfg.uw_threshold),
      .i_uw_table    (i_uw_table),
      .i_req         (det_req),
      .o_rd          (o_rd),
      .i_rd_ready    (i_rd_ready),
      .i_rd          (i_rd),
      .o_det         (det),
      .o_prot        (corr_prot),
      .o_take        (o_uw_take)
  );


  assign o_init_done = seq_init_done && plan_init_done;

  // protection events: the first of a kind in a cycle goes out at once, and the rest wait
  // in a pending count that leaves one a cycle, so every error reaches the counters
  localparam int PEND_W = 8;
  localparam int ADD_W = EVT_W + 1;

  logic [ADD_W-1:0] sbe_add;
  logic [ADD_W-1:0] dbe_add;
  logic [ADD_W-1:0] fatal_add;
  logic [PEND_W-1:0] sbe_pend_nxt, sbe_pend_r;
  logic [PEND_W-1:0] dbe_pend_nxt, dbe_pend_r;
  logic [PEND_W-1:0] fatal_pend_nxt, fatal_pend_r;
  logic pend_err;

  function automatic logic [PEND_W-1:0] pend_step(input logic [PEND_W-1:0] pend,
                                                  input logic [ADD_W-1:0] add);
    logic [PEND_W:0] sum;
    sum = (PEND_W + 1)'(pend) + (PEND_W + 1)'(add);
    sum = sum - (PEND_W + 1)'(sum != '0);
    return sum[PEND_W] ? '1 : sum[PEND_W-1:0];
  endfunction

  assign sbe_add = ADD_W'(seq_prot.sbe) + ADD_W'(plan_prot.sbe) + ADD_W'(corr_prot.sbe);
  assign dbe_add = ADD_W'(seq_prot.dbe) + ADD_W'(plan_prot.dbe) + ADD_W'(corr_prot.dbe);
  assign fatal_add = ADD_W'(seq_prot.fatal) + ADD_W'(plan_prot.fatal) + ADD_W'(corr_prot.fatal);

  assign sbe_pend_nxt = pend_step(sbe_pend_r, sbe_add);
  assign dbe_pend_nxt = pend_step(dbe_pend_r, dbe_add);
  assign fatal_pend_nxt = pend_step(fatal_pend_r, fatal_add);

  tnd_tmr_reg #(
      .WIDTH(3 * PEND_W)
  ) u_pend_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({sbe_pend_nxt, dbe_pend_nxt, fatal_pend_nxt}),
      .o_q    ({sbe_pend_r, dbe_pend_r, fatal_pend_r}),
      .o_err  (pend_err)
  );

  assign o_prot.tmr_err = seq_prot.tmr_err || plan_prot.tmr_err || corr_prot.tmr_err || pend_err;
  assign o_prot.sbe = (seq_prot.sbe != '0) || plan_prot.sbe || corr_prot.sbe || (sbe_pend_r != '0);
  assign o_prot.dbe = (seq_prot.dbe != '0) || plan_prot.dbe || corr_prot.dbe || (dbe_pend_r != '0);
  assign o_prot.fatal   = (seq_prot.fatal != '0) || plan_prot.fatal || corr_prot.fatal || (fatal_pend_r != '0);

  cfg_t unused_cfg;
  assign unused_cfg = i_cfg;

`ifndef SYNTHESIS
  a_det_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_det.valid |-> !$isunknown(o_det.job));
`endif

endmodule
