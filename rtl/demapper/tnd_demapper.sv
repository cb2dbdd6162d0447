module tnd_demapper
  import tnd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    input  dm_sym_t   i_sym,
    output logic      o_sym_ready,
    output llr_beat_t o_llr,
    input  logic      i_llr_ready,

    output prot_evt_t o_prot
);

  localparam int N_STAGES = 7;
  localparam int PROD_W = SYM_W + 9;
  localparam int METRIC_W = 21;
  localparam int DIFF_W = METRIC_W + 1;
  localparam int SCALED_W = DIFF_W + 16;
  localparam int N_POINTS = 16;
  localparam int N_BITS = 4;
  localparam logic signed [METRIC_W-1:0] METRIC_NONE = -(METRIC_W'(1) <<< (METRIC_W - 2));

  typedef struct packed {
    logic              first;
    logic              last;
    logic [JOB_W-1:0]  job;
    logic [CODE_W-1:0] code;
    logic [2:0]        n_bits;
    mod_e              modulation;
    logic [4:0]        noise_shift;
    logic [3:0]        noise_mant;
  } meta_t;

  // noise reciprocal mantissas, round(2^15 * 2^(-m/16))
  // verilog_format: off
  localparam logic [15:0] NOISE_RECIP[16] = '{
    16'd32768, 16'd31379, 16'd30048, 16'd28774, 16'd27554, 16'd26386, 16'd25268, 16'd24196,
    16'd23170, 16'd22188, 16'd21247, 16'd20347, 16'd19484, 16'd18658, 16'd17867, 16'd17109
  };
  // verilog_format: on

  logic                       en;
  logic        [N_STAGES-1:0] valid_nxt;
  logic        [N_STAGES-1:0] valid_r;
  logic                       valid_err;

  // stage 1: input symbol and ring constants
  meta_t                      s1_meta;
  logic signed [   SYM_W-1:0] s1_i;
  logic signed [   SYM_W-1:0] s1_q;
  logic        [         7:0] s1_r1c;
  logic        [        16:0] s1_r1sq;

  // stage 2: coordinate products
  meta_t                      s2_meta;
  logic signed [PROD_W-1:0] s2_i256, s2_i247, s2_i181, s2_i66;
  logic signed [PROD_W-1:0] s2_q256, s2_q247, s2_q181, s2_q66;
  logic signed [  PROD_W-1:0] s2_i_inner;
  logic signed [  PROD_W-1:0] s2_q_inner;
  logic        [        16:0] s2_r1sq;

  // stage 3: metrics by label
  meta_t                      s3_meta;
  logic signed [METRIC_W-1:0] s3_metric  [N_POINTS];
  logic signed [METRIC_W-1:0] metric     [N_POINTS];

  // stage 4: partial maxima, index bit*4 + value*2 + half
  meta_t                      s4_meta;
  logic signed [METRIC_W-1:0] s4_max     [N_BITS*4];
  logic signed [METRIC_W-1:0] part_max   [N_BITS*4];

  // stage 5: differences
  meta_t                      s5_meta;
  logic signed [  DIFF_W-1:0] s5_diff    [  N_BITS];
  logic        [        15:0] s5_recip;

  // stage 6: scaled differences
  meta_t                      s6_meta;
  logic signed [SCALED_W-1:0] s6_scaled  [  N_BITS];

  // stage 7: output beat
  llr_beat_t                  s7_beat;

  typedef logic [7:0] component_table_t[256];
  typedef logic [16:0] square_table_t[256];

  // inner ring of 16APSK per ring ratio, built at elaboration
  function automatic component_table_t build_inner_component();
    component_table_t table_out;
    int               rr;
    for (int ratio = 0; ratio < 256; ratio++) begin
      rr               = (ratio < 64) ? 64 : ratio;
      table_out[ratio] = 8'((2 * 11585 + rr) / (2 * rr));
    end
    return table_out;
  endfunction

  function automatic square_table_t build_inner_square();
    square_table_t table_out;
    longint        rr;
    for (int ratio = 0; ratio < 256; ratio++) begin
      rr               = (ratio < 64) ? 64 : longint'(ratio);
      table_out[ratio] = 17'(((64'd1 << 29) + rr * rr) / (2 * rr * rr));
    end
    return table_out;
  endfunction

  localparam component_table_t INNER_COMPONENT = build_inner_component();
  localparam square_table_t INNER_SQUARE = build_inner_square();

  // fixed-coordinate products as shifts and adds
  function automatic logic signed [PROD_W-1:0] times256(input logic signed [SYM_W-1:0] v);
    return PROD_W'(v) <<< 8;
  endfunction

  function automatic logic signed [PROD_W-1:0] times247(input logic signed [SYM_W-1:0] v);
    return (PROD_W'(v) <<< 8) - (PROD_W'(v) <<< 3) - PROD_W'(v);
  endfunction

  function automatic logic signed [PROD_W-1:0] times181(input logic signed [SYM_W-1:0] v);
    return (PROD_W'(v) <<< 7) + (PROD_W'(v) <<< 5) + (PROD_W'(v) <<< 4) + (PROD_W'(v) <<< 2) + PROD_W'(v);
  endfunction

  function automatic logic signed [PROD_W-1:0] times66(input logic signed [SYM_W-1:0] v);
    return (PROD_W'(v) <<< 6) + (PROD_W'(v) <<< 1);
  endfunction

  function automatic logic signed [METRIC_W-1:0] point_metric(
      input logic signed [PROD_W-1:0] i_part, input logic i_neg,
      input logic signed [PROD_W-1:0] q_part, input logic q_neg, input logic [16:0] energy);
    logic signed [METRIC_W-1:0] sum;
    sum = (i_neg ? -METRIC_W'(i_part) : METRIC_W'(i_part)) + (q_neg ? -METRIC_W'(q_part) : METRIC_W'(q_part));
    return (sum <<< 1) - METRIC_W'(signed'({1'b0, energy}));
  endfunction

  function automatic logic signed [METRIC_W-1:0] max2(input logic signed [METRIC_W-1:0] a,
                                                      input logic signed [METRIC_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // shift before the rounding add to keep the adder narrow, because
  // floor((v + 2^(s-1)) / 2^s) equals floor((floor(v / 2^(s-1)) + 1) / 2)
  function automatic logic [LLR_W-1:0] round_llr(input logic signed [SCALED_W-1:0] v,
                                                 input logic [4:0] noise_shift);
    logic signed [SCALED_W-1:0] halves;
    logic signed [         6:0] clamped;
    logic signed [         6:0] rounded;
    halves = v >>> (6'd14 + 6'(noise_shift));
    if (halves > SCALED_W'(31)) begin
      clamped = 7'sd31;
    end else if (halves < -SCALED_W'(32)) begin
      clamped = -7'sd32;
    end else begin
      clamped = 7'(halves);
    end
    rounded = (clamped + 7'sd1) >>> 1;
    if (rounded > 7'sd15) return LLR_W'(15);
    if (rounded < -7'sd15) return LLR_W'(-15);
    return LLR_W'(rounded);
  endfunction

  function automatic logic [2:0] bits_of(input mod_e modulation);
    case (modulation)
      MOD_8PSK:   return 3'd3;
      MOD_16APSK: return 3'd4;
      default:    return 3'd2;
    endcase
  endfunction

  // whole-pipeline stall
  assign en          = !valid_r[N_STAGES-1] || i_llr_ready;
  assign o_sym_ready = en && i_rst_n;

  assign valid_nxt   = en ? {valid_r[N_STAGES-2:0], i_sym.valid} : valid_r;

  tnd_tmr_reg #(
      .WIDTH(N_STAGES)
  ) u_valid_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (valid_nxt),
      .o_q    (valid_r),
      .o_err  (valid_err)
  );

  // stage 1
  always_ff @(posedge i_clk) begin
    if (en) begin
      s1_i                <= i_sym.i;
      s1_q                <= i_sym.q;
      s1_meta.first       <= i_sym.first;
      s1_meta.last        <= i_sym.last;
      s1_meta.job         <= i_sym.job;
      s1_meta.code        <= i_sym.code;
      s1_meta.n_bits      <= bits_of(i_sym.modulation);
      s1_meta.modulation  <= i_sym.modulation;
      s1_meta.noise_shift <= i_sym.noise_shift;
      s1_meta.noise_mant  <= i_sym.noise_mant;
      s1_r1c              <= INNER_COMPONENT[i_sym.ring_ratio];
      s1_r1sq             <= INNER_SQUARE[i_sym.ring_ratio];
    end
  end

  // stage 2
  always_ff @(posedge i_clk) begin
    if (en) begin
      s2_meta    <= s1_meta;
      s2_i256    <= times256(s1_i);
      s2_i247    <= times247(s1_i);
      s2_i181    <= times181(s1_i);
      s2_i66     <= times66(s1_i);
      s2_q256    <= times256(s1_q);
      s2_q247    <= times247(s1_q);
      s2_q181    <= times181(s1_q);
      s2_q66     <= times66(s1_q);
      s2_i_inner <= PROD_W'(s1_i) * PROD_W'(signed'({1'b0, s1_r1c}));
      s2_q_inner <= PROD_W'(s1_q) * PROD_W'(signed'({1'b0, s1_r1c}));
      s2_r1sq    <= s1_r1sq;
    end
  end

  // stage 3: metric of every label
  always_comb begin
    for (int label = 0; label < N_POINTS; label++) metric[label] = METRIC_NONE;
    case (s2_meta.modulation)
      MOD_8PSK: begin
        metric[0] = point_metric(s2_i256, 1'b0, '0, 1'b0, 17'd65536);
        metric[1] = point_metric(s2_i181, 1'b0, s2_q181, 1'b0, 17'd65536);
        metric[3] = point_metric('0, 1'b0, s2_q256, 1'b0, 17'd65536);
        metric[2] = point_metric(s2_i181, 1'b1, s2_q181, 1'b0, 17'd65536);
        metric[6] = point_metric(s2_i256, 1'b1, '0, 1'b0, 17'd65536);
        metric[7] = point_metric(s2_i181, 1'b1, s2_q181, 1'b1, 17'd65536);
        metric[5] = point_metric('0, 1'b0, s2_q256, 1'b1, 17'd65536);
        metric[4] = point_metric(s2_i181, 1'b0, s2_q181, 1'b1, 17'd65536);
      end
      MOD_16APSK: begin
        for (int label = 0; label < N_POINTS; label++) begin
          case (label >> 2)
            0: metric[label] = point_metric(s2_i181, label[0], s2_q181, label[1], 17'd65536);
            1: metric[label] = point_metric(s2_i247, label[0], s2_q66, label[1], 17'd65536);
            2: metric[label] = point_metric(s2_i66, label[0], s2_q247, label[1], 17'd65536);
            default:
            metric[label] = point_metric(s2_i_inner, label[0], s2_q_inner, label[1], s2_r1sq);
          endcase
        end
      end
      default: begin
        for (int label = 0; label < 4; label++) begin
          metric[label] = point_metric(s2_i181, label[0], s2_q181, label[1], 17'd65536);
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (en) begin
      s3_meta   <= s2_meta;
      s3_metric <= metric;
    end
  end

  // stage 4: maxima over four labels of each bit value
  function automatic int label_of(input int bit_idx, input int value, input int n);
    return ((n >> bit_idx) << (bit_idx + 1)) | (value << bit_idx) | (n & ((1 << bit_idx) - 1));
  endfunction

  always_comb begin
    for (int bit_idx = 0; bit_idx < N_BITS; bit_idx++) begin
      for (int value = 0; value < 2; value++) begin
        for (int half = 0; half < 2; half++) begin
          part_max[bit_idx*4+value*2+half] = max2(
            max2(
              s3_metric[label_of(
                bit_idx, value, half*4
              )],
              s3_metric[label_of(
                bit_idx, value, half*4+1)]
            ),
            max2(
              s3_metric[label_of(
                bit_idx, value, half*4+2
              )],
              s3_metric[label_of(
                bit_idx, value, half*4+3)])
          );
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (en) begin
      s4_meta <= s3_meta;
      s4_max  <= part_max;
    end
  end

  // stage 5: max-log difference, positive favours bit 0
  always_ff @(posedge i_clk) begin
    if (en) begin
      s5_meta  <= s4_meta;
      s5_recip <= NOISE_RECIP[s4_meta.noise_mant];
      for (int bit_idx = 0; bit_idx < N_BITS; bit_idx++) begin
        s5_diff[bit_idx] <= DIFF_W'(max2(s4_max[bit_idx*4], s4_max[bit_idx*4+1])) -
            DIFF_W'(max2(s4_max[bit_idx*4+2], s4_max[bit_idx*4+3]));
      end
    end
  end

  // stage 6: noise scaling
  always_ff @(posedge i_clk) begin
    if (en) begin
      s6_meta <= s5_meta;
      for (int bit_idx = 0; bit_idx < N_BITS; bit_idx++) begin
        s6_scaled[bit_idx] <= SCALED_W'(s5_diff[bit_idx]) * SCALED_W'(signed'({1'b0, s5_recip}));
      end
    end
  end

  // stage 7: rounding and saturation
  always_ff @(posedge i_clk) begin
    if (en) begin
      s7_beat.valid  <= 1'b1;
      s7_beat.first  <= s6_meta.first;
      s7_beat.last   <= s6_meta.last;
      s7_beat.job    <= s6_meta.job;
      s7_beat.code   <= s6_meta.code;
      s7_beat.n_bits <= s6_meta.n_bits;
      for (int bit_idx = 0; bit_idx < N_BITS; bit_idx++) begin
        s7_beat.llr[bit_idx] <= (bit_idx < int'(s6_meta.n_bits)) ?
            round_llr(s6_scaled[bit_idx], s6_meta.noise_shift) : '0;
      end
    end
  end

  always_comb begin
    o_llr       = s7_beat;
    o_llr.valid = valid_r[N_STAGES-1];
  end

  logic unused_cfg;
  assign unused_cfg = ^{i_cfg, s6_meta.modulation, s6_meta.noise_mant};

  assign o_prot = '{tmr_err: valid_err, sbe: 1'b0, dbe: 1'b0, fatal: 1'b0};

`ifndef SYNTHESIS
  a_sym_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sym.valid && !o_sym_ready |=> i_sym.valid);
  a_llr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_llr.valid && !i_llr_ready |=> o_llr.valid && $stable(
      o_llr
  ));
  a_llr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_llr.valid |-> (o_llr.n_bits >= 3'd2) && (o_llr.n_bits <= 3'd4));
`endif

endmodule
