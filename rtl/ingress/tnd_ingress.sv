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
    output logic                         o_ccfg_re,
    output logic         [CARRIER_W-1:0] o_ccfg_raddr,
    input  carrier_cfg_t                 i_ccfg_rdata,
    input  logic                         i_ccfg_dbe,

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
  localparam int IDLE_W = 8;
  localparam int INIT_W = CARRIER_W + 1;
  localparam int ST_LAST = FE_ST_WRITE;
  localparam int HISTORY = MIN_SPACING - 1;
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
  localparam int CHECK_W = secded_check_w(CTX_W);
  localparam int RAM_W = CTX_W + CHECK_W;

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
  assign unused_cfg = ^{i_cfg, i_axis_tdata[31:28], i_axis_tdata[15:12], i_det};

  // initialization

  logic [INIT_W-1:0] init_count;
  logic              init_done;
  logic [       7:0] tmr_err;

  assign init_done = init_count[INIT_W-1];

  tnd_tmr_reg #(
      .WIDTH(INIT_W)
  ) u_init_count_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (!init_done),
      .i_d    (init_count + INIT_W'(1)),
      .o_q    (init_count),
      .o_err  (tmr_err[0])
  );

  // beats and scrub tokens

  logic                        beat_take;
  logic                        launch;
  logic        [CARRIER_W-1:0] scrub_ptr;
  logic        [   IDLE_W-1:0] idle_count;
  logic        [   IDLE_W-1:0] idle_count_nxt;
  logic                        sweep_go;
  logic                        sweep_busy;
  logic        [CARRIER_W-1:0] sweep_ptr;
  logic        [  CARRIER_W:0] sweep_left;

  // every carrier gets one token after each tick, so a carrier disabled by the switch
  // closes its capture without waiting for the scrub walk
  logic                        s0_valid_r;
  logic                        s0_token_r;
  logic        [CARRIER_W-1:0] s0_carrier_r;
  logic signed [     IN_W-1:0] s0_i_r;
  logic signed [     IN_W-1:0] s0_q_r;
  logic                        s0_enter;
  logic        [    ST_LAST:1] valid_r;
  fe_entry_t                   entry_r        [1:ST_LAST];

  always_comb begin
    sweep_busy = s0_enter && (s0_carrier_r == sweep_ptr);
    for (int s = 1; s < HISTORY; s++) begin
      if (valid_r[s] && (entry_r[s].carrier == sweep_ptr)) sweep_busy = 1'b1;
    end
  end

  assign beat_take = i_axis_tvalid && i_enable && init_done;
  assign sweep_go = !beat_take && i_enable && init_done && (sweep_left != '0) && !sweep_busy;
  assign launch    = !beat_take && !sweep_go && i_enable && init_done && i_cfg.scrub_enable
                  && (idle_count >= i_cfg.scrub_interval);

  tnd_tmr_reg #(
      .WIDTH(CARRIER_W)
  ) u_sweep_ptr_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_tick || sweep_go),
      .i_d    (i_tick ? '0 : sweep_ptr + CARRIER_W'(1)),
      .o_q    (sweep_ptr),
      .o_err  (tmr_err[5])
  );

  tnd_tmr_reg #(
      .WIDTH(CARRIER_W + 1)
  ) u_sweep_left_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_tick || sweep_go),
      .i_d    (i_tick ? (CARRIER_W + 1)'(N_CARRIERS) : sweep_left - 1'b1),
      .o_q    (sweep_left),
      .o_err  (tmr_err[6])
  );

  always_comb begin
    idle_count_nxt = idle_count;
    if (!i_enable || !i_cfg.scrub_enable || launch) begin
      idle_count_nxt = '0;
    end else if (!beat_take && idle_count != '1) begin
      idle_count_nxt = idle_count + IDLE_W'(1);
    end
  end

  tnd_tmr_reg #(
      .WIDTH(CARRIER_W)
  ) u_scrub_ptr_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (launch),
      .i_d    (scrub_ptr + CARRIER_W'(1)),
      .o_q    (scrub_ptr),
      .o_err  (tmr_err[1])
  );

  tnd_tmr_reg #(
      .WIDTH(IDLE_W)
  ) u_idle_count_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (idle_count_nxt),
      .o_q    (idle_count),
      .o_err  (tmr_err[2])
  );

  assign o_ccfg_re    = beat_take || sweep_go || launch;
  assign o_ccfg_raddr = beat_take ? i_axis_tuser : (sweep_go ? sweep_ptr : scrub_ptr);

  // stage 0: candidate meets its configuration and the history

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
    end else begin
      s0_valid_r <= beat_take || sweep_go || launch;
    end
  end

  always_ff @(posedge i_clk) begin
    s0_token_r   <= !beat_take;
    s0_carrier_r <= o_ccfg_raddr;
    s0_i_r       <= beat_take ? $signed(i_axis_tdata[IN_W-1:0]) : '0;
    s0_q_r       <= beat_take ? $signed(i_axis_tdata[16+IN_W-1:16]) : '0;
  end

  carrier_cfg_t                  s1_ccfg_r;
  logic                          s1_ccfg_dbe_r;

  logic                          busy_sample;
  logic                          busy_any;
  logic                          s0_sample;
  logic                          s0_lost;
  logic         [N_CARRIERS-1:0] lost_nxt;
  logic         [N_CARRIERS-1:0] lost_r;

  always_comb begin
    busy_sample = 1'b0;
    busy_any    = 1'b0;
    for (int s = 1; s <= HISTORY; s++) begin
      if (valid_r[s] && entry_r[s].carrier == s0_carrier_r) begin
        busy_any = 1'b1;
        if (!entry_r[s].token) busy_sample = 1'b1;
      end
    end
  end

  // a configuration read with a double-bit error turns the entry into a token with a
  // zero configuration, which closes the carrier's capture; a carrier whose token
  // cannot enter yet keeps the error for its next entry
  assign s0_lost   = s0_valid_r && (i_ccfg_dbe || lost_r[s0_carrier_r]);
  assign s0_sample = s0_valid_r && !s0_token_r && !s0_lost;
  assign s0_enter  = s0_sample ? (i_ccfg_rdata.enable && !busy_sample) : (s0_valid_r && !busy_any);

  always_comb begin
    lost_nxt = lost_r;
    if (s0_lost) lost_nxt[s0_carrier_r] = !s0_enter;
  end

  tnd_tmr_reg #(
      .WIDTH(N_CARRIERS)
  ) u_lost_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (lost_nxt),
      .o_q    (lost_r),
      .o_err  (tmr_err[7])
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[ST_LAST-1:1], s0_enter};
    end
  end

  always_ff @(posedge i_clk) begin
    entry_r[1].valid   <= s0_enter;
    entry_r[1].token   <= s0_token_r || s0_lost;
    entry_r[1].carrier <= s0_carrier_r;
    entry_r[1].i       <= s0_i_r;
    entry_r[1].q       <= s0_q_r;
    s1_ccfg_r          <= s0_lost ? '0 : i_ccfg_rdata;
    s1_ccfg_dbe_r      <= s0_lost;
    for (int s = 2; s <= ST_LAST; s++) entry_r[s] <= entry_r[s-1];
  end

  always_comb begin
    o_s1_entry       = entry_r[1];
    o_s1_entry.valid = valid_r[1];
  end
  assign o_s1_ccfg     = s1_ccfg_r;
  assign o_s1_ccfg_dbe = s1_ccfg_dbe_r;

  // events

  carrier_evt_t spacing_r;
  fe_evt_t      evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spacing_r <= '0;
      evt_r     <= '0;
    end else begin
      spacing_r.valid   <= s0_sample && i_ccfg_rdata.enable && busy_sample;
      spacing_r.carrier <= s0_carrier_r;
      evt_r.spacing     <= s0_sample && i_ccfg_rdata.enable && busy_sample;
      evt_r.disabled    <= s0_sample && !i_ccfg_rdata.enable;
    end
  end

  assign o_spacing = spacing_r;
  assign o_fe_evt  = evt_r;

  // input power

  logic signed [SQUARE_W-1:0] s1_square_i_r;
  logic signed [SQUARE_W-1:0] s1_square_q_r;
  logic        [SQUARE_W-1:0] s2_power_r;
  logic        [SQUARE_W-1:0] s3_power_r;

  always_ff @(posedge i_clk) begin
    s1_square_i_r <= s0_i_r * s0_i_r;
    s1_square_q_r <= s0_q_r * s0_q_r;
    s2_power_r    <= unsigned'(s1_square_i_r) + unsigned'(s1_square_q_r);
    s3_power_r    <= s2_power_r;
  end

  // context ram

  logic [    RAM_W-1:0] ram_rdata;
  logic [    RAM_W-1:0] ram_wdata;
  logic                 ram_we;
  logic [CARRIER_W-1:0] ram_waddr;
  logic [    CTX_W-1:0] read_data;
  logic                 read_sbe;
  logic                 read_dbe;
  logic [    CTX_W-1:0] write_data;
  logic [  CHECK_W-1:0] write_check;
  ctx_t                 ctx_write;

  tnd_rf2p #(
      .DEPTH(N_CARRIERS),
      .WIDTH(RAM_W),
      .MACRO("fakeregfile_32x46")
  ) u_ctx_ram (
      .i_clk  (i_clk),
      .i_re   (valid_r[1]),
      .i_raddr(entry_r[1].carrier),
      .o_rdata(ram_rdata),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata)
  );

  tnd_secded_dec #(
      .DATA_W(CTX_W)
  ) u_ctx_dec (
      .i_data (ram_rdata[CTX_W-1:0]),
      .i_check(ram_rdata[RAM_W-1:CTX_W]),
      .o_data (read_data),
      .o_sbe  (read_sbe),
      .o_dbe  (read_dbe)
  );

  assign write_data = init_done ? CTX_W'(ctx_write) : CTX_W'(CTX_RESET);

  tnd_secded_enc #(
      .DATA_W(CTX_W)
  ) u_ctx_enc (
      .i_data (write_data),
      .o_check(write_check)
  );

  assign ram_we    = init_done ? valid_r[ST_LAST] : 1'b1;
  assign ram_waddr = init_done ? entry_r[ST_LAST].carrier : init_count[CARRIER_W-1:0];

  // stage 2: correction and power key

  ctx_t             s2_ctx;
  ctx_t             s3_ctx;
  logic [KEY_W-1:0] s3_key_r;

  assign s2_ctx = read_dbe ? CTX_RESET : ctx_t'(read_data);

  // a token writes back the check bits of the word it read, so an upset of its
  // data in flight is caught as a correctable error at the next read
  logic [CHECK_W-1:0] read_check;
  logic [CHECK_W-1:0] carried_check[3:ST_LAST];
  logic               token_write;

  tnd_secded_enc #(
      .DATA_W(CTX_W)
  ) u_read_enc (
      .i_data (CTX_W'(s2_ctx)),
      .o_check(read_check)
  );

  always_ff @(posedge i_clk) begin
    carried_check[3] <= read_check;
    for (int s = 4; s <= ST_LAST; s++) carried_check[s] <= carried_check[s-1];
  end

  assign token_write = init_done && valid_r[ST_LAST] && entry_r[ST_LAST].token;
  assign ram_wdata   = {token_write ? carried_check[ST_LAST] : write_check, write_data};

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

  logic         [    GAIN_W-1:0] s8_gain;
  logic         [    GAIN_W-1:0] s8_base;
  logic         [N_CARRIERS-1:0] det_flag;
  logic         [N_CARRIERS-1:0] det_flag_nxt;
  logic                          s5_det_clear;
  logic                          s8_step_done;
  logic         [   N_NOTCH-1:0] s8_eng_last;
  logic         [  SETTLE_W-1:0] s8_settle;
  carrier_cfg_t                  ccfg_r       [2:3];

  always_ff @(posedge i_clk) begin
    ccfg_r[2] <= s1_ccfg_r;
    ccfg_r[3] <= ccfg_r[2];
  end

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
      .i_s3_target       (ccfg_r[3].agc_target),
      .i_s3_init_gain    (ccfg_r[3].agc_init_gain),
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
      .o_ctl_err         (tmr_err[3])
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
      .o_err  (tmr_err[4])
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
  // nothing enters before initialization
  a_no_entry_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |-> init_done);

  for (genvar s = 2; s <= ST_LAST; s++) begin : g_history
    // two samples of a carrier are at least eight entries apart
    a_spacing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (valid_r[1] && !entry_r[1].token && valid_r[s] && !entry_r[s].token)
        |-> (entry_r[s].carrier != entry_r[1].carrier));

    // a token never follows any entry of its carrier within seven cycles
    a_token_gap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (valid_r[1] && entry_r[1].token && valid_r[s] && (s <= HISTORY + 1))
        |-> (entry_r[s].carrier != entry_r[1].carrier));

    a_valid_align :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[s] == $past(valid_r[s-1]));
  end

  // disabled carriers never enter as samples
  a_enabled_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (valid_r[1] && !entry_r[1].token) |-> o_s1_ccfg.enable);

  a_event_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_fe_evt.spacing && o_fe_evt.disabled));

  a_no_write_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done |-> !valid_r[ST_LAST]);
`endif

endmodule
