module tnd_tpc_decoder
  import tnd_pkg::*;
(
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  cfg_t                i_cfg,
  input  code_entry_t [N_CODES-1:0] i_code_table,

  // codeword from assembly
  input  cw_desc_t            i_cw,
  output logic                o_cw_ready,
  output logic                o_release,
  output logic                o_release_half,
  output logic                o_llr_rd_en,
  output logic                o_llr_rd_half,
  output logic [TILE_ADDR_W-1:0] o_llr_rd_addr,
  input  logic [TILE_W-1:0]   i_llr_rd_data,
  input  logic                i_llr_rd_sbe,
  input  logic                i_llr_rd_dbe,

  // decoded codeword to egress
  output dec_done_t           o_done,
  input  logic                i_done_ready,
  input  logic                i_hd_rd_en,
  input  logic [TILE_ADDR_W-1:0] i_hd_rd_addr,
  output logic [TILE_LLRS-1:0] o_hd_rd_data,
  output logic                o_hd_rd_dbe,
  input  logic                i_hd_release,

  output prot_evt_t           o_prot,
  output logic                o_init_done
);

  // placeholder until the unit is written
  assign o_cw_ready = '0;
  assign o_release = '0;
  assign o_release_half = '0;
  assign o_llr_rd_en = '0;
  assign o_llr_rd_half = '0;
  assign o_llr_rd_addr = '0;
  assign o_done = '0;
  assign o_hd_rd_data = '0;
  assign o_hd_rd_dbe = '0;
  assign o_prot = '0;
  assign o_init_done = '0;

endmodule
