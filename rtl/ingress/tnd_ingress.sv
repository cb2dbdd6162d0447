module tnd_ingress
  import tnd_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  input  cfg_t                 i_cfg,
  input  logic                 i_enable,

  // channelizer stream, no ready
  input  logic                 i_axis_tvalid,
  input  logic [31:0]          i_axis_tdata,
  input  logic [CARRIER_W-1:0] i_axis_tuser,

  // carrier configuration read, data one cycle after the request
  output logic                 o_ccfg_re,
  output logic [CARRIER_W-1:0] o_ccfg_raddr,
  input  carrier_cfg_t         i_ccfg_rdata,

  // front-end pipeline
  output fe_entry_t            o_s1_entry,
  output carrier_cfg_t         o_s1_ccfg,
  output logic [15:0]          o_s3_in_power,
  input  fe_notch_out_t        i_s5_notch,
  input  logic                 i_s4_capture_open,
  input  logic                 i_s4_capture_first,
  output entry_t               o_s7_sample,
  output logic [GAIN_W-1:0]    o_s7_gain,

  output carrier_evt_t         o_spacing,
  output fe_evt_t              o_fe_evt,
  output prot_evt_t            o_prot,
  output logic                 o_init_done
);

  // placeholder until the unit is written
  assign o_ccfg_re = '0;
  assign o_ccfg_raddr = '0;
  assign o_s1_entry = '0;
  assign o_s1_ccfg = '0;
  assign o_s3_in_power = '0;
  assign o_s7_sample = '0;
  assign o_s7_gain = '0;
  assign o_spacing = '0;
  assign o_fe_evt = '0;
  assign o_prot = '0;
  assign o_init_done = '0;

endmodule
