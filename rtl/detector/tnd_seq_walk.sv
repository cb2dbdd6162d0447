module tnd_seq_walk
  import tnd_pkg::*;
  import tnd_seq_pkg::*;
#(
    parameter int CARRIERS = N_CARRIERS
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_tick,
    input logic [SLOT_W-1:0] i_slot,
    input logic              i_plan_bank,
    input logic              i_init_done,

    // stage 1
    input  fe_entry_t    i_s1_entry,
    input  carrier_cfg_t i_s1_ccfg,
    input  logic         i_s1_ccfg_dbe,
    input  carrier_evt_t i_spacing,
    output stage2_t      o_p1,

    // restart flags left by this cycle's sample, and carriers held by the sweep
    output logic [CARRIERS-1:0] o_silent,
    input  logic [CARRIERS-1:0] i_hold,

    // entry that ended an unserved superframe, at its context write
    input logic                 i_cut_done,
    input logic [CARRIER_W-1:0] i_cut_carrier,

    // side visits: the visit, a capture it ended, and the entry that wrote the end back
    input  logic                 i_side_visit,
    input  logic                 i_side_close,
    input  logic [CARRIER_W-1:0] i_side_carrier,
    input  logic                 i_ended_done,
    output logic [ CARRIERS-1:0] o_cut,
    output logic [ CARRIERS-1:0] o_pend_dbe,
    output logic [ CARRIERS-1:0] o_ended,

    // stage 2
    input  stage2_t                      i_p2,
    input  ctx_a_t                       i_a_rd,
    input  logic                         i_a_dbe,
    output logic                         o_idx_bank,
    output logic        [ CARRIER_W-1:0] o_idx_carrier,
    input  plan_index_t                  i_idx,
    output logic                         o_plan_rd_en,
    output logic                         o_plan_rd_bank,
    output logic        [PLAN_IDX_W-1:0] o_plan_rd_addr,
    output stage3_t                      o_p2_nxt,

    // stage 3
    input  stage3_t     i_p3,
    input  ctx_c_t      i_c_rd,
    input  logic        i_c_lost,
    input  plan_entry_t i_plan_entry,
    input  logic        i_plan_sbe,
    input  logic        i_plan_dbe,
    input  logic        i_s3_ctx_dbe,
    output stage4_t     o_p3_nxt,

    output logic o_tmr_err
);

  /* verilator lint_off UNUSEDSIGNAL */
  stage2_t p1, p2;
  stage3_t p2_nxt, p3;
  stage4_t p3_nxt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2*IN_W-1:0] unused_s1_sample;
  logic [CCFG_W-2:0] unused_s1_ccfg;
  logic [CARRIERS-1:0] restart_nxt, restart_r;
  logic [CARRIERS-1:0] pend_sp_nxt, pend_sp_r;
  logic [CARRIERS-1:0] pend_dbe_nxt, pend_dbe_r;
  logic [CARRIERS-1:0] cut_nxt, cut_r;
  logic [CARRIERS-1:0] follow_nxt, follow_r;
  logic [CARRIERS-1:0] cut_held_nxt, cut_held_r;
  logic [CARRIERS-1:0] ended_nxt, ended_r;
  logic   [        6:0] tmr_err;
  ctx_a_t               a_view;
  logic                 held_ctx;
  logic                 held_raw;
  logic                 side_gone;
  logic                 gone;
  ctx_a_t               a_base;
  ctx_a_t               a_norm;
  logic                 due_early;
  logic                 ctx_dbe_now;
  logic                 held_now;
  logic   [START_W-1:0] lateness;
  logic   [    K_W-1:0] close_k;
  logic                 has_entry;
  logic                 ctx_dbe;
  logic   [ RING_W-1:0] late;
  logic                 overlap;

  assign p2 = i_p2;
  assign p3 = i_p3;

  // restart flags, set for every carrier at the tick and taken by its next sample
  always_comb begin
    o_silent = restart_r;
    if (p1.restart) o_silent[p1.carrier] = 1'b0;
    restart_nxt = i_tick ? '1 : o_silent;
  end

  tnd_tmr_reg #(
      .WIDTH(CARRIERS)
  ) u_restart_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (restart_nxt),
      .o_q    (restart_r),
      .o_err  (tmr_err[0])
  );

  // carriers that took no sample in the superframe ended by the last tick; their first entry
  // after it ends the open capture
  always_comb begin
    cut_nxt = cut_r;
    if (p1.visit) cut_nxt[p1.carrier] = 1'b0;
    if (i_side_visit) cut_nxt[i_side_carrier] = 1'b0;
    if (i_tick) cut_nxt = o_silent;
  end

  tnd_tmr_reg #(
      .WIDTH(CARRIERS)
  ) u_cut_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (cut_nxt),
      .o_q    (cut_r),
      .o_err  (tmr_err[3])
  );

  // captures ended by a side visit, whose contexts still show them open; the flag stays
  // until an entry that took it has written context a, and entries that read a before that
  // write take it in stage 1 or stage 3
  always_comb begin
    ended_nxt = ended_r;
    if (i_ended_done) ended_nxt[i_cut_carrier] = 1'b0;
    if (i_side_close) ended_nxt[i_side_carrier] = 1'b1;
  end

  tnd_tmr_reg #(
      .WIDTH(CARRIERS)
  ) u_ended_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (ended_nxt),
      .o_q    (ended_r),
      .o_err  (tmr_err[6])
  );

  assign o_cut    = cut_r;
  assign o_ended  = ended_r;
  assign o_pend_dbe = pend_dbe_r;

  // a sample that follows the ending visit closely reads the context from before its write,
  // so it is told here that the capture is gone
  always_comb begin
    follow_nxt = follow_r;
    if (i_cut_done) follow_nxt[i_cut_carrier] = 1'b0;
    if (p1.cut && !p1.sample) follow_nxt[p1.carrier] = 1'b1;
  end

  tnd_tmr_reg #(
      .WIDTH(CARRIERS)
  ) u_follow_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (follow_nxt),
      .o_q    (follow_r),
      .o_err  (tmr_err[4])
  );

  // stage 1
  always_comb begin
    p1           = '0;
    p1.visit     = i_s1_entry.valid && i_init_done;
    p1.sample    = p1.visit && !i_s1_entry.token && i_s1_ccfg.enable;
    p1.disabled  = p1.visit && !i_s1_ccfg.enable;
    p1.ctrl_dbe  = p1.visit && i_s1_ccfg_dbe;
    p1.carrier   = i_s1_entry.carrier;
    p1.restart   = p1.sample && restart_r[i_s1_entry.carrier];
    p1.cut       = p1.visit && cut_r[i_s1_entry.carrier];
    p1.after_cut = p1.sample && follow_r[i_s1_entry.carrier] && !p1.cut;
    p1.ended     = p1.visit && ended_r[i_s1_entry.carrier];
    p1.bank      = i_plan_bank;
    p1.slot      = i_slot;
    p1.spacing   = p1.sample && pend_sp_r[i_s1_entry.carrier];
  end

  assign unused_s1_sample = {i_s1_entry.i, i_s1_entry.q};
  assign unused_s1_ccfg   = i_s1_ccfg[CCFG_W-1:1];

  // pending spacing flags, taken by the next sample
  always_comb begin
    pend_sp_nxt = pend_sp_r;
    if (p1.spacing) pend_sp_nxt[p1.carrier] = 1'b0;
    if (i_spacing.valid) pend_sp_nxt[i_spacing.carrier] = 1'b1;
  end

  tnd_tmr_reg #(
      .WIDTH(CARRIERS)
  ) u_pend_sp_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (pend_sp_nxt),
      .o_q    (pend_sp_r),
      .o_err  (tmr_err[1])
  );

  // stage 2: restart and plan read
  // a stage without a read takes the reset row, because the macro holds unknown data until
  // its first read and the stage records are triplicated and compared
  assign a_base = !p2.visit ? A_INIT : (i_a_dbe ? A_LOST : i_a_rd);

  always_comb begin
    a_norm      = a_base;
    a_norm.bank = p2.sample ? p2.bank : a_base.bank;
    if (p2.restart) begin
      a_norm.counter = '0;
      a_norm.pos     = '0;
      a_norm.fetched = 1'b0;
    end
  end

  assign o_idx_bank = a_norm.bank;
  assign o_idx_carrier = p2.carrier;

  // the entry is read for a fetch or a possible act, so the sweep finds the port free
  assign due_early = a_norm.fetched
                   && ((a_norm.counter >= a_norm.start) || (a_norm.fcause == FC_CTRL));

  assign has_entry = p2.sample && (a_norm.pos < i_idx.count);

  always_comb begin
    p2_nxt           = '0;
    p2_nxt.visit     = p2.visit;
    p2_nxt.sample    = p2.sample;
    p2_nxt.disabled  = p2.disabled;
    p2_nxt.ctrl_dbe  = p2.ctrl_dbe;
    p2_nxt.carrier   = p2.carrier;
    p2_nxt.cut       = p2.cut;
    p2_nxt.after_cut = p2.after_cut;
    p2_nxt.ended     = p2.ended;
    p2_nxt.bank      = p2.bank;
    p2_nxt.slot      = p2.slot;
    p2_nxt.spacing   = p2.spacing;
    p2_nxt.a         = a_norm;
    p2_nxt.a_lost    = p2.visit && i_a_dbe;
    p2_nxt.count     = i_idx.count;
    p2_nxt.fetch     = has_entry && !a_norm.fetched;
    p2_nxt.plan_addr = i_idx.first + a_norm.pos[PLAN_IDX_W-1:0];
  end

  assign o_plan_rd_en = has_entry && (p2_nxt.fetch || due_early);
  assign o_plan_rd_bank = a_norm.bank;
  assign o_plan_rd_addr = p2_nxt.plan_addr;

  // stage 3: due and overlap tests, open or plan error
  assign close_k = {i_c_rd.length, 1'b0} + K_W'(2 * WINDOW_HALF - 1);

  assign lateness = p3.a.counter - p3.a.start;

  // an entry of a carrier left unserved from one tick to the next sees its capture ended,
  // and so does a sample that read the context before that entry wrote it
  assign side_gone = p3.ended || (p3.visit && ended_r[p3.carrier]);
  assign held_raw = p3.a.open || i_c_rd.live;
  assign held_ctx = held_raw && !side_gone;
  assign gone = (p3.cut && held_ctx) || (p3.after_cut && cut_held_r[p3.carrier])
              || (side_gone && held_raw);

  always_comb begin
    a_view = p3.a;
    if (gone) begin
      a_view.open = 1'b0;
      a_view.k    = K_W'(1);
    end
  end

  always_comb begin
    cut_held_nxt = cut_held_r;
    if (p3.cut) cut_held_nxt[p3.carrier] = held_ctx;
  end

  tnd_tmr_reg #(
      .WIDTH(CARRIERS)
  ) u_cut_held_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (cut_held_nxt),
      .o_q    (cut_held_r),
      .o_err  (tmr_err[5])
  );

  // a context double-bit error aborts the open capture at the carrier's next sample, because
  // the write of a token is lost when a sample follows it closely; context c tells whether a
  // capture is open once context a is lost, and context a once context c is lost
  assign ctx_dbe_now = p3.a_lost || (p3.visit && (i_s3_ctx_dbe || i_c_lost));
  assign held_now    = held_ctx && !(p3.after_cut && cut_held_r[p3.carrier]);

  // a disabled visit takes the pending abort too, so the capture it closes keeps cause 6
  always_comb begin
    pend_dbe_nxt = pend_dbe_r;
    if (p3.sample || p3.disabled) pend_dbe_nxt[p3.carrier] = 1'b0;
    else if (ctx_dbe_now && held_now) pend_dbe_nxt[p3.carrier] = 1'b1;
    if (i_side_close) pend_dbe_nxt[i_side_carrier] = 1'b0;
  end

  tnd_tmr_reg #(
      .WIDTH(CARRIERS)
  ) u_pend_dbe_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (pend_dbe_nxt),
      .o_q    (pend_dbe_r),
      .o_err  (tmr_err[2])
  );

  assign ctx_dbe = p3.sample && (ctx_dbe_now || pend_dbe_r[p3.carrier]);
  assign late = lateness[RING_W-1:0];
  assign overlap = a_view.open || (lateness > START_W'(LATE_MAX))
                 || (a_view.k <= K_W'(WINDOW_HALF) + K_W'(late));

  always_comb begin
    p3_nxt = '0;
    p3_nxt.visit = p3.visit;
    p3_nxt.sample = p3.sample;
    p3_nxt.carrier = p3.carrier;
    p3_nxt.bank = p3.bank;
    p3_nxt.slot = p3.slot;
    p3_nxt.spacing = p3.spacing;
    p3_nxt.a = a_view;
    p3_nxt.a_lost = p3.a_lost;
    p3_nxt.count = p3.count;
    p3_nxt.fetch = p3.fetch;
    p3_nxt.plan_addr = p3.plan_addr;
    p3_nxt.ctx_abort = ctx_dbe && held_now;
    p3_nxt.held = held_now;
    p3_nxt.ctrl_dbe = p3.ctrl_dbe || (p3.disabled && (ctx_dbe_now || pend_dbe_r[p3.carrier]));
    // an entry fetched with a double-bit error acts at once, because its start is unknown
    p3_nxt.due = p3.sample && p3.a.fetched && !i_hold[p3.carrier]
               && ((p3.a.counter >= p3.a.start) || (p3.a.fcause == FC_CTRL));
    p3_nxt.entry = i_plan_entry;
    p3_nxt.plan_sbe = i_plan_sbe;
    p3_nxt.plan_dbe = i_plan_dbe;
    p3_nxt.c = i_c_rd;
    if (side_gone) p3_nxt.c.live = 1'b0;
    p3_nxt.cause = CAUSE_NONE;
    case (p3.a.fcause)
      FC_INVALID:  p3_nxt.cause = CAUSE_PLAN_BAD;
      FC_UNSORTED: p3_nxt.cause = CAUSE_PLAN_UNSORTED;
      FC_SHORT:    p3_nxt.cause = CAUSE_PLAN_SHORT;
      FC_CTRL:     p3_nxt.cause = CAUSE_CTRL_MEM;
      default: begin
        if (i_plan_dbe || ctx_dbe) begin
          p3_nxt.cause = CAUSE_CTRL_MEM;
        end else if (overlap) begin
          p3_nxt.cause = CAUSE_PLAN_OVERLAP;
        end
      end
    endcase
    p3_nxt.open_now = p3_nxt.due && (p3_nxt.cause == CAUSE_NONE);
    p3_nxt.plan_err = p3_nxt.due && (p3_nxt.cause != CAUSE_NONE);
    p3_nxt.in_cap = p3.sample && ((a_view.open && !p3_nxt.ctx_abort) || p3_nxt.open_now);
    p3_nxt.k = a_view.open ? a_view.k : K_W'(WINDOW_HALF) + K_W'(late);
    p3_nxt.closing = p3.sample && a_view.open && (a_view.k == close_k) && !p3_nxt.ctx_abort;
    p3_nxt.dis_close = p3.disabled && held_now;
    p3_nxt.cut = p3.cut;
    p3_nxt.ended = side_gone;
    p3_nxt.invalid   = (i_plan_entry.modulation == MOD_W'(MOD_RSVD))
                     || (i_plan_entry.length > LEN_W'(MAX_BURST));
    p3_nxt.unsorted = (p3.a.pos != '0) && (i_plan_entry.start <= p3.a.start);
  end

  assign o_p1      = p1;
  assign o_p2_nxt  = p2_nxt;
  assign o_p3_nxt  = p3_nxt;

  assign o_tmr_err = |tmr_err;

`ifndef SYNTHESIS
  a_plan_read_on_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_plan_rd_en |-> p2.sample);
  a_due_was_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p3_nxt.due |-> $past(o_plan_rd_en));
`endif

endmodule
