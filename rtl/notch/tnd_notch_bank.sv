module tnd_notch_bank
  import tnd_pkg::*;
  import tnd_notch_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    input  fe_entry_t                                     i_s1_entry,
    input  carrier_cfg_t                                  i_s1_ccfg,
    input  logic          [       15:0]                   i_s3_in_power,
    input  logic                                          i_s4_capture_open,
    output logic                                          o_s3_ctx_dbe,
    output fe_notch_out_t                                 o_s5_notch,
    output notch_state_t  [N_NOTCH-1:0]                   o_s7_state,
    output logic          [N_NOTCH-1:0][NOTCH_FRAC_W-1:0] o_s7_frac,

    output prot_evt_t o_prot,
    output logic      o_init_done
);

  localparam int ST_LAST = FE_ST_WRITE;

  // only the notch fields of the global configuration and the carrier's are used
  logic unused_cfg;
  assign unused_cfg = ^{i_cfg, i_s1_ccfg};

  // entry delay line; valid, token and carrier steer the context write and the settings steer
  // the filters, so both are voted at every stage, and the sample travels in one copy
  localparam int SET_LAST = 6;

  typedef struct packed {
    logic                 token;
    logic [CARRIER_W-1:0] carrier;
  } visit_t;

  typedef struct packed {
    logic [3:0]                mu_shift;
    logic [N_NOTCH*KSEL_W-1:0] notch_ksel;
    logic [N_NOTCH-1:0]        notch_enable;
  } setting_t;

  logic        [ ST_LAST:2] valid_r;
  logic                     valid_err;
  visit_t      [ ST_LAST:2] visit_d;
  visit_t      [ ST_LAST:2] visit;
  logic        [ ST_LAST:2] visit_err;
  setting_t    [SET_LAST:2] setting_d;
  setting_t    [SET_LAST:2] setting;
  logic        [SET_LAST:2] setting_err;
  logic signed [  IN_W-1:0] sample_i_r  [2:4];
  logic signed [  IN_W-1:0] sample_q_r  [2:4];

  assign visit_d[2] = '{token: i_s1_entry.token, carrier: i_s1_entry.carrier};
  assign setting_d[2] = '{
          mu_shift: i_s1_ccfg.mu_shift,
          notch_ksel: i_s1_ccfg.notch_ksel,
          notch_enable: i_s1_ccfg.notch_enable
      };

  tnd_tmr_reg #(
      .WIDTH(ST_LAST - 1)
  ) u_valid_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({valid_r[ST_LAST-1:2], i_s1_entry.valid}),
      .o_q    (valid_r),
      .o_err  (valid_err)
  );

  for (genvar s = 2; s <= ST_LAST; s++) begin : g_visit
    if (s > 2) begin : g_carry
      assign visit_d[s] = visit[s-1];
    end

    tnd_tmr_reg #(
        .WIDTH($bits(visit_t))
    ) u_visit (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (1'b1),
        .i_d    (visit_d[s]),
        .o_q    (visit[s]),
        .o_err  (visit_err[s])
    );
  end

  for (genvar s = 2; s <= SET_LAST; s++) begin : g_setting
    if (s > 2) begin : g_carry
      assign setting_d[s] = setting[s-1];
    end

    tnd_tmr_reg #(
        .WIDTH($bits(setting_t))
    ) u_setting (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (1'b1),
        .i_d    (setting_d[s]),
        .o_q    (setting[s]),
        .o_err  (setting_err[s])
    );
  end

  always_ff @(posedge i_clk) begin
    sample_i_r[2] <= i_s1_entry.i;
    sample_q_r[2] <= i_s1_entry.q;
    for (int s = 3; s <= 4; s++) begin
      sample_i_r[s] <= sample_i_r[s-1];
      sample_q_r[s] <= sample_q_r[s-1];
    end
  end

  function automatic logic is_sample(input logic valid, input logic token);
    return valid && !token;
  endfunction

  // context ram

  logic init_done;
  logic init_err;
  ctx_t s2_ctx;
  logic read_sbe;
  logic read_dbe;
  ctx_t ctx_write;

  tnd_ctx_ram #(
      .DATA_W     (CTX_W),
      .MACRO      ("fakeregfile_32x46"),
      .RESET_VALUE(CTX_RESET)
  ) u_ctx_ram (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_re       (i_s1_entry.valid),
      .i_raddr    (i_s1_entry.carrier),
      .o_s2_data  (s2_ctx),
      .o_s2_sbe   (read_sbe),
      .o_s2_dbe   (read_dbe),
      .i_we       (valid_r[ST_LAST]),
      .i_token    (visit[ST_LAST].token),
      .i_waddr    (visit[ST_LAST].carrier),
      .i_wdata    (ctx_write),
      .o_init_done(init_done),
      .o_tmr_err  (init_err)
  );

  // control fields in flight, three copies voted where they are read
  typedef struct packed {
    logic                           engage_new;
    logic [N_NOTCH-1:0]             engaged;
    logic [N_NOTCH-1:0][HOLD_W-1:0] hold;
  } ctl_t;

  localparam int CTL_W = $bits(ctl_t);

  function automatic ctl_t vote(input ctl_t a, input ctl_t b, input ctl_t c);
    return (a & b) | (b & c) | (a & c);
  endfunction

  ctl_t             ctl_d   [        3] [3:ST_LAST];
  ctl_t             ctl_q   [        3] [3:ST_LAST];
  ctl_t             s2_ctl;
  ctl_t             s6_ctl;
  ctl_t             ctl_vote[3:ST_LAST];
  logic [ST_LAST:3] ctl_err;

  // every stage is voted, so an upset shows for one cycle only

  assign s2_ctl.engage_new = s2_ctx.engage_new;
  assign s2_ctl.engaged    = {s2_ctx.second.engaged, s2_ctx.first.engaged};
  assign s2_ctl.hold       = {s2_ctx.second.hold, s2_ctx.first.hold};

  for (genvar c = 0; c < 3; c++) begin : g_ctl_copy
    for (genvar s = 3; s <= ST_LAST; s++) begin : g_ctl_stage
      if (s == 3) begin : g_first
        assign ctl_d[c][s] = s2_ctl;
      end else if (s == 6) begin : g_update
        assign ctl_d[c][s] = is_sample(valid_r[5], visit[5].token) ? s6_ctl : ctl_vote[s-1];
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

  for (genvar s = 3; s <= ST_LAST; s++) begin : g_ctl_vote
    assign ctl_vote[s] = vote(ctl_q[0][s], ctl_q[1][s], ctl_q[2][s]);
    assign ctl_err[s]  = (ctl_q[0][s] != ctl_q[1][s]) || (ctl_q[1][s] != ctl_q[2][s]);
  end

  // stage 3: products with the zero, keys, convergence

  logic signed [    Z_W-1:0] s5_zc_new  [N_NOTCH];
  logic signed [    Z_W-1:0] s5_zs_new  [N_NOTCH];

  nctx_t       [N_NOTCH-1:0] s2_notch;
  nctx_t       [N_NOTCH-1:0] s3_notch_r;
  nctx_t                     s3_notch   [N_NOTCH];

  // context in flight: every record from stage 3 to stage 8 is state, in three voted copies
  logic        [        1:0] data_err;

  for (genvar n = 0; n < N_NOTCH; n++) begin : g_s2
    assign s2_notch[n] = unpack_notch(s2_ctx, n);
  end

  tnd_tmr_reg #(
      .WIDTH($bits(s2_notch))
  ) u_pipe_s3 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (s2_notch),
      .o_q    (s3_notch_r),
      .o_err  (data_err[0])
  );

  for (genvar n = 0; n < N_NOTCH; n++) begin : g_s3
    assign s3_notch[n] = s3_notch_r[n];

    // the zero written back, computed from the theta read
    tnd_notch_zero u_zero (
        .i_clk  (i_clk),
        .i_theta(s3_notch[n].theta),
        .o_zc   (s5_zc_new[n]),
        .o_zs   (s5_zs_new[n])
    );
  end

  // stage 4: filter sums, zero refinement, engage tests

  nctx_t       [N_NOTCH-1:0] s4_notch_r;
  logic signed [ PROD_W-1:0] s4_prod_r   [N_NOTCH] [8];
  logic        [        2:0] s4_norm_r   [N_NOTCH];
  logic        [        4:0] s4_step_r   [N_NOTCH];
  logic        [        3:0] s4_pshift_r [N_NOTCH];
  logic                      s4_conv_hi_r[N_NOTCH];
  logic                      s4_conv_lo_r[N_NOTCH];
  logic                      s4_pwr_lo_r [N_NOTCH];
  logic                      s4_pwr_hi_r [N_NOTCH];
  logic signed [ ZAVG_W-1:0] s4_zavg_i_r [N_NOTCH];
  logic signed [ ZAVG_W-1:0] s4_zavg_q_r [N_NOTCH];

  tnd_tmr_reg #(
      .WIDTH($bits(s3_notch_r))
  ) u_pipe_s4 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (s3_notch_r),
      .o_q    (s4_notch_r),
      .o_err  (data_err[1])
  );

  tnd_notch_prep u_prep (
      .i_clk         (i_clk),
      .i_conv_engage (i_cfg.notch_conv_engage),
      .i_conv_release(i_cfg.notch_conv_release),
      .i_pwr_engage  (i_cfg.notch_pwr_engage),
      .i_pwr_release (i_cfg.notch_pwr_release),
      .i_s3_notch    (s3_notch),
      .i_s3_enable   (setting[3].notch_enable[0]),
      .i_mu_shift    (setting[3].mu_shift),
      .i_s3_in_power (i_s3_in_power),
      .o_s4_prod     (s4_prod_r),
      .o_s4_norm     (s4_norm_r),
      .o_s4_step     (s4_step_r),
      .o_s4_pshift   (s4_pshift_r),
      .o_s4_conv_hi  (s4_conv_hi_r),
      .o_s4_conv_lo  (s4_conv_lo_r),
      .o_s4_pwr_lo   (s4_pwr_lo_r),
      .o_s4_pwr_hi   (s4_pwr_hi_r),
      .o_s4_zavg_i   (s4_zavg_i_r),
      .o_s4_zavg_q   (s4_zavg_q_r)
  );

  nctx_t                     s4_notch       [N_NOTCH];
  logic        [N_NOTCH-1:0] s4_enable;
  logic        [N_NOTCH-1:0] s4_engaged;
  logic signed [  SUM_W-1:0] s4_zr_i        [N_NOTCH];
  logic signed [  SUM_W-1:0] s4_zr_q        [N_NOTCH];
  logic signed [  SUM_W-1:0] s4_r_i;
  logic signed [  SUM_W-1:0] s4_r_q;
  logic signed [  SUM_W-1:0] s4_first_i;
  logic signed [  SUM_W-1:0] s4_first_q;
  logic signed [    X_W-1:0] s4_xf_i        [N_NOTCH];
  logic signed [    X_W-1:0] s4_xf_q        [N_NOTCH];
  logic signed [    X_W-1:0] s4_in_i        [N_NOTCH];
  logic signed [    X_W-1:0] s4_in_q        [N_NOTCH];
  logic signed [    X_W-1:0] s4_out_i;
  logic signed [    X_W-1:0] s4_out_q;
  logic                      s4_cond_engage [N_NOTCH];
  logic                      s4_cond_release[N_NOTCH];

  assign s4_enable = setting[4].notch_enable;
  assign s4_r_i    = SUM_W'(sample_i_r[4]) <<< 4;
  assign s4_r_q    = SUM_W'(sample_q_r[4]) <<< 4;

  for (genvar n = 0; n < N_NOTCH; n++) begin : g_s4
    assign s4_notch[n]   = s4_notch_r[n];
    assign s4_engaged[n] = ctl_vote[4].engaged[n] && s4_enable[n];
    assign s4_zr_i[n]    = SUM_W'(s4_prod_r[n][0]) - SUM_W'(s4_prod_r[n][1]);
    assign s4_zr_q[n]    = SUM_W'(s4_prod_r[n][2]) + SUM_W'(s4_prod_r[n][3]);
  end

  // each output is one multi-operand sum, so it maps to a carry-save tree
  logic signed [SUM_W-1:0] s4_gated[8];
  logic signed [SUM_W-1:0] s4_second_i;
  logic signed [SUM_W-1:0] s4_second_q;

  for (genvar p = 0; p < 8; p++) begin : g_gate
    assign s4_gated[p] = s4_enable[0] ? SUM_W'(s4_prod_r[0][p]) : '0;
  end

  assign s4_first_i = s4_r_i - SUM_W'(s4_prod_r[0][0]) + SUM_W'(s4_prod_r[0][1])
                    + SUM_W'(s4_prod_r[0][4]) - SUM_W'(s4_prod_r[0][5]);
  assign s4_first_q = s4_r_q - SUM_W'(s4_prod_r[0][2]) - SUM_W'(s4_prod_r[0][3])
                    + SUM_W'(s4_prod_r[0][6]) + SUM_W'(s4_prod_r[0][7]);
  assign s4_second_i = s4_r_i - s4_gated[0] + s4_gated[1] + s4_gated[4] - s4_gated[5]
                     - SUM_W'(s4_prod_r[1][0]) + SUM_W'(s4_prod_r[1][1])
                     + SUM_W'(s4_prod_r[1][4]) - SUM_W'(s4_prod_r[1][5]);
  assign s4_second_q = s4_r_q - s4_gated[2] - s4_gated[3] + s4_gated[6] + s4_gated[7]
                     - SUM_W'(s4_prod_r[1][2]) - SUM_W'(s4_prod_r[1][3])
                     + SUM_W'(s4_prod_r[1][6]) + SUM_W'(s4_prod_r[1][7]);
  assign s4_xf_i[0] = sat_x(s4_first_i);
  assign s4_xf_q[0] = sat_x(s4_first_q);
  assign s4_xf_i[1] = sat_x(s4_second_i);
  assign s4_xf_q[1] = sat_x(s4_second_q);
  assign s4_in_i[0] = X_W'(s4_r_i);
  assign s4_in_q[0] = X_W'(s4_r_q);
  assign s4_in_i[1] = s4_enable[0] ? s4_xf_i[0] : X_W'(s4_r_i);
  assign s4_in_q[1] = s4_enable[0] ? s4_xf_q[0] : X_W'(s4_r_q);

  assign s4_out_i = s4_engaged[1] ? s4_xf_i[1] : s4_engaged[0] ? s4_xf_i[0] : X_W'(s4_r_i);
  assign s4_out_q = s4_engaged[1] ? s4_xf_q[1] : s4_engaged[0] ? s4_xf_q[0] : X_W'(s4_r_q);

  assign s4_cond_engage[0] = s4_conv_hi_r[0] && s4_pwr_lo_r[0];
  assign s4_cond_engage[1] = s4_conv_hi_r[1] && s4_pwr_lo_r[1] && (s4_engaged[0] || !s4_enable[0]);
  assign s4_cond_release[0] = s4_conv_lo_r[0] || s4_pwr_hi_r[0];
  assign s4_cond_release[1] = s4_conv_lo_r[1] || s4_pwr_hi_r[1];

  // stage 5: notch output, gradient and power products, pole state, engage

  nctx_t                       s8_new_r         [N_NOTCH];
  logic          [        3:0] notch_err        [N_NOTCH];
  nctx_t                       s6_new_r         [N_NOTCH];
  nctx_t                       s7_new_r         [N_NOTCH];
  logic          [THETA_W-1:0] s7_theta         [N_NOTCH];
  logic          [  POW_W-1:0] s7_pout          [N_NOTCH];

  fe_notch_out_t               s5_notch_r;
  nctx_t                       s5_new_r         [N_NOTCH];
  logic          [N_NOTCH-1:0] s5_engaged_r;
  logic signed   [    X_W-1:0] s5_xf_i_r        [N_NOTCH];
  logic signed   [    X_W-1:0] s5_xf_q_r        [N_NOTCH];
  logic signed   [    X_W-1:0] s5_in_i_r        [N_NOTCH];
  logic signed   [    X_W-1:0] s5_in_q_r        [N_NOTCH];
  logic signed   [  SUM_W-1:0] s5_zr_i_r        [N_NOTCH];
  logic signed   [  SUM_W-1:0] s5_zr_q_r        [N_NOTCH];
  logic          [        2:0] s5_norm_r        [N_NOTCH];
  logic          [        4:0] s5_step_r        [N_NOTCH];
  logic          [        3:0] s5_pshift_r      [N_NOTCH];
  logic                        s5_cond_engage_r [N_NOTCH];
  logic                        s5_cond_release_r[N_NOTCH];
  logic                        s5_open_r;

  always_ff @(posedge i_clk) begin
    s5_notch_r <= '0;
    if (is_sample(valid_r[4], visit[4].token)) begin
      s5_notch_r.i            <= NOTCH_OUT_W'(s4_out_i >>> 3);
      s5_notch_r.q            <= NOTCH_OUT_W'(s4_out_q >>> 3);
      s5_notch_r.engaged      <= s4_engaged;
      s5_notch_r.engage_event <= ctl_vote[4].engage_new && (|s4_engaged);
    end
    s5_engaged_r <= s4_engaged;
    s5_open_r    <= i_s4_capture_open;
    for (int n = 0; n < N_NOTCH; n++) begin
      s5_xf_i_r[n]         <= s4_xf_i[n];
      s5_xf_q_r[n]         <= s4_xf_q[n];
      s5_in_i_r[n]         <= s4_in_i[n];
      s5_in_q_r[n]         <= s4_in_q[n];
      s5_zr_i_r[n]         <= s4_zr_i[n];
      s5_zr_q_r[n]         <= s4_zr_q[n];
      s5_norm_r[n]         <= s4_norm_r[n];
      s5_step_r[n]         <= s4_step_r[n];
      s5_pshift_r[n]       <= s4_pshift_r[n];
      s5_cond_engage_r[n]  <= s4_cond_engage[n];
      s5_cond_release_r[n] <= s4_cond_release[n];
    end
  end

  assign o_s5_notch = s5_notch_r;

  logic        [N_NOTCH-1:0] s5_enable;
  logic signed [    X_W-1:0] s5_kx_i   [N_NOTCH];
  logic signed [    X_W-1:0] s5_kx_q   [N_NOTCH];

  assign s5_enable = setting[5].notch_enable;

  for (genvar n = 0; n < N_NOTCH; n++) begin : g_s5
    logic [1:0] ksel;
    logic [2:0] pole_shift;

    tnd_notch_adapt u_adapt (
        .i_clk     (i_clk),
        .i_s5_in_i (s5_in_i_r[n]),
        .i_s5_in_q (s5_in_q_r[n]),
        .i_s5_zr_i (s5_zr_i_r[n]),
        .i_s5_zr_q (s5_zr_q_r[n]),
        .i_s5_norm (s5_norm_r[n]),
        .i_s5_step (s5_step_r[n]),
        .i_s7_theta(s7_new_r[n].theta),
        .o_s7_theta(s7_theta[n])
    );

    tnd_notch_power u_power (
        .i_clk     (i_clk),
        .i_s5_xf_i (s5_xf_i_r[n]),
        .i_s5_xf_q (s5_xf_q_r[n]),
        .i_s5_shift(s5_pshift_r[n]),
        .i_s6_pout (s6_new_r[n].pout),
        .i_s7_pout (s7_new_r[n].pout),
        .o_s7_pout (s7_pout[n])
    );

    assign ksel = setting[5].notch_ksel[2*n+:2];
    assign pole_shift = 3'(ksel) + 3'd2;
    assign s5_kx_i[n] = s5_xf_i_r[n] - (s5_xf_i_r[n] >>> pole_shift);
    assign s5_kx_q[n] = s5_xf_q_r[n] - (s5_xf_q_r[n] >>> pole_shift);
  end

  tnd_notch_engage u_engage (
      .i_enable      (s5_enable),
      .i_hold_cfg    (i_cfg.notch_hold),
      .i_engaged     (ctl_vote[5].engaged),
      .i_hold        (ctl_vote[5].hold),
      .i_cond_engage (s5_cond_engage_r),
      .i_cond_release(s5_cond_release_r),
      .i_capture_open(s5_open_r),
      .o_engaged     (s6_ctl.engaged),
      .o_hold        (s6_ctl.hold),
      .o_engage_new  (s6_ctl.engage_new)
  );

  // stage 6: gradient shift, output power difference, notch state

  logic [N_NOTCH-1:0] s6_engaged_r;

  always_ff @(posedge i_clk) begin
    s6_engaged_r <= s5_engaged_r;
  end

  // new notch fields, written into the records as they are computed
  nctx_t s5_new_d[N_NOTCH];
  nctx_t s6_new_d[N_NOTCH];
  nctx_t s8_new_d[N_NOTCH];

  always_comb begin
    for (int n = 0; n < N_NOTCH; n++) begin
      s5_new_d[n] = s4_notch[n];
      s6_new_d[n] = s5_new_r[n];
      s8_new_d[n] = s7_new_r[n];
      if (is_sample(valid_r[4], visit[4].token)) begin
        s5_new_d[n].zavg_i = s4_zavg_i_r[n];
        s5_new_d[n].zavg_q = s4_zavg_q_r[n];
      end
      if (is_sample(valid_r[5], visit[5].token)) begin
        s6_new_d[n].zc   = s5_zc_new[n];
        s6_new_d[n].zs   = s5_zs_new[n];
        s6_new_d[n].kx_i = s5_kx_i[n];
        s6_new_d[n].kx_q = s5_kx_q[n];
        s6_new_d[n].rp_i = (n == 0) ? X_W'(s5_in_i_r[0]) : s5_in_i_r[1];
        s6_new_d[n].rp_q = (n == 0) ? X_W'(s5_in_q_r[0]) : s5_in_q_r[1];
      end
      if (is_sample(valid_r[7], visit[7].token)) begin
        s8_new_d[n].theta = s7_theta[n];
        s8_new_d[n].pout  = s7_pout[n];
      end
    end
  end

  for (genvar n = 0; n < N_NOTCH; n++) begin : g_pipe_notch
    tnd_tmr_reg #(
        .WIDTH($bits(nctx_t))
    ) u_pipe_s5 (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (1'b1),
        .i_d    (s5_new_d[n]),
        .o_q    (s5_new_r[n]),
        .o_err  (notch_err[n][0])
    );

    tnd_tmr_reg #(
        .WIDTH($bits(nctx_t))
    ) u_pipe_s6 (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (1'b1),
        .i_d    (s6_new_d[n]),
        .o_q    (s6_new_r[n]),
        .o_err  (notch_err[n][1])
    );

    tnd_tmr_reg #(
        .WIDTH($bits(nctx_t))
    ) u_pipe_s7 (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (1'b1),
        .i_d    (s6_new_r[n]),
        .o_q    (s7_new_r[n]),
        .o_err  (notch_err[n][2])
    );

    tnd_tmr_reg #(
        .WIDTH($bits(nctx_t))
    ) u_pipe_s8 (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (1'b1),
        .i_d    (s8_new_d[n]),
        .o_q    (s8_new_r[n]),
        .o_err  (notch_err[n][3])
    );
  end

  // stage 7: theta and output power

  notch_state_t [N_NOTCH-1:0] s7_state_r;
  logic [N_NOTCH-1:0][NOTCH_FRAC_W-1:0] s7_frac_r;

  always_ff @(posedge i_clk) begin
    s7_state_r <= '0;
    s7_frac_r  <= '0;
    for (int n = 0; n < N_NOTCH; n++) begin
      if (is_sample(valid_r[6], visit[6].token)) begin
        s7_state_r[n].engaged <= s6_engaged_r[n];
        s7_state_r[n].ksel    <= setting[6].notch_ksel[2*n+:2];
        s7_state_r[n].bin     <= s6_new_r[n].theta[THETA_W-1-:NOTCH_BIN_W];
        s7_frac_r[n]          <= s6_new_r[n].theta[THETA_W-NOTCH_BIN_W-1-:NOTCH_FRAC_W];
      end
    end
  end

  assign o_s7_state = s7_state_r;
  assign o_s7_frac = s7_frac_r;

  // stage 8: write back

  assign ctx_write = pack_ctx(
      s8_new_r[0],
      s8_new_r[1],
      ctl_vote[ST_LAST].engage_new,
      ctl_vote[ST_LAST].engaged,
      ctl_vote[ST_LAST].hold
  );

  // protection events

  prot_evt_t prot_r;
  logic      s3_ctx_dbe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prot_r       <= '0;
      s3_ctx_dbe_r <= 1'b0;
    end else begin
      prot_r.tmr_err <= init_err || valid_err || (|visit_err) || (|setting_err) || (|ctl_err)
                        || (|data_err[1:0]) || (|notch_err[0]) || (|notch_err[1]);
      prot_r.sbe <= valid_r[2] && read_sbe;
      prot_r.dbe <= valid_r[2] && read_dbe;
      prot_r.fatal <= valid_r[2] && read_dbe;
      s3_ctx_dbe_r <= valid_r[2] && read_dbe;
    end
  end

  // the sequencer aborts the carrier's open capture on this flag
  assign o_s3_ctx_dbe = s3_ctx_dbe_r;
  assign o_prot       = prot_r;
  assign o_init_done  = init_done;

`ifndef SYNTHESIS
  // entries only after initialization
  a_no_entry_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s1_entry.valid |-> init_done);

  // a carrier read in stage 1 has no sample of its own in flight
  for (genvar s = 2; s <= ST_LAST; s++) begin : g_hazard
    a_no_pending_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_s1_entry.valid && is_sample(
        valid_r[s], visit[s].token
    )) |-> (visit[s].carrier != i_s1_entry.carrier));
  end

  // delay line keeps its alignment
  for (genvar s = 3; s <= ST_LAST; s++) begin : g_align
    a_valid_align :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[s] == $past(valid_r[s-1]));
  end

  // the zero stays on the unit circle and the pole k z inside it
  for (genvar n = 0; n < N_NOTCH; n++) begin : g_zero
    logic [33:0] radius_new;
    logic [33:0] radius_used;
    logic [45:0] pole;
    logic [ 5:0] pole_k;
    assign radius_new = 34'(s5_zc_new[n] * s5_zc_new[n]) + 34'(s5_zs_new[n] * s5_zs_new[n]);
    assign radius_used = 34'(s3_notch[n].zc * s3_notch[n].zc) + 34'(s3_notch[n].zs * s3_notch[n].zs);
    assign pole_k = 6'd63 - (6'd63 >> (3'd2 + 3'(setting[3].notch_ksel[2*n+:2])));
    assign pole = 46'(radius_used) * 46'(pole_k) * 46'(pole_k);
    a_zero_on_circle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[5] |-> (radius_new > 34'd268_000_000) && (radius_new < 34'd268_700_000));
    a_zero_used :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[3] |-> (radius_used > 34'd268_000_000) && (radius_used < 34'd268_700_000));
    a_pole_inside :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[3] |-> (pole < 46'd268_435_456 * 46'd3969));
  end

  // disabled notches pass and stay unengaged
  a_disabled_unengaged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[5] |-> ((s5_notch_r.engaged & ~setting[5].notch_enable) == '0));

  a_token_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (valid_r[5] && visit[5].token) |-> (s5_notch_r == '0));

  a_no_write_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done |-> !valid_r[ST_LAST]);
`endif

endmodule
