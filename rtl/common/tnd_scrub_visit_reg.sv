module tnd_scrub_visit_reg
  import tnd_pkg::*;
#(
    parameter int DATA_W = 32,
    parameter int ADDR_W = 8,
    parameter logic CONTROL = 1'b0,
    parameter int WAIT_LIMIT = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    input  scrub_req_t              i_req,
    input  logic                    i_skip,
    output logic                    o_done,
    output logic       [ADDR_W-1:0] o_addr,

    input  logic              i_rd_free,
    output logic              o_rd,
    input  logic              i_sbe,
    input  logic              i_dbe,
    input  logic              i_marked,
    input  logic [DATA_W-1:0] i_fix,

    input  logic              i_wb_free,
    output logic              o_wb,
    output logic              o_wb_mark,
    output logic [DATA_W-1:0] o_wb_data,

    input logic i_hit,

    output prot_evt_t o_evt
);

  scrub_req_t req;
  logic       done;
  logic       done_r;
  prot_evt_t  evt;
  prot_evt_t  evt_r;
  logic       tmr_err;

  // the owner's port arbitration is late in the cycle, so the done and the counts leave
  // from registers, and the request is masked while its done is on the way
  always_comb begin
    req       = i_req;
    req.valid = i_req.valid && !done_r;
  end

  tnd_scrub_visit #(
      .DATA_W    (DATA_W),
      .ADDR_W    (ADDR_W),
      .CONTROL   (CONTROL),
      .WAIT_LIMIT(WAIT_LIMIT)
  ) u_visit (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_enable (i_enable),
      .i_req    (req),
      .i_skip   (i_skip),
      .o_done   (done),
      .o_addr   (o_addr),
      .i_rd_free(i_rd_free),
      .o_rd     (o_rd),
      .i_sbe    (i_sbe),
      .i_dbe    (i_dbe),
      .i_marked (i_marked),
      .i_fix    (i_fix),
      .i_wb_free(i_wb_free),
      .o_wb     (o_wb),
      .o_wb_mark(o_wb_mark),
      .o_wb_data(o_wb_data),
      .i_hit    (i_hit),
      .o_evt    (evt)
  );

  tnd_tmr_reg #(
      .WIDTH(1 + $bits(prot_evt_t))
  ) u_out_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({done, evt}),
      .o_q    ({done_r, evt_r}),
      .o_err  (tmr_err)
  );

  assign o_done = done_r;

  always_comb begin
    o_evt         = evt_r;
    o_evt.tmr_err = evt_r.tmr_err || tmr_err;
  end

`ifndef SYNTHESIS
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |=> !done_r);
`endif

endmodule
