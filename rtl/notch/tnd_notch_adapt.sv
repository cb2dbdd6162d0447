module tnd_notch_adapt
  import tnd_pkg::*;
  import tnd_notch_pkg::*;
(
    input logic i_clk,

    // stage 5: notch input, zero times previous input, shifts
    input logic signed [  X_W-1:0] i_s5_in_i,
    input logic signed [  X_W-1:0] i_s5_in_q,
    input logic signed [SUM_W-1:0] i_s5_zr_i,
    input logic signed [SUM_W-1:0] i_s5_zr_q,
    input logic        [      2:0] i_s5_norm,
    input logic        [      4:0] i_s5_step,

    // stage 7: theta as read and its update
    input  logic [THETA_W-1:0] i_s7_theta,
    output logic [THETA_W-1:0] o_s7_theta
);

  // stage 5: normalized operands and products
  logic signed [  OP_W-1:0] s5_a_i;
  logic signed [  OP_W-1:0] s5_a_q;
  logic signed [  OP_W-1:0] s5_b_i;
  logic signed [  OP_W-1:0] s5_b_q;
  logic signed [GRAD_W-1:0] s5_grad_a;
  logic signed [GRAD_W-1:0] s5_grad_b;

  assign s5_a_i    = sat_op(SUM_W'(i_s5_in_i) >>> i_s5_norm);
  assign s5_a_q    = sat_op(SUM_W'(i_s5_in_q) >>> i_s5_norm);
  assign s5_b_i    = sat_op(i_s5_zr_i >>> i_s5_norm);
  assign s5_b_q    = sat_op(i_s5_zr_q >>> i_s5_norm);
  assign s5_grad_a = s5_a_i * s5_b_q;
  assign s5_grad_b = s5_a_q * s5_b_i;

  logic signed [GRAD_W-1:0] s6_grad_a_r;
  logic signed [GRAD_W-1:0] s6_grad_b_r;
  logic        [       4:0] s6_step_r;

  always_ff @(posedge i_clk) begin
    s6_grad_a_r <= s5_grad_a;
    s6_grad_b_r <= s5_grad_b;
    s6_step_r   <= i_s5_step;
  end

  // stage 6: gradient and its normalization shift
  logic signed [ GRAD_W-1:0] s6_grad;
  logic signed [THETA_W-1:0] s7_delta_r;

  assign s6_grad = s6_grad_a_r - s6_grad_b_r;

  always_ff @(posedge i_clk) begin
    s7_delta_r <= THETA_W'(s6_grad >>> s6_step_r);
  end

  // stage 7: theta moves against the gradient, modulo one turn
  assign o_s7_theta = i_s7_theta - s7_delta_r;

endmodule
