module tnd_seq_side
  import tnd_pkg::*;
  import tnd_seq_pkg::*;
#(
    parameter int CARRIERS = N_CARRIERS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // side lane from the front end, one visit in flight at a time
    input  side_visit_t i_side,
    output logic        o_ready,

    // staging job and pages, kept again beside the staging row
    input logic                   i_s_we,
    input logic   [CARRIER_W-1:0] i_s_waddr,
    input ctx_s_t                 i_s_wdata,

    // context c, second read port
    output logic                   o_c_re,
    output logic   [CARRIER_W-1:0] o_c_raddr,
    input  ctx_c_t                 i_c,
    input  logic                   i_c_lost,

    // state of every carrier
    input ctx_own_t    [CARRIERS-1:0] i_own,
    input logic        [CARRIERS-1:0] i_cut,
    input logic        [CARRIERS-1:0] i_ended,
    input logic        [CARRIERS-1:0] i_pend_dbe,
    input logic        [CARRIERS-1:0] i_gen,
    input pend_abort_t [CARRIERS-1:0] i_seen,
    input logic        [CARRIERS-1:0] i_stage_sbe,
    input logic        [CARRIERS-1:0] i_stage_dbe,
    input det_rsp_t                   i_det,

    // the visit and the capture it ends
    output logic                        o_visit,
    output logic                        o_close,
    output logic        [CARRIER_W-1:0] o_carrier,
    output pend_abort_t                 o_cancel,

    // the job close leaves in the cycle after stage 4 unless a stage-9 close is held back, and
    // a stage-9 close then waits a cycle; the page free is taken in a cycle whose stage 9 sends
    // no buffer output
    input  logic        i_close_held,
    input  logic        i_free_busy,
    output job_close_t  o_job_close,
    output chain_free_t o_chain_free,

    output logic o_tmr_err
);

  localparam int S_W = $bits(ctx_s_t);
  localparam int SIDE_CHECK_W = secded_check_w(S_W);

  typedef struct packed {
    job_close_t  job_close;
    chain_free_t chain_free;
  } pend_t;

  // the close takes the header fields of context c and the identity of a detection result
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_c_t   c_row;
  det_rsp_t det;
  /* verilator lint_on UNUSEDSIGNAL */

  assign c_row = i_c;
  assign det   = i_det;

  logic        [3:0] tmr_err;
  side_visit_t       side2;
  side_visit_t       side3;
  side_visit_t       side4;
  side_visit_t       side2_d;
  pend_t             pend_nxt;
  pend_t             pend_r;

  // stages 2 to 4; stage 3 reads after the last stage-9 write of an entry that was past stage 6
  // when the visit was chosen
  always_comb begin
    side2_d       = i_side;
    side2_d.valid = i_side.valid && i_init_done;
  end

  tnd_tmr_reg #(
      .WIDTH($bits(side_visit_t))
  ) u_side2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (side2_d),
      .o_q    (side2),
      .o_err  (tmr_err[0])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(side_visit_t))
  ) u_side3 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (side2),
      .o_q    (side3),
      .o_err  (tmr_err[1])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(side_visit_t))
  ) u_side4 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (side3),
      .o_q    (side4),
      .o_err  (tmr_err[2])
  );

  assign o_ready = !side2.valid && !side3.valid && !side4.valid && !pend_r.job_close.valid
                 && !pend_r.chain_free.valid && !i_close_held;

  // staging copy

  logic   [S_W+SIDE_CHECK_W-1:0] s_rows   [CARRIERS];
  logic   [S_W+SIDE_CHECK_W-1:0] s_row_r;
  logic   [    SIDE_CHECK_W-1:0] s_wcheck;
  ctx_s_t                        s_rd;
  logic                          s_sbe;
  logic                          s_dbe;

  tnd_secded_enc #(
      .DATA_W(S_W)
  ) u_s_enc (
      .i_data (i_s_wdata),
      .o_check(s_wcheck)
  );

  always_ff @(posedge i_clk) begin
    if (i_s_we) s_rows[i_s_waddr] <= {s_wcheck, i_s_wdata};
    if (side3.valid) s_row_r <= s_rows[side3.carrier];
  end

  tnd_secded_dec #(
      .DATA_W(S_W)
  ) u_s_dec (
      .i_data (s_row_r[S_W-1:0]),
      .i_check(s_row_r[S_W+:SIDE_CHECK_W]),
      .o_data (s_rd),
      .o_sbe  (s_sbe),
      .o_dbe  (s_dbe)
  );

  assign o_c_re    = side3.valid;
  assign o_c_raddr = side3.carrier;

  // stage 4: the visit ends a capture still open as a token of the carrier would

  logic        [CARRIER_W-1:0] carrier;
  ctx_own_t                    own;
  logic                        held;
  logic                        disabled;
  logic                        close;
  logic                        ctrl_err;
  logic                        storing;
  logic                        det_out;
  logic                        gen;
  job_close_t                  job_close;
  chain_free_t                 chain_free;

  assign carrier = side4.carrier;
  assign own = i_own[carrier];
  assign gen = i_gen[carrier];
  assign held = own.live && !i_ended[carrier];
  assign disabled = !side4.enable;
  assign close = side4.valid && held && (disabled || i_cut[carrier]);
  assign ctrl_err = side4.lost || i_c_lost || i_pend_dbe[carrier];
  assign storing = own.job_ok && !own.aborted;

  assign det_out = own.det_sent
                 && !(i_seen[carrier].valid && (i_seen[carrier].job == s_rd.job)
                      && (i_seen[carrier].gen == gen))
                 && !(det.valid && (det.carrier == carrier) && (det.job == s_rd.job)
                      && (det.gen == gen));

  always_comb begin
    job_close = '0;
    job_close.valid = close && own.job_ok;
    job_close.job = s_rd.job;
    job_close.gen = gen;
    job_close.aborted = 1'b1;
    job_close.cause       = (disabled && ctrl_err) ? CAUSE_CTRL_MEM
                          : c_row.full ? CAUSE_BUF_FULL
                          : disabled ? CAUSE_DISABLED : CAUSE_NO_SAMPLE;
    job_close.spacing = c_row.spacing;
    job_close.step = (c_row.step_off != '0);
    job_close.step_offset = c_row.step_off;
    job_close.sbe = c_row.sbe || s_sbe || i_stage_sbe[carrier];
    job_close.dbe = c_row.dbe || s_dbe || i_stage_dbe[carrier] || (disabled && ctrl_err);
  end

  always_comb begin
    chain_free       = '0;
    chain_free.valid = close && storing;
    chain_free.head  = s_rd.head;
    chain_free.tail  = s_rd.cur;
  end

  always_comb begin
    o_cancel       = '0;
    o_cancel.valid = close && storing && det_out;
    o_cancel.job   = s_rd.job;
    o_cancel.gen   = gen;
  end

  assign o_visit   = side4.valid;
  assign o_close   = close;
  assign o_carrier = carrier;

  // close waiting for stage 9
  always_comb begin
    pend_nxt = pend_r;
    if (!i_close_held) pend_nxt.job_close = '0;
    if (!i_free_busy) pend_nxt.chain_free = '0;
    if (close) pend_nxt = '{job_close: job_close, chain_free: chain_free};
  end

  tnd_tmr_reg #(
      .WIDTH($bits(pend_t))
  ) u_pend_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (pend_nxt),
      .o_q    (pend_r),
      .o_err  (tmr_err[3])
  );

  always_comb begin
    o_job_close  = '0;
    o_chain_free = '0;
    if (!i_close_held) o_job_close = pend_r.job_close;
    if (!i_free_busy) o_chain_free = pend_r.chain_free;
  end

  assign o_tmr_err = |tmr_err;

`ifndef SYNTHESIS
  // one visit in flight, so a close never finds the waiting one still there
  a_side_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   side4.valid |-> !pend_r.job_close.valid && !pend_r.chain_free.valid
                                   && !side3.valid && !side2.valid);
`endif

endmodule
