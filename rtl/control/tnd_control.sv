module tnd_control
  import tnd_pkg::*;
#(
    parameter int N_PROT = 10,
    parameter int N_INIT = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // apb4 slave
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    input  logic [             2:0] i_pprot,
    output logic                    o_pready,
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pslverr,

    // timing unit
    input logic              i_sf_tick,
    input logic [SLOT_W-1:0] i_slot_count,

    // configuration to the units
    output cfg_t                                    o_cfg,
    output logic                                    o_tick,
    output logic        [ SLOT_W-1:0]               o_slot,
    output logic                                    o_plan_bank,
    output code_entry_t [N_CODES-1:0]               o_code_table,
    output logic        [  N_UWS-1:0][2*UW_LEN-1:0] o_uw_table,
    output logic                                    o_fe_enable,

    // scrubber visits of the memories held by the units
    output scrub_req_t [N_SCRUB-1:0] o_scrub,
    input  logic       [N_SCRUB-1:0] i_scrub_done,

    // carrier configuration read by ingress
    input  logic                          i_ccfg_re,
    input  logic         [ CARRIER_W-1:0] i_ccfg_raddr,
    output carrier_cfg_t                  o_ccfg_rdata,
    output logic                          o_ccfg_dbe,
    output logic         [N_CARRIERS-1:0] o_ccfg_enable,
    output logic         [N_CARRIERS-1:0] o_ccfg_lost,

    // table access bus
    output tbus_req_t o_tbus,
    input  tbus_rsp_t i_det_tbus,
    input  tbus_rsp_t i_tr_tbus,

    // status from the units
    input logic      [ N_INIT-1:0]             i_init_done,
    input prot_evt_t [ N_PROT-1:0]             i_prot,
    input fe_evt_t                             i_fe_evt,
    input logic                                i_lost_header,
    input hdr_evt_t                            i_hdr_evt,
    input logic                                i_stale,
    input logic      [N_WDOGS-1:0][WDOG_W-1:0] i_wdog_count,

    output logic o_irq
);

  logic                                      req;
  logic                                      req_write;
  logic       [  APB_ADDR_W-1:0]             req_addr;
  logic       [  APB_DATA_W-1:0]             req_wdata;
  logic       [APB_DATA_W/8-1:0]             req_strb;
  logic                                      table_sel;
  logic                                      done;
  logic       [  APB_DATA_W-1:0]             rdata;
  logic                                      err;
  logic       [  APB_DATA_W-1:0]             reg_rdata;
  logic                                      reg_err;
  logic                                      tbl_done;
  logic       [  APB_DATA_W-1:0]             tbl_rdata;
  logic                                      tbl_err;
  logic                                      commit;
  logic                                      commit_pending;
  logic                                      units_ready;
  logic                                      tables_ready;
  logic                                      apb_tmr_err;
  logic                                      tbl_tmr_err;
  logic       [             1:0]             tbl_sbe;
  logic       [             1:0]             tbl_dbe;
  logic                                      tbl_scrub_sbe;
  logic                                      tbl_scrub_dbe;
  logic                                      scrub_tmr_err;
  logic                                      scrub_pass;
  logic                                      tbl_scrub_done;
  logic       [     N_SCRUB-1:0]             scrub_done;
  scrub_req_t [     N_SCRUB-1:0]             scrub_req;
  logic       [      N_INIT-1:0]             init_done_r;
  prot_evt_t  [      N_PROT-1:0]             prot_r;
  fe_evt_t                                   fe_evt_r;
  logic                                      lost_header_r;
  hdr_evt_t                                  hdr_evt_r;
  logic                                      scrub_pass_r;
  logic       [             6:0]             input_tmr_err;
  logic                                      stale_r;
  logic       [     N_WDOGS-1:0][WDOG_W-1:0] wdog_count_r;

  // pprot is accepted and ignored
  logic                                      unused_pprot;
  assign unused_pprot = ^i_pprot;

  tnd_apb_slave u_apb_slave (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_psel     (i_psel),
      .i_penable  (i_penable),
      .i_pwrite   (i_pwrite),
      .i_paddr    (i_paddr),
      .i_pwdata   (i_pwdata),
      .i_pstrb    (i_pstrb),
      .o_pready   (o_pready),
      .o_prdata   (o_prdata),
      .o_pslverr  (o_pslverr),
      .o_req      (req),
      .o_req_write(req_write),
      .o_req_addr (req_addr),
      .o_req_wdata(req_wdata),
      .o_req_strb (req_strb),
      .i_done     (done),
      .i_rdata    (rdata),
      .i_err      (err),
      .o_tmr_err  (apb_tmr_err)
  );

  // table window from 0x4000
  assign table_sel = (req_addr[15:14] == 2'b01);
  assign done      = table_sel ? tbl_done : req;
  assign rdata     = table_sel ? tbl_rdata : reg_rdata;
  assign err       = table_sel ? tbl_err : reg_err;

  // Every flag and event from another unit is registered before it reaches a
  // counter, the status word or the read data, so that a path between units
  // ends here. Counters and status therefore move one cycle after the unit.
  tnd_tmr_reg #(
      .WIDTH(N_INIT)
  ) u_init_done_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (i_init_done),
      .o_q    (init_done_r),
      .o_err  (input_tmr_err[0])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(prot_evt_t) * N_PROT)
  ) u_prot_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (i_prot),
      .o_q    (prot_r),
      .o_err  (input_tmr_err[1])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(fe_evt_t))
  ) u_fe_evt_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (i_fe_evt),
      .o_q    (fe_evt_r),
      .o_err  (input_tmr_err[2])
  );

  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_lost_header_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (i_lost_header),
      .o_q    (lost_header_r),
      .o_err  (input_tmr_err[3])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(hdr_evt_t))
  ) u_hdr_evt_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (i_hdr_evt),
      .o_q    (hdr_evt_r),
      .o_err  (input_tmr_err[4])
  );

  // the scrub pass comes from a unit's done flag through the scrubber
  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_scrub_pass_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (scrub_pass),
      .o_q    (scrub_pass_r),
      .o_err  (input_tmr_err[5])
  );

  tnd_tmr_reg #(
      .WIDTH(1 + N_WDOGS * WDOG_W)
  ) u_wdog_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({i_stale, i_wdog_count}),
      .o_q    ({stale_r, wdog_count_r}),
      .o_err  (input_tmr_err[6])
  );

  assign units_ready = &init_done_r;

  tnd_ctrl_regs #(
      .N_PROT(N_PROT)
  ) u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_req           (req && !table_sel),
      .i_req_write     (req_write),
      .i_req_addr      (req_addr),
      .i_req_wdata     (req_wdata),
      .i_req_strb      (req_strb),
      .o_rdata         (reg_rdata),
      .o_err           (reg_err),
      .i_sf_tick       (i_sf_tick),
      .i_slot_count    (i_slot_count),
      .o_tick          (o_tick),
      .o_commit        (commit),
      .o_commit_pending(commit_pending),
      .o_slot          (o_slot),
      .o_bank          (o_plan_bank),
      .o_cfg           (o_cfg),
      .i_init_done     (units_ready && tables_ready),
      .i_prot          (prot_r),
      .i_ctrl_tmr_err  (apb_tmr_err || tbl_tmr_err || scrub_tmr_err || (|input_tmr_err)),
      .i_ctrl_sbe      (tbl_sbe + 2'(tbl_scrub_sbe)),
      .i_ctrl_dbe      (tbl_dbe + 2'(tbl_scrub_dbe)),
      .i_scrub_pass    (scrub_pass_r),
      .i_fe_evt        (fe_evt_r),
      .i_lost_header   (lost_header_r),
      .i_hdr_evt       (hdr_evt_r),
      .i_stale         (stale_r),
      .i_wdog_count    (wdog_count_r),
      .o_irq           (o_irq)
  );

  tnd_ctrl_tables u_tables (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_req           (req && table_sel),
      .i_req_write     (req_write),
      .i_req_addr      (req_addr),
      .i_req_wdata     (req_wdata),
      .i_req_strb      (req_strb),
      .o_done          (tbl_done),
      .o_rdata         (tbl_rdata),
      .o_err           (tbl_err),
      .i_units_ready   (units_ready),
      .i_commit_pending(commit_pending),
      .i_commit        (commit),
      .i_bank          (o_plan_bank),
      .o_init_done     (tables_ready),
      .o_code_table    (o_code_table),
      .o_uw_table      (o_uw_table),
      .i_ccfg_re       (i_ccfg_re),
      .i_ccfg_raddr    (i_ccfg_raddr),
      .o_ccfg_rdata    (o_ccfg_rdata),
      .o_ccfg_dbe      (o_ccfg_dbe),
      .o_ccfg_enable   (o_ccfg_enable),
      .o_ccfg_lost     (o_ccfg_lost),
      .o_tbus          (o_tbus),
      .i_det_tbus      (i_det_tbus),
      .i_tr_tbus       (i_tr_tbus),
      .i_scrub         (scrub_req[SC_CCFG]),
      .o_scrub_done    (tbl_scrub_done),
      .o_scrub_sbe     (tbl_scrub_sbe),
      .o_scrub_dbe     (tbl_scrub_dbe),
      .o_tmr_err       (tbl_tmr_err),
      .o_sbe           (tbl_sbe),
      .o_dbe           (tbl_dbe)
  );

  assign o_fe_enable = units_ready && tables_ready && o_cfg.run;

  // memory scrubber
  tnd_scrubber u_scrubber (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_enable  (o_cfg.scrub_enable && units_ready && tables_ready),
      .i_interval(o_cfg.scrub_interval),
      .o_req     (scrub_req),
      .i_done    (scrub_done),
      .o_pass    (scrub_pass),
      .o_tmr_err (scrub_tmr_err)
  );

  always_comb begin
    o_scrub             = scrub_req;
    o_scrub[SC_CCFG]    = '0;
    scrub_done          = i_scrub_done;
    scrub_done[SC_CCFG] = tbl_scrub_done;
  end

`ifndef SYNTHESIS
  // unit events reach the counters one cycle late and unchanged
  a_events_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (prot_r == $past(
      i_prot
  )) && (hdr_evt_r == $past(
      i_hdr_evt
  )));
`endif

endmodule
