module tnd_uw_search
  import tnd_pkg::*;
  import tnd_uw_pkg::*;
#(
    parameter int OFFSETS = N_OFFSETS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic  i_meta_we,
    input meta_t i_meta,

    input logic signed [   ACC_W-1:0] i_acc_re[OFFSETS],
    input logic signed [   ACC_W-1:0] i_acc_im[OFFSETS],
    input logic                       i_done,
    input logic        [ENERGY_W-1:0] i_energy,

    output logic                        o_run,
    output logic                        o_busy,
    output logic                        o_search_done,
    output logic                        o_start,
    output meta_t                       o_meta,
    output best_t                       o_best,
    output logic signed [UW_FRAC_W-1:0] o_frac,
    output logic                        o_frac_busy,
    output logic                        o_tmr_err
);

  logic [4:0] tmr_err;

  logic srch_run_nxt, srch_run_r;
  logic [D_W-1:0] srch_idx_nxt, srch_idx_r;
  meta_t meta_nxt, meta_r;
  best_t best_nxt, best_r;
  // one record for every search stage; each stage fills its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  search_t s0_r, s1_r, s2_r, s3_r;
  search_t s0_nxt;
  /* verilator lint_on UNUSEDSIGNAL */

  // one candidate a cycle
  always_comb begin
    srch_run_nxt = srch_run_r;
    srch_idx_nxt = srch_idx_r;
    meta_nxt     = meta_r;
    if (i_meta_we) begin
      meta_nxt        = i_meta;
      meta_nxt.energy = meta_r.energy;
    end
    if (i_done) begin
      srch_run_nxt    = 1'b1;
      srch_idx_nxt    = '0;
      meta_nxt.energy = i_energy;
    end else if (srch_run_r) begin
      srch_idx_nxt = srch_idx_r + 1'b1;
      if (srch_idx_r == D_W'(OFFSETS - 1)) srch_run_nxt = 1'b0;
    end
  end

  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_srch_run_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (srch_run_nxt),
      .o_q    (srch_run_r),
      .o_err  (tmr_err[0])
  );

  tnd_tmr_reg #(
      .WIDTH(D_W)
  ) u_srch_idx_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (srch_idx_nxt),
      .o_q    (srch_idx_r),
      .o_err  (tmr_err[1])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(meta_t))
  ) u_meta_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (meta_nxt),
      .o_q    (meta_r),
      .o_err  (tmr_err[2])
  );

  always_comb begin
    s0_nxt       = '0;
    s0_nxt.valid = srch_run_r;
    s0_nxt.last  = (srch_idx_r == D_W'(OFFSETS - 1));
    s0_nxt.d     = srch_idx_r;
    s0_nxt.re    = i_acc_re[srch_idx_r];
    s0_nxt.im    = i_acc_im[srch_idx_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_r.valid <= 1'b0;
      s1_r.valid <= 1'b0;
      s2_r.valid <= 1'b0;
      s3_r.valid <= 1'b0;
    end else begin
      s0_r.valid <= s0_nxt.valid;
      s1_r.valid <= s0_r.valid;
      s2_r.valid <= s1_r.valid;
      s3_r.valid <= s2_r.valid;
    end
    s0_r.last   <= s0_nxt.last;
    s0_r.d      <= s0_nxt.d;
    s0_r.re     <= s0_nxt.re;
    s0_r.im     <= s0_nxt.im;

    s1_r.last   <= s0_r.last;
    s1_r.d      <= s0_r.d;
    s1_r.re     <= s0_r.re;
    s1_r.im     <= s0_r.im;
    s1_r.abs_re <= s0_r.re[ACC_W-1] ? ACC_W'(-s0_r.re) : ACC_W'(s0_r.re);
    s1_r.abs_im <= s0_r.im[ACC_W-1] ? ACC_W'(-s0_r.im) : ACC_W'(s0_r.im);

    s2_r.last   <= s1_r.last;
    s2_r.d      <= s1_r.d;
    s2_r.re     <= s1_r.re;
    s2_r.im     <= s1_r.im;
    s2_r.hi     <= (s1_r.abs_re >= s1_r.abs_im) ? s1_r.abs_re : s1_r.abs_im;
    s2_r.lo     <= (s1_r.abs_re >= s1_r.abs_im) ? s1_r.abs_im : s1_r.abs_re;

    s3_r.last   <= s2_r.last;
    s3_r.d      <= s2_r.d;
    s3_r.re     <= s2_r.re;
    s3_r.im     <= s2_r.im;
    s3_r.mag    <= MAG_W'(s2_r.hi) + MAG_W'(s2_r.lo >> 2) + MAG_W'(s2_r.lo >> 3);
  end

  // magnitude of the candidate before the one in stage 3
  logic [MAG_W-1:0] prev_mag_r;

  always_ff @(posedge i_clk) begin
    if (s3_r.valid) prev_mag_r <= s3_r.mag;
  end

  // strictly larger replaces, so the smallest offset wins a tie
  always_comb begin
    best_nxt = best_r;
    if (s3_r.valid && ((s3_r.d == '0) || (s3_r.mag > best_r.mag))) begin
      best_nxt.mag     = s3_r.mag;
      best_nxt.re      = s3_r.re;
      best_nxt.im      = s3_r.im;
      best_nxt.d       = s3_r.d;
      best_nxt.mag_lo  = (s3_r.d == '0) ? '0 : prev_mag_r;
      best_nxt.mag_hi  = '0;
      best_nxt.hi_wait = 1'b1;
    end else if (s3_r.valid && best_r.hi_wait) begin
      best_nxt.mag_hi  = s3_r.mag;
      best_nxt.hi_wait = 1'b0;
    end
  end

  tnd_tmr_reg #(
      .WIDTH($bits(best_t))
  ) u_best_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (best_nxt),
      .o_q    (best_r),
      .o_err  (tmr_err[3])
  );

  // the best candidate is final one cycle after the last one
  logic start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= 1'b0;
    end else begin
      start_r <= s3_r.valid && s3_r.last;
    end
  end

  // fraction of the peak: (hi - lo) / (2 (2 mag - lo - hi)) sample, in 2^-8 sample. At the first
  // and last offset the peak has one neighbour, so the fraction is 0.
  div_t div_nxt, div_r;
  logic edge_peak;
  logic [DIV_W-1:0] side_diff;
  logic [DIV_W-1:0] rem_step;
  logic quot_bit;
  logic [QUOT_W-1:0] quot_sat;

  assign edge_peak = (best_r.d == '0) || (best_r.d == D_W'(OFFSETS - 1));
  assign side_diff = (best_r.mag_hi >= best_r.mag_lo) ? DIV_W'(best_r.mag_hi - best_r.mag_lo)
                                                      : DIV_W'(best_r.mag_lo - best_r.mag_hi);
  assign quot_bit = (div_r.rem >= div_r.den);
  assign rem_step = quot_bit ? div_r.rem - div_r.den : div_r.rem;

  always_comb begin
    div_nxt = div_r;
    if (start_r) begin
      div_nxt.busy = !edge_peak;
      div_nxt.iter = '0;
      div_nxt.neg  = (best_r.mag_hi < best_r.mag_lo);
      div_nxt.rem  = edge_peak ? '0 : side_diff;
      div_nxt.den  = (DIV_W'(best_r.mag) << 1) - DIV_W'(best_r.mag_lo) - DIV_W'(best_r.mag_hi);
      div_nxt.quot = '0;
    end else if (div_r.busy) begin
      div_nxt.quot = {div_r.quot[QUOT_W-2:0], quot_bit};
      div_nxt.rem  = rem_step << 1;
      div_nxt.iter = div_r.iter + 1'b1;
      if (div_r.iter == DIV_ITER_W'(QUOT_W - 1)) div_nxt.busy = 1'b0;
    end
  end

  tnd_tmr_reg #(
      .WIDTH($bits(div_t))
  ) u_div_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (div_nxt),
      .o_q    (div_r),
      .o_err  (tmr_err[4])
  );

  // the quotient reaches 128 only when a neighbour equals the peak
  always_comb begin
    quot_sat = div_r.quot[QUOT_W-1] ? QUOT_W'(2 ** (QUOT_W - 1) - 1) : div_r.quot;
    o_frac   = div_r.neg ? -UW_FRAC_W'(quot_sat) : UW_FRAC_W'(quot_sat);
  end

  assign o_frac_busy = div_r.busy;

  assign o_run = srch_run_r;
  assign o_busy = srch_run_r || s0_r.valid || s1_r.valid || s2_r.valid || s3_r.valid || start_r
               || div_r.busy;
  assign o_search_done = srch_run_r && (srch_idx_r == D_W'(OFFSETS - 1));
  assign o_start = start_r;
  assign o_meta = meta_r;
  assign o_best = best_r;
  assign o_tmr_err = |tmr_err;

`ifndef SYNTHESIS
  a_search_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> !srch_run_r);
  a_peak_above_sides :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_r && !edge_peak |-> (best_r.mag > best_r.mag_lo) && (best_r.mag >= best_r.mag_hi));
  a_quotient_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_r.busy |-> (div_r.rem < (div_r.den << 1)));
`endif

endmodule
