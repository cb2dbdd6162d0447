module tnd_uw_cordic
  import tnd_pkg::*;
#(
    parameter int ACC_W    = 22,
    parameter int MAG_W    = 22,
    parameter int ENERGY_W = 23,
    parameter int D_W      = 6
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_start,
    input  logic        [          7:0] i_uw_threshold,
    input  logic        [    JOB_W-1:0] i_job,
    input  logic                        i_gen,
    input  logic        [CARRIER_W-1:0] i_carrier,
    input  logic                        i_sbe,
    input  logic                        i_dbe,
    input  logic        [ ENERGY_W-1:0] i_energy,
    input  logic        [    MAG_W-1:0] i_mag,
    input  logic signed [    ACC_W-1:0] i_re,
    input  logic signed [    ACC_W-1:0] i_im,
    input  logic        [      D_W-1:0] i_d,
    input  logic signed [UW_FRAC_W-1:0] i_frac,
    input  logic                        i_frac_busy,
    input  logic                        i_lost_valid,
    input  logic        [    JOB_W-1:0] i_lost_job,
    input  logic                        i_lost_gen,
    input  logic        [CARRIER_W-1:0] i_lost_carrier,
    input  logic                        i_spill_valid,
    input  logic        [    JOB_W-1:0] i_spill_job,
    input  logic                        i_spill_gen,
    input  logic        [CARRIER_W-1:0] i_spill_carrier,
    input  logic                        i_spill_dbe,
    output logic                        o_spill_taken,
    output det_rsp_t                    o_det,
    output logic                        o_busy,
    output logic                        o_tmr_err
);

  localparam int XY_W = 25;
  localparam int N_ITER = 14;
  localparam int CORDIC_ITER_W = 4;
  localparam int LIMIT_W = ENERGY_W + 8;

  // round(2^16 atan(2^-i) / 2 pi)
  localparam logic [N_ITER-1:0][FREQ_W-1:0] ATAN = {
    16'd1,
    16'd3,
    16'd5,
    16'd10,
    16'd20,
    16'd41,
    16'd81,
    16'd163,
    16'd326,
    16'd651,
    16'd1297,
    16'd2555,
    16'd4836,
    16'd8192
  };

  typedef struct packed {
    logic                     busy;
    logic [CORDIC_ITER_W-1:0] iter;
    logic signed [XY_W-1:0]   x;
    logic signed [XY_W-1:0]   y;
    logic [FREQ_W-1:0]        z;
    logic [MAG_W-1:0]         mag;
    logic [D_W-1:0]           d;
    logic [JOB_W-1:0]         job;
    logic                     gen;
    logic [CARRIER_W-1:0]     carrier;
    logic                     sbe;
    logic                     dbe;
    logic                     silent;
  } state_t;

  state_t state_nxt, state_r;
  det_rsp_t det_nxt, det_r;
  logic        [LIMIT_W-1:0] limit_r;
  logic        [LIMIT_W-1:0] level;
  logic signed [   XY_W-1:0] x_in;
  logic signed [   XY_W-1:0] y_in;
  logic signed [   XY_W-1:0] x_shift;
  logic signed [   XY_W-1:0] y_shift;
  logic        [        2:0] tmr_err;

  assign x_in    = XY_W'(i_re);
  assign y_in    = XY_W'(i_im);
  assign x_shift = state_r.x >>> state_r.iter;
  assign y_shift = state_r.y >>> state_r.iter;
  assign level   = LIMIT_W'({state_r.mag, 8'd0});

  // vectoring iterations, one a cycle
  always_comb begin
    state_nxt = state_r;
    det_nxt = '0;
    o_spill_taken = 1'b0;
    if (i_start) begin
      state_nxt.busy    = 1'b1;
      state_nxt.iter    = '0;
      state_nxt.x       = i_re[ACC_W-1] ? -x_in : x_in;
      state_nxt.y       = i_re[ACC_W-1] ? -y_in : y_in;
      state_nxt.z       = i_re[ACC_W-1] ? 16'h8000 : 16'h0000;
      state_nxt.mag     = i_mag;
      state_nxt.d       = i_d;
      state_nxt.job     = i_job;
      state_nxt.gen     = i_gen;
      state_nxt.carrier = i_carrier;
      state_nxt.sbe     = i_sbe;
      state_nxt.dbe     = i_dbe;
      state_nxt.silent  = (i_energy == '0);
    end else if (state_r.busy) begin
      if (!state_r.y[XY_W-1]) begin
        state_nxt.x = state_r.x + y_shift;
        state_nxt.y = state_r.y - x_shift;
        state_nxt.z = state_r.z + ATAN[state_r.iter];
      end else begin
        state_nxt.x = state_r.x - y_shift;
        state_nxt.y = state_r.y + x_shift;
        state_nxt.z = state_r.z - ATAN[state_r.iter];
      end
      state_nxt.iter = state_r.iter + 1'b1;
      if (state_r.iter == CORDIC_ITER_W'(N_ITER - 1)) begin
        state_nxt.busy      = 1'b0;
        det_nxt.valid       = 1'b1;
        det_nxt.job         = state_r.job;
        det_nxt.gen         = state_r.gen;
        det_nxt.carrier     = state_r.carrier;
        // a window of zero samples meets any threshold, so it is rejected on its own
        det_nxt.detected    = (level >= limit_r) && !state_r.silent;
        det_nxt.offset      = OFFSET_W'(state_r.d) - OFFSET_W'(WINDOW_HALF);
        det_nxt.frac        = i_frac;
        det_nxt.coarse_freq = state_nxt.z;
        det_nxt.sbe         = state_r.sbe;
        det_nxt.dbe         = state_r.dbe;
      end
    end

    // a request whose word is unreadable is answered to its tag, only while the
    // unit is otherwise idle, so results stay in request order
    if (i_lost_valid) begin
      det_nxt.valid   = 1'b1;
      det_nxt.job     = i_lost_job;
      det_nxt.gen     = i_lost_gen;
      det_nxt.carrier = i_lost_carrier;
      det_nxt.dbe     = 1'b1;
      det_nxt.lost    = 1'b1;
    end

    // a request the queue could not hold is answered as not detected
    if (!det_nxt.valid && i_spill_valid) begin
      o_spill_taken   = 1'b1;
      det_nxt.valid   = 1'b1;
      det_nxt.job     = i_spill_job;
      det_nxt.gen     = i_spill_gen;
      det_nxt.carrier = i_spill_carrier;
      det_nxt.dbe     = i_spill_dbe;
    end
  end

  tnd_tmr_reg #(
      .WIDTH($bits(state_t))
  ) u_state_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (state_nxt),
      .o_q    (state_r),
      .o_err  (tmr_err[0])
  );

  // threshold times energy, the unit's one multiplier
  logic [LIMIT_W-1:0] limit_nxt;

  assign limit_nxt = i_start ? LIMIT_W'(i_uw_threshold * i_energy) : limit_r;

  tnd_tmr_reg #(
      .WIDTH(LIMIT_W)
  ) u_limit_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (limit_nxt),
      .o_q    (limit_r),
      .o_err  (tmr_err[1])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(det_rsp_t))
  ) u_det_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (det_nxt),
      .o_q    (det_r),
      .o_err  (tmr_err[2])
  );

  assign o_det     = det_r;
  assign o_busy    = state_r.busy;
  assign o_tmr_err = |tmr_err;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !state_r.busy);
  a_lost_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                    i_lost_valid |-> (!state_r.busy && !i_start));
  a_frac_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r.busy && (state_r.iter == CORDIC_ITER_W'(N_ITER - 1)) |-> !i_frac_busy);
  a_spill_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_spill_taken |-> i_spill_valid);
`endif

endmodule
