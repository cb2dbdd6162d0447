module tnd_ingress
  import tnd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic i_enable,
    input logic i_tick,

    // channelizer stream, no ready
    input logic                 i_axis_tvalid,
    input logic [         31:0] i_axis_tdata,
    input logic [CARRIER_W-1:0] i_axis_tuser,

    // carrier configuration read, data one cycle after the request
    output logic                          o_ccfg_re,
    output logic         [ CARRIER_W-1:0] o_ccfg_raddr,
    input  carrier_cfg_t                  i_ccfg_rdata,
    input  logic                          i_ccfg_dbe,
    input  logic         [N_CARRIERS-1:0] i_ccfg_enable,
    input  logic         [N_CARRIERS-1:0] i_ccfg_lost,

    // side visits to the sequencer
    input  logic        i_side_ready,
    output side_visit_t o_side,

    // front-end pipeline
    output fe_entry_t                  o_s1_entry,
    output carrier_cfg_t               o_s1_ccfg,
    output logic                       o_s1_ccfg_dbe,
    output logic          [      15:0] o_s3_in_power,
    output logic                       o_s3_ctx_dbe,
    input  fe_notch_out_t              i_s5_notch,
    input  logic                       i_s4_capture_open,
    input  logic                       i_s4_capture_first,
    output entry_t                     o_s7_sample,
    output logic          [GAIN_W-1:0] o_s7_gain,
    input  det_rsp_t                   i_det,

    output carrier_evt_t o_spacing,
    output fe_evt_t      o_fe_evt,
    output prot_evt_t    o_prot,
    output logic         o_init_done
);

  localparam int IN_POW_W = 28;
  localparam int AGC_POW_W = 32;
  localparam int SETTLE_W = 5;
  localparam int KEY_W = 16;
  localparam int ST_LAST = FE_ST_WRITE;
  localparam int SQUARE_W = 2 * IN_W;

  typedef struct packed {
    logic [SETTLE_W-1:0]  settle;
    logic [N_NOTCH-1:0]   eng_last;
    logic                 step_done;
    logic [GAIN_W-1:0]    base;
    logic [GAIN_W-1:0]    gain;
    logic [AGC_POW_W-1:0] agc_pow;
    logic [IN_POW_W-1:0]  in_pow;
  } ctx_t;

  localparam int CTX_W = $bits(ctx_t);

  // the input power starts at full scale and decays to the first samples
  localparam ctx_t CTX_RESET = '{in_pow: '1, default: '0};

  // exponent in bits 15:11, the 11 bits below the leading one in 10:0
  function automatic logic [KEY_W-1:0] power_key(input logic [IN_POW_W-1:0] v);
    logic [          4:0] e;
    logic [IN_POW_W+10:0] norm;
    e = '0;
    for (int b = 0; b < IN_POW_W; b++) begin
      if (v[b]) e = 5'(b);
    end
    norm = {11'd0, v} << (6'd11 + 6'(IN_POW_W - 1) - {1'b0, e});
    norm = norm >> (IN_POW_W - 1);
    return (v == '0) ? '0 : {e, norm[10:0]};
  endfunction

  // only the scrub, notch threshold and agc fields are used
  logic unused_cfg;
  assign unused_cfg = ^{i_cfg, i_det};

  logic      [      5:0] tmr_err;

  // context ram

  logic                  init_done;
  ctx_t                  s2_ctx;
  logic                  read_sbe;
  logic                  read_dbe;
  ctx_t                  ctx_write;
  logic      [ST_LAST:1] valid_r;
  fe_entry_t [ST_LAST:1] entry_r;

  tnd_ctx_ram #(
      .DATA_W     (CTX_W),
      .MACRO      ("fakeregfile_32x46"),
      .RESET_VALUE(CTX_RESET)
  ) u_ctx_ram (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_re       (valid_r[1]),
      .i_raddr    (entry_r[1].carrier),
      .o_s2_data  (s2_ctx),
      .o_s2_sbe   (read_sbe),
      .o_s2_dbe   (read_dbe),
      .i_we       (valid_r[ST_LAST]),
      .i_token    (entry_r[ST_LAST].token),
      .i_waddr    (entry_r[ST_LAST].carrier),
      .i_wdata    (ctx_write),
      .o_init_done(init_done),
      .o_tmr_err  (tmr_err[0])
  );

  // entries, scrub tokens and spacing

  logic signed [IN_W-1:0] s0_i;
  logic signed [IN_W-1:0] s0_q;

  tnd_ingress_admit u_admit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (i_enable),
      .i_tick          (i_tick),
      .i_init_done     (init_done),
      .i_scrub_enable  (i_cfg.scrub_enable),
      .i_scrub_interval(i_cfg.scrub_interval),
      .i_axis_tvalid   (i_axis_tvalid),
      .i_axis_tdata    (i_axis_tdata),
      .i_axis_tuser    (i_axis_tuser),
      .o_ccfg_re       (o_ccfg_re),
      .o_ccfg_raddr    (o_ccfg_raddr),
      .i_ccfg_rdata    (i_ccfg_rdata),
      .i_ccfg_dbe      (i_ccfg_dbe),
      .i_ccfg_enable   (i_ccfg_enable),
      .i_ccfg_lost     (i_ccfg_lost),
      .i_side_ready    (i_side_ready),
      .o_side          (o_side),
      .o_valid         (valid_r),
      .o_entry         (entry_r),
      .o_s0_i          (s0_i),
      .o_s0_q          (s0_q),
      .o_s1_ccfg       (o_s1_ccfg),
      .o_s1_ccfg_dbe   (o_s1_ccfg_dbe),
      .o_spacing       (o_spacing),
      .o_fe_evt        (o_fe_evt),
      .o_tmr_err       (tmr_err[1])
  );

  always_comb begin
    o_s1_entry       = entry_r[1];
    o_s1_entry.valid = valid_r[1];
  end

  // input power

  logic signed [SQUARE_W-1:0] s1_square_i_r;
  logic signed [SQUARE_W-1:0] s1_square_q_r;
  logic        [SQUARE_W-1:0] s2_power_r;
  logic        [SQUARE_W-1:0] s3_power_r;

  always_ff @(posedge i_clk) begin
    s1_square_i_r <= s0_i * s0_i;
    s1_square_q_r <= s0_q * s0_q;
    s2_power_r    <= unsigned'(s1_square_i_r) + unsigned'(s1_square_q_r);
    s3_power_r    <= s2_power_r;
  end

  // stage 2: power key

  ctx_t             s3_ctx;
  logic [KEY_W-1:0] s3_key_r;

  always_ff @(posedge i_clk) begin
    s3_key_r <= power_key(s2_ctx.in_pow);
  end

  assign o_s3_in_power = s3_key_r;

  // context in flight, three copies voted at every stage: the whole row in stage 3, the two
  // estimates after it (the agc keeps its own control fields)
  typedef struct packed {
    logic [AGC_POW_W-1:0] agc_pow;
    logic [IN_POW_W-1:0]  in_pow;
  } pow_t;

  ctx_t                 ctx3_q     [        3];
  pow_t                 pow_d      [4:ST_LAST];
  pow_t                 pow_q      [        3] [4:ST_LAST];
  pow_t                 pow_v      [4:ST_LAST];
  logic [    ST_LAST:3] ctx_diff;
  logic [AGC_POW_W-1:0] s7_agc_pow;

  for (genvar c = 0; c < 3; c++) begin : g_ctx_copy
    tnd_tmr_copy #(
        .WIDTH(CTX_W)
    ) u_pipe_ctx (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (s2_ctx),
        .o_q    (ctx3_q[c])
    );

    for (genvar s = 4; s <= ST_LAST; s++) begin : g_stage
      tnd_tmr_copy #(
          .WIDTH($bits(pow_t))
      ) u_pipe_pow (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_d    (pow_d[s]),
          .o_q    (pow_q[c][s])
      );
    end
  end

  assign s3_ctx    = (ctx3_q[0] & ctx3_q[1]) | (ctx3_q[1] & ctx3_q[2]) | (ctx3_q[0] & ctx3_q[2]);
  assign ctx_diff[3] = (ctx3_q[0] != ctx3_q[1]) || (ctx3_q[1] != ctx3_q[2]);

  for (genvar s = 4; s <= ST_LAST; s++) begin : g_pow_vote
    assign pow_v[s]    = (pow_q[0][s] & pow_q[1][s]) | (pow_q[1][s] & pow_q[2][s])
                       | (pow_q[0][s] & pow_q[2][s]);
    assign ctx_diff[s] = (pow_q[0][s] != pow_q[1][s]) || (pow_q[1][s] != pow_q[2][s]);
  end

  // stage 3 and 4: input power update

  logic signed [IN_POW_W:0] s4_diff_r;
  // the average lies between two non-negative values, so its sign bit is never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [IN_POW_W:0] s4_average;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s4_average = $signed({1'b0, pow_v[4].in_pow}) + (s4_diff_r >>> 5);

  always_ff @(posedge i_clk) begin
    s4_diff_r <= $signed({1'b0, IN_POW_W'(s3_power_r) << 4}) - $signed({1'b0, s3_ctx.in_pow});
  end

  assign pow_d[4] = '{agc_pow: s3_ctx.agc_pow, in_pow: s3_ctx.in_pow};
  assign pow_d[5] = '{
          agc_pow: pow_v[4].agc_pow,
          in_pow: (valid_r[4] && !entry_r[4].token) ? IN_POW_W'(s4_average) : pow_v[4].in_pow
      };
  assign pow_d[6] = pow_v[5];
  assign pow_d[7] = pow_v[6];
  assign pow_d[8] = '{agc_pow: s7_agc_pow, in_pow: pow_v[7].in_pow};

  // agc

  logic [    GAIN_W-1:0] s8_gain;
  logic [    GAIN_W-1:0] s8_base;
  logic [N_CARRIERS-1:0] det_flag;
  logic [N_CARRIERS-1:0] det_flag_nxt;
  logic                  s5_det_clear;
  logic                  s8_step_done;
  logic [   N_NOTCH-1:0] s8_eng_last;
  logic [  SETTLE_W-1:0] s8_settle;

  // the carrier's agc settings, voted like the context they steer
  typedef struct packed {
    logic [GAIN_W-1:0] agc_target;
    logic [GAIN_W-1:0] agc_init_gain;
  } setting_t;

  setting_t s1_setting;
  setting_t s2_setting;
  setting_t s3_setting;

  assign s1_setting = '{agc_target: o_s1_ccfg.agc_target, agc_init_gain: o_s1_ccfg.agc_init_gain};

  tnd_tmr_reg #(
      .WIDTH($bits(setting_t))
  ) u_s2_setting (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (s1_setting),
      .o_q    (s2_setting),
      .o_err  (tmr_err[4])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(setting_t))
  ) u_s3_setting (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (s2_setting),
      .o_q    (s3_setting),
      .o_err  (tmr_err[5])
  );

  tnd_agc #(
      .POW_W   (AGC_POW_W),
      .SETTLE_W(SETTLE_W)
  ) u_agc (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_agc_shift       (i_cfg.agc_shift),
      .i_pwr_engage      (i_cfg.notch_pwr_engage),
      .i_s3_sample       (valid_r[3] && !entry_r[3].token),
      .i_s3_pow          (s3_ctx.agc_pow),
      .i_s6_pow          (pow_v[6].agc_pow),
      .i_s7_pow          (pow_v[7].agc_pow),
      .o_s7_pow          (s7_agc_pow),
      .i_s3_gain         (s3_ctx.gain),
      .i_s3_base         (s3_ctx.base),
      .i_s3_step_done    (s3_ctx.step_done),
      .i_s3_eng_last     (s3_ctx.eng_last),
      .i_s3_settle       (s3_ctx.settle),
      .i_s3_target       (s3_setting.agc_target),
      .i_s3_init_gain    (s3_setting.agc_init_gain),
      .i_s4_capture_open (i_s4_capture_open),
      .i_s4_capture_first(i_s4_capture_first),
      .i_s5_notch        (i_s5_notch),
      .i_s5_det          (det_flag[entry_r[5].carrier]),
      .o_s5_det_clear    (s5_det_clear),
      .o_s7_sample       (o_s7_sample),
      .o_s7_gain         (o_s7_gain),
      .o_s8_gain         (s8_gain),
      .o_s8_base         (s8_base),
      .o_s8_step_done    (s8_step_done),
      .o_s8_eng_last     (s8_eng_last),
      .o_s8_settle       (s8_settle),
      .o_ctl_err         (tmr_err[2])
  );

  // detection flags, a report wins over a clear of its carrier
  always_comb begin
    det_flag_nxt = det_flag;
    if (s5_det_clear) det_flag_nxt[entry_r[5].carrier] = 1'b0;
    if (i_det.valid && i_det.detected) det_flag_nxt[i_det.carrier] = 1'b1;
  end

  tnd_tmr_reg #(
      .WIDTH(N_CARRIERS)
  ) u_det_flag_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (det_flag_nxt),
      .o_q    (det_flag),
      .o_err  (tmr_err[3])
  );

  // stage 8: write back, tokens rewrite what they read

  always_comb begin
    ctx_write.in_pow    = pow_v[ST_LAST].in_pow;
    ctx_write.agc_pow   = pow_v[ST_LAST].agc_pow;
    ctx_write.gain      = s8_gain;
    ctx_write.base      = s8_base;
    ctx_write.step_done = s8_step_done;
    ctx_write.eng_last  = s8_eng_last;
    ctx_write.settle    = s8_settle;
  end

  // protection events

  prot_evt_t prot_r;
  logic      s3_ctx_dbe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prot_r       <= '0;
      s3_ctx_dbe_r <= 1'b0;
    end else begin
      prot_r.tmr_err <= |{tmr_err, ctx_diff};
      prot_r.sbe     <= valid_r[2] && read_sbe;
      prot_r.dbe     <= valid_r[2] && read_dbe;
      prot_r.fatal   <= valid_r[2] && read_dbe;
      s3_ctx_dbe_r   <= valid_r[2] && read_dbe;
    end
  end

  // the sequencer aborts the carrier's open capture on this flag
  assign o_s3_ctx_dbe = s3_ctx_dbe_r;
  assign o_prot       = prot_r;
  assign o_init_done  = init_done;

`ifndef SYNTHESIS
  a_no_write_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done |-> !valid_r[ST_LAST]);

  // a context error is reported for an entry in flight only
  a_dbe_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_s3_ctx_dbe |-> valid_r[3]);
`endif

endmodule
