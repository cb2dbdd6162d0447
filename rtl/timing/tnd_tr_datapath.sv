module tnd_tr_datapath
  import tnd_pkg::*;
  import tnd_tr_pkg::*;
#(
    parameter int LANES  = N_TR_LANES,
    parameter int LANE_W = $clog2(LANES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_adv,

    // loop settings of each lane's burst
    input logic [      LANES-1:0] i_start,
    input logic [            3:0] i_kp_shift,
    input logic [            3:0] i_ki_shift,
    input logic [            3:0] i_kp2_shift,
    input logic [            3:0] i_ki2_shift,
    input logic [      LANES-1:0] i_bias_valid,
    input logic [LOOP_GAIN_W-1:0] i_gain,

    // issuing lane
    input logic   [LANE_W-1:0]               i_slot,
    input logic   [ LANES-1:0][2*WORD_W-1:0] i_ring,
    input logic   [ LANES-1:0][   POS_W-1:0] i_pos,
    input logic   [ LANES-1:0][SAMPLE_W-1:0] i_ent_limit,
    input logic   [ LANES-1:0][   LEN_W-1:0] i_k,
    input logic   [ LANES-1:0]               i_last,
    input logic   [ LANES-1:0]               i_window,
    input entry_t [ LANES-1:0]               i_prev,

    // symbol stage
    output entry_t              o_symbol,
    output logic   [LANE_W-1:0] o_sym_lane,
    output logic   [ LEN_W-1:0] o_sym_k,
    output logic                o_sym_last,

    // loop stage
    output logic        [LANE_W-1:0] o_loop_lane,
    output logic                     o_loop_last,
    output logic signed [PROP_W-1:0] o_err_p,
    output logic signed [ ERR_W-1:0] o_err_i,

    output logic o_tmr_err
);

  localparam int N_ST = ST_LOOP;

  // sideband of the stages
  logic        [      N_ST:1][LANE_W-1:0] st_lane;
  logic        [ ST_SYMBOL:1][ LEN_W-1:0] st_k;
  logic        [ ST_SYMBOL:1]             st_first;
  logic        [      N_ST:1]             st_last;
  logic        [      N_ST:1]             st_window;

  // sample window of the issuing lane
  logic        [2*WORD_W-1:0]             win_ring;
  logic        [SAMPLE_W-1:0]             win_n;
  entry_t      [         4:0]             win;
  logic signed [SAMPLE_W+1:0]             win_idx   [5];

  always_comb begin
    win_ring = i_ring[i_slot];
    win_n    = i_pos[i_slot][POS_W-1:FRAC_W];
    for (int d = 0; d < 5; d++) begin
      win_idx[d] = (SAMPLE_W + 2)'({2'b0, win_n}) + (SAMPLE_W + 2)'(d - 2);
      win[d] = '0;
      if ((win_idx[d] >= 0) && (win_idx[d] < (SAMPLE_W + 2)'({2'b0, i_ent_limit[i_slot]}))) begin
        win[d].i = win_ring[{win_idx[d][5:0], 4'(SAMPLE_I_LSB)}+:ENTRY_W];
        win[d].q = win_ring[{win_idx[d][5:0], 4'(SAMPLE_Q_LSB)}+:ENTRY_W];
      end
    end
  end

  // stage 1 registers and sideband
  logic signed [ENTRY_W-1:0] s1_sym_i[4];
  logic signed [ENTRY_W-1:0] s1_sym_q[4];
  logic signed [ENTRY_W-1:0] s1_mid_i[4];
  logic signed [ENTRY_W-1:0] s1_mid_q[4];
  logic        [ FRAC_W-1:0] s1_mu;

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      for (int d = 0; d < 4; d++) begin
        s1_sym_i[d] <= win[d+1].i;
        s1_sym_q[d] <= win[d+1].q;
        s1_mid_i[d] <= win[d].i;
        s1_mid_q[d] <= win[d].q;
      end
      s1_mu        <= i_pos[i_slot][FRAC_W-1:0];
      st_lane[1]   <= i_slot;
      st_k[1]      <= i_k[i_slot];
      st_first[1]  <= (i_k[i_slot] == '0);
      st_last[1]   <= i_last[i_slot];
      st_window[1] <= i_window[i_slot];
      for (int s = 2; s <= N_ST; s++) begin
        st_lane[s]   <= st_lane[s-1];
        st_last[s]   <= st_last[s-1];
        st_window[s] <= st_window[s-1];
      end
      for (int s = 2; s <= ST_SYMBOL; s++) begin
        st_k[s]     <= st_k[s-1];
        st_first[s] <= st_first[s-1];
      end
    end
  end

  // interpolation, stages 1 to 8
  entry_t mid;

  tnd_farrow u_farrow_sym_i (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_adv),
      .i_x    (s1_sym_i),
      .i_mu   (s1_mu),
      .o_y    (o_symbol.i)
  );

  tnd_farrow u_farrow_sym_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_adv),
      .i_x    (s1_sym_q),
      .i_mu   (s1_mu),
      .o_y    (o_symbol.q)
  );

  tnd_farrow u_farrow_mid_i (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_adv),
      .i_x    (s1_mid_i),
      .i_mu   (s1_mu),
      .o_y    (mid.i)
  );

  tnd_farrow u_farrow_mid_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_adv),
      .i_x    (s1_mid_q),
      .i_mu   (s1_mu),
      .o_y    (mid.q)
  );

  assign o_sym_lane = st_lane[ST_SYMBOL];
  assign o_sym_k    = st_k[ST_SYMBOL];
  assign o_sym_last = st_last[ST_SYMBOL];

  // timing error, stages 8 to 10
  logic signed [ERR_W-1:0] error;

  tnd_gardner u_gardner (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_en    (i_adv),
      .i_first (st_first[ST_SYMBOL]),
      .i_symbol(o_symbol),
      .i_prev  (i_prev[st_lane[ST_SYMBOL]]),
      .i_mid   (mid),
      .o_error (error)
  );

  // loop shifts and gain of each lane's burst
  typedef struct packed {
    logic [3:0]             kp_shift;
    logic [3:0]             ki_shift;
    logic [3:0]             kp2_shift;
    logic [3:0]             ki2_shift;
    logic [LOOP_GAIN_W-1:0] gain;
  } loop_set_t;

  loop_set_t [LANES-1:0] set_nxt, set_r;
  loop_set_t err_set;
  logic [3:0] err_kp_shift;
  logic [3:0] err_ki_shift;
  logic [3:0] loop_kp_shift;

  always_comb begin
    set_nxt = set_r;
    for (int l = 0; l < LANES; l++) begin
      if (i_start[l]) begin
        set_nxt[l].kp_shift  = i_kp_shift;
        set_nxt[l].ki_shift  = i_ki_shift;
        set_nxt[l].kp2_shift = i_kp2_shift;
        set_nxt[l].ki2_shift = i_ki2_shift;
      end
      if (i_bias_valid[l]) set_nxt[l].gain = i_gain;
    end
  end

  tnd_tmr_reg #(
      .WIDTH(LANES * $bits(loop_set_t))
  ) u_set_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (set_nxt),
      .o_q    (set_r),
      .o_err  (o_tmr_err)
  );

  // the second pair from the first symbol of the averaging window on
  assign err_set = set_r[st_lane[N_ST-1]];
  assign err_kp_shift = st_window[N_ST-1] ? err_set.kp2_shift : err_set.kp_shift;
  assign err_ki_shift = st_window[N_ST-1] ? err_set.ki2_shift : err_set.ki_shift;
  assign loop_kp_shift = st_window[N_ST] ? set_r[st_lane[N_ST]].kp2_shift
                                         : set_r[st_lane[N_ST]].kp_shift;

  // integral shift rounded half up
  function automatic logic signed [ERR_W-1:0] shift_round(input logic signed [ERR_W-1:0] value,
                                                          input logic [3:0] shift);
    logic signed [ERR_W:0] half;
    if (shift == '0) return value;
    half = ((ERR_W + 1)'(value) >>> (shift - 1'b1)) + (ERR_W + 1)'(1);
    return ERR_W'(half >>> 1);
  endfunction

  // proportional product with its rounding half, shifted in the loop stage
  logic signed [GAIN_PROD_W-1:0] err_p_r;
  logic signed [      ERR_W-1:0] err_i_r;
  logic signed [GAIN_PROD_W-1:0] half_p;

  assign half_p = GAIN_PROD_W'(1) <<< (GAIN_SHIFT - 1 + int'(err_kp_shift));

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      err_p_r <= GAIN_PROD_W'(error) * signed'({1'b0, err_set.gain}) + half_p;
      err_i_r <= shift_round(error, err_ki_shift);
    end
  end

  logic signed [GAIN_PROD_W-1:0] prop_shifted;

  assign prop_shifted = err_p_r >>> (GAIN_SHIFT + int'(loop_kp_shift));

  assign o_loop_lane  = st_lane[N_ST];
  assign o_loop_last  = st_last[N_ST];
  assign o_err_p      = prop_shifted[PROP_W-1:0];
  assign o_err_i      = err_i_r;

  // the shift is at least GAIN_SHIFT, so the top bits only repeat the sign
  logic unused_ok;
  assign unused_ok = ^prop_shifted[GAIN_PROD_W-1:PROP_W];

`ifndef SYNTHESIS
  a_one_gain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_bias_valid));
  a_gain_unity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_bias_valid != '0) |-> (i_gain >= LOOP_GAIN_W'(GAIN_UNITY)));
  a_start_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_start & i_bias_valid) == '0);
`endif

endmodule
