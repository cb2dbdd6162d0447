module tnd_burst_buffer
  import tnd_pkg::*;
(
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  cfg_t                i_cfg,
  input  logic                i_tick,

  // capture side
  input  buf_wr_t             i_fe_wr,
  input  logic                i_fe_page_req,
  output logic                o_fe_page_gnt,
  output logic [PAGE_W-1:0]   o_fe_page,
  input  link_wr_t            i_fe_link_wr,
  input  chain_free_t         i_fe_chain_free,
  input  job_req_t            i_job_req,
  output job_rsp_t            o_job_rsp,
  input  job_snap_t           i_job_snap,
  input  job_close_t          i_job_close,

  // detector
  input  buf_rd_req_t         i_det_rd,
  output logic                o_det_rd_ready,
  output buf_rd_rsp_t         o_det_rd,
  input  det_rsp_t            i_det,

  // timing recovery
  output tr_job_t             o_tr_job,
  input  logic                i_tr_job_ready,
  input  buf_rd_req_t         i_tr_rd,
  output logic                o_tr_rd_ready,
  output buf_rd_rsp_t         o_tr_rd,
  input  buf_wr_t             i_tr_wr,
  output logic                o_tr_wr_ready,
  input  logic                i_tr_page_req,
  output logic                o_tr_page_gnt,
  output logic [PAGE_W-1:0]   o_tr_page,
  input  link_wr_t            i_tr_link_wr,
  input  chain_free_t         i_tr_page_free,
  input  tr_rsp_t             i_tr,

  // carrier recovery
  output cr_job_t             o_cr_job,
  input  logic                i_cr_job_ready,
  input  buf_rd_req_t         i_cr_rd,
  output logic                o_cr_rd_ready,
  output buf_rd_rsp_t         o_cr_rd,
  input  chain_free_t         i_cr_page_free,
  input  cr_rsp_t             i_cr,

  // egress, headers in order
  output eg_job_t             o_eg_job,
  input  logic                i_eg_job_ready,

  output logic                o_lost_header,
  output prot_evt_t           o_prot,
  output logic                o_init_done
);

  // placeholder until the unit is written
  assign o_fe_page_gnt = '0;
  assign o_fe_page = '0;
  assign o_job_rsp = '0;
  assign o_det_rd_ready = '0;
  assign o_det_rd = '0;
  assign o_tr_job = '0;
  assign o_tr_rd_ready = '0;
  assign o_tr_rd = '0;
  assign o_tr_wr_ready = '0;
  assign o_tr_page_gnt = '0;
  assign o_tr_page = '0;
  assign o_cr_job = '0;
  assign o_cr_rd_ready = '0;
  assign o_cr_rd = '0;
  assign o_eg_job = '0;
  assign o_lost_header = '0;
  assign o_prot = '0;
  assign o_init_done = '0;

endmodule
