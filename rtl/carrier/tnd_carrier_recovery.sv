module tnd_carrier_recovery
  import tnd_pkg::*;
(
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  cfg_t                i_cfg,
  input  code_entry_t [N_CODES-1:0] i_code_table,
  input  logic [N_UWS-1:0][2*UW_LEN-1:0] i_uw_table,

  input  cr_job_t             i_job,
  output logic                o_job_ready,

  output buf_rd_req_t         o_rd,
  input  logic                i_rd_ready,
  input  buf_rd_rsp_t         i_rd,
  output chain_free_t         o_page_free,
  output cr_rsp_t             o_rsp,

  output dm_sym_t             o_sym,
  input  logic                i_sym_ready,

  output prot_evt_t           o_prot
);

  // placeholder until the unit is written
  assign o_job_ready = '0;
  assign o_rd = '0;
  assign o_page_free = '0;
  assign o_rsp = '0;
  assign o_sym = '0;
  assign o_prot = '0;

endmodule
