module tnd_cr_datapath
  import tnd_pkg::*;
  import tnd_cr_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_adv,
    input elem_t                     i_elem,
    input logic signed [ENTRY_W-1:0] i_x_i,
    input logic signed [ENTRY_W-1:0] i_x_q,
    input logic        [       11:0] i_phase,
    input mod_e                      i_modulation,
    input logic        [       10:0] i_threshold,
    input logic        [ANGLE_W-1:0] i_dd_phase,

    // reference symbol leaving the derotator
    output logic                    o_ref_valid,
    output elem_t                   o_ref_elem,
    output logic signed [ROT_W-1:0] o_ref_y_i,
    output logic signed [ROT_W-1:0] o_ref_y_q,
    output logic        [     16:0] o_ref_energy,

    // data symbol leaving the gain stage
    output logic                    o_out_valid,
    output elem_t                   o_out_elem,
    output logic signed [SYM_W-1:0] o_out_i,
    output logic signed [SYM_W-1:0] o_out_q,

    // data symbol leaving the phase detector
    output logic                      o_dd_valid,
    output logic signed [ANGLE_W-1:0] o_dd_error,
    output logic        [ANGLE_W-1:0] o_dd_phase
);

  localparam int TRIG_W = 14;
  localparam int PROD_W = ENTRY_W + TRIG_W;
  localparam int GAIN_W_OUT = ROT_W + GAIN_MANT_W + 1;
  localparam int DD_STEPS = 12;
  localparam int OUT_MAX = 511;

  // verilog_format: off
  localparam logic [ANGLE_W-1:0] ATAN[DD_STEPS] = '{
    16'd8192, 16'd4836, 16'd2555, 16'd1297, 16'd651, 16'd326, 16'd163, 16'd81,
    16'd41, 16'd20, 16'd10, 16'd5
  };
  // verilog_format: on

  typedef struct packed {
    logic signed [DD_MAG_W-1:0] x;
    logic signed [DD_MAG_W-1:0] y;
    logic [ANGLE_W-1:0]         z;
  } vector_t;

  // stage kinds are the only flags and are reset
  elem_e kind_r[1:DD_STEPS+8];

  elem_t s1_elem, s2_elem, s3_elem, s4_elem, s5_elem;
  logic signed [ENTRY_W-1:0] s1_x_i, s1_x_q, s2_x_i, s2_x_q;
  logic [11:0] s1_phase;
  logic signed [TRIG_W-1:0] s2_cos, s2_sin;
  logic signed [TRIG_W-1:0] trig_cos, trig_sin;
  logic [16:0] s2_energy, s3_energy, s4_energy;
  logic signed [PROD_W-1:0] s3_ic, s3_qs, s3_qc, s3_is;
  logic signed [ROT_W-1:0] rot_i, rot_q;
  logic signed [ROT_W-1:0] s4_y_i, s4_y_q;
  logic signed [GAIN_W_OUT-1:0] s5_g_i, s5_g_q;
  logic signed [SYM_W-1:0] out_i, out_q;
  logic signed [SYM_W-1:0] s6_i, s6_q;
  vector_t vec_r[DD_STEPS+1];
  vector_t vec_nxt[DD_STEPS+1];
  logic signed [ANGLE_W-1:0] dd_error_r;
  logic [ANGLE_W-1:0] dd_phase_r[1:DD_STEPS+8];

  function automatic logic signed [SYM_W-1:0] scale_out(input logic signed [GAIN_W_OUT-1:0] value,
                                                        input logic [GAIN_SHIFT_W-1:0] shift);
    logic signed [47:0] rounded;
    rounded = (48'(value) + (48'sd1 <<< (shift - 1'b1))) >>> shift;
    if (rounded > 48'sd511) return SYM_W'(OUT_MAX);
    if (rounded < -48'sd511) return SYM_W'(-OUT_MAX);
    return SYM_W'(rounded);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s <= DD_STEPS + 8; s++) kind_r[s] <= EL_NONE;
    end else if (i_adv) begin
      kind_r[1] <= i_elem.kind;
      for (int s = 2; s <= DD_STEPS + 8; s++) kind_r[s] <= kind_r[s-1];
    end
  end

  // loop phase each symbol was derotated with
  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      dd_phase_r[1] <= i_dd_phase;
      for (int s = 2; s <= DD_STEPS + 8; s++) dd_phase_r[s] <= dd_phase_r[s-1];
    end
  end

  // stage 1: symbol and phase
  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      s1_elem  <= i_elem;
      s1_x_i   <= i_x_i;
      s1_x_q   <= i_x_q;
      s1_phase <= i_phase;
    end
  end

  tnd_sincos u_sincos (
      .i_phase(s1_phase),
      .o_cos  (trig_cos),
      .o_sin  (trig_sin)
  );

  // stage 2: cosine, sine and energy
  logic signed [15:0] square_i;
  logic signed [15:0] square_q;

  assign square_i = s1_x_i * s1_x_i;
  assign square_q = s1_x_q * s1_x_q;

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      s2_elem   <= s1_elem;
      s2_x_i    <= s1_x_i;
      s2_x_q    <= s1_x_q;
      s2_cos    <= trig_cos;
      s2_sin    <= trig_sin;
      s2_energy <= 17'(unsigned'(square_i)) + 17'(unsigned'(square_q));
    end
  end

  // stage 3: rotation products
  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      s3_elem   <= s2_elem;
      s3_energy <= s2_energy;
      s3_ic     <= PROD_W'(s2_x_i) * PROD_W'(s2_cos);
      s3_qs     <= PROD_W'(s2_x_q) * PROD_W'(s2_sin);
      s3_qc     <= PROD_W'(s2_x_q) * PROD_W'(s2_cos);
      s3_is     <= PROD_W'(s2_x_i) * PROD_W'(s2_sin);
    end
  end

  assign rot_i = ROT_W'((33'(s3_ic) + 33'(s3_qs) + 33'sd512) >>> 10);
  assign rot_q = ROT_W'((33'(s3_qc) - 33'(s3_is) + 33'sd512) >>> 10);

  // stage 4: derotated symbol
  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      s4_elem   <= s3_elem;
      s4_energy <= s3_energy;
      s4_y_i    <= rot_i;
      s4_y_q    <= rot_q;
    end
  end

  assign o_ref_valid  = (kind_r[4] == EL_REF);
  assign o_ref_elem   = s4_elem;
  assign o_ref_y_i    = s4_y_i;
  assign o_ref_y_q    = s4_y_q;
  assign o_ref_energy = s4_energy;

  // stage 5: gain products
  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      s5_elem <= s4_elem;
      s5_g_i  <= GAIN_W_OUT'(s4_y_i) * GAIN_W_OUT'(signed'({1'b0, s4_elem.gain_mant}));
      s5_g_q  <= GAIN_W_OUT'(s4_y_q) * GAIN_W_OUT'(signed'({1'b0, s4_elem.gain_mant}));
    end
  end

  assign out_i       = scale_out(s5_g_i, s5_elem.gain_shift);
  assign out_q       = scale_out(s5_g_q, s5_elem.gain_shift);

  assign o_out_valid = (kind_r[5] == EL_DATA);
  assign o_out_elem  = s5_elem;
  assign o_out_i     = out_i;
  assign o_out_q     = out_q;

  // stage 6: output symbol into the phase detector
  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      s6_i <= out_i;
      s6_q <= out_q;
    end
  end

  // stages 7 to 19: vectoring, one iteration a stage
  always_comb begin
    if (s6_i < 0) begin
      vec_nxt[0].x = -DD_MAG_W'(s6_i);
      vec_nxt[0].y = -DD_MAG_W'(s6_q);
      vec_nxt[0].z = 16'd32768;
    end else begin
      vec_nxt[0].x = DD_MAG_W'(s6_i);
      vec_nxt[0].y = DD_MAG_W'(s6_q);
      vec_nxt[0].z = '0;
    end
    for (int step = 0; step < DD_STEPS; step++) begin
      if (vec_r[step].y >= 0) begin
        vec_nxt[step+1].x = vec_r[step].x + (vec_r[step].y >>> step);
        vec_nxt[step+1].y = vec_r[step].y - (vec_r[step].x >>> step);
        vec_nxt[step+1].z = vec_r[step].z + ATAN[step];
      end else begin
        vec_nxt[step+1].x = vec_r[step].x - (vec_r[step].y >>> step);
        vec_nxt[step+1].y = vec_r[step].y + (vec_r[step].x >>> step);
        vec_nxt[step+1].z = vec_r[step].z - ATAN[step];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv) vec_r <= vec_nxt;
  end

  // stage 20: phase error of the decision
  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      dd_error_r <=
          phase_error(i_modulation, vec_r[DD_STEPS].z, DD_MAG_W'(vec_r[DD_STEPS].x), i_threshold);
    end
  end

  assign o_dd_valid = (kind_r[DD_STEPS+8] == EL_DATA);
  assign o_dd_error = dd_error_r;
  assign o_dd_phase = dd_phase_r[DD_STEPS+8];

`ifndef SYNTHESIS
  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    kind_r[5] == EL_DATA |-> s5_elem.gain_shift != '0);
`endif

endmodule
