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

    // lane state
    input logic   [LANE_W-1:0]               i_slot,
    input logic   [ LANES-1:0][2*WORD_W-1:0] i_ring,
    input logic   [ LANES-1:0][   POS_W-1:0] i_pos,
    input logic   [ LANES-1:0][SAMPLE_W-1:0] i_ent_limit,
    input logic   [ LANES-1:0][   LEN_W-1:0] i_k,
    input logic   [ LANES-1:0][   LEN_W-1:0] i_n_symbols,
    input logic   [ LANES-1:0][OFFSET_W-1:0] i_offset,
    input entry_t [ LANES-1:0]               i_prev,
    input logic   [ LANES-1:0][     V_W-1:0] i_v,
    input logic   [ LANES-1:0][ INTEG_W-1:0] i_integ,
    input logic   [ LANES-1:0][   ACC_W-1:0] i_acc,

    // issue
    output logic [POS_W-1:0] o_next_pos,
    output logic             o_issue_last,

    // offset sum, stage 1
    output logic        [LANE_W-1:0] o_acc_lane,
    output logic                     o_acc_window,
    output logic signed [ ACC_W-1:0] o_acc,

    // symbol stage
    output entry_t              o_symbol,
    output logic   [LANE_W-1:0] o_sym_lane,
    output logic   [ LEN_W-1:0] o_sym_k,
    output logic                o_sym_last,

    // loop stage
    output logic        [ LANE_W-1:0] o_loop_lane,
    output logic                      o_loop_last,
    output logic signed [    V_W-1:0] o_v,
    output logic signed [INTEG_W-1:0] o_integ,

    output logic o_tmr_err
);

  localparam int N_ST = ST_LOOP;
  localparam int BLOCK_ENTRIES = 8;
  localparam int BLOCKS = 2 * WORD_ENTRIES / BLOCK_ENTRIES;
  localparam int BLOCK_W = $clog2(BLOCKS);
  localparam int ENTRY_IDX_W = $clog2(BLOCK_ENTRIES);

  // sideband of the stages
  logic [N_ST:1][LANE_W-1:0] st_lane;
  logic [ST_SYMBOL:1][LEN_W-1:0] st_k;
  logic [ST_SYMBOL:1] st_first;
  logic [N_ST:1] st_last;
  logic [N_ST:1] st_window;

  // state of the issuing lane
  logic [POS_W-1:0] issue_pos;
  logic [LEN_W-1:0] issue_k;
  logic [LEN_W-1:0] issue_n;
  logic signed [OFFSET_W-1:0] issue_offset;
  logic signed [V_W-1:0] issue_v;
  logic issue_window;

  assign issue_pos    = i_pos[i_slot];
  assign issue_k      = i_k[i_slot];
  assign issue_n      = i_n_symbols[i_slot];
  assign issue_offset = i_offset[i_slot];
  assign issue_v      = i_v[i_slot];
  assign issue_window = in_window(issue_k, issue_n);

  // next strobe, the loop output of three symbols back
  assign o_next_pos   = issue_pos + POS_W'(STEP) - POS_W'(issue_v);
  assign o_issue_last = (issue_k + 1'b1 == issue_n);

  // displacement from the nominal grid, clamped for the offset sum
  logic signed [DRIFT_W-1:0] drift;
  logic signed [DRIFT_CLAMP_W-1:0] drift_sat;

  always_comb begin
    drift = DRIFT_W'(issue_pos) - DRIFT_W'(nominal_pos(issue_offset)) -
        (DRIFT_W'(issue_k) << (FRAC_W + 1));
    if (drift > DRIFT_W'(2 ** (DRIFT_CLAMP_W - 1) - 1))
      drift_sat = DRIFT_CLAMP_W'(2 ** (DRIFT_CLAMP_W - 1) - 1);
    else if (drift < -DRIFT_W'(2 ** (DRIFT_CLAMP_W - 1)))
      drift_sat = DRIFT_CLAMP_W'(-(2 ** (DRIFT_CLAMP_W - 1)));
    else drift_sat = DRIFT_CLAMP_W'(drift);
  end

  // sample window of the issuing lane: the two blocks of eight entries that hold x[n-2] to x[n+2]
  typedef logic [BLOCKS-1:0][BLOCK_ENTRIES-1:0][2*ENTRY_W-1:0] ring_blocks_t;

  ring_blocks_t                                      win_blocks;
  logic         [                5:0]                win_first;
  logic         [        BLOCK_W-1:0]                win_block;
  logic         [2*BLOCK_ENTRIES-1:0][2*ENTRY_W-1:0] win_pair;
  logic         [       SAMPLE_W-1:0]                win_n;
  entry_t       [                4:0]                win;
  logic signed  [       SAMPLE_W+1:0]                win_idx    [5];
  logic         [      2*ENTRY_W-1:0]                win_entry  [5];

  always_comb begin
    win_blocks = i_ring[i_slot];
    win_n      = issue_pos[POS_W-1:FRAC_W];
    win_first  = 6'(win_n - SAMPLE_W'(2));
    win_block  = win_first[5:ENTRY_IDX_W];
    win_pair   = {win_blocks[win_block+1'b1], win_blocks[win_block]};
    for (int d = 0; d < 5; d++) begin
      win_idx[d]   = (SAMPLE_W + 2)'({2'b0, win_n}) + (SAMPLE_W + 2)'(d - 2);
      win_entry[d] = win_pair[(ENTRY_IDX_W+1)'(win_first[ENTRY_IDX_W-1:0])+(ENTRY_IDX_W+1)'(d)];
      win[d]       = '0;
      if ((win_idx[d] >= 0) && (win_idx[d] < (SAMPLE_W + 2)'({2'b0, i_ent_limit[i_slot]}))) begin
        win[d].i = win_entry[d][SAMPLE_I_LSB+:ENTRY_W];
        win[d].q = win_entry[d][SAMPLE_Q_LSB+:ENTRY_W];
      end
    end
  end

  // stage 1 registers and sideband
  logic signed [      ENTRY_W-1:0] s1_sym_i [4];
  logic signed [      ENTRY_W-1:0] s1_sym_q [4];
  logic signed [      ENTRY_W-1:0] s1_mid_i [4];
  logic signed [      ENTRY_W-1:0] s1_mid_q [4];
  logic        [       FRAC_W-1:0] s1_mu;
  logic signed [DRIFT_CLAMP_W-1:0] s1_drift;

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      for (int d = 0; d < 4; d++) begin
        s1_sym_i[d] <= win[d+1].i;
        s1_sym_q[d] <= win[d+1].q;
        s1_mid_i[d] <= win[d].i;
        s1_mid_q[d] <= win[d].q;
      end
      s1_mu        <= issue_pos[FRAC_W-1:0];
      s1_drift     <= drift_sat;
      st_lane[1]   <= i_slot;
      st_k[1]      <= issue_k;
      st_first[1]  <= (issue_k == '0);
      st_last[1]   <= o_issue_last;
      st_window[1] <= issue_window;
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

  // offset sum over the window, written back to the lane in stage 1
  assign o_acc_lane   = st_lane[1];
  assign o_acc_window = st_window[1];
  assign o_acc        = signed'(i_acc[st_lane[1]]) + ACC_W'(s1_drift);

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
  assign err_set      = set_r[st_lane[N_ST-1]];
  assign err_kp_shift = st_window[N_ST-1] ? err_set.kp2_shift : err_set.kp_shift;
  assign err_ki_shift = st_window[N_ST-1] ? err_set.ki2_shift : err_set.ki_shift;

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
  logic        [            3:0] err_kp_r;
  logic signed [GAIN_PROD_W-1:0] half_p;

  assign half_p = GAIN_PROD_W'(1) <<< (GAIN_SHIFT - 1 + int'(err_kp_shift));

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      err_p_r  <= GAIN_PROD_W'(error) * signed'({1'b0, err_set.gain}) + half_p;
      err_i_r  <= shift_round(error, err_ki_shift);
      err_kp_r <= err_kp_shift;
    end
  end

  // loop filter of the lane in the loop stage
  logic signed [GAIN_PROD_W-1:0] prop_shifted;
  logic signed [     PROP_W-1:0] err_p;
  logic signed [    INTEG_W-1:0] integ;
  logic signed [     PROP_W+1:0] v_sum;
  logic signed [      ERR_W+1:0] i_sum;

  assign prop_shifted = err_p_r >>> (GAIN_SHIFT + int'(err_kp_r));
  assign err_p        = prop_shifted[PROP_W-1:0];
  assign integ        = i_integ[st_lane[N_ST]];

  always_comb begin
    v_sum = (PROP_W + 2)'(err_p) + (PROP_W + 2)'(integ);
    i_sum = (ERR_W + 2)'(err_i_r) + (ERR_W + 2)'(integ);
    if (v_sum > (PROP_W + 2)'(V_MAX)) o_v = V_W'(V_MAX);
    else if (v_sum < -(PROP_W + 2)'(V_MAX)) o_v = -V_W'(V_MAX);
    else o_v = V_W'(v_sum);
    if (i_sum > (ERR_W + 2)'(V_MAX - 1)) o_integ = INTEG_W'(V_MAX - 1);
    else if (i_sum < -(ERR_W + 2)'(V_MAX)) o_integ = -INTEG_W'(V_MAX);
    else o_integ = INTEG_W'(i_sum);
  end

  assign o_loop_lane = st_lane[N_ST];
  assign o_loop_last = st_last[N_ST];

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
