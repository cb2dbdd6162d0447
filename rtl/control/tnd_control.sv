module tnd_control
  import tnd_pkg::*;
#(
  parameter int N_UNITS = 11
) (
  input  logic                     i_clk,
  input  logic                     i_rst_n,

  // apb4 slave
  input  logic                     i_psel,
  input  logic                     i_penable,
  input  logic                     i_pwrite,
  input  logic [APB_ADDR_W-1:0]    i_paddr,
  input  logic [APB_DATA_W-1:0]    i_pwdata,
  input  logic [APB_DATA_W/8-1:0]  i_pstrb,
  input  logic [2:0]               i_pprot,
  output logic                     o_pready,
  output logic [APB_DATA_W-1:0]    o_prdata,
  output logic                     o_pslverr,

  // timing unit
  input  logic                     i_sf_tick,
  input  logic [SLOT_W-1:0]        i_slot_count,

  // configuration to the units
  output cfg_t                     o_cfg,
  output logic                     o_tick,
  output logic [SLOT_W-1:0]        o_slot,
  output logic                     o_plan_bank,
  output code_entry_t [N_CODES-1:0] o_code_table,
  output logic [N_UWS-1:0][2*UW_LEN-1:0] o_uw_table,
  output logic                     o_fe_enable,

  // carrier configuration read by ingress
  input  logic                     i_ccfg_re,
  input  logic [CARRIER_W-1:0]     i_ccfg_raddr,
  output carrier_cfg_t             o_ccfg_rdata,

  // table access bus
  output tbus_req_t                o_tbus,
  input  tbus_rsp_t                i_det_tbus,
  input  tbus_rsp_t                i_tr_tbus,

  // status from the units
  input  logic [N_UNITS-1:0]       i_init_done,
  input  prot_evt_t [N_UNITS-1:0]  i_prot,
  input  fe_evt_t                  i_fe_evt,
  input  hdr_evt_t                 i_hdr_evt,

  output logic                     o_irq
);

  // placeholder until the unit is written
  assign o_pready = 1'b1;
  assign o_prdata = '0;
  assign o_pslverr = 1'b0;
  assign o_cfg = '0;
  assign o_tick = i_sf_tick;
  assign o_slot = i_slot_count;
  assign o_plan_bank = 1'b0;
  assign o_code_table = '0;
  assign o_uw_table = '0;
  assign o_fe_enable = 1'b0;
  assign o_ccfg_rdata = '0;
  assign o_tbus = '0;
  assign o_irq = 1'b0;

endmodule
