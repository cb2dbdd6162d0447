module tnd_gardner
  import tnd_pkg::*;
#(
    parameter int ERR_W = 2 * ENTRY_W + 2
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_en,
    input  logic                    i_first,
    input  entry_t                  i_symbol,
    input  entry_t                  i_prev,
    input  entry_t                  i_mid,
    output logic signed [ERR_W-1:0] o_error
);

  localparam int DIFF_W = ENTRY_W + 1;
  localparam int PROD_W = DIFF_W + ENTRY_W;

  logic signed [DIFF_W-1:0] diff_i;
  logic signed [DIFF_W-1:0] diff_q;
  logic signed [PROD_W-1:0] prod_i_r;
  logic signed [PROD_W-1:0] prod_q_r;
  logic                     first_r;
  logic signed [ ERR_W-1:0] error_r;

  assign diff_i = DIFF_W'(i_symbol.i) - DIFF_W'(i_prev.i);
  assign diff_q = DIFF_W'(i_symbol.q) - DIFF_W'(i_prev.q);

  // products, then their sum; the first symbol has no predecessor
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      prod_i_r <= diff_i * PROD_W'(i_mid.i);
      prod_q_r <= diff_q * PROD_W'(i_mid.q);
      first_r  <= i_first;
      error_r  <= first_r ? '0 : ERR_W'(prod_i_r) + ERR_W'(prod_q_r);
    end
  end

  assign o_error = error_r;

`ifndef SYNTHESIS
  logic signed [ERR_W-1:0] error_sum;
  int filled;

  assign error_sum = ERR_W'(prod_i_r) + ERR_W'(prod_q_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) filled <= 0;
    else if (i_en && (filled < 2)) filled <= filled + 1;
  end

  a_error_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_en && (filled >= 2) |-> (int'(error_sum) == int'(prod_i_r) + int'(prod_q_r)));
`endif

endmodule
