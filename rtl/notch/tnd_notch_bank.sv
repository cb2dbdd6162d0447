module tnd_notch_bank
  import tnd_pkg::*;
(
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  cfg_t                       i_cfg,

  input  fe_entry_t                  i_s1_entry,
  input  carrier_cfg_t               i_s1_ccfg,
  input  logic [15:0]                i_s3_in_power,
  input  logic                       i_s4_capture_open,
  output fe_notch_out_t              o_s5_notch,
  output notch_state_t [N_NOTCH-1:0] o_s7_state,

  output prot_evt_t                  o_prot,
  output logic                       o_init_done
);

  // placeholder until the unit is written
  assign o_s5_notch = '0;
  assign o_s7_state = '0;
  assign o_prot = '0;
  assign o_init_done = '0;

endmodule
