module tnd_agc
  import tnd_pkg::*;
#(
    parameter int POW_W    = 32,
    parameter int SETTLE_W = 5
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [3:0] i_agc_shift,
    input logic [3:0] i_pwr_engage,

    // stage 3: context as read and the carrier's settings
    input logic                i_s3_sample,
    input logic [   POW_W-1:0] i_s3_pow,
    input logic [  GAIN_W-1:0] i_s3_gain,
    input logic [  GAIN_W-1:0] i_s3_base,
    input logic                i_s3_step_done,
    input logic [ N_NOTCH-1:0] i_s3_eng_last,
    input logic [SETTLE_W-1:0] i_s3_settle,
    input logic [  GAIN_W-1:0] i_s3_target,
    input logic [  GAIN_W-1:0] i_s3_init_gain,

    input  logic          i_s4_capture_open,
    input  logic          i_s4_capture_first,
    input  fe_notch_out_t i_s5_notch,
    input  logic          i_s5_det,
    output logic          o_s5_det_clear,

    output entry_t              o_s7_sample,
    output logic   [GAIN_W-1:0] o_s7_gain,

    // stage 8: context to write
    input  logic [   POW_W-1:0] i_s6_pow,
    input  logic [   POW_W-1:0] i_s7_pow,
    output logic [   POW_W-1:0] o_s7_pow,
    output logic [  GAIN_W-1:0] o_s8_gain,
    output logic [  GAIN_W-1:0] o_s8_base,
    output logic                o_s8_step_done,
    output logic [ N_NOTCH-1:0] o_s8_eng_last,
    output logic [SETTLE_W-1:0] o_s8_settle,
    output logic                o_ctl_err
);

  localparam int LOG_W = 8;
  localparam int PROD_W = NOTCH_OUT_W + 4;
  localparam int SQUARE_W = 2 * NOTCH_OUT_W;
  localparam int DIFF_W = POW_W + 2;
  localparam logic [SETTLE_W-1:0] SETTLE_LEN = '1;
  localparam logic [3:0] FAST_SHIFT = 4'd3;


  // 8 floor(log2 v) plus the three bits below the leading one
  function automatic logic [LOG_W-1:0] log_code(input logic [POW_W-1:0] v);
    logic [      4:0] e;
    logic [POW_W+2:0] norm;
    e = '0;
    for (int b = 0; b < POW_W; b++) begin
      if (v[b]) e = 5'(b);
    end
    norm = {3'd0, v} << (6'd3 + 6'(POW_W - 1) - {1'b0, e});
    norm = norm >> (POW_W - 1);
    return (v == '0) ? '0 : {e, norm[2:0]};
  endfunction

  // x (8 + f) with shifts and adds
  function automatic logic signed [PROD_W-1:0] mantissa(input logic signed [NOTCH_OUT_W-1:0] x,
                                                        input logic [2:0] f);
    logic signed [PROD_W-1:0] wide;
    wide = PROD_W'(x);
    return (wide <<< 3) + (f[2] ? (wide <<< 2) : '0) + (f[1] ? (wide <<< 1) : '0) + (f[0] ? wide : '0);
  endfunction

  // floor(p 2^(e - 19) + 1/2) saturated to +-127
  function automatic logic signed [ENTRY_W-1:0] scale(input logic signed [PROD_W-1:0] p,
                                                      input logic [4:0] e);
    logic signed [PROD_W+12:0] twice;
    logic signed [PROD_W+12:0] shifted;
    logic signed [        9:0] near;
    logic signed [        9:0] rounded;
    twice   = (PROD_W + 13)'(p) <<< 13;
    shifted = twice >>> (5'd31 - e);
    near    = (shifted > 255) ? 10'sd255 : (shifted < -256) ? -10'sd256 : 10'(shifted);
    rounded = (near + 10'sd1) >>> 1;
    return (rounded > 10'sd127) ? 8'sd127 : (rounded < -10'sd127) ? -8'sd127 : 8'(rounded);
  endfunction

  // control fields in flight, three copies voted where they are read
  typedef struct packed {
    logic [GAIN_W-1:0]   gain;
    logic [GAIN_W-1:0]   base;
    logic                step_done;
    logic [N_NOTCH-1:0]  eng_last;
    logic [SETTLE_W-1:0] settle;
  } ctl_t;

  localparam int CTL_W = $bits(ctl_t);
  localparam int ST_FIRST = 4;
  localparam int ST_LAST = 8;

  function automatic ctl_t vote(input ctl_t a, input ctl_t b, input ctl_t c);
    return (a & b) | (b & c) | (a & c);
  endfunction

  ctl_t ctl_d    [               3] [ST_FIRST:ST_LAST];
  ctl_t ctl_q    [               3] [ST_FIRST:ST_LAST];
  ctl_t ctl_vote [ST_FIRST:ST_LAST];
  ctl_t s3_ctl;
  ctl_t s6_ctl;
  ctl_t s7_ctl;
  logic s6_write;
  logic s7_write;

  assign s3_ctl = '{
          gain: i_s3_gain,
          base: i_s3_base,
          step_done: i_s3_step_done,
          eng_last: i_s3_eng_last,
          settle: i_s3_settle
      };

  for (genvar c = 0; c < 3; c++) begin : g_ctl_copy
    for (genvar s = ST_FIRST; s <= ST_LAST; s++) begin : g_ctl_stage
      if (s == ST_FIRST) begin : g_first
        assign ctl_d[c][s] = s3_ctl;
      end else if (s == 6) begin : g_choice
        assign ctl_d[c][s] = s6_write ? s6_ctl : ctl_vote[s-1];
      end else if (s == 7) begin : g_estimate
        assign ctl_d[c][s] = s7_write ? s7_ctl : ctl_vote[s-1];
      end else begin : g_carry
        assign ctl_d[c][s] = ctl_vote[s-1];
      end

      tnd_tmr_copy #(
          .WIDTH(CTL_W)
      ) u_ctl (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_d    (ctl_d[c][s]),
          .o_q    (ctl_q[c][s])
      );
    end
  end

  for (genvar s = ST_FIRST; s <= ST_LAST; s++) begin : g_ctl_vote
    assign ctl_vote[s] = vote(ctl_q[0][s], ctl_q[1][s], ctl_q[2][s]);
  end

  // every stage is voted, so an upset shows for one cycle only
  logic [ST_LAST:ST_FIRST] ctl_diff;

  for (genvar s = ST_FIRST; s <= ST_LAST; s++) begin : g_ctl_diff
    assign ctl_diff[s] = (ctl_q[0][s] != ctl_q[1][s]) || (ctl_q[1][s] != ctl_q[2][s]);
  end

  assign o_ctl_err = |ctl_diff;

  // stage 3: logarithms

  logic              s4_sample_r;
  logic [GAIN_W-1:0] s4_init_gain_r;
  logic [ LOG_W-1:0] s4_log_pow_r;
  logic [ LOG_W-1:0] s4_log_target_r;

  always_ff @(posedge i_clk) begin
    s4_sample_r     <= i_s3_sample;
    s4_init_gain_r  <= i_s3_init_gain;
    s4_log_pow_r    <= log_code(i_s3_pow);
    s4_log_target_r <= log_code(POW_W'(i_s3_target));
  end

  // stage 4: loop gain

  logic signed [10:0] s4_loop_wide;
  logic [GAIN_W-1:0] s4_loop_gain;
  logic [GAIN_W-1:0] s4_base_gain;

  assign s4_loop_wide = 11'sd144 + $signed(
      {3'b000, s4_log_target_r}
  ) - $signed(
      {3'b000, 8'((9'(s4_log_pow_r) + 9'd1) >> 1)}
  );
  assign s4_loop_gain = (s4_loop_wide < 11'sd1) ? GAIN_W'(1) :
                        (s4_loop_wide > 11'sd255) ? '1 : GAIN_W'(s4_loop_wide);
  assign s4_base_gain = (ctl_vote[4].base != '0) ? ctl_vote[4].base : s4_init_gain_r;

  logic              s5_sample_r;
  logic [GAIN_W-1:0] s5_loop_gain_r;
  logic [GAIN_W-1:0] s5_base_gain_r;
  logic              s5_open_r;
  logic              s5_first_r;

  always_ff @(posedge i_clk) begin
    s5_sample_r    <= s4_sample_r;
    s5_loop_gain_r <= s4_loop_gain;
    s5_base_gain_r <= s4_base_gain;
    s5_open_r      <= i_s4_capture_open;
    s5_first_r     <= i_s4_capture_first;
  end

  // stage 5: gain choice, mantissa products, squares

  ctl_t                       s5_ctl;
  logic        [    GAIN_W:0] s5_stepped;
  logic signed [SQUARE_W-1:0] s5_square_i;
  logic signed [SQUARE_W-1:0] s5_square_q;
  logic                       s5_changed;

  assign s5_ctl         = ctl_vote[5];
  assign s5_stepped     = {1'b0, s5_ctl.gain} + {3'b000, i_pwr_engage, 2'b00};
  assign s5_changed     = i_s5_notch.engaged != s5_ctl.eng_last;
  assign s6_write       = s5_sample_r;

  // the gain of a detected capture becomes the base at the carrier's first sample after it
  assign o_s5_det_clear = s5_sample_r && (s5_first_r || (!s5_open_r && i_s5_det));

  always_comb begin
    s6_ctl          = s5_ctl;
    s6_ctl.eng_last = i_s5_notch.engaged;
    if (s5_first_r) begin
      s6_ctl.gain      = s5_base_gain_r;
      s6_ctl.step_done = 1'b0;
    end else if (s5_open_r && i_s5_notch.engage_event && !s5_ctl.step_done) begin
      s6_ctl.gain      = s5_stepped[GAIN_W] ? '1 : s5_stepped[GAIN_W-1:0];
      s6_ctl.step_done = 1'b1;
    end else if (!s5_open_r) begin
      s6_ctl.gain = s5_base_gain_r;
    end
    if (!s5_open_r && i_s5_det) s6_ctl.base = s5_loop_gain_r;
  end

  assign s5_square_i = i_s5_notch.i * i_s5_notch.i;
  assign s5_square_q = i_s5_notch.q * i_s5_notch.q;

  logic                       s6_sample_r;
  logic                       s6_changed_r;
  logic                       s6_open_r;
  logic signed [  PROD_W-1:0] s6_prod_i_r;
  logic signed [  PROD_W-1:0] s6_prod_q_r;
  logic signed [SQUARE_W-1:0] s6_square_i_r;
  logic signed [SQUARE_W-1:0] s6_square_q_r;

  always_ff @(posedge i_clk) begin
    s6_sample_r   <= s5_sample_r;
    s6_changed_r  <= s5_sample_r && s5_changed;
    s6_open_r     <= s5_open_r;
    s6_prod_i_r   <= mantissa(i_s5_notch.i, s6_write ? s6_ctl.gain[2:0] : s5_ctl.gain[2:0]);
    s6_prod_q_r   <= mantissa(i_s5_notch.q, s6_write ? s6_ctl.gain[2:0] : s5_ctl.gain[2:0]);
    s6_square_i_r <= s5_square_i;
    s6_square_q_r <= s5_square_q;
  end

  // stage 6: exponent shift and the estimate difference

  ctl_t                     s6_vote;
  logic        [ POW_W-1:0] s6_power;
  logic signed [DIFF_W-1:0] s6_diff;
  logic                     s6_update;

  assign s6_vote = ctl_vote[6];
  assign s6_power = {unsigned'(POW_W'(s6_square_i_r)) + unsigned'(POW_W'(s6_square_q_r))} << 4;
  assign s6_diff = $signed(
      {2'd0, s6_square_i_r, 4'd0}
  ) + $signed(
      {2'd0, s6_square_q_r, 4'd0}
  ) - $signed(
      {2'b00, i_s6_pow}
  );
  assign s6_update = s6_open_r || (s6_vote.settle != '0);
  assign s7_write = s6_sample_r;

  always_comb begin
    s7_ctl = s6_vote;
    if (s6_changed_r) begin
      s7_ctl.settle = SETTLE_LEN;
    end else begin
      s7_ctl.settle = (s6_vote.settle != '0) ? s6_vote.settle - SETTLE_W'(1) : '0;
    end
  end

  entry_t                   s7_sample_r;
  logic                     s7_sample_flag_r;
  logic        [ POW_W-1:0] s7_power_r;
  logic signed [DIFF_W-1:0] s7_diff_r;
  logic        [       3:0] s7_shift_r;
  logic        [       1:0] s7_mode_r;

  localparam logic [1:0] MODE_KEEP = 2'd0;
  localparam logic [1:0] MODE_SEED = 2'd1;
  localparam logic [1:0] MODE_AVERAGE = 2'd2;

  always_ff @(posedge i_clk) begin
    s7_sample_r <= '0;
    if (s6_sample_r) begin
      s7_sample_r.i <= scale(s6_prod_i_r, s6_vote.gain[7:3]);
      s7_sample_r.q <= scale(s6_prod_q_r, s6_vote.gain[7:3]);
    end
    s7_sample_flag_r <= s6_sample_r;
    s7_power_r       <= s6_power;
    s7_diff_r        <= s6_diff;
    s7_shift_r       <= (s6_vote.settle != '0) ? FAST_SHIFT : i_agc_shift;
    s7_mode_r        <= MODE_KEEP;
    if (s6_sample_r) begin
      if (s6_changed_r) begin
        s7_mode_r <= MODE_SEED;
      end else if (s6_update) begin
        s7_mode_r <= (i_s6_pow != '0) ? MODE_AVERAGE : MODE_SEED;
      end
    end
  end

  assign o_s7_sample = s7_sample_r;
  assign o_s7_gain   = ctl_vote[7].gain;

  // stage 7: estimate update

  logic signed [DIFF_W-1:0] s7_average;

  assign s7_average = $signed({2'b00, i_s7_pow}) + (s7_diff_r >>> s7_shift_r);

  always_comb begin
    case (s7_mode_r)
      MODE_SEED:    o_s7_pow = s7_power_r;
      MODE_AVERAGE: o_s7_pow = POW_W'(s7_average);
      default:      o_s7_pow = i_s7_pow;
    endcase
  end

  assign o_s8_gain      = ctl_vote[ST_LAST].gain;
  assign o_s8_base      = ctl_vote[ST_LAST].base;
  assign o_s8_step_done = ctl_vote[ST_LAST].step_done;
  assign o_s8_eng_last  = ctl_vote[ST_LAST].eng_last;
  assign o_s8_settle    = ctl_vote[ST_LAST].settle;

`ifndef SYNTHESIS
  // the estimate never leaves its range
  a_average_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s7_mode_r == MODE_AVERAGE) |-> (s7_average >= 0) && (s7_average < (DIFF_W'(1) <<< POW_W)));
  a_mode_only_samples :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s7_mode_r != MODE_KEEP) |-> s7_sample_flag_r);
`endif

endmodule
