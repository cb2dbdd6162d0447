module tnd_egress
  import tnd_pkg::*;
(
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  cfg_t                i_cfg,
  input  code_entry_t [N_CODES-1:0] i_code_table,

  // header descriptors in job order
  input  eg_job_t             i_job,
  output logic                o_job_ready,

  // decoded codewords
  input  dec_done_t           i_done,
  output logic                o_done_ready,
  output logic                o_hd_rd_en,
  output logic [TILE_ADDR_W-1:0] o_hd_rd_addr,
  input  logic [TILE_LLRS-1:0] i_hd_rd_data,
  input  logic                i_hd_rd_dbe,
  output logic                o_hd_release,

  // switch stream
  output logic                o_axis_tvalid,
  input  logic                i_axis_tready,
  output logic [AXO_W-1:0]    o_axis_tdata,
  output logic [AXO_W/8-1:0]  o_axis_tkeep,
  output logic                o_axis_tlast,
  output logic [1:0]          o_axis_tuser,

  output hdr_evt_t            o_hdr_evt,
  output prot_evt_t           o_prot,
  output logic                o_init_done
);

  // placeholder until the unit is written
  assign o_job_ready = '0;
  assign o_done_ready = '0;
  assign o_hd_rd_en = '0;
  assign o_hd_rd_addr = '0;
  assign o_hd_release = '0;
  assign o_axis_tvalid = '0;
  assign o_axis_tdata = '0;
  assign o_axis_tkeep = '0;
  assign o_axis_tlast = '0;
  assign o_axis_tuser = '0;
  assign o_hdr_evt = '0;
  assign o_prot = '0;
  assign o_init_done = '0;

endmodule
