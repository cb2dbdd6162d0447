module tnd_timing_recovery
  import tnd_pkg::*;
(
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  cfg_t                i_cfg,
  input  code_entry_t [N_CODES-1:0] i_code_table,

  input  tr_job_t             i_job,
  output logic                o_job_ready,

  output buf_rd_req_t         o_rd,
  input  logic                i_rd_ready,
  input  buf_rd_rsp_t         i_rd,
  output buf_wr_t             o_wr,
  input  logic                i_wr_ready,
  output logic                o_page_req,
  input  logic                i_page_gnt,
  input  logic [PAGE_W-1:0]   i_page,
  output link_wr_t            o_link_wr,
  output chain_free_t         o_page_free,
  output tr_rsp_t             o_rsp,

  // bias table
  input  tbus_req_t           i_tbus,
  output tbus_rsp_t           o_tbus_rsp,

  output prot_evt_t           o_prot,
  output logic                o_init_done
);

  // placeholder until the unit is written
  assign o_job_ready = '0;
  assign o_rd = '0;
  assign o_wr = '0;
  assign o_page_req = '0;
  assign o_link_wr = '0;
  assign o_page_free = '0;
  assign o_rsp = '0;
  assign o_tbus_rsp = '0;
  assign o_prot = '0;
  assign o_init_done = '0;

endmodule
