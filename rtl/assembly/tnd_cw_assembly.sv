module tnd_cw_assembly
  import tnd_pkg::*;
(
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  cfg_t                i_cfg,
  input  code_entry_t [N_CODES-1:0] i_code_table,

  input  llr_beat_t           i_llr,
  output logic                o_llr_ready,

  // ping-pong hand-over and release
  output cw_desc_t            o_cw,
  input  logic                i_cw_ready,
  input  logic                i_release,
  input  logic                i_release_half,

  // tile reads by the decoder, data two cycles after the request
  input  logic                i_rd_en,
  input  logic                i_rd_half,
  input  logic [TILE_ADDR_W-1:0] i_rd_addr,
  output logic [TILE_W-1:0]   o_rd_data,
  output logic                o_rd_sbe,
  output logic                o_rd_dbe,

  output prot_evt_t           o_prot,
  output logic                o_init_done
);

  // placeholder until the unit is written
  assign o_llr_ready = '0;
  assign o_cw = '0;
  assign o_rd_data = '0;
  assign o_rd_sbe = '0;
  assign o_rd_dbe = '0;
  assign o_prot = '0;
  assign o_init_done = '0;

endmodule
