module tnd_ecc_fifo
  import tnd_pkg::*;
#(
    parameter int WIDTH   = 32,
    parameter int DEPTH   = 4,
    parameter int CHECK_W = secded_check_w(WIDTH)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_pop,
    output logic [WIDTH-1:0] o_data,
    output logic             o_empty,
    output logic             o_full,
    output logic             o_sbe,
    output logic             o_dbe,
    output logic             o_tmr_err
);

  logic [        CHECK_W-1:0] push_check;
  logic [  WIDTH+CHECK_W-1:0] head;
  logic [$clog2(DEPTH+1)-1:0] unused_count;

  tnd_secded_enc #(
      .DATA_W(WIDTH)
  ) u_enc (
      .i_data (i_data),
      .o_check(push_check)
  );

  tnd_fifo #(
      .WIDTH(WIDTH + CHECK_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (i_push),
      .i_data   ({push_check, i_data}),
      .i_pop    (i_pop),
      .o_data   (head),
      .o_empty  (o_empty),
      .o_full   (o_full),
      .o_count  (unused_count),
      .o_tmr_err(o_tmr_err)
  );

  // the head is decoded in place, flags are valid while the fifo is not empty
  logic head_sbe;
  logic head_dbe;

  tnd_secded_dec #(
      .DATA_W(WIDTH)
  ) u_dec (
      .i_data (head[WIDTH-1:0]),
      .i_check(head[WIDTH+CHECK_W-1:WIDTH]),
      .o_data (o_data),
      .o_sbe  (head_sbe),
      .o_dbe  (head_dbe)
  );

  assign o_sbe = !o_empty && head_sbe;
  assign o_dbe = !o_empty && head_dbe;

`ifndef SYNTHESIS
  a_one_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_sbe && o_dbe));
  a_pop_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);
`endif

endmodule
