module tnd_seq_capture
  import tnd_pkg::*;
  import tnd_seq_pkg::*;
#(
    parameter int CARRIERS = N_CARRIERS
) (
    input logic i_clk,
    input logic i_rst_n,

    // stage 7
    input  stage7_t  i_p7,
    input  ctx_s_t   i_s_rd,
    input  logic     i_s_sbe,
    input  logic     i_s_dbe,
    input  job_rsp_t i_job_rsp,
    output stage8_t  o_p7_nxt,

    // detection results
    input  det_rsp_t i_det,
    output det_rsp_t o_det,

    // stage 8
    input  stage8_t               i_p8,
    input  sample8_t              i_data8,
    output logic                  o_page_req,
    input  logic                  i_page_gnt,
    input  logic     [PAGE_W-1:0] i_page,
    input  logic     [WORD_W-1:0] i_ring,
    input  logic     [WORD_W-1:0] i_word,
    output ctx_a_t                o_a_new,
    output out_t                  o_out_nxt,

    // state of every carrier that a side visit reads, and what its close changes
    output logic        [ CARRIERS-1:0] o_gen,
    output pend_abort_t [ CARRIERS-1:0] o_seen,
    output logic        [ CARRIERS-1:0] o_stage_sbe,
    output logic        [ CARRIERS-1:0] o_stage_dbe,
    input  logic                        i_side_close,
    input  logic        [CARRIER_W-1:0] i_side_carrier,
    input  pend_abort_t                 i_side_cancel,

    output logic o_tmr_err
);

  /* verilator lint_off UNUSEDSIGNAL */
  stage7_t p7;
  stage8_t p8;
  sample8_t data8;
  /* verilator lint_on UNUSEDSIGNAL */
  stage8_t p7_nxt;
  logic [OFFSET_W+FREQ_W+1:0] unused_det;
  pend_abort_t [CARRIERS-1:0] pend_ab_nxt, pend_ab_r;
  pend_abort_t [CARRIERS-1:0] cancel_nxt, cancel_r;
  pend_abort_t [CARRIERS-1:0] seen_nxt, seen_r;
  det_rsp_t       det;
  logic           det_cancel;
  logic           det_out;
  logic           cancel_set;
  logic     [4:0] tmr_err;
  logic [CARRIERS-1:0] gen_nxt, gen_r;
  logic unserved;
  logic end_close;
  logic det_gen_ok;
  logic [CARRIERS-1:0] stage_sbe_nxt, stage_sbe_r;
  logic [CARRIERS-1:0] stage_dbe_nxt, stage_dbe_r;
  logic                   stage_set;
  logic                   stage_take;
  ctx_a_t                 a_new;
  ctx_c_t                 c_new;
  staging_t               s_new;
  out_t                   out_nxt;
  logic                   storing_mid;
  logic                   page_gnt;
  logic                   page_fail_mid;
  logic                   storing_now;
  logic                   det_req_now;
  logic     [ PAGE_W-1:0] word_page;
  logic     [N_NOTCH-1:0] engaged_now;
  logic                   step_now;

  assign p7 = i_p7;
  assign p8 = i_p8;
  assign data8 = i_data8;

  // stage 7: staging word, job grant, pending abort
  always_comb begin
    p7_nxt = '0;
    p7_nxt.visit = p7.visit;
    p7_nxt.sample = p7.sample;
    p7_nxt.ctrl_dbe = p7.ctrl_dbe;
    p7_nxt.carrier = p7.carrier;
    p7_nxt.spacing = p7.spacing;
    p7_nxt.a = p7.a;
    p7_nxt.a_lost = p7.a_lost;
    p7_nxt.count = p7.count;
    p7_nxt.fetch = p7.fetch;
    p7_nxt.ctx_abort = p7.ctx_abort;
    p7_nxt.held = p7.held;
    p7_nxt.due = p7.due;
    p7_nxt.entry = p7.entry;
    p7_nxt.c = p7.c;
    p7_nxt.open_now = p7.open_now;
    p7_nxt.in_cap = p7.in_cap;
    p7_nxt.k = p7.k;
    p7_nxt.closing = p7.closing;
    p7_nxt.dis_close = p7.dis_close;
    p7_nxt.cut = p7.cut;
    p7_nxt.ended = p7.ended;
    p7_nxt.fcause = p7.fcause;
    p7_nxt.plan_sbe = p7.plan_sbe;
    p7_nxt.s = p7.visit ? i_s_rd : '0;
    p7_nxt.s_sbe = i_s_sbe && !p7.s_stale;
    p7_nxt.s_dbe = i_s_dbe && !p7.s_stale;
    p7_nxt.job_gnt = p7.open_now && i_job_rsp.gnt;
    p7_nxt.job = i_job_rsp.job;
    p7_nxt.abort_nd     = p7.sample && p7.a.open && !p7.ctx_abort && p7.c.job_ok && !p7.c.aborted
                        && pend_ab_r[p7.carrier].valid
                        && (pend_ab_r[p7.carrier].job == p7_nxt.s.job)
                        && (pend_ab_r[p7.carrier].gen == gen_r[p7.carrier]);
    p7_nxt.need_page    = p7_nxt.job_gnt
                        || (p7.sample && p7.a.open && !p7.ctx_abort && p7.c.job_ok && !p7.c.aborted
                            && !p7_nxt.abort_nd && (p7.k >= K_W'(PAGE_ENTRIES))
                            && (p7.k[5:0] == '0));
  end

  // generation of each carrier's job, taken at the grant
  always_comb begin
    gen_nxt = gen_r;
    if (p7_nxt.job_gnt) gen_nxt[p7.carrier] = i_job_rsp.gen;
  end

  tnd_tmr_reg #(
      .WIDTH(CARRIERS)
  ) u_gen_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (gen_nxt),
      .o_q    (gen_r),
      .o_err  (tmr_err[4])
  );

  assign unserved = p8.cut && p8.held && !p8.dis_close && !p8.ctx_abort;
  assign end_close = p8.dis_close || unserved;

  // a result still due for a capture aborted after its request is dropped here, so
  // the buffer never sees a result after an aborted close
  assign det_cancel = i_det.valid && cancel_r[i_det.carrier].valid
                    && (cancel_r[i_det.carrier].job == i_det.job)
                    && (cancel_r[i_det.carrier].gen == i_det.gen);

  always_comb begin
    det       = i_det;
    det.valid = i_det.valid && !det_cancel;
  end

  assign o_det = det;

  always_comb begin
    cancel_nxt = cancel_r;
    seen_nxt   = seen_r;
    if (det_cancel) cancel_nxt[i_det.carrier].valid = 1'b0;
    if (det.valid) begin
      seen_nxt[det.carrier].valid = 1'b1;
      seen_nxt[det.carrier].job   = det.job;
      seen_nxt[det.carrier].gen   = det.gen;
    end
    if (p8.open_now) seen_nxt[p8.carrier].valid = 1'b0;
    if (cancel_set) begin
      cancel_nxt[p8.carrier].valid = 1'b1;
      cancel_nxt[p8.carrier].job   = p8.s.job;
      cancel_nxt[p8.carrier].gen   = gen_r[p8.carrier];
    end
    if (i_side_cancel.valid) cancel_nxt[i_side_carrier] = i_side_cancel;
  end

  tnd_tmr_reg #(
      .WIDTH($bits(pend_abort_t) * CARRIERS)
  ) u_cancel_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (cancel_nxt),
      .o_q    (cancel_r),
      .o_err  (tmr_err[1])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(pend_abort_t) * CARRIERS)
  ) u_seen_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (seen_nxt),
      .o_q    (seen_r),
      .o_err  (tmr_err[2])
  );

  // pending not-detected aborts, consumed by the next sample of the carrier; a token
  // must not act, because a sample that follows it closely writes back after it
  always_comb begin
    pend_ab_nxt = pend_ab_r;
    if (p7.sample) pend_ab_nxt[p7.carrier].valid = 1'b0;
    if (det.valid && !det.detected) begin
      pend_ab_nxt[det.carrier].valid = 1'b1;
      pend_ab_nxt[det.carrier].job   = det.job;
      pend_ab_nxt[det.carrier].gen   = det.gen;
    end
  end

  tnd_tmr_reg #(
      .WIDTH($bits(pend_abort_t) * CARRIERS)
  ) u_pend_ab_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (pend_ab_nxt),
      .o_q    (pend_ab_r),
      .o_err  (tmr_err[0])
  );

  // stage 8: page grant, context a write, ring insert
  assign o_page_req = p8.need_page;
  assign page_gnt   = p8.need_page && i_page_gnt;

  always_comb begin
    a_new = p8.a;
    if (p8.sample) begin
      a_new.counter  = (p8.a.counter == '1) ? p8.a.counter : p8.a.counter + 1'b1;
      a_new.ring_pos = p8.a.ring_pos + 1'b1;
      if (p8.fetch) begin
        a_new.start = (p8.fcause == FC_CTRL) ? p8.a.start : p8.entry.start;
        a_new.fetched = 1'b1;
        a_new.fetch_sbe = p8.plan_sbe;
        a_new.fcause = p8.fcause;
      end
      if (p8.due) begin
        a_new.pos     = p8.a.pos + 1'b1;
        a_new.fetched = 1'b0;
      end
      a_new.more = (a_new.pos < p8.count);
      if (p8.open_now) begin
        a_new.open = 1'b1;
        a_new.k    = p8.k + 1'b1;
      end else if (p8.a.open) begin
        a_new.open = !p8.closing;
        a_new.k    = p8.closing ? K_W'(1) : p8.k + 1'b1;
      end else begin
        a_new.k = (p8.a.k >= K_W'(GAP_MAX)) ? K_W'(GAP_MAX) : p8.a.k + 1'b1;
      end
    end
    // a sample that ends an unserved capture has counted itself past the close
    if ((end_close && !p8.sample) || p8.ctx_abort) begin
      a_new.open = 1'b0;
      a_new.k    = K_W'(1);
    end
  end

  // capture actions of this visit, registered into stage 9
  assign storing_mid = p8.held && p8.c.job_ok && !p8.c.aborted && !p8.abort_nd;
  assign page_fail_mid = p8.need_page && !i_page_gnt && !p8.open_now;

  // abort of a capture whose detection request is out and not yet answered; context c keeps
  // the request's mark, because k is gone once context a is lost
  assign det_req_now = p8.in_cap && !p8.open_now && storing_now && (p8.k == K_W'(DET_K));
  assign det_gen_ok = (det.gen == gen_r[p8.carrier]);
  assign det_out = p8.c.det_sent
                 && !(seen_r[p8.carrier].valid && (seen_r[p8.carrier].job == p8.s.job)
                      && (seen_r[p8.carrier].gen == gen_r[p8.carrier]))
                 && !(det.valid && (det.carrier == p8.carrier) && (det.job == p8.s.job)
                      && det_gen_ok);
  assign cancel_set = det_out && (page_fail_mid || ((end_close || p8.ctx_abort) && storing_mid));
  assign storing_now = p8.open_now ? page_gnt : (storing_mid && !page_fail_mid);
  assign word_page = page_gnt ? i_page : p8.s.cur;
  assign engaged_now = {data8.notch[1].engaged, data8.notch[0].engaged};
  assign step_now      = p8.in_cap && !p8.open_now && (p8.c.step_off == '0)
                       && (engaged_now != p8.c.engaged);

  always_comb begin
    c_new = p8.c;
    if (p8.open_now) begin
      c_new         = '0;
      c_new.length  = p8.entry.length;
      c_new.uw      = p8.entry.uw;
      c_new.job_ok  = p8.job_gnt;
      c_new.aborted = p8.job_gnt && !page_gnt;
      c_new.full    = p8.job_gnt && !page_gnt;
      c_new.spacing = p8.spacing;
      c_new.engaged = engaged_now;
      c_new.sbe     = p8.s_sbe;
      c_new.dbe     = p8.s_dbe;
    end else if (p8.a.open) begin
      if (step_now) c_new.step_off = p8.k - K_W'(WINDOW_HALF);
      if (page_gnt && (p8.k == K_W'(PAGE_ENTRIES))) c_new.page1 = i_page;
      c_new.aborted  = p8.c.aborted || p8.abort_nd || page_fail_mid;
      c_new.full     = p8.c.full || page_fail_mid;
      c_new.spacing  = p8.c.spacing || p8.spacing;
      c_new.sbe      = p8.c.sbe || p8.s_sbe;
      c_new.dbe      = p8.c.dbe || p8.s_dbe;
      c_new.det_sent = p8.c.det_sent || det_req_now;
    end

    if (stage_take) begin
      c_new.sbe = c_new.sbe || stage_sbe_r[p8.carrier];
      c_new.dbe = c_new.dbe || stage_dbe_r[p8.carrier];
    end

    // a token leaves the capture as it is, also when an earlier token has lost context a
    if ((p8.a_lost || !p8.sample) && !p8.ctx_abort && !end_close) c_new.live = p8.c.live;
    else c_new.live = a_new.open;
  end

  // staging errors found by a token wait for the carrier's next sample, because a sample
  // that follows the token closely has read context c before the token wrote it
  assign stage_set = !p8.sample && p8.held && !end_close && !p8.ctx_abort && (p8.s_sbe || p8.s_dbe);
  assign stage_take = (p8.sample || end_close) && !p8.open_now;

  always_comb begin
    stage_sbe_nxt = stage_sbe_r;
    stage_dbe_nxt = stage_dbe_r;
    if (p8.sample || end_close) begin
      stage_sbe_nxt[p8.carrier] = 1'b0;
      stage_dbe_nxt[p8.carrier] = 1'b0;
    end
    if (stage_set) begin
      stage_sbe_nxt[p8.carrier] = stage_sbe_r[p8.carrier] || p8.s_sbe;
      stage_dbe_nxt[p8.carrier] = stage_dbe_r[p8.carrier] || p8.s_dbe;
    end
    if (i_side_close) begin
      stage_sbe_nxt[i_side_carrier] = 1'b0;
      stage_dbe_nxt[i_side_carrier] = 1'b0;
    end
  end

  tnd_tmr_reg #(
      .WIDTH(2 * CARRIERS)
  ) u_stage_err_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({stage_sbe_nxt, stage_dbe_nxt}),
      .o_q    ({stage_sbe_r, stage_dbe_r}),
      .o_err  (tmr_err[3])
  );

  always_comb begin
    s_new.s    = p8.s;
    s_new.ring = i_ring;
    if (p8.job_gnt) s_new.s.job = p8.job;
    if (p8.open_now && page_gnt) s_new.s.head = i_page;
    if (page_gnt) s_new.s.cur = i_page;
  end

  always_comb begin
    out_nxt = '0;
    out_nxt.c_we = p8.visit;
    out_nxt.s_we = p8.visit;
    out_nxt.s_err = p8.s_sbe || p8.s_dbe;
    out_nxt.carrier = p8.carrier;
    out_nxt.c = c_new;
    out_nxt.s = s_new;

    out_nxt.buf_wr.valid = p8.in_cap && storing_now && ((p8.k[RING_W-1:0] == '1) || p8.closing);
    out_nxt.buf_wr.addr = {word_page, p8.k[RING_W]};
    out_nxt.buf_wr.data = i_word;

    out_nxt.link_wr.valid = page_gnt && !p8.open_now;
    out_nxt.link_wr.page = p8.s.cur;
    out_nxt.link_wr.next = i_page;

    out_nxt.chain_free.valid = p8.abort_nd || page_fail_mid
                             || ((end_close || p8.ctx_abort) && storing_mid);
    out_nxt.chain_free.head = p8.s.head;
    out_nxt.chain_free.tail = p8.s.cur;

    out_nxt.job_snap.valid = p8.in_cap && !p8.open_now && p8.c.job_ok && (p8.k == K_W'(SNAP_K));
    out_nxt.job_snap.job = p8.s.job;
    out_nxt.job_snap.gen = gen_r[p8.carrier];
    out_nxt.job_snap.snap.notch = data8.notch;
    out_nxt.job_snap.snap.notch_frac = data8.notch_frac;
    out_nxt.job_snap.snap.gain = data8.gain;

    out_nxt.det_req.valid = det_req_now;
    out_nxt.det_req.job = p8.s.job;
    out_nxt.det_req.gen = gen_r[p8.carrier];
    out_nxt.det_req.carrier = p8.carrier;
    out_nxt.det_req.uw = p8.c.uw;
    out_nxt.det_req.page[0] = p8.s.head;
    out_nxt.det_req.page[1] = p8.c.page1;
    out_nxt.det_req.page[2] = p8.s.cur;

    out_nxt.job_close.valid = (p8.closing || end_close || p8.ctx_abort) && p8.c.job_ok;
    out_nxt.job_close.job = p8.s.job;
    out_nxt.job_close.gen = gen_r[p8.carrier];
    out_nxt.job_close.aborted = c_new.aborted || end_close || p8.ctx_abort;
    out_nxt.job_close.cause       = ((p8.dis_close && p8.ctrl_dbe) || p8.ctx_abort) ? CAUSE_CTRL_MEM
                                  : c_new.full ? CAUSE_BUF_FULL
                                  : p8.dis_close ? CAUSE_DISABLED
                                  : unserved ? CAUSE_NO_SAMPLE : CAUSE_NONE;
    out_nxt.job_close.head = out_nxt.job_close.aborted ? '0 : p8.s.head;
    out_nxt.job_close.tail = out_nxt.job_close.aborted ? '0 : word_page;
    out_nxt.job_close.spacing = c_new.spacing;
    out_nxt.job_close.step = (c_new.step_off != '0);
    out_nxt.job_close.step_offset = c_new.step_off;
    out_nxt.job_close.sbe = c_new.sbe;
    out_nxt.job_close.dbe = c_new.dbe || (p8.dis_close && p8.ctrl_dbe) || p8.ctx_abort;
  end

  assign unused_det  = {det.offset, det.coarse_freq, det.sbe, det.dbe};

  assign o_gen       = gen_r;
  assign o_seen      = seen_r;
  assign o_stage_sbe = stage_sbe_r;
  assign o_stage_dbe = stage_dbe_r;

  assign o_p7_nxt    = p7_nxt;
  assign o_a_new     = a_new;
  assign o_out_nxt   = out_nxt;
  assign o_tmr_err   = |tmr_err;

`ifndef SYNTHESIS
  a_job_gnt_on_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p8.job_gnt |-> p8.open_now);
  a_close_not_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(p8.closing && p8.open_now));
  a_capture_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                        (p8.in_cap && !p8.open_now)
                        |-> (p8.k <= {p8.c.length, 1'b0} + K_W'(2 * WINDOW_HALF - 1)));
`endif

endmodule
