module tnd_order_queue
  import tnd_pkg::*;
  import tnd_buffer_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,
    input logic i_job_idle,

    // window open and capture close
    input job_req_t   i_job_req,
    input job_rsp_t   i_job_rsp,
    input job_close_t i_job_close,
    input logic       i_tr_done,

    // job state
    input logic [N_JOBS-1:0] i_f_closed,
    input logic [N_JOBS-1:0] i_f_go,
    input logic [N_JOBS-1:0] i_f_skip,
    input logic [N_JOBS-1:0] i_f_tr,
    input logic [N_JOBS-1:0] i_f_cr,
    input logic [N_JOBS-1:0] i_f_crd,
    input logic [N_JOBS-1:0] i_f_ctrl,
    input logic [N_JOBS-1:0] i_f_det_wait,
    input logic [N_JOBS-1:0] i_f_det,
    input logic [N_JOBS-1:0] i_f_stall,
    input logic [N_JOBS-1:0] i_f_gen,

    // watchdogs
    input  logic                           i_eg_idle,
    input  logic                           i_tr_page_refused,
    output logic                           o_stall,
    output logic [  JOB_W-1:0]             o_stall_job,
    output logic [N_WDOGS-1:0][WDOG_W-1:0] o_wdog_count,

    // job table reads
    output logic     [N_ROW_READERS-1:0]            o_row_req,
    output logic     [N_ROW_READERS-1:0][JOB_W-1:0] o_row_job,
    input  logic     [N_ROW_READERS-1:0]            i_row_gnt,
    input  logic     [N_ROW_READERS-1:0]            i_row_valid,
    input  job_row_t                                i_row,
    input  logic                                    i_row_dbe,

    // dispatch
    output tr_job_t o_tr_job,
    input  logic    i_tr_job_ready,
    output cr_job_t o_cr_job,
    input  logic    i_cr_job_ready,
    output eg_job_t o_eg_job,
    input  logic    i_eg_job_ready,

    output logic                    o_tr_disp,
    output logic        [JOB_W-1:0] o_tr_disp_job,
    output logic                    o_cr_disp,
    output logic        [JOB_W-1:0] o_cr_disp_job,
    output logic                    o_release,
    output logic        [JOB_W-1:0] o_release_job,
    output chain_free_t             o_release_chain,

    // plan entries of trailer headers, and the banks they hold
    output logic                         o_plan_rd_req,
    output logic                         o_plan_rd_bank,
    output logic        [PLAN_IDX_W-1:0] o_plan_rd_addr,
    input  logic                         i_plan_rd_gnt,
    input  logic                         i_plan_rd_valid,
    input  plan_entry_t                  i_plan_rd_entry,
    input  logic                         i_plan_rd_dbe,
    output logic        [           1:0] o_drop_hold,

    // superframe tick, and the plan index of a run superframe
    input  logic                        i_tick,
    input  logic        [   SLOT_W-1:0] i_slot,
    input  logic                        i_plan_bank,
    output logic                        o_idx_bank,
    output logic        [CARRIER_W-1:0] o_idx_carrier,
    input  plan_index_t                 i_idx,

    output logic      o_tr_idle,
    output logic      o_lost_header,
    output prot_cnt_t o_prot
);

  localparam int NEXT_CHECK_W = secded_check_w(NODE_W);
  localparam int NEXT_W = NODE_W + NEXT_CHECK_W;
  localparam int CSTATE_W = 1 + JOB_W + NODE_W + 1 + NODE_W;
  localparam int N_TMR = 8;

  typedef struct packed {
    logic              open;
    logic [JOB_W-1:0]  job;
    logic [NODE_W-1:0] grp_tail;
    logic              newest_valid;
    logic [NODE_W-1:0] newest;
  } carrier_state_t;

  logic [ N_TMR-1:0]                   tmr_err;

  // node links, shared by the queue and the open groups
  logic [NEXT_W-1:0]                   next_mem [N_NODES];
  logic [       1:0]                   nw_en;
  logic [       1:0][      NODE_W-1:0] nw_addr;
  logic [       1:0][      NODE_W-1:0] nw_data;
  logic [       1:0][NEXT_CHECK_W-1:0] nw_check;
  logic [       2:0][      NODE_W-1:0] nr_addr;
  logic [       2:0][      NODE_W-1:0] nr_data;
  logic [       2:0]                   nr_sbe;
  logic [       2:0]                   nr_dbe;
  logic [       2:0]                   nr_use;

  // queue and cursors
  logic [NODE_W-1:0] q_head_r, q_head_nxt;
  logic [NODE_W-1:0] q_tail_r, q_tail_nxt;
  logic q_empty_r, q_empty_nxt;
  logic [NODE_W-1:0] tr_node_r, tr_node_nxt;
  logic tr_valid_r, tr_valid_nxt;
  logic [NODE_W-1:0] cr_node_r, cr_node_nxt;
  logic cr_valid_r, cr_valid_nxt;

  // carriers
  carrier_state_t [N_CARRIERS-1:0] cs_r;
  carrier_state_t [N_CARRIERS-1:0] cs_nxt;

  // requests and closes, one and two cycles after the ports
  job_req_t                        job_req_r;
  job_rsp_t                        job_rsp_r;
  job_close_t                      job_close_r;
  logic                            req_valid_r;
  logic                            gnt_r;
  logic                            close_valid_r;
  logic                            lost_r;
  job_req_t                        s2_req_r;
  job_rsp_t                        s2_rsp_r;
  job_close_t                      s2_close_r;
  logic                            s2_req_valid_r;
  logic                            s2_gnt_r;
  logic                            s2_close_valid_r;
  carrier_state_t                  s2_cs_r;
  logic           [ CARRIER_W-1:0] look_carrier;
  carrier_state_t                  look_cs;
  carrier_state_t                  req_cs_upd;
  logic                            req;
  logic                            close_hit;
  logic           [ CARRIER_W-1:0] close_carrier;
  logic           [ CARRIER_W-1:0] req_carrier;
  logic                            req_open;
  carrier_state_t                  req_cs;
  logic           [    NODE_W-1:0] req_node;
  logic                            req_has_node;
  logic                            req_defer;
  logic                            run_new;
  logic           [     RUN_W-1:0] run_new_idx;
  prot_cnt_t                       runs_prot;
  prot_cnt_t                       prot_nxt;
  logic                            unused_cursor_errors;
  logic                            lost;

  logic                            seg1;
  logic                            seg2;
  logic                            append;
  logic           [    NODE_W-1:0] app_first;
  logic           [    NODE_W-1:0] app_last;
  logic                            pop;
  logic                            empty_mid;
  logic                            runs_busy;
  logic                            runs_hold;

  // dispatch
  logic                            tr_adv;
  logic                            cr_adv;
  logic                            eg_seal;
  logic                            eg_load;
  logic                            eg_idle;
  burst_id_t                       head_id;
  logic                            head_id_dbe;
  logic                            id_sbe;
  logic                            id_dbe;
  logic                            id_use;
  burst_id_t                       eg_id;
  trail_t                          eg_trail;
  logic                            eg_trail_dbe;

  // fields used by the job table, not here
  logic                            unused_fields;
  assign unused_fields = ^{s2_req_r.entry, s2_req_r.n_symbols, s2_req_r.n_data, s2_req_r.cause,
                           s2_req_r.cfg, s2_req_r.dec,
                           s2_close_r.aborted, s2_close_r.cause, s2_close_r.head, s2_close_r.tail,
                           s2_close_r.spacing, s2_close_r.step, s2_close_r.step_offset,
                           s2_close_r.sbe, s2_close_r.dbe, req_cs.job,
                           s2_req_r.valid, s2_rsp_r.gnt, s2_close_r.valid, s2_rsp_r.gen,
                           s2_close_r.gen};

  function automatic logic [NODE_W-1:0] run_node(input logic [RUN_W-1:0] run);
    return {1'b1, (NODE_W - 1 - RUN_W)'(0), run};
  endfunction

  // node link array, secded in flops
  for (genvar w = 0; w < 2; w++) begin : g_nw
    tnd_secded_enc #(
        .DATA_W(NODE_W)
    ) u_enc (
        .i_data (nw_data[w]),
        .o_check(nw_check[w])
    );
  end

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < 2; w++) begin
      if (nw_en[w]) next_mem[nw_addr[w]] <= {nw_check[w], nw_data[w]};
    end
  end

  for (genvar r = 0; r < 3; r++) begin : g_nr
    logic [NEXT_W-1:0] word;
    assign word = next_mem[nr_addr[r]];
    tnd_secded_dec #(
        .DATA_W(NODE_W)
    ) u_dec (
        .i_data (word[NODE_W-1:0]),
        .i_check(word[NEXT_W-1:NODE_W]),
        .o_data (nr_data[r]),
        .o_sbe  (nr_sbe[r]),
        .o_dbe  (nr_dbe[r])
    );
  end

  // a link counts only when it is followed, other entries may hold no link yet
  assign nr_use[0] = tr_adv && (tr_node_r != q_tail_r);
  assign nr_use[1] = cr_adv && (cr_node_r != q_tail_r);
  assign nr_use[2] = pop && !empty_mid;

  // a link is counted when egress pops its node, which every cursor has passed, so an
  // error counts once however many cursors read the link
  assign unused_cursor_errors = ^{nr_sbe[1:0], nr_dbe[1:0], nr_use[1:0]};

  assign nr_addr[0] = tr_node_r;
  assign nr_addr[1] = cr_node_r;
  assign nr_addr[2] = q_head_r;


  // input stage
  // the request, its grant and the close are taken a cycle late so the queue
  // logic starts at a flop. the grant stays combinational in the job manager.
  // the close is delayed with the request to keep their order.
  always_ff @(posedge i_clk) begin
    job_req_r   <= i_job_req;
    job_rsp_r   <= i_job_rsp;
    job_close_r <= i_job_close;
  end

  tnd_tmr_reg #(
      .WIDTH(4)
  ) u_in_r (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_we(1'b1),
      .i_d({i_job_req.valid && i_init_done, i_job_rsp.gnt, i_job_close.valid && i_init_done, lost}),
      .o_q({req_valid_r, gnt_r, close_valid_r, lost_r}),
      .o_err(tmr_err[4])
  );

  // lookup stage
  // the carrier state and the words of its newest node are read a cycle before
  // they are used. the request and close move on together, so the order
  // at the ports is kept. the request ahead of this one may change the same
  // carrier in this cycle, so its new state is forwarded.
  assign look_carrier = job_req_r.carrier;

  always_comb begin
    look_cs = cs_r[look_carrier];
    if (close_hit && (close_carrier == look_carrier)) look_cs.open = 1'b0;
    if (req && (req_carrier == look_carrier)) look_cs = req_cs_upd;
  end

  always_ff @(posedge i_clk) begin
    s2_req_r   <= job_req_r;
    s2_rsp_r   <= job_rsp_r;
    s2_close_r <= job_close_r;
  end

  tnd_tmr_reg #(
      .WIDTH(3 + CSTATE_W)
  ) u_s2_r (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_we(1'b1),
      .i_d({req_valid_r, gnt_r, close_valid_r, look_cs}),
      .o_q({s2_req_valid_r, s2_gnt_r, s2_close_valid_r, s2_cs_r}),
      .o_err(tmr_err[5])
  );

  // capture close: the carrier whose open job closes
  always_comb begin
    close_hit     = 1'b0;
    close_carrier = '0;
    for (int c = 0; c < N_CARRIERS; c++) begin
      if (s2_close_valid_r && cs_r[c].open && (cs_r[c].job == s2_close_r.job)) begin
        close_hit     = 1'b1;
        close_carrier = CARRIER_W'(c);
      end
    end
  end

  // window open: a job, a job dropped at once, or a drop run entry
  assign req         = s2_req_valid_r;
  assign req_carrier = s2_req_r.carrier;
  assign req_cs      = s2_cs_r;
  assign req_open    = req_cs.open && !(close_hit && (close_carrier == req_carrier));

  // node identities, trailers and drop run records
  tnd_drop_runs u_drop_runs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_look_addr  (cs_r[look_carrier].newest),
      .i_look_node  (look_cs.newest),
      .i_look_slot  (job_req_r.slot),
      .i_req        (req),
      .i_gnt        (s2_gnt_r),
      .i_gnt_job    (s2_rsp_r.job),
      .i_job_req    (s2_req_r),
      .i_cur_valid  (req_cs.newest_valid),
      .i_cur_node   (req_cs.newest),
      .o_new        (run_new),
      .o_new_run    (run_new_idx),
      .o_lost       (lost),
      .i_eg_node    (q_head_r),
      .i_seal       (eg_seal),
      .i_load       (eg_load),
      .i_pop        (pop),
      .i_eg_idle    (eg_idle),
      .i_idle       (i_job_idle && !runs_busy && eg_idle),
      .o_head_id    (head_id),
      .o_head_id_sbe(id_sbe),
      .o_head_id_dbe(head_id_dbe),
      .o_eg_id      (eg_id),
      .o_eg_trail   (eg_trail),
      .o_eg_dbe     (eg_trail_dbe),
      .o_hold       (runs_hold),
      .o_busy       (runs_busy),
      .o_prot       (runs_prot)
  );

  always_comb begin
    req_node     = '0;
    req_has_node = 1'b0;
    if (req) begin
      if (s2_gnt_r) begin
        req_node     = NODE_W'(s2_rsp_r.job);
        req_has_node = s2_req_r.drop;
      end else if (run_new) begin
        req_node     = run_node(run_new_idx);
        req_has_node = 1'b1;
      end
    end
  end

  assign req_defer = req_has_node && req_open;
  assign seg1      = close_hit;
  assign seg2      = req_has_node && !req_open;
  assign append    = seg1 || seg2;
  assign app_first = seg1 ? NODE_W'(s2_close_r.job) : req_node;
  assign app_last  = seg2 ? req_node : cs_r[close_carrier].grp_tail;

  // carrier state
  always_comb begin
    req_cs_upd = req_cs;
    if (close_hit && (close_carrier == req_carrier)) req_cs_upd.open = 1'b0;
    if (s2_gnt_r) begin
      req_cs_upd.newest_valid = 1'b1;
      req_cs_upd.newest       = NODE_W'(s2_rsp_r.job);
    end else if (run_new) begin
      req_cs_upd.newest_valid = 1'b1;
      req_cs_upd.newest       = run_node(run_new_idx);
    end
    if (s2_gnt_r && !s2_req_r.drop) begin
      req_cs_upd.open     = 1'b1;
      req_cs_upd.job      = s2_rsp_r.job;
      req_cs_upd.grp_tail = NODE_W'(s2_rsp_r.job);
    end
    if (req_defer) req_cs_upd.grp_tail = req_node;
  end

  always_comb begin
    cs_nxt = cs_r;
    if (close_hit) cs_nxt[close_carrier].open = 1'b0;
    if (req) cs_nxt[req_carrier] = req_cs_upd;
  end

  for (genvar c = 0; c < N_CARRIERS; c++) begin : g_cs
    logic cs_err;
    tnd_tmr_reg #(
        .WIDTH(CSTATE_W)
    ) u_cs_r (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (1'b1),
        .i_d    (cs_nxt[c]),
        .o_q    (cs_r[c]),
        .o_err  (cs_err)
    );
  end

  logic [N_CARRIERS-1:0] cs_err_all;
  for (genvar c = 0; c < N_CARRIERS; c++) begin : g_cs_err
    assign cs_err_all[c] = g_cs[c].cs_err;
  end
  assign tmr_err[0] = |cs_err_all;

  assign tmr_err[1] = runs_prot.tmr_err;

  // link writes: the appended segments behind the tail, a close followed by a
  // request in the same cycle, or a request deferred behind its carrier's open job
  always_comb begin
    nw_en   = '0;
    nw_addr = '0;
    nw_data = '0;
    if (append && !empty_mid) begin
      nw_en[0]   = 1'b1;
      nw_addr[0] = q_tail_r;
      nw_data[0] = app_first;
    end
    if (seg1 && seg2) begin
      nw_en[1]   = 1'b1;
      nw_addr[1] = cs_r[close_carrier].grp_tail;
      nw_data[1] = req_node;
    end else if (req_defer) begin
      nw_en[1]   = 1'b1;
      nw_addr[1] = req_cs.grp_tail;
      nw_data[1] = req_node;
    end
  end

  // queue head, tail and cursors
  assign empty_mid = q_empty_r || (pop && (q_head_r == q_tail_r));

  always_comb begin
    q_head_nxt  = (pop && !empty_mid) ? nr_data[2] : q_head_r;
    q_tail_nxt  = q_tail_r;
    q_empty_nxt = empty_mid;
    if (append) begin
      if (empty_mid) q_head_nxt = app_first;
      q_tail_nxt  = app_last;
      q_empty_nxt = 1'b0;
    end
  end

  always_comb begin
    tr_node_nxt  = tr_node_r;
    tr_valid_nxt = tr_valid_r;
    if (tr_adv) begin
      if (tr_node_r != q_tail_r) begin
        tr_node_nxt = nr_data[0];
      end else if (append) begin
        tr_node_nxt = app_first;
      end else begin
        tr_valid_nxt = 1'b0;
      end
    end else if (!tr_valid_r && append) begin
      tr_node_nxt  = app_first;
      tr_valid_nxt = 1'b1;
    end

    cr_node_nxt  = cr_node_r;
    cr_valid_nxt = cr_valid_r;
    if (cr_adv) begin
      if (cr_node_r != q_tail_r) begin
        cr_node_nxt = nr_data[1];
      end else if (append) begin
        cr_node_nxt = app_first;
      end else begin
        cr_valid_nxt = 1'b0;
      end
    end else if (!cr_valid_r && append) begin
      cr_node_nxt  = app_first;
      cr_valid_nxt = 1'b1;
    end
  end

  // the queue starts empty
  tnd_tmr_reg #(
      .WIDTH      (4 * NODE_W + 3),
      .RESET_VALUE({(2 * NODE_W)'(0), 1'b1, NODE_W'(0), 2'b00, NODE_W'(0)})
  ) u_queue_r (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_we(1'b1),
      .i_d({
        q_head_nxt, q_tail_nxt, q_empty_nxt, tr_node_nxt, tr_valid_nxt, cr_valid_nxt, cr_node_nxt
      }),
      .o_q({q_head_r, q_tail_r, q_empty_r, tr_node_r, tr_valid_r, cr_valid_r, cr_node_r}),
      .o_err(tmr_err[2])
  );

  // dispatch to timing recovery, carrier recovery and egress
  tnd_order_dispatch u_dispatch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tr_done      (i_tr_done),
      .i_q_empty      (q_empty_r),
      .i_q_head       (q_head_r),
      .i_tr_valid     (tr_valid_r),
      .i_tr_node      (tr_node_r),
      .i_cr_valid     (cr_valid_r),
      .i_cr_node      (cr_node_r),
      .i_eg_id        (head_id),
      .i_eg_id_dbe    (head_id_dbe),
      .i_eg_copy_id   (eg_id),
      .i_eg_trail     (eg_trail),
      .i_eg_trail_dbe (eg_trail_dbe),
      .o_tr_adv       (tr_adv),
      .o_cr_adv       (cr_adv),
      .o_pop          (pop),
      .o_eg_seal      (eg_seal),
      .o_eg_load      (eg_load),
      .o_eg_idle      (eg_idle),
      .i_tick         (i_tick),
      .i_slot         (i_slot),
      .i_plan_bank    (i_plan_bank),
      .o_idx_bank     (o_idx_bank),
      .o_idx_carrier  (o_idx_carrier),
      .i_idx          (i_idx),
      .o_plan_rd_req  (o_plan_rd_req),
      .o_plan_rd_bank (o_plan_rd_bank),
      .o_plan_rd_addr (o_plan_rd_addr),
      .i_plan_rd_gnt  (i_plan_rd_gnt),
      .i_plan_rd_valid(i_plan_rd_valid),
      .i_plan_rd_entry(i_plan_rd_entry),
      .i_plan_rd_dbe  (i_plan_rd_dbe),
      .i_f_closed     (i_f_closed),
      .i_f_go         (i_f_go),
      .i_f_skip       (i_f_skip),
      .i_f_tr         (i_f_tr),
      .i_f_cr         (i_f_cr),
      .i_f_crd        (i_f_crd),
      .i_f_ctrl       (i_f_ctrl),
      .i_f_det_wait   (i_f_det_wait),
      .i_f_stall      (i_f_stall),
      .i_f_gen        (i_f_gen),
      .o_row_req      (o_row_req),
      .o_row_job      (o_row_job),
      .i_row_gnt      (i_row_gnt),
      .i_row_valid    (i_row_valid),
      .i_row          (i_row),
      .i_row_dbe      (i_row_dbe),
      .o_tr_job       (o_tr_job),
      .i_tr_job_ready (i_tr_job_ready),
      .o_cr_job       (o_cr_job),
      .i_cr_job_ready (i_cr_job_ready),
      .o_eg_job       (o_eg_job),
      .i_eg_job_ready (i_eg_job_ready),
      .o_tr_disp      (o_tr_disp),
      .o_tr_disp_job  (o_tr_disp_job),
      .o_cr_disp      (o_cr_disp),
      .o_cr_disp_job  (o_cr_disp_job),
      .o_release      (o_release),
      .o_release_job  (o_release_job),
      .o_release_chain(o_release_chain),
      .o_tr_idle      (o_tr_idle),
      .o_tmr_err      (tmr_err[3])
  );

  tnd_job_watchdog u_watchdog (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_q_empty        (q_empty_r),
      .i_q_head         (q_head_r),
      .i_tr_valid       (tr_valid_r),
      .i_tr_node        (tr_node_r),
      .i_cr_valid       (cr_valid_r),
      .i_cr_node        (cr_node_r),
      .i_f_closed       (i_f_closed),
      .i_f_det          (i_f_det),
      .i_f_skip         (i_f_skip),
      .i_f_tr           (i_f_tr),
      .i_f_cr           (i_f_cr),
      .i_f_crd          (i_f_crd),
      .i_f_det_wait     (i_f_det_wait),
      .i_eg_idle        (i_eg_idle),
      .i_tr_page_refused(i_tr_page_refused),
      .o_stall          (o_stall),
      .o_stall_job      (o_stall_job),
      .o_count          (o_wdog_count),
      .o_tmr_err        (tmr_err[7])
  );

  assign o_lost_header = lost_r;

  // identity word errors, counted by the drop runs when egress pops the node and named
  // here for the coverage points
  logic unused_id;
  assign id_dbe    = head_id_dbe;
  assign id_use    = pop;
  assign unused_id = ^{id_sbe, id_dbe, id_use};

  // a request without a job holds the plan while it passes the two stages, until it is
  // counted. egress may read either bank for a run, so both are held
  assign o_drop_hold = {2{runs_hold || (req_valid_r && !gnt_r) || (s2_req_valid_r && !s2_gnt_r)}};

  // protection events
  // registered, because the link read at the queue head is too deep to reach
  // the unit's port in the same cycle
  always_comb begin
    prot_nxt         = '0;
    prot_nxt.tmr_err = |tmr_err;
    prot_nxt.sbe     = PCNT_W'(nr_sbe[2] && nr_use[2]) + runs_prot.sbe;
    prot_nxt.dbe     = PCNT_W'(nr_dbe[2] && nr_use[2]) + runs_prot.dbe;
    prot_nxt.fatal   = PCNT_W'(nr_dbe[2] && nr_use[2]) + runs_prot.fatal;
  end

  tnd_tmr_reg #(
      .WIDTH($bits(prot_cnt_t))
  ) u_prot_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (prot_nxt),
      .o_q    (o_prot),
      .o_err  (tmr_err[6])
  );

`ifndef SYNTHESIS
  a_one_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req && s2_gnt_r && !s2_req_r.drop |-> !req_open);
  a_close_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_close_valid_r |-> close_hit);
  a_look_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req |-> (req_cs == cs_r[req_carrier]));
  a_tr_not_popped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop |-> !(tr_valid_r && (tr_node_r == q_head_r)) && !(cr_valid_r && (cr_node_r == q_head_r)));
  a_empty_cursors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q_empty_r |-> !tr_valid_r && !cr_valid_r);

  // header completeness and order: every request after init yields exactly
  // one header, or is counted lost, and headers of a carrier follow the
  // order of its requests
  typedef struct packed {
    logic                  bank;
    logic [PLAN_IDX_W-1:0] plan_idx;
    logic [SLOT_W-1:0]     slot;
  } plan_pos_t;

  plan_pos_t pend_q    [N_CARRIERS][$];
  logic      hdr_err_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < N_CARRIERS; c++) pend_q[c].delete();
      hdr_err_r <= 1'b0;
    end else begin
      if (o_eg_job.valid && i_eg_job_ready) begin
        if (pend_q[o_eg_job.carrier].size() == 0) begin
          hdr_err_r <= 1'b1;
        end else begin
          // a header with dbe may name another burst
          if (!o_eg_job.dbe
              && (pend_q[o_eg_job.carrier][0] != {o_eg_job.bank, o_eg_job.plan_idx, o_eg_job.slot})) begin
            hdr_err_r <= 1'b1;
          end
          void'(pend_q[o_eg_job.carrier].pop_front());
        end
      end
      if (req && !lost) begin
        pend_q[req_carrier].push_back({s2_req_r.bank, s2_req_r.plan_idx, s2_req_r.slot});
      end
    end
  end

  a_header_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !hdr_err_r);
`endif

endmodule
