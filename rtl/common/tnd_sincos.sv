module tnd_sincos
  import tnd_sincos_pkg::*;
(
    input  logic        [SINCOS_PHASE_W-1:0] i_phase,
    output logic signed [  SINCOS_AMP_W-1:0] o_cos,
    output logic signed [  SINCOS_AMP_W-1:0] o_sin
);

  localparam int IDX_W = SINCOS_PHASE_W - 2;

  // sine of any phase from the quarter table by mirror and sign
  function automatic logic signed [SINCOS_AMP_W-1:0] sine(input logic [SINCOS_PHASE_W-1:0] phase);
    logic [       IDX_W-1:0] idx;
    logic [SINCOS_AMP_W-2:0] mag;
    idx = phase[SINCOS_PHASE_W-2] ? ~phase[IDX_W-1:0] : phase[IDX_W-1:0];
    mag = QUARTER_SIN[idx];
    return phase[SINCOS_PHASE_W-1] ? -$signed({1'b0, mag}) : $signed({1'b0, mag});
  endfunction

  localparam logic [SINCOS_PHASE_W-1:0] QUARTER_TURN = SINCOS_PHASE_W'(1) << (SINCOS_PHASE_W - 2);

  assign o_sin = sine(i_phase);
  assign o_cos = sine(i_phase + QUARTER_TURN);

endmodule
