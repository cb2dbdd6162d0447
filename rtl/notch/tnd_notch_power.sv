module tnd_notch_power
  import tnd_pkg::*;
  import tnd_notch_pkg::*;
(
    input logic i_clk,

    // stage 5: notch output and the shift from the estimate's exponent
    input logic signed [X_W-1:0] i_s5_xf_i,
    input logic signed [X_W-1:0] i_s5_xf_q,
    input logic        [    3:0] i_s5_shift,

    // stage 6 and 7: estimate as read and its update
    input  logic [POW_W-1:0] i_s6_pout,
    input  logic [POW_W-1:0] i_s7_pout,
    output logic [POW_W-1:0] o_s7_pout
);

  localparam int DIFF_W = POW_W + 11;

  // stage 5: block-scaled output and its squares, 8 by 8
  logic signed [ 7:0] s5_c_i;
  logic signed [ 7:0] s5_c_q;
  logic signed [15:0] s5_square_i;
  logic signed [15:0] s5_square_q;

  assign s5_c_i      = sat_byte(i_s5_xf_i >>> i_s5_shift);
  assign s5_c_q      = sat_byte(i_s5_xf_q >>> i_s5_shift);
  assign s5_square_i = s5_c_i * s5_c_i;
  assign s5_square_q = s5_c_q * s5_c_q;

  logic [16:0] s6_square_r;
  logic [ 3:0] s6_shift_r;

  always_ff @(posedge i_clk) begin
    s6_square_r <= 17'(unsigned'(s5_square_i)) + 17'(unsigned'(s5_square_q));
    s6_shift_r  <= i_s5_shift;
  end

  // stage 6: power in estimate units against the estimate
  logic        [DIFF_W-2:0] s6_power;
  logic signed [DIFF_W-1:0] s7_diff_r;

  assign s6_power = ({21'd0, s6_square_r} << {s6_shift_r, 1'b0}) >> 4;

  always_ff @(posedge i_clk) begin
    s7_diff_r <= $signed({1'b0, s6_power}) - $signed({11'd0, i_s6_pout});
  end

  // stage 7: leaky average, clamped to the field
  logic signed [DIFF_W-1:0] s7_sum;

  assign s7_sum = $signed({11'd0, i_s7_pout}) + (s7_diff_r >>> 5);
  assign o_s7_pout = (s7_sum < 0) ? '0 : (s7_sum > $signed(
      {11'd0, {POW_W{1'b1}}}
  )) ? '1 : POW_W'(s7_sum);

endmodule
