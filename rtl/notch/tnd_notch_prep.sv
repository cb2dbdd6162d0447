module tnd_notch_prep
  import tnd_pkg::*;
  import tnd_notch_pkg::*;
(
    input logic       i_clk,
    input logic [7:0] i_conv_engage,
    input logic [7:0] i_conv_release,
    input logic [3:0] i_pwr_engage,
    input logic [3:0] i_pwr_release,

    input nctx_t             i_s3_notch   [N_NOTCH],
    input logic              i_s3_enable,
    input logic  [      3:0] i_mu_shift,
    input logic  [KEY_W-1:0] i_s3_in_power,

    output logic signed [PROD_W-1:0] o_s4_prod   [N_NOTCH][8],
    output logic        [       2:0] o_s4_norm   [N_NOTCH],
    output logic        [       4:0] o_s4_step   [N_NOTCH],
    output logic        [       3:0] o_s4_pshift [N_NOTCH],
    output logic                     o_s4_conv_hi[N_NOTCH],
    output logic                     o_s4_conv_lo[N_NOTCH],
    output logic                     o_s4_pwr_lo [N_NOTCH],
    output logic                     o_s4_pwr_hi [N_NOTCH],
    output logic signed [ZAVG_W-1:0] o_s4_zavg_i [N_NOTCH],
    output logic signed [ZAVG_W-1:0] o_s4_zavg_q [N_NOTCH]
);

  nctx_t                    s3_notch      [N_NOTCH];
  logic        [ KEY_W-1:0] s3_key_out    [N_NOTCH];
  logic        [ KEY_W-1:0] s3_key_in     [N_NOTCH];
  logic signed [PROD_W-1:0] s3_prod       [N_NOTCH] [8];
  logic        [       2:0] s3_norm       [N_NOTCH];
  logic        [       4:0] s3_step       [N_NOTCH];
  logic        [       3:0] s3_pshift     [N_NOTCH];
  logic                     s3_conv_hi    [N_NOTCH];
  logic                     s3_conv_lo    [N_NOTCH];
  logic                     s3_pwr_lo     [N_NOTCH];
  logic                     s3_pwr_hi     [N_NOTCH];
  logic signed [ZAVG_W-1:0] s3_zavg_i     [N_NOTCH];
  logic signed [ZAVG_W-1:0] s3_zavg_q     [N_NOTCH];
  logic        [      15:0] limit_engage;
  logic        [      15:0] limit_release;

  assign limit_engage  = i_conv_engage * i_conv_engage;
  assign limit_release = i_conv_release * i_conv_release;

  for (genvar n = 0; n < N_NOTCH; n++) begin : g_s3
    logic signed [   X_W-1:0] ops          [4];
    logic signed [      32:0] full         [8];
    logic        [       4:0] exp_in;
    logic        [       3:0] exp_out_half;
    logic signed [       7:0] avg_i;
    logic signed [       7:0] avg_q;
    logic        [      17:0] conv;
    logic signed [      15:0] square_i;
    logic signed [      15:0] square_q;
    logic signed [      11:0] diff_i;
    logic signed [      11:0] diff_q;
    logic        [   KEY_W:0] out_engage;
    logic        [   KEY_W:0] out_release;
    logic signed [ZAVG_W-1:0] zq_i;
    logic signed [ZAVG_W-1:0] zq_q;
    logic signed [       6:0] step_wide;

    assign s3_notch[n] = i_s3_notch[n];

    assign ops[0] = s3_notch[n].rp_i;
    assign ops[1] = s3_notch[n].rp_q;
    assign ops[2] = s3_notch[n].kx_i;
    assign ops[3] = s3_notch[n].kx_q;

    // zc rp_i, zs rp_q, zc rp_q, zs rp_i, then the same for kx
    for (genvar p = 0; p < 2; p++) begin : g_pair
      assign full[4*p]   = s3_notch[n].zc * ops[2*p];
      assign full[4*p+1] = s3_notch[n].zs * ops[2*p+1];
      assign full[4*p+2] = s3_notch[n].zc * ops[2*p+1];
      assign full[4*p+3] = s3_notch[n].zs * ops[2*p];
    end

    for (genvar p = 0; p < 8; p++) begin : g_floor
      assign s3_prod[n][p] = PROD_W'(full[p] >>> 14);
    end

    assign s3_key_out[n] = power_key(s3_notch[n].pout);
    if (n == 0) begin : g_key_first
      assign s3_key_in[n] = i_s3_in_power;
    end else begin : g_key_second
      assign s3_key_in[n] = i_s3_enable ? s3_key_out[0] : i_s3_in_power;
    end

    assign exp_in = s3_key_in[n][KEY_W-1-:5];
    assign exp_out_half = s3_key_out[n][KEY_W-1-:4];
    assign s3_norm[n] = (exp_in[4:1] > 4'd9) ? 3'(exp_in[4:1] - 4'd9) : 3'd0;
    assign step_wide = $signed(
        {3'b000, i_mu_shift}
    ) + $signed(
        {2'b00, exp_in}
    ) - $signed(
        {3'b000, s3_norm[n], 1'b0}
    ) - 7'sd18;
    assign s3_step[n] = (step_wide < 0) ? 5'd0 : 5'(step_wide);
    assign s3_pshift[n] = (exp_out_half > 4'd3) ? exp_out_half - 4'd3 : 4'd0;

    // convergence from the averaged zero
    assign avg_i = (s3_notch[n].zavg_i >>> 1) > 10'sd127 ? 8'sd127 :
                   (s3_notch[n].zavg_i >>> 1) < -10'sd127 ? -8'sd127 : 8'(s3_notch[n].zavg_i >>> 1);
    assign avg_q = (s3_notch[n].zavg_q >>> 1) > 10'sd127 ? 8'sd127 :
                   (s3_notch[n].zavg_q >>> 1) < -10'sd127 ? -8'sd127 : 8'(s3_notch[n].zavg_q >>> 1);
    assign square_i = avg_i * avg_i;
    assign square_q = avg_q * avg_q;
    assign conv = {2'b00, 16'(square_i) + 16'(square_q)} << 2;
    assign s3_conv_hi[n] = conv > {2'b00, limit_engage};
    assign s3_conv_lo[n] = conv < {2'b00, limit_release};

    // power ratio against 2^-pwr
    assign out_engage = {1'b0, s3_key_out[n]} + {2'b00, i_pwr_engage, 11'd0};
    assign out_release = {1'b0, s3_key_out[n]} + {2'b00, i_pwr_release, 11'd0};
    assign s3_pwr_lo[n] = out_engage < {1'b0, s3_key_in[n]};
    assign s3_pwr_hi[n] = out_release >= {1'b0, s3_key_in[n]};

    // leaky average of the zero, rounded
    assign zq_i = ZAVG_W'(s3_notch[n].zc >>> 6);
    assign zq_q = ZAVG_W'(s3_notch[n].zs >>> 6);
    assign diff_i = 12'(zq_i) - 12'(s3_notch[n].zavg_i) + 12'sd8;
    assign diff_q = 12'(zq_q) - 12'(s3_notch[n].zavg_q) + 12'sd8;
    assign s3_zavg_i[n] = s3_notch[n].zavg_i + ZAVG_W'(diff_i >>> 4);
    assign s3_zavg_q[n] = s3_notch[n].zavg_q + ZAVG_W'(diff_q >>> 4);
  end

  // stage 4 registers

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < N_NOTCH; n++) begin
      for (int p = 0; p < 8; p++) o_s4_prod[n][p] <= s3_prod[n][p];
      o_s4_norm[n]    <= s3_norm[n];
      o_s4_step[n]    <= s3_step[n];
      o_s4_pshift[n]  <= s3_pshift[n];
      o_s4_conv_hi[n] <= s3_conv_hi[n];
      o_s4_conv_lo[n] <= s3_conv_lo[n];
      o_s4_pwr_lo[n]  <= s3_pwr_lo[n];
      o_s4_pwr_hi[n]  <= s3_pwr_hi[n];
      o_s4_zavg_i[n]  <= s3_zavg_i[n];
      o_s4_zavg_q[n]  <= s3_zavg_q[n];
    end
  end

endmodule
