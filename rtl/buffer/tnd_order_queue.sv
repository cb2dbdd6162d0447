module tnd_order_queue
  import tnd_pkg::*;
  import tnd_buffer_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick,
    input logic i_init_done,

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

    output logic             o_tr_disp,
    output logic [JOB_W-1:0] o_tr_disp_job,
    output logic             o_cr_disp,
    output logic [JOB_W-1:0] o_cr_disp_job,
    output logic             o_release,
    output logic [JOB_W-1:0] o_release_job,

    output logic      o_lost_header,
    output prot_evt_t o_prot
);

  localparam int NEXT_CHECK_W = secded_check_w(NODE_W);
  localparam int NEXT_W = NODE_W + NEXT_CHECK_W;
  localparam int CSTATE_W = 1 + JOB_W + NODE_W + 1 + RUN_W;
  localparam int TR_OUT_W = 3;
  localparam int N_TMR = 7;

  typedef enum logic [1:0] {
    D_IDLE,
    D_WAIT,
    D_OFFER
  } disp_state_e;

  typedef enum logic [2:0] {
    G_IDLE,
    G_WAIT,
    G_OFFER,
    G_RUN
  } eg_state_e;

  typedef struct packed {
    logic              open;
    logic [JOB_W-1:0]  job;
    logic [NODE_W-1:0] grp_tail;
    logic              run_valid;
    logic [RUN_W-1:0]  run;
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
  logic [TR_OUT_W-1:0] tr_out_r, tr_out_nxt;
  disp_state_e tr_st_r, tr_st_nxt;
  disp_state_e cr_st_r, cr_st_nxt;
  eg_state_e eg_st_r, eg_st_nxt;
  logic [DROP_RUN_W-1:0] run_k_r, run_k_nxt;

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
  logic                            tick_r;
  job_req_t                        s2_req_r;
  job_rsp_t                        s2_rsp_r;
  job_close_t                      s2_close_r;
  logic                            s2_req_valid_r;
  logic                            s2_gnt_r;
  logic                            s2_close_valid_r;
  logic                            s2_tick_r;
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
  prot_evt_t                       runs_prot;
  prot_evt_t                       prot_nxt;
  logic                            lost;

  logic                            seg1;
  logic                            seg2;
  logic                            append;
  logic           [    NODE_W-1:0] app_first;
  logic           [    NODE_W-1:0] app_last;
  logic                            pop;
  logic                            empty_mid;

  // dispatch
  logic                            tr_adv;
  logic                            cr_adv;
  logic           [    NODE_W-1:0] eg_node;
  logic                            eg_is_run;
  logic           [     RUN_W-1:0] eg_run;
  logic           [     JOB_W-1:0] eg_job_num;
  logic                            eg_ready_job;
  logic                            eg_seal;
  logic                            eg_run_done;
  run_rec_t                        eg_rec;
  logic                            eg_rec_dbe;
  logic           [     JOB_W-1:0] tr_job_num;
  logic           [     JOB_W-1:0] cr_job_num;
  tr_job_t                         tr_job_r;
  cr_job_t                         cr_job_r;
  eg_job_t                         eg_job_r;
  eg_job_t                         eg_run_hdr;
  tr_job_t                         tr_load;
  cr_job_t                         cr_load;
  eg_job_t                         eg_load;

  // fields used by the job table, not here
  logic                            unused_fields;
  assign unused_fields = ^{s2_req_r.entry, s2_req_r.n_symbols, s2_req_r.n_data, s2_req_r.cause,
                           s2_req_r.cfg, s2_req_r.dec,
                           s2_close_r.aborted, s2_close_r.cause, s2_close_r.head, s2_close_r.tail,
                           s2_close_r.spacing, s2_close_r.step, s2_close_r.step_offset,
                           s2_close_r.sbe, s2_close_r.dbe, req_cs.job,
                           s2_req_r.valid, s2_rsp_r.gnt, s2_close_r.valid};

  function automatic logic is_run(input logic [NODE_W-1:0] node);
    return node[NODE_W-1];
  endfunction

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
  assign nr_use[0]  = tr_adv && (tr_node_r != q_tail_r);
  assign nr_use[1]  = cr_adv && (cr_node_r != q_tail_r);
  assign nr_use[2]  = pop && !empty_mid;

  assign nr_addr[0] = tr_node_r;
  assign nr_addr[1] = cr_node_r;
  assign nr_addr[2] = q_head_r;


  // input stage
  // the request, its grant and the close are taken a cycle late so the queue
  // logic starts at a flop. the grant stays combinational in the job manager.
  // the close and the tick are delayed with the request to keep their order.
  always_ff @(posedge i_clk) begin
    job_req_r   <= i_job_req;
    job_rsp_r   <= i_job_rsp;
    job_close_r <= i_job_close;
  end

  tnd_tmr_reg #(
      .WIDTH(5)
  ) u_in_r (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_we(1'b1),
      .i_d({
        i_job_req.valid && i_init_done,
        i_job_rsp.gnt,
        i_job_close.valid && i_init_done,
        i_tick,
        lost
      }),
      .o_q({req_valid_r, gnt_r, close_valid_r, tick_r, lost_r}),
      .o_err(tmr_err[4])
  );

  // lookup stage
  // the carrier state and run record of a request are read a cycle before
  // they are used. the request, close and tick move on together, so the order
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
      .WIDTH(4 + CSTATE_W)
  ) u_s2_r (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_we(1'b1),
      .i_d({req_valid_r, gnt_r, close_valid_r, tick_r, look_cs}),
      .o_q({s2_req_valid_r, s2_gnt_r, s2_close_valid_r, s2_tick_r, s2_cs_r}),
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

  // drop run records
  tnd_drop_runs u_drop_runs (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_tick     (s2_tick_r),
      .i_look_addr(cs_r[look_carrier].run),
      .i_look_run (look_cs.run),
      .i_drop     (req && !s2_gnt_r),
      .i_job_req  (s2_req_r),
      .i_cur_valid(req_cs.run_valid),
      .i_cur_run  (req_cs.run),
      .o_new      (run_new),
      .o_new_run  (run_new_idx),
      .o_lost     (lost),
      .i_seal     (eg_seal),
      .i_done     (eg_run_done),
      .i_eg_run   (eg_run),
      .o_eg_rec   (eg_rec),
      .o_eg_dbe   (eg_rec_dbe),
      .o_prot     (runs_prot)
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
    if (s2_gnt_r && !s2_req_r.drop) begin
      req_cs_upd.open      = 1'b1;
      req_cs_upd.job       = s2_rsp_r.job;
      req_cs_upd.grp_tail  = NODE_W'(s2_rsp_r.job);
      req_cs_upd.run_valid = 1'b0;
    end else if (s2_gnt_r) begin
      req_cs_upd.run_valid = 1'b0;
    end else if (run_new) begin
      req_cs_upd.run_valid = 1'b1;
      req_cs_upd.run       = run_new_idx;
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
      .WIDTH      (3 * NODE_W + 3),
      .RESET_VALUE({(2 * NODE_W)'(0), 1'b1, NODE_W'(0), 2'b00})
  ) u_queue_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({q_head_nxt, q_tail_nxt, q_empty_nxt, tr_node_nxt, tr_valid_nxt, cr_valid_nxt}),
      .o_q    ({q_head_r, q_tail_r, q_empty_r, tr_node_r, tr_valid_r, cr_valid_r}),
      .o_err  (tmr_err[2])
  );

  tnd_tmr_reg #(
      .WIDTH(NODE_W + TR_OUT_W + DROP_RUN_W + 2 + 2 + 3)
  ) u_disp_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({cr_node_nxt, tr_out_nxt, run_k_nxt, tr_st_nxt, cr_st_nxt, eg_st_nxt}),
      .o_q    ({cr_node_r, tr_out_r, run_k_r, tr_st_r, cr_st_r, eg_st_r}),
      .o_err  (tmr_err[3])
  );

  // timing recovery: captured and detected jobs in queue order, up to four at once
  assign tr_job_num = tr_node_r[JOB_W-1:0];

  always_comb begin
    tr_st_nxt        = tr_st_r;
    tr_adv           = 1'b0;
    o_row_req[RR_TR] = 1'b0;
    o_row_job[RR_TR] = tr_job_num;
    o_tr_disp        = 1'b0;
    o_tr_disp_job    = tr_job_num;
    unique case (tr_st_r)
      D_IDLE: begin
        if (tr_valid_r) begin
          if (is_run(tr_node_r) || i_f_skip[tr_job_num]) begin
            tr_adv = 1'b1;
          end else if (i_f_closed[tr_job_num] && i_f_go[tr_job_num]
                       && (int'(tr_out_r) < N_TR_LANES)) begin
            o_row_req[RR_TR] = 1'b1;
            if (i_row_gnt[RR_TR]) tr_st_nxt = D_WAIT;
          end
        end
      end
      D_WAIT: begin
        if (i_row_valid[RR_TR]) tr_st_nxt = i_row_dbe ? D_IDLE : D_OFFER;
      end
      D_OFFER: begin
        if (i_tr_job_ready) begin
          tr_st_nxt = D_IDLE;
          tr_adv    = 1'b1;
          o_tr_disp = 1'b1;
        end
      end
      default: tr_st_nxt = D_IDLE;
    endcase
  end

  assign tr_out_nxt = tr_out_r + TR_OUT_W'(o_tr_disp) - TR_OUT_W'(i_tr_done);

  always_comb begin
    tr_load             = '0;
    tr_load.valid       = 1'b1;
    tr_load.job         = tr_job_num;
    tr_load.carrier     = i_row.carrier;
    tr_load.modulation  = i_row.modulation;
    tr_load.code        = i_row.code;
    tr_load.n_symbols   = i_row.tr_field[LEN_W-1:0];
    tr_load.head        = i_row.head;
    tr_load.tail        = i_row.tail;
    tr_load.offset      = i_row.short_field[OFFSET_W-1:0];
    tr_load.coarse_freq = i_row.freq;
    tr_load.snap        = i_row.snap;
    tr_load.kp_shift    = i_row.cfg.tr_kp_shift;
    tr_load.ki_shift    = i_row.cfg.tr_ki_shift;
  end

  always_ff @(posedge i_clk) begin
    if ((tr_st_r == D_WAIT) && i_row_valid[RR_TR]) tr_job_r <= tr_load;
  end

  always_comb begin
    o_tr_job       = tr_job_r;
    o_tr_job.valid = (tr_st_r == D_OFFER);
  end

  // carrier recovery: strictly in queue order once timing recovery is done
  assign cr_job_num = cr_node_r[JOB_W-1:0];

  always_comb begin
    cr_st_nxt        = cr_st_r;
    cr_adv           = 1'b0;
    o_row_req[RR_CR] = 1'b0;
    o_row_job[RR_CR] = cr_job_num;
    o_cr_disp        = 1'b0;
    o_cr_disp_job    = cr_job_num;
    unique case (cr_st_r)
      D_IDLE: begin
        if (cr_valid_r) begin
          if (is_run(cr_node_r) || i_f_skip[cr_job_num]) begin
            cr_adv = 1'b1;
          end else if (i_f_tr[cr_job_num]) begin
            o_row_req[RR_CR] = 1'b1;
            if (i_row_gnt[RR_CR]) cr_st_nxt = D_WAIT;
          end
        end
      end
      D_WAIT: begin
        if (i_row_valid[RR_CR]) cr_st_nxt = i_row_dbe ? D_IDLE : D_OFFER;
      end
      D_OFFER: begin
        if (i_cr_job_ready) begin
          cr_st_nxt = D_IDLE;
          cr_adv    = 1'b1;
          o_cr_disp = 1'b1;
        end
      end
      default: cr_st_nxt = D_IDLE;
    endcase
  end

  always_comb begin
    cr_load             = '0;
    cr_load.valid       = 1'b1;
    cr_load.job         = cr_job_num;
    cr_load.modulation  = i_row.modulation;
    cr_load.code        = i_row.code;
    cr_load.uw          = i_row.uw;
    cr_load.n_data      = i_row.n_data;
    cr_load.head        = i_row.head;
    cr_load.coarse_freq = i_row.freq;
    cr_load.step        = i_row.step;
    cr_load.step_offset = i_row.step_offset;
    cr_load.cfg         = i_row.cfg;
  end

  always_ff @(posedge i_clk) begin
    if ((cr_st_r == D_WAIT) && i_row_valid[RR_CR]) cr_job_r <= cr_load;
  end

  always_comb begin
    o_cr_job       = cr_job_r;
    o_cr_job.valid = (cr_st_r == D_OFFER);
  end

  // egress: the queue head, once both cursors have passed it
  assign eg_node = q_head_r;
  assign eg_is_run = is_run(eg_node);
  assign eg_run = eg_node[RUN_W-1:0];
  assign eg_job_num = eg_node[JOB_W-1:0];

  assign eg_ready_job = !(tr_valid_r && (tr_node_r == eg_node))
                        && !(cr_valid_r && (cr_node_r == eg_node))
                        && i_f_closed[eg_job_num]
                        && (i_f_crd[eg_job_num] ? i_f_cr[eg_job_num] : i_f_skip[eg_job_num]);

  always_comb begin
    eg_st_nxt        = eg_st_r;
    run_k_nxt        = run_k_r;
    eg_seal          = 1'b0;
    eg_run_done      = 1'b0;
    pop              = 1'b0;
    o_row_req[RR_EG] = 1'b0;
    o_row_job[RR_EG] = eg_job_num;
    o_release        = 1'b0;
    o_release_job    = eg_job_num;
    unique case (eg_st_r)
      G_IDLE: begin
        if (!q_empty_r) begin
          if (eg_is_run) begin
            // sealed here, so the count read from the next cycle on is final
            eg_seal   = 1'b1;
            run_k_nxt = '0;
            eg_st_nxt = G_RUN;
          end else if (eg_ready_job) begin
            o_row_req[RR_EG] = 1'b1;
            if (i_row_gnt[RR_EG]) eg_st_nxt = G_WAIT;
          end
        end
      end
      G_WAIT: begin
        if (i_row_valid[RR_EG]) eg_st_nxt = G_OFFER;
      end
      G_OFFER: begin
        if (i_eg_job_ready) begin
          eg_st_nxt = G_IDLE;
          pop       = 1'b1;
          o_release = 1'b1;
        end
      end
      G_RUN: begin
        if (i_eg_job_ready) begin
          if (run_k_r == eg_rec.count - 1'b1) begin
            eg_st_nxt   = G_IDLE;
            pop         = 1'b1;
            eg_run_done = 1'b1;
          end else begin
            run_k_nxt = run_k_r + 1'b1;
          end
        end
      end
      default: eg_st_nxt = G_IDLE;
    endcase
  end

  always_comb begin
    eg_load               = '0;
    eg_load.valid         = 1'b1;
    eg_load.job           = eg_job_num;
    eg_load.carrier       = i_row.carrier;
    eg_load.bank          = i_row.bank;
    eg_load.plan_idx      = i_row.plan_idx;
    eg_load.slot          = i_row.slot;
    eg_load.modulation    = i_row.modulation;
    eg_load.code          = i_row.code;
    eg_load.code_entry    = i_row.cfg.code_entry;
    eg_load.uw            = i_row.uw;
    eg_load.status        = i_row.status;
    eg_load.cause         = i_row.cause;
    eg_load.payload       = i_f_crd[eg_job_num];
    eg_load.snap          = i_row.snap;
    eg_load.step          = i_row.step;
    eg_load.spacing       = i_row.spacing;
    eg_load.timing_offset = i_f_tr[eg_job_num] ? i_row.tr_field : '0;
    eg_load.freq_offset   = i_f_cr[eg_job_num] ? i_row.freq : '0;
    eg_load.esn0          = i_f_cr[eg_job_num] ? i_row.short_field : '0;
    eg_load.sbe           = i_row.sbe;
    eg_load.dbe           = i_row.dbe;
    if (i_f_ctrl[eg_job_num] || i_row_dbe) begin
      eg_load.status        = ST_DROPPED;
      eg_load.cause         = CAUSE_CTRL_MEM;
      eg_load.dbe           = 1'b1;
      eg_load.timing_offset = '0;
      eg_load.freq_offset   = '0;
      eg_load.esn0          = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if ((eg_st_r == G_WAIT) && i_row_valid[RR_EG]) eg_job_r <= eg_load;
  end

  always_comb begin
    eg_run_hdr            = '0;
    eg_run_hdr.valid      = 1'b1;
    eg_run_hdr.carrier    = eg_rec.carrier;
    eg_run_hdr.bank       = eg_rec.bank;
    eg_run_hdr.plan_idx   = PLAN_IDX_W'(eg_rec.first + PLAN_IDX_W'(run_k_r));
    eg_run_hdr.slot       = eg_rec.slot;
    eg_run_hdr.modulation = eg_rec.modulation;
    eg_run_hdr.code       = eg_rec.code;
    eg_run_hdr.uw         = eg_rec.uw;
    eg_run_hdr.status     = ST_DROPPED;
    eg_run_hdr.cause      = CAUSE_NO_JOB;
    eg_run_hdr.dbe        = eg_rec_dbe;
    eg_run_hdr.lost       = eg_rec.lost && (run_k_r == eg_rec.count - 1'b1);
  end

  always_comb begin
    if (eg_st_r == G_RUN) begin
      o_eg_job = eg_run_hdr;
    end else begin
      o_eg_job       = eg_job_r;
      o_eg_job.valid = (eg_st_r == G_OFFER);
    end
  end

  assign o_lost_header = lost_r;

  // protection events
  // registered, because the link read at the queue head is too deep to reach
  // the unit's port in the same cycle
  always_comb begin
    prot_nxt         = '0;
    prot_nxt.tmr_err = |tmr_err;
    prot_nxt.sbe     = (|(nr_sbe & nr_use)) || runs_prot.sbe;
    prot_nxt.dbe     = (|(nr_dbe & nr_use)) || runs_prot.dbe;
    prot_nxt.fatal   = (|(nr_dbe & nr_use)) || runs_prot.fatal;
  end

  tnd_tmr_reg #(
      .WIDTH($bits(prot_evt_t))
  ) u_prot_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (prot_nxt),
      .o_q    (o_prot),
      .o_err  (tmr_err[6])
  );

`ifndef SYNTHESIS
  a_tr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tr_job.valid && !i_tr_job_ready |=> o_tr_job.valid && $stable(
      o_tr_job
  ));
  a_cr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cr_job.valid && !i_cr_job_ready |=> o_cr_job.valid && $stable(
      o_cr_job
  ));
  a_eg_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_eg_job.valid && !i_eg_job_ready |=> o_eg_job.valid && $stable(
      o_eg_job
  ));
  a_tr_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(tr_out_r) <= N_TR_LANES);
  a_tr_done_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tr_done |-> (tr_out_r != '0) || o_tr_disp);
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
  a_run_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (eg_st_r == G_RUN) |-> (eg_rec.count != '0) && (run_k_r < eg_rec.count));
  a_no_dispatch_skip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tr_disp |-> !i_f_skip[tr_job_num] || i_f_ctrl[tr_job_num]);

  // header completeness and order: every request after init yields exactly
  // one header, or is counted lost, and headers of a carrier follow the
  // order of its requests
  typedef struct packed {
    logic                  bank;
    logic [PLAN_IDX_W-1:0] plan_idx;
    logic [SLOT_W-1:0]     slot;
  } burst_id_t;

  burst_id_t pend_q    [N_CARRIERS][$];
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
          if (pend_q[o_eg_job.carrier][0] != {o_eg_job.bank, o_eg_job.plan_idx, o_eg_job.slot}) begin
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
