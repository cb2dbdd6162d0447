module tnd_burst_detector
  import tnd_pkg::*;
(
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  cfg_t                       i_cfg,
  input  logic                       i_tick,
  input  logic [SLOT_W-1:0]          i_slot,
  input  logic                       i_plan_bank,
  input  code_entry_t [N_CODES-1:0]  i_code_table,
  input  logic [N_UWS-1:0][2*UW_LEN-1:0] i_uw_table,

  // front-end pipeline
  input  fe_entry_t                  i_s1_entry,
  input  carrier_cfg_t               i_s1_ccfg,
  output logic                       o_s4_capture_open,
  output logic                       o_s4_capture_first,
  input  entry_t                     i_s7_sample,
  input  logic [GAIN_W-1:0]          i_s7_gain,
  input  notch_state_t [N_NOTCH-1:0] i_s7_notch,
  input  carrier_evt_t               i_spacing,

  // burst buffer: capture writes, pages and jobs
  output buf_wr_t                    o_buf_wr,
  output logic                       o_page_req,
  input  logic                       i_page_gnt,
  input  logic [PAGE_W-1:0]          i_page,
  output link_wr_t                   o_link_wr,
  output chain_free_t                o_chain_free,
  output job_req_t                   o_job_req,
  input  job_rsp_t                   i_job_rsp,
  output job_snap_t                  o_job_snap,
  output job_close_t                 o_job_close,

  // burst buffer: uw window reads and result
  output buf_rd_req_t                o_rd,
  input  logic                       i_rd_ready,
  input  buf_rd_rsp_t                i_rd,
  output det_rsp_t                   o_det,

  // plan tables
  input  tbus_req_t                  i_tbus,
  output tbus_rsp_t                  o_tbus_rsp,

  output prot_evt_t                  o_prot,
  output logic                       o_init_done
);

  // placeholder until the unit is written
  assign o_s4_capture_open = '0;
  assign o_s4_capture_first = '0;
  assign o_buf_wr = '0;
  assign o_page_req = '0;
  assign o_link_wr = '0;
  assign o_chain_free = '0;
  assign o_job_req = '0;
  assign o_job_snap = '0;
  assign o_job_close = '0;
  assign o_rd = '0;
  assign o_det = '0;
  assign o_tbus_rsp = '0;
  assign o_prot = '0;
  assign o_init_done = '0;

endmodule
