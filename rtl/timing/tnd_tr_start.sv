module tnd_tr_start
  import tnd_pkg::*;
  import tnd_tr_pkg::*;
  import tnd_tr_delay_pkg::*;
#(
    parameter int LANES       = N_TR_LANES,
    parameter int LANE_W      = $clog2(LANES),
    parameter int TABLE_DEPTH = BIAS_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init,

    // scrub pacing of the bias table
    input logic       i_scrub_enable,
    input logic [7:0] i_scrub_interval,

    // job intake
    /* verilator lint_off UNUSEDSIGNAL */
    // only valid, offsets, length and the notch snapshot are read here
    input  tr_job_t              i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [ LANES-1:0] i_lane_idle,
    output logic                 o_job_ready,
    output logic                 o_accept,
    output logic    [ LANES-1:0] o_start,
    output logic    [LANE_W-1:0] o_start_lane,

    // first strobe, offset sum and gain of the job, six cycles after the take
    output logic        [      LANES-1:0] o_bias_valid,
    output logic        [      POS_W-1:0] o_first_pos,
    output logic signed [      ACC_W-1:0] o_acc_init,
    output logic        [LOOP_GAIN_W-1:0] o_gain,
    output logic                          o_bias_dbe,

    // table bus
    input  tbus_req_t i_tbus,
    output tbus_rsp_t o_tbus_rsp,

    output prot_evt_t o_prot
);

  // control of the start in copies, the bias arithmetic in plain flops
  typedef struct packed {
    logic [START_CYCLES:1]                s;
    logic [LANE_W-1:0]                    lane;
    notch_state_t [N_NOTCH-1:0]           notch;
    logic [N_NOTCH-1:0][NOTCH_FRAC_W-1:0] notch_frac;
    logic signed [OFFSET_W-1:0]           offset;
    logic signed [UW_FRAC_W-1:0]          frac;
    logic [AVG_SHIFT_W-1:0]               avg_m;
    logic                                 dbe;
  } start_t;

  start_t start_nxt, start_r;
  logic start_err;

  tnd_tmr_reg #(
      .WIDTH($bits(start_t))
  ) u_start_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (start_nxt),
      .o_q    (start_r),
      .o_err  (start_err)
  );

  logic                                        any_idle;
  logic        [      LANE_W-1:0]              idle_lane;
  logic                                        accept;
  bias_addr_t  [             1:0]              look_addr;
  logic        [             1:0][TABLE_W-1:0] look_data;
  logic                                        look_sbe;
  logic                                        look_dbe;
  logic        [ GAIN_CODE_W-1:0]              code0;
  logic        [ GAIN_CODE_W-1:0]              code1;
  logic        [ 2*GAIN_CODE_W:0]              gain_full;

  logic        [     POINT_W-1:0]              point         [N_NOTCH];
  logic        [     POINT_W-1:0]              sq_point;
  logic        [     POINT_W-1:0]              prod_point;
  logic        [     POINT_W-1:0]              square;
  logic signed [    COEF_E_W-1:0]              coef_e;
  logic signed [    COEF_L_W-1:0]              coef_l;
  logic signed [    COEF_Q_W-1:0]              coef_q;
  logic        [     POINT_W-1:0]              square_r;
  logic signed [    COEF_E_W-1:0]              coef_e_r;
  logic signed [  LIN_PROD_W-1:0]              lin_prod_r;
  logic signed [   SQ_PROD_W-1:0]              sq_prod_r;
  logic signed [    COEF_E_W-1:0]              coef_e_s3_r;
  logic signed [  TERM_SUM_W-1:0]              term_sum_r;
  logic signed [NOTCH_BIAS_W-1:0]              notch_bias;
  logic signed [NOTCH_BIAS_W-1:0]              notch_bias0_r;
  logic signed [  BIAS_SUM_W-1:0]              bias_sum_r;
  logic        [ LOOP_GAIN_W-1:0]              gain_r;

  // lowest idle lane
  always_comb begin
    idle_lane = '0;
    for (int l = LANES - 1; l >= 0; l--) if (i_lane_idle[l]) idle_lane = LANE_W'(l);
  end

  assign any_idle = |i_lane_idle;
  assign o_job_ready = i_rst_n && i_init && any_idle && (start_r.s == '0);
  assign accept = o_job_ready && i_job.valid;
  assign o_accept = accept;
  assign o_start = accept ? (LANES'(1) << idle_lane) : '0;
  assign o_start_lane = idle_lane;

  always_comb begin
    start_nxt   = start_r;
    start_nxt.s = {start_r.s[START_CYCLES-1:1], accept};
    if (accept) begin
      start_nxt.lane       = idle_lane;
      start_nxt.notch      = i_job.snap.notch;
      start_nxt.notch_frac = i_job.snap.notch_frac;
      start_nxt.offset     = i_job.offset;
      start_nxt.frac       = i_job.frac;
      start_nxt.avg_m      = avg_m(i_job.n_symbols);
      start_nxt.dbe        = 1'b0;
    end
    if (start_r.s[2] || start_r.s[3]) start_nxt.dbe = start_r.dbe || look_dbe;
  end

  // entry of notch 0 read in the cycle after the take, notch 1 in the next
  assign look_addr[0] = bias_addr(start_r.notch[0].ksel, start_r.notch[0].bin);
  assign look_addr[1] = bias_addr(start_r.notch[1].ksel, start_r.notch[1].bin);

  // (32 + g0)(32 + g1) / 32 = 32 + g0 + g1 + g0 g1 / 32, so the product is 8 by 8
  assign code0 = start_r.notch[0].engaged ? look_data[0][TABLE_W-1:GAIN_CODE_LSB] : '0;
  assign code1 = start_r.notch[1].engaged ? look_data[1][TABLE_W-1:GAIN_CODE_LSB] : '0;
  assign gain_full = (2 * GAIN_CODE_W + 1)'(GAIN_UNITY) + (2 * GAIN_CODE_W + 1)'(code0)
                   + (2 * GAIN_CODE_W + 1)'(code1)
                   + (2 * GAIN_CODE_W + 1)'((code0 * code1) >> GAIN_SHIFT);

  // bias of each notch: u = 2f + 1, s = u^2 >> 11, E + ((L u + Q s + 1024) >> 11); one datapath
  // serves both notches, notch 1 a cycle behind notch 0
  assign point[0] = {bias_frac(start_r.notch[0].bin, start_r.notch_frac[0]), 1'b1};
  assign point[1] = {bias_frac(start_r.notch[1].bin, start_r.notch_frac[1]), 1'b1};
  assign sq_point = point[start_r.s[2]];
  assign square = POINT_W'(((2 * POINT_W)'(sq_point) * (2 * POINT_W)'(sq_point)) >> POINT_W);
  assign prod_point = point[start_r.s[3]];
  assign coef_e = signed'(look_data[start_r.s[3]][COEF_E_W-1:0]);
  assign coef_l = signed'(look_data[start_r.s[3]][COEF_Q_LSB-1:COEF_L_LSB]);
  assign coef_q = signed'(look_data[start_r.s[3]][GAIN_CODE_LSB-1:COEF_Q_LSB]);
  assign notch_bias = NOTCH_BIAS_W'(coef_e_s3_r) + NOTCH_BIAS_W'(term_sum_r >>> POINT_W);

  always_ff @(posedge i_clk) begin
    if (start_r.s[1] || start_r.s[2]) square_r <= square;
    if (start_r.s[2] || start_r.s[3]) begin
      coef_e_r   <= coef_e;
      lin_prod_r <= LIN_PROD_W'(coef_l) * LIN_PROD_W'(signed'({1'b0, prod_point}));
      sq_prod_r  <= SQ_PROD_W'(coef_q) * SQ_PROD_W'(signed'({1'b0, square_r}));
    end
    if (start_r.s[3] || start_r.s[4]) begin
      coef_e_s3_r <= coef_e_r;
      term_sum_r  <= TERM_SUM_W'(lin_prod_r) + TERM_SUM_W'(sq_prod_r) + TERM_SUM_W'(2 ** NOTCH_FRAC_W);
    end
    if (start_r.s[4]) notch_bias0_r <= start_r.notch[0].engaged ? notch_bias : '0;
  end

  // uw peak delay of each engaged notch, notch 0 in the cycle after the take and notch 1 in the
  // next; the table holds bins 0 to 31, and bin 63 - b has the delay of bin b
  logic                          delay_sel;
  logic        [NOTCH_BIN_W-1:0] delay_bin;
  logic        [NOTCH_BIN_W-2:0] delay_fold;
  logic signed [    DELAY_W-1:0] delay_entry;
  logic signed [    DELAY_W-1:0] delay0_r;
  logic signed [JOB_DELAY_W-1:0] delay_r;

  assign delay_sel = start_r.s[2];
  assign delay_bin = start_r.notch[delay_sel].bin;
  assign delay_fold = delay_bin[NOTCH_BIN_W-1] ? ~delay_bin[NOTCH_BIN_W-2:0] : delay_bin[NOTCH_BIN_W-2:0];
  assign delay_entry = start_r.notch[delay_sel].engaged
                     ? PEAK_DELAY[{start_r.notch[delay_sel].ksel, delay_fold}] : '0;

  always_ff @(posedge i_clk) begin
    if (start_r.s[1]) delay0_r <= delay_entry;
    if (start_r.s[2]) delay_r <= JOB_DELAY_W'(delay0_r) + JOB_DELAY_W'(delay_entry);
  end

  // job bias in 2^-12 symbol, rounded; gain clamped to its field
  always_ff @(posedge i_clk) begin
    if (start_r.s[3]) begin
      gain_r <= (gain_full > (2 * GAIN_CODE_W + 1)'(2 ** LOOP_GAIN_W - 1)) ? '1 : LOOP_GAIN_W'(gain_full);
    end
    if (start_r.s[5]) begin
      bias_sum_r <= BIAS_SUM_W'((BIAS_SUM_W'(notch_bias0_r)
                              + (start_r.notch[1].engaged ? BIAS_SUM_W'(notch_bias) : BIAS_SUM_W'(0))
                              + BIAS_SUM_W'(2)) >>> 2);
    end
  end

  // the first strobe goes to the uw peak, less the peak delay of the notches, plus twice the job
  // bias where the notched S-curve has its zero, all in 2^-12 sample
  logic signed [START_BIAS_W-1:0] bias_start;
  logic signed [     DRIFT_W-1:0] first_pos;
  logic signed [      BASE_W-1:0] base;

  always_comb begin
    if (bias_sum_r > BIAS_SUM_W'(2 ** (START_BIAS_W - 1) - 1))
      bias_start = START_BIAS_W'(2 ** (START_BIAS_W - 1) - 1);
    else if (bias_sum_r < -BIAS_SUM_W'(2 ** (START_BIAS_W - 1)))
      bias_start = START_BIAS_W'(-(2 ** (START_BIAS_W - 1)));
    else bias_start = START_BIAS_W'(bias_sum_r);
    first_pos = DRIFT_W'(nominal_pos(start_r.offset)) + (DRIFT_W'(bias_start) <<< 1) +
        (DRIFT_W'(start_r.frac) <<< UW_FRAC_SHIFT) - (DRIFT_W'(delay_r) <<< DELAY_SHIFT);
    if (first_pos < 0) first_pos = '0;
    if (first_pos > DRIFT_W'(START_MAX)) first_pos = DRIFT_W'(START_MAX);
  end

  // the offset sum starts from offset x 2048 - B in the scale of the window's sum, so the
  // reported offset is the sum shifted down by m + 1
  assign base         = (BASE_W'(start_r.offset) <<< 11) - BASE_W'(bias_sum_r);

  assign o_bias_valid = start_r.s[START_CYCLES] ? (LANES'(1) << start_r.lane) : '0;
  assign o_first_pos  = POS_W'(first_pos);
  assign o_acc_init   = ACC_W'(base) <<< (start_r.avg_m + 1'b1);
  assign o_gain       = gain_r;
  assign o_bias_dbe   = start_r.dbe;

  prot_evt_t table_prot;

  tnd_bias_table #(
      .BIAS_W(TABLE_W),
      .DEPTH (TABLE_DEPTH),
      .ADDR_W(BIAS_ADDR_W)
  ) u_bias_table (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tbus          (i_tbus),
      .o_tbus_rsp      (o_tbus_rsp),
      .i_look          (start_r.s[1]),
      .i_look_addr     (look_addr),
      .o_look_data     (look_data),
      .o_look_sbe      (look_sbe),
      .o_look_dbe      (look_dbe),
      .i_scrub_enable  (i_scrub_enable),
      .i_scrub_interval(i_scrub_interval),
      .o_prot          (table_prot)
  );

  // the lookup sbe is already among the table's own events
  logic unused_ok;
  assign unused_ok      = look_sbe;

  assign o_prot.tmr_err = table_prot.tmr_err || start_err;
  assign o_prot.sbe     = table_prot.sbe;
  assign o_prot.dbe     = table_prot.dbe;
  assign o_prot.fatal   = table_prot.fatal;

`ifndef SYNTHESIS
  a_accept_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> i_lane_idle[idle_lane]);
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_job_ready);
  a_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(start_r.s));
  a_unity_gain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_r.s[START_CYCLES] |-> (gain_r >= LOOP_GAIN_W'(GAIN_UNITY)));
`endif

endmodule
