module tnd_uw_search
  import tnd_pkg::*;
  import tnd_uw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic  i_meta_we,
    input meta_t i_meta,

    input logic signed [   ACC_W-1:0] i_acc_re[N_OFFSETS],
    input logic signed [   ACC_W-1:0] i_acc_im[N_OFFSETS],
    input logic                       i_done,
    input logic        [ENERGY_W-1:0] i_energy,

    output logic  o_run,
    output logic  o_busy,
    output logic  o_search_done,
    output logic  o_start,
    output meta_t o_meta,
    output best_t o_best,
    output logic  o_tmr_err
);

  logic [3:0] tmr_err;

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
      if (srch_idx_r == D_W'(N_OFFSETS - 1)) srch_run_nxt = 1'b0;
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
    s0_nxt.last  = (srch_idx_r == D_W'(N_OFFSETS - 1));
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

  // strictly larger replaces, so the smallest offset wins a tie
  always_comb begin
    best_nxt = best_r;
    if (s3_r.valid && ((s3_r.d == '0) || (s3_r.mag > best_r.mag))) begin
      best_nxt.mag = s3_r.mag;
      best_nxt.re  = s3_r.re;
      best_nxt.im  = s3_r.im;
      best_nxt.d   = s3_r.d;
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

  assign o_run = srch_run_r;
  assign o_busy = srch_run_r || s0_r.valid || s1_r.valid || s2_r.valid || s3_r.valid || start_r;
  assign o_search_done = srch_run_r && (srch_idx_r == D_W'(N_OFFSETS - 1));
  assign o_start = start_r;
  assign o_meta = meta_r;
  assign o_best = best_r;
  assign o_tmr_err = |tmr_err;

`ifndef SYNTHESIS
  a_search_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> !srch_run_r);
`endif

endmodule
