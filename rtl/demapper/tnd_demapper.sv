module tnd_demapper
  import tnd_pkg::*;
(
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  cfg_t                i_cfg,

  input  dm_sym_t             i_sym,
  output logic                o_sym_ready,
  output llr_beat_t           o_llr,
  input  logic                i_llr_ready,

  output prot_evt_t           o_prot
);

  // placeholder until the unit is written
  assign o_sym_ready = '0;
  assign o_llr = '0;
  assign o_prot = '0;

endmodule
