module tnd_notch_zero
  import tnd_pkg::*;
  import tnd_notch_pkg::*;
(
    input logic i_clk,

    // the zero for a phase, two cycles later
    input  logic        [THETA_W-1:0] i_theta,
    output logic signed [    Z_W-1:0] o_zc,
    output logic signed [    Z_W-1:0] o_zs
);

  // table at the bin centre and the residual angle
  logic signed [13:0] table_cos;
  logic signed [13:0] table_sin;
  logic signed [12:0] residual;
  logic signed [20:0] scaled;

  tnd_sincos u_sincos (
      .i_phase(i_theta[THETA_W-1-:12]),
      .o_cos  (table_cos),
      .o_sin  (table_sin)
  );

  // 201/32 approximates 2 pi
  assign residual = $signed({1'b0, i_theta[11:0]}) - 13'sd2048;
  assign scaled = (21'(residual) <<< 7) + (21'(residual) <<< 6) + (21'(residual) <<< 3) + 21'(residual);

  logic signed [13:0] cos_r;
  logic signed [13:0] sin_r;
  logic signed [ 7:0] delta_r;

  always_ff @(posedge i_clk) begin
    cos_r   <= table_cos;
    sin_r   <= table_sin;
    delta_r <= 8'(scaled >>> 12);
  end

  // correction products, 8 by 8
  logic signed [ 7:0] cos8;
  logic signed [ 7:0] sin8;
  logic signed [15:0] corr_s;
  logic signed [15:0] corr_c;

  assign cos8   = 8'(cos_r >>> 6);
  assign sin8   = 8'(sin_r >>> 6);
  assign corr_s = delta_r * sin8;
  assign corr_c = delta_r * cos8;

  logic signed [13:0] cos_rr;
  logic signed [13:0] sin_rr;
  logic signed [15:0] corr_s_r;
  logic signed [15:0] corr_c_r;

  always_ff @(posedge i_clk) begin
    cos_rr   <= cos_r;
    sin_rr   <= sin_r;
    corr_s_r <= corr_s;
    corr_c_r <= corr_c;
  end

  assign o_zc = (Z_W'(cos_rr) <<< 1) - Z_W'(corr_s_r >>> 10);
  assign o_zs = (Z_W'(sin_rr) <<< 1) + Z_W'(corr_c_r >>> 10);

endmodule
