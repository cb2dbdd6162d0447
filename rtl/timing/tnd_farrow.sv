module tnd_farrow
  import tnd_pkg::*;
#(
    parameter int MU_W = 12
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_en,
    input  logic signed [ENTRY_W-1:0] i_x    [4],
    input  logic        [   MU_W-1:0] i_mu,
    output logic signed [ENTRY_W-1:0] o_y
);

  localparam int B3_W = ENTRY_W + 4;
  localparam int B1_W = ENTRY_W + 1;
  localparam int GUARD = 4;
  localparam int H_W = B3_W + GUARD + 1;
  localparam int MUS_W = MU_W + 1;
  localparam int T3_W = B3_W + MUS_W;
  localparam int T_W = H_W + MUS_W;
  localparam int Y_SHIFT = GUARD + 1;

  logic signed [ B3_W-1:0] b3;
  logic signed [ B3_W-1:0] b2;
  logic signed [ B1_W-1:0] b1;
  logic signed [ B1_W-1:0] b0;
  logic signed [MUS_W-1:0] mu_s;

  logic signed [ B3_W-1:0] xa;
  logic signed [ B3_W-1:0] xb;
  logic signed [ B3_W-1:0] xc;
  logic signed [ B3_W-1:0] xd;

  // catmull-rom coefficients, scaled by two
  always_comb begin
    xa = B3_W'(i_x[0]);
    xb = B3_W'(i_x[1]);
    xc = B3_W'(i_x[2]);
    xd = B3_W'(i_x[3]);
    b3 = xd - xa + (xb <<< 1) + xb - (xc <<< 1) - xc;
    b2 = (xa <<< 1) - (xb <<< 2) - xb + (xc <<< 2) - xd;
    b1 = B1_W'(i_x[2]) - B1_W'(i_x[0]);
    b0 = B1_W'(i_x[1]) <<< 1;
  end

  // coefficient stage
  logic signed [   B3_W-1:0] st2_b3;
  logic signed [   B3_W-1:0] st2_b2;
  logic signed [   B1_W-1:0] st2_b1;
  logic signed [   B1_W-1:0] st2_b0;
  logic        [   MU_W-1:0] st2_mu;

  // horner steps
  logic signed [   T3_W-1:0] st3_t3;
  logic signed [   B3_W-1:0] st3_b2;
  logic signed [   B1_W-1:0] st3_b1;
  logic signed [   B1_W-1:0] st3_b0;
  logic        [   MU_W-1:0] st3_mu;
  logic signed [    H_W-1:0] st4_h2;
  logic signed [   B1_W-1:0] st4_b1;
  logic signed [   B1_W-1:0] st4_b0;
  logic        [   MU_W-1:0] st4_mu;
  logic signed [    T_W-1:0] st5_t2;
  logic signed [   B1_W-1:0] st5_b1;
  logic signed [   B1_W-1:0] st5_b0;
  logic        [   MU_W-1:0] st5_mu;
  logic signed [    H_W-1:0] st6_h1;
  logic signed [   B1_W-1:0] st6_b0;
  logic        [   MU_W-1:0] st6_mu;
  logic signed [    T_W-1:0] st7_t1;
  logic signed [   B1_W-1:0] st7_b0;
  logic signed [ENTRY_W-1:0] st8_y;

  logic signed [    H_W-1:0] h2;
  logic signed [    H_W-1:0] h1;
  logic signed [    H_W-1:0] y2;
  logic signed [    H_W-1:0] y_round;

  assign mu_s = $signed({1'b0, st2_mu});

  always_comb begin
    h2 = (H_W'(st3_b2) <<< GUARD) + H_W'(st3_t3 >>> (MU_W - GUARD));
    h1 = (H_W'(st5_b1) <<< GUARD) + H_W'(st5_t2 >>> MU_W);
    y2 = (H_W'(st7_b0) <<< GUARD) + H_W'(st7_t1 >>> MU_W);
    y_round = (y2 + H_W'(1 << (Y_SHIFT - 1))) >>> Y_SHIFT;
  end

  function automatic logic signed [ENTRY_W-1:0] sat_entry(input logic signed [H_W-1:0] value);
    if (value > H_W'(2 ** (ENTRY_W - 1) - 1)) return ENTRY_W'(2 ** (ENTRY_W - 1) - 1);
    if (value < -H_W'(2 ** (ENTRY_W - 1))) return ENTRY_W'(-(2 ** (ENTRY_W - 1)));
    return value[ENTRY_W-1:0];
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      st2_b3 <= b3;
      st2_b2 <= b2;
      st2_b1 <= b1;
      st2_b0 <= b0;
      st2_mu <= i_mu;

      st3_t3 <= st2_b3 * mu_s;
      st3_b2 <= st2_b2;
      st3_b1 <= st2_b1;
      st3_b0 <= st2_b0;
      st3_mu <= st2_mu;

      st4_h2 <= h2;
      st4_b1 <= st3_b1;
      st4_b0 <= st3_b0;
      st4_mu <= st3_mu;

      st5_t2 <= st4_h2 * $signed({1'b0, st4_mu});
      st5_b1 <= st4_b1;
      st5_b0 <= st4_b0;
      st5_mu <= st4_mu;

      st6_h1 <= h1;
      st6_b0 <= st5_b0;
      st6_mu <= st5_mu;

      st7_t1 <= st6_h1 * $signed({1'b0, st6_mu});
      st7_b0 <= st6_b0;

      st8_y  <= sat_entry(y_round);
    end
  end

  assign o_y = st8_y;

`ifndef SYNTHESIS
  // horner sums never wrap once every stage holds data from real inputs
  int filled;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) filled <= 0;
    else if (i_en && (filled < 8)) filled <= filled + 1;
  end

  a_h2_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_en && (filled >= 8) |-> (int'(h2) == int'(st3_b2) * 16 + (int'(st3_t3) >>> (MU_W - GUARD))));
  a_h1_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_en && (filled >= 8) |-> (longint'(h1) == longint'(st5_b1) * 16 + (longint'(st5_t2) >>> MU_W)));
  a_y2_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_en && (filled >= 8) |-> (longint'(y2) == longint'(st7_b0) * 16 + (longint'(st7_t1) >>> MU_W)));
`endif

endmodule
