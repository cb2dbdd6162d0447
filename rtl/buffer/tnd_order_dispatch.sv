module tnd_order_dispatch
  import tnd_pkg::*;
  import tnd_buffer_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tr_done,

    // queue head and cursors
    input logic                   i_q_empty,
    input logic      [NODE_W-1:0] i_q_head,
    input logic                   i_tr_valid,
    input logic      [NODE_W-1:0] i_tr_node,
    input logic                   i_cr_valid,
    input logic      [NODE_W-1:0] i_cr_node,
    input run_rec_t               i_eg_rec,
    input logic                   i_eg_rec_dbe,
    input burst_id_t              i_eg_id,
    input logic                   i_eg_id_dbe,

    output logic o_tr_adv,
    output logic o_cr_adv,
    output logic o_pop,
    output logic o_eg_seal,
    output logic o_eg_run_done,

    // job state
    input logic [N_JOBS-1:0] i_f_closed,
    input logic [N_JOBS-1:0] i_f_go,
    input logic [N_JOBS-1:0] i_f_skip,
    input logic [N_JOBS-1:0] i_f_tr,
    input logic [N_JOBS-1:0] i_f_cr,
    input logic [N_JOBS-1:0] i_f_crd,
    input logic [N_JOBS-1:0] i_f_ctrl,
    input logic [N_JOBS-1:0] i_f_det_wait,
    input logic [N_JOBS-1:0] i_f_stall,
    input logic [N_JOBS-1:0] i_f_gen,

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
    output logic                    o_tr_idle,
    output logic                    o_tmr_err
);

  localparam int TR_OUT_W = 3;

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

  logic        [    NODE_W-1:0] tr_node_r;
  logic                         tr_valid_r;
  logic        [    NODE_W-1:0] cr_node_r;
  logic                         cr_valid_r;
  logic                         q_empty_r;
  logic        [  TR_OUT_W-1:0] tr_out_r;
  logic        [  TR_OUT_W-1:0] tr_out_nxt;
  disp_state_e                  tr_st_r;
  disp_state_e                  tr_st_nxt;
  disp_state_e                  cr_st_r;
  disp_state_e                  cr_st_nxt;
  eg_state_e                    eg_st_r;
  eg_state_e                    eg_st_nxt;
  logic        [DROP_RUN_W-1:0] run_k_r;
  logic        [DROP_RUN_W-1:0] run_k_nxt;

  logic                         tr_adv;
  logic                         cr_adv;
  logic                         pop;
  logic        [    NODE_W-1:0] eg_node;
  logic                         eg_is_run;
  logic        [     JOB_W-1:0] eg_job_num;
  logic                         eg_ready_job;
  logic                         eg_seal;
  logic                         eg_run_done;
  run_rec_t                     eg_rec;
  logic                         eg_rec_dbe;
  logic        [     JOB_W-1:0] tr_job_num;
  logic        [     JOB_W-1:0] cr_job_num;
  tr_job_t                      tr_job_r;
  cr_job_t                      cr_job_r;
  eg_job_t                      eg_job_r;
  eg_job_t                      eg_run_hdr;
  tr_job_t                      tr_load;
  cr_job_t                      cr_load;
  eg_job_t                      eg_load;
  chain_free_t                  eg_chain_r;
  logic                         disp_err;
  logic                         chain_err;

  function automatic logic is_run(input logic [NODE_W-1:0] node);
    return node[NODE_W-1];
  endfunction

  assign tr_node_r     = i_tr_node;
  assign tr_valid_r    = i_tr_valid;
  assign cr_node_r     = i_cr_node;
  assign cr_valid_r    = i_cr_valid;
  assign q_empty_r     = i_q_empty;
  assign eg_rec        = i_eg_rec;
  assign eg_rec_dbe    = i_eg_rec_dbe;

  assign o_tr_adv      = tr_adv;
  assign o_cr_adv      = cr_adv;
  assign o_pop         = pop;
  assign o_eg_seal     = eg_seal;
  assign o_eg_run_done = eg_run_done;
  assign o_tr_idle     = (tr_out_r == '0);

  tnd_tmr_reg #(
      .WIDTH(TR_OUT_W + DROP_RUN_W + 2 + 2 + 3)
  ) u_disp_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({tr_out_nxt, run_k_nxt, tr_st_nxt, cr_st_nxt, eg_st_nxt}),
      .o_q    ({tr_out_r, run_k_r, tr_st_r, cr_st_r, eg_st_r}),
      .o_err  (disp_err)
  );

  assign o_tmr_err  = disp_err || chain_err;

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
    tr_load.gen         = i_f_gen[tr_job_num];
    tr_load.carrier     = i_row.carrier;
    tr_load.modulation  = i_row.modulation;
    tr_load.code        = i_row.code;
    tr_load.n_symbols   = i_row.n_symbols;
    tr_load.head        = i_row.head;
    tr_load.tail        = i_row.tail;
    tr_load.offset      = i_row.short_field[OFFSET_W-1:0];
    tr_load.frac        = i_row.uw_frac;
    tr_load.coarse_freq = i_row.freq;
    tr_load.snap        = i_row.snap;
    tr_load.kp_shift    = i_row.cfg.tr_loop.kp_shift;
    tr_load.ki_shift    = i_row.cfg.tr_loop.ki_shift;
    tr_load.kp2_shift   = i_row.cfg.tr_loop.kp2_shift;
    tr_load.ki2_shift   = i_row.cfg.tr_loop.ki2_shift;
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
    cr_load.gen         = i_f_gen[cr_job_num];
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
  assign eg_node = i_q_head;
  assign eg_is_run = is_run(eg_node);
  assign eg_job_num = eg_node[JOB_W-1:0];

  assign eg_ready_job = !(tr_valid_r && (tr_node_r == eg_node))
                        && !(cr_valid_r && (cr_node_r == eg_node))
                        && i_f_closed[eg_job_num] && !i_f_det_wait[eg_job_num]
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
    eg_load.timing_offset = i_f_tr[eg_job_num] ? TOFF_W'(i_row.cfg.tr_loop) : '0;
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
      // the row's own identity may be broken, so the copy made at the grant is taken
      // to keep the carrier's headers in plan order
      if (!i_eg_id_dbe) begin
        eg_load.carrier  = i_eg_id.carrier;
        eg_load.bank     = i_eg_id.bank;
        eg_load.plan_idx = i_eg_id.plan_idx;
        eg_load.slot     = i_eg_id.slot;
      end
    end else if (i_f_stall[eg_job_num]) begin
      eg_load.status        = ST_DROPPED;
      eg_load.cause         = CAUSE_STALLED;
      eg_load.timing_offset = '0;
      eg_load.freq_offset   = '0;
      eg_load.esn0          = '0;
    end
  end

  // The descriptor waits for egress, which pairs it with a decoder result by
  // order alone, so the fields that steer egress are triplicated. The rest is
  // header data.
  localparam int EG_STEER_W = 1 + $bits(burst_status_e) + $bits(drop_cause_e) + $bits(code_entry_t);

  eg_job_t                  eg_data_r;
  logic    [EG_STEER_W-1:0] eg_steer_d;
  logic    [EG_STEER_W-1:0] eg_steer_r;
  logic                     unused_eg_data;

  always_ff @(posedge i_clk) begin
    if ((eg_st_r == G_WAIT) && i_row_valid[RR_EG]) eg_data_r <= eg_load;
  end

  assign eg_steer_d = {eg_load.payload, eg_load.status, eg_load.cause, eg_load.code_entry};

  // the chain of a job ended by a watchdog goes back with its release, if the row is good;
  // the steering fields share its register
  tnd_tmr_reg #(
      .WIDTH($bits(chain_free_t) + EG_STEER_W)
  ) u_eg_chain_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   ((eg_st_r == G_WAIT) && i_row_valid[RR_EG]),
      .i_d    ({!i_row_dbe, i_row.head, i_row.tail, eg_steer_d}),
      .o_q    ({eg_chain_r, eg_steer_r}),
      .o_err  (chain_err)
  );

  always_comb begin
    eg_job_r = eg_data_r;
    {eg_job_r.payload, eg_job_r.status, eg_job_r.cause, eg_job_r.code_entry} = eg_steer_r;
  end

  assign unused_eg_data = ^{eg_data_r.payload, eg_data_r.status, eg_data_r.cause, eg_data_r.code_entry};

  assign o_release_chain = eg_chain_r;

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
  a_run_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (eg_st_r == G_RUN) |-> (eg_rec.count != '0) && (run_k_r < eg_rec.count));
  a_no_dispatch_skip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tr_disp |-> !i_f_skip[tr_job_num] || i_f_ctrl[tr_job_num]);
`endif

endmodule
