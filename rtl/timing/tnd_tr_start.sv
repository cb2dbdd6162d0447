module tnd_tr_start
  import tnd_pkg::*;
  import tnd_tr_pkg::*;
#(
    parameter int LANES  = N_TR_LANES,
    parameter int LANE_W = $clog2(LANES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init,

    // scrub pacing of the bias table
    input logic       i_scrub_enable,
    input logic [7:0] i_scrub_interval,

    // job intake
    /* verilator lint_off UNUSEDSIGNAL */
    // only valid and the notch snapshot are read here
    input  tr_job_t              i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [ LANES-1:0] i_lane_idle,
    output logic                 o_job_ready,
    output logic                 o_accept,
    output logic    [ LANES-1:0] o_start,
    output logic    [LANE_W-1:0] o_start_lane,

    // bias and gain of the job, six cycles after the take
    output logic        [      LANES-1:0] o_bias_valid,
    output logic signed [ BIAS_SUM_W-1:0] o_bias_sum,
    output logic        [LOOP_GAIN_W-1:0] o_gain,
    output logic                          o_bias_dbe,

    // table bus
    input  tbus_req_t i_tbus,
    output tbus_rsp_t o_tbus_rsp,

    output prot_evt_t o_prot
);

  typedef struct packed {
    logic [START_CYCLES:1]                s;
    logic [LANE_W-1:0]                    lane;
    notch_state_t [N_NOTCH-1:0]           notch;
    logic [N_NOTCH-1:0][NOTCH_FRAC_W-1:0] notch_frac;
    logic signed [EDGE_W-1:0]             lo;
    logic signed [BIAS_DIFF_W-1:0]        diff;
    logic signed [CURVE_W-1:0]            curve;
    logic [NOTCH_FRAC_W-1:0]              frac;
    logic signed [EDGE_W-1:0]             prod_lo;
    logic signed [BIAS_PROD_W-1:0]        prod;
    logic signed [CURVE_PROD_W-1:0]       curve_prod;
    logic signed [BIAS_W-1:0]             bias0;
    logic signed [BIAS_SUM_W-1:0]         bias_sum;
    logic [GAIN_CODE_W-1:0]               code0;
    logic [LOOP_GAIN_W-1:0]               gain;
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

  logic                                       any_idle;
  logic        [     LANE_W-1:0]              idle_lane;
  logic                                       accept;
  logic        [            1:0][        7:0] look_addr;
  logic        [            1:0][TABLE_W-1:0] look_data;
  logic                                       look_sbe;
  logic                                       look_dbe;
  logic                                       look_notch;
  logic signed [BIAS_PROD_W-1:0]              prod;
  logic signed [ BIAS_ACC_W-1:0]              bias_acc;
  logic signed [     EDGE_W-1:0]              edge_lo;
  logic signed [     EDGE_W-1:0]              edge_hi;
  logic signed [    CURVE_W-1:0]              curve;
  logic        [GAIN_CODE_W-1:0]              code;
  logic        [GAIN_CODE_W-1:0]              code1;
  logic        [2*GAIN_CODE_W:0]              gain_full;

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

  // an entry is edge + 2048 x curve, so the curve field carries the edge's sign borrow
  assign edge_lo = signed'(look_data[0][EDGE_W-1:0]);
  assign edge_hi = signed'(look_data[1][EDGE_W-1:0]);
  assign curve   = signed'(look_data[0][BIAS_W-1:EDGE_W] + CURVE_W'(look_data[0][EDGE_W-1]));
  assign code    = look_data[0][TABLE_W-1:BIAS_W];

  // (2f + 1) x diff + 8, by shifts and adds
  always_comb begin
    prod = BIAS_PROD_W'(start_r.diff) + BIAS_PROD_W'(8);
    for (int b = 0; b < NOTCH_FRAC_W; b++)
    if (start_r.frac[b]) prod = prod + (BIAS_PROD_W'(start_r.diff) <<< (b + 1));
  end

  // 2 x curve x (2f + 1)(15 - 2f), by shifts and adds; the weight is symmetric in f
  function automatic logic signed [CURVE_PROD_W-1:0] curve_weight(
      input logic signed [CURVE_W-1:0] value, input logic [NOTCH_FRAC_W-1:0] frac);
    logic signed [CURVE_PROD_W-1:0] c;
    c = CURVE_PROD_W'(value);
    unique case (frac[2] ? ~frac[1:0] : frac[1:0])
      2'd0:    return (c <<< 5) - (c <<< 1);
      2'd1:    return (c <<< 6) + (c <<< 4) - (c <<< 1);
      2'd2:    return (c <<< 7) - (c <<< 4) - (c <<< 1);
      default: return (c <<< 7) - (c <<< 1);
    endcase
  endfunction

  // 16 x (bias so far + edge) + products, one sum ahead of the shift so it maps to a
  // carry-save tree; bias so far is 0 for notch 0
  assign bias_acc = ((start_r.s[5] ? BIAS_ACC_W'(start_r.bias0) : BIAS_ACC_W'(0)) <<< 4)
                  + (BIAS_ACC_W'(start_r.prod_lo) <<< 4) + BIAS_ACC_W'(start_r.prod)
                  + BIAS_ACC_W'(start_r.curve_prod);

  // (32 + g0)(32 + g1) / 32 = 32 + g0 + g1 + g0 g1 / 32, so the product is 8 by 8
  assign code1 = start_r.notch[1].engaged ? code : '0;
  assign gain_full = (2 * GAIN_CODE_W + 1)'(GAIN_UNITY) + (2 * GAIN_CODE_W + 1)'(start_r.code0)
                   + (2 * GAIN_CODE_W + 1)'(code1)
                   + (2 * GAIN_CODE_W + 1)'((start_r.code0 * code1) >> GAIN_SHIFT);

  always_comb begin
    start_nxt   = start_r;
    start_nxt.s = {start_r.s[START_CYCLES-1:1], accept};
    if (accept) begin
      start_nxt.lane       = idle_lane;
      start_nxt.notch      = i_job.snap.notch;
      start_nxt.notch_frac = i_job.snap.notch_frac;
      start_nxt.dbe        = 1'b0;
    end

    // entries of notch 0 arrive in s2, of notch 1 in s3; each notch then takes
    // a cycle for the products and one for the sum
    if (start_r.s[2] || start_r.s[3]) begin
      start_nxt.lo    = edge_lo;
      start_nxt.diff  = BIAS_DIFF_W'(edge_hi) - BIAS_DIFF_W'(edge_lo);
      start_nxt.curve = curve;
      start_nxt.frac  = start_r.notch_frac[start_r.s[3]];
      start_nxt.dbe   = start_r.dbe || look_dbe;
    end
    if (start_r.s[2]) start_nxt.code0 = start_r.notch[0].engaged ? code : '0;
    if (start_r.s[3]) begin
      start_nxt.gain = (gain_full > (2 * GAIN_CODE_W + 1)'(2 ** LOOP_GAIN_W - 1)) ? '1
                     : LOOP_GAIN_W'(gain_full);
    end

    // a released notch contributes zero terms
    if (start_r.s[3] || start_r.s[4]) begin
      start_nxt.prod       = '0;
      start_nxt.curve_prod = '0;
      start_nxt.prod_lo    = '0;
      if (start_r.notch[start_r.s[4]].engaged) begin
        start_nxt.prod       = prod;
        start_nxt.curve_prod = curve_weight(start_r.curve, start_r.frac);
        start_nxt.prod_lo    = start_r.lo;
      end
    end
    if (start_r.s[4]) start_nxt.bias0 = BIAS_W'(bias_acc >>> 4);
    if (start_r.s[5]) start_nxt.bias_sum = BIAS_SUM_W'(bias_acc >>> 4);
  end

  // notch 0 in the cycle after the take, notch 1 in the next
  assign look_notch   = start_r.s[2];
  assign look_addr[0] = {start_r.notch[look_notch].ksel, start_r.notch[look_notch].bin};
  assign look_addr[1] = {start_r.notch[look_notch].ksel, start_r.notch[look_notch].bin + 1'b1};

  assign o_bias_valid = start_r.s[START_CYCLES] ? (LANES'(1) << start_r.lane) : '0;
  assign o_bias_sum   = start_r.bias_sum;
  assign o_gain       = start_r.gain;
  assign o_bias_dbe   = start_r.dbe;

  prot_evt_t table_prot;

  tnd_bias_table #(
      .BIAS_W(TABLE_W)
  ) u_bias_table (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tbus          (i_tbus),
      .o_tbus_rsp      (o_tbus_rsp),
      .i_look          (start_r.s[1] || start_r.s[2]),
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
  assign unused_ok      = ^{look_sbe, look_data[1][TABLE_W-1:EDGE_W]};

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
    start_r.s[START_CYCLES] |-> (start_r.gain >= LOOP_GAIN_W'(GAIN_UNITY)));
`endif

endmodule
