module tnd_clear_walk #(
    parameter int DEPTH  = 256,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    output logic [ADDR_W-1:0] o_addr,
    output logic              o_done,
    output logic              o_err
);

  logic [ADDR_W-1:0] addr_nxt;
  logic              done_nxt;

  assign addr_nxt = o_done ? o_addr : o_addr + 1'b1;
  assign done_nxt = o_done || (int'(o_addr) == DEPTH - 1);

  tnd_tmr_reg #(
      .WIDTH(ADDR_W + 1)
  ) u_walk_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({addr_nxt, done_nxt}),
      .o_q    ({o_addr, o_done}),
      .o_err  (o_err)
  );

`ifndef SYNTHESIS
  a_done_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> o_done);
`endif

endmodule
