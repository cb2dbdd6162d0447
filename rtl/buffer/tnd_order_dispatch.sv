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
    input burst_id_t              i_eg_id,
    input logic                   i_eg_id_dbe,
    input burst_id_t              i_eg_copy_id,
    input trail_t                 i_eg_trail,
    input logic                   i_eg_trail_dbe,

    output logic o_tr_adv,
    output logic o_cr_adv,
    output logic o_pop,
    output logic o_eg_seal,
    output logic o_eg_load,
    output logic o_eg_idle,

    // superframe tick, for the plan bank history
    input logic              i_tick,
    input logic [SLOT_W-1:0] i_slot,
    input logic              i_plan_bank,

    // carrier plan index of a run superframe, combinational
    output logic                        o_idx_bank,
    output logic        [CARRIER_W-1:0] o_idx_carrier,
    input  plan_index_t                 i_idx,

    // plan entries of trailer headers
    output logic                         o_plan_rd_req,
    output logic                         o_plan_rd_bank,
    output logic        [PLAN_IDX_W-1:0] o_plan_rd_addr,
    input  logic                         i_plan_rd_gnt,
    input  logic                         i_plan_rd_valid,
    input  plan_entry_t                  i_plan_rd_entry,
    input  logic                         i_plan_rd_dbe,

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

  typedef enum logic [3:0] {
    G_IDLE,
    G_WAIT,
    G_OFFER,
    G_LOAD,
    G_SEG,
    G_SEG_BANK,
    G_SEG_INDEX,
    G_TRAIL_READ,
    G_TRAIL_WAIT,
    G_TRAIL_OFFER
  } eg_state_e;

  // segment a, a whole superframe of the run, or the run's last superframe
  typedef enum logic [1:0] {
    S_A,
    S_MID,
    S_B
  } seg_kind_e;

  // one segment of a trailer
  typedef struct packed {
    seg_kind_e             kind;
    logic [RUN_DIST_W-1:0] distance;
    logic [RUN_DIST_W-1:0] run_first;
    logic [RUN_DIST_W-1:0] run_last;
    logic                  bank;
    logic [PLAN_IDX_W-1:0] first;
    logic [SLOT_W-1:0]     slot;
    logic [PLAN_CNT_W-1:0] count;
    logic                  stale;
  } run_seg_t;

  // fields of a trailer header that differ between headers
  typedef struct packed {
    logic [CARRIER_W-1:0]  carrier;
    logic                  bank;
    logic [PLAN_IDX_W-1:0] plan_idx;
    logic [SLOT_W-1:0]     slot;
    mod_e                  modulation;
    logic [CODE_W-1:0]     code;
    logic [UW_IDX_W-1:0]   uw;
    logic                  dbe;
    logic                  lost;
  } trail_hdr_t;

  logic        [       NODE_W-1:0] tr_node_r;
  logic                            tr_valid_r;
  logic        [       NODE_W-1:0] cr_node_r;
  logic                            cr_valid_r;
  logic                            q_empty_r;
  logic        [     TR_OUT_W-1:0] tr_out_r;
  logic        [     TR_OUT_W-1:0] tr_out_nxt;
  disp_state_e                     tr_st_r;
  disp_state_e                     tr_st_nxt;
  disp_state_e                     cr_st_r;
  disp_state_e                     cr_st_nxt;
  eg_state_e                       eg_st_r;
  eg_state_e                       eg_st_nxt;
  logic        [TRAIL_COUNT_W-1:0] run_k_r;
  logic        [TRAIL_COUNT_W-1:0] run_k_nxt;
  run_seg_t                        seg_r;
  run_seg_t                        seg_nxt;
  logic                            seg_next;
  seg_kind_e                       next_kind;
  logic        [   RUN_DIST_W-1:0] next_dist;
  logic        [       SLOT_W-1:0] elapsed;
  logic        [       SLOT_W-1:0] slot_r;
  logic                            slot_err;
  logic        [   RUN_DIST_W-1:0] last_bound;
  logic        [   RUN_DIST_W-1:0] run_last;
  logic        [   RUN_DIST_W-1:0] run_first;
  logic        [TRAIL_COUNT_W-1:0] count_a;
  logic        [TRAIL_COUNT_W-1:0] count_b;
  logic                            next_none;
  logic        [   HIST_DEPTH-1:0] bank_hist_r;
  logic        [   HIST_DEPTH-1:0] bank_hist_nxt;
  logic                            hist_we_r;
  logic                            seg_err;
  logic                            hist_err;
  logic                            hist_err_we;
  logic                            hist_err_bits;

  logic                            tr_adv;
  logic                            cr_adv;
  logic                            pop;
  logic        [       NODE_W-1:0] eg_node;
  logic                            eg_is_run;
  logic        [        JOB_W-1:0] eg_job_num;
  logic                            eg_ready_job;
  logic                            eg_seal;
  logic                            eg_load_copy;
  logic                            eg_head_free;
  logic                            eg_trail_last;
  logic                            eg_node_last;
  logic                            eg_job_lost;
  trail_hdr_t                      eg_trail_r;
  eg_job_t                         eg_trail_hdr;
  logic        [        JOB_W-1:0] tr_job_num;
  logic        [        JOB_W-1:0] cr_job_num;
  tr_job_t                         tr_job_r;
  cr_job_t                         cr_job_r;
  eg_job_t                         eg_job_r;
  trail_hdr_t                      eg_run_hdr;
  tr_job_t                         tr_load;
  cr_job_t                         cr_load;
  eg_job_t                         eg_load;
  chain_free_t                     eg_chain_r;
  logic                            disp_err;
  logic                            chain_err;
  logic                            id_err;
  logic                            trail_err;

  // a dropped header takes only modulation, code and uw from its plan entry
  logic                            unused_plan;
  assign unused_plan = ^{i_plan_rd_entry.rsvd, i_plan_rd_entry.length, i_plan_rd_entry.start,
                         i_plan_rd_entry.carrier};

  function automatic logic is_run(input logic [NODE_W-1:0] node);
    return node[NODE_W-1];
  endfunction

  assign tr_node_r  = i_tr_node;
  assign tr_valid_r = i_tr_valid;
  assign cr_node_r  = i_cr_node;
  assign cr_valid_r = i_cr_valid;
  assign q_empty_r  = i_q_empty;

  assign o_tr_adv   = tr_adv;
  assign o_cr_adv   = cr_adv;
  assign o_pop      = pop;
  assign o_eg_seal  = eg_seal;
  assign o_eg_load  = eg_load_copy;
  assign o_eg_idle  = (eg_st_r == G_IDLE);
  assign o_tr_idle  = (tr_out_r == '0);

  tnd_tmr_reg #(
      .WIDTH(TR_OUT_W + TRAIL_COUNT_W + 2 + 2 + 4)
  ) u_disp_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({tr_out_nxt, run_k_nxt, tr_st_nxt, cr_st_nxt, eg_st_nxt}),
      .o_q    ({tr_out_r, run_k_r, tr_st_r, cr_st_r, eg_st_r}),
      .o_err  (disp_err)
  );

  assign o_tmr_err  = disp_err || chain_err || id_err || trail_err || seg_err || hist_err || slot_err;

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

  assign eg_head_free = !(tr_valid_r && (tr_node_r == eg_node)) && !(cr_valid_r && (cr_node_r == eg_node));

  assign eg_ready_job = eg_head_free
                        && i_f_closed[eg_job_num] && !i_f_det_wait[eg_job_num]
                        && (i_f_crd[eg_job_num] ? i_f_cr[eg_job_num] : i_f_skip[eg_job_num]);

  // plan bank history, by the low bits of the slot count
  // written the cycle after the tick, when the bank that becomes active is known
  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_hist_we_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (i_tick),
      .o_q    (hist_we_r),
      .o_err  (hist_err_we)
  );

  always_comb begin
    bank_hist_nxt = bank_hist_r;
    bank_hist_nxt[i_slot[HIST_W-1:0]] = i_plan_bank;
  end

  tnd_tmr_reg #(
      .WIDTH(HIST_DEPTH)
  ) u_bank_hist_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (hist_we_r),
      .i_d    (bank_hist_nxt),
      .o_q    (bank_hist_r),
      .o_err  (hist_err_bits)
  );

  assign hist_err = hist_err_we || hist_err_bits;

  // slot count of this superframe, a cycle late, to keep the port off the segment setup
  tnd_tmr_reg #(
      .WIDTH(SLOT_W)
  ) u_slot_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (i_slot),
      .o_q    (slot_r),
      .o_err  (slot_err)
  );

  // trailer segments
  // a segment is set up in its own states and registered, because its bank comes from the
  // history and its range from the plan index, both far from the decoded trailer
  always_comb begin
    next_kind = S_B;
    next_dist = seg_r.distance;
    next_none = 1'b0;
    unique case (seg_r.kind)
      S_A: begin
        next_none = (seg_r.run_last == '0);
        if (seg_r.run_first < seg_r.run_last) begin
          next_kind = S_MID;
          next_dist = seg_r.run_first;
        end
      end
      S_MID: begin
        if (RUN_DIST_W'(seg_r.distance + 1'b1) < seg_r.run_last) begin
          next_kind = S_MID;
          next_dist = RUN_DIST_W'(seg_r.distance + 1'b1);
        end
      end
      default: next_none = 1'b1;
    endcase
  end

  // a trailer with a double error sends only superframes that have begun since the node's
  // own, and no entry twice
  assign elapsed    = slot_r - i_eg_copy_id.slot;
  assign last_bound = (elapsed[SLOT_W-1:RUN_DIST_W] != '0) ? '1 : elapsed[RUN_DIST_W-1:0];

  always_comb begin
    run_last  = i_eg_trail.last;
    run_first = i_eg_trail.first;
    count_a   = i_eg_trail.count_a;
    count_b   = i_eg_trail.count_b;
    if (i_eg_trail_dbe) begin
      if (run_last > last_bound) run_last = last_bound;
      if (run_first > run_last) run_first = run_last;
      if (run_first == '0) run_first = RUN_DIST_W'(1);
      if (count_a > TRAIL_COUNT_W'(PLAN_DEPTH - 1)) count_a = TRAIL_COUNT_W'(PLAN_DEPTH - 1);
      if (count_b > TRAIL_COUNT_W'(PLAN_DEPTH)) count_b = TRAIL_COUNT_W'(PLAN_DEPTH);
    end
  end

  assign o_idx_bank    = seg_r.bank;
  assign o_idx_carrier = i_eg_copy_id.carrier;

  always_comb begin
    seg_nxt = seg_r;
    unique case (eg_st_r)
      G_OFFER, G_LOAD: begin
        seg_nxt.kind = S_A;
        seg_nxt.distance = '0;
      end
      G_SEG: begin
        seg_nxt.stale = 1'b0;
        unique case (seg_r.kind)
          S_A: begin
            seg_nxt.bank      = i_eg_copy_id.bank;
            seg_nxt.first     = PLAN_IDX_W'(i_eg_copy_id.plan_idx + 1'b1);
            seg_nxt.slot      = i_eg_copy_id.slot;
            seg_nxt.count     = PLAN_CNT_W'(count_a);
            seg_nxt.run_first = run_first;
            seg_nxt.run_last  = run_last;
          end
          S_MID: begin
            seg_nxt.slot = i_eg_copy_id.slot + SLOT_W'(seg_r.distance);
          end
          default: begin
            seg_nxt.bank  = i_eg_trail.bank_b;
            seg_nxt.first = i_eg_trail.first_b;
            seg_nxt.slot  = i_eg_copy_id.slot + SLOT_W'(seg_r.run_last);
            seg_nxt.count = PLAN_CNT_W'(count_b);
          end
        endcase
      end
      G_SEG_BANK: begin
        // the history has been written over once the superframe is this far behind
        seg_nxt.bank  = bank_hist_r[seg_r.slot[HIST_W-1:0]];
        seg_nxt.stale = ((slot_r - seg_r.slot) >> HIST_W) != '0;
      end
      G_SEG_INDEX: begin
        seg_nxt.first = i_idx.first;
        seg_nxt.count = i_idx.count;
      end
      default: ;
    endcase
    if (seg_next) begin
      seg_nxt.kind = next_kind;
      seg_nxt.distance = next_dist;
    end
  end

  tnd_tmr_reg #(
      .WIDTH($bits(run_seg_t))
  ) u_seg_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (seg_nxt),
      .o_q    (seg_r),
      .o_err  (seg_err)
  );

  assign eg_trail_last = (PLAN_CNT_W'(run_k_r) == seg_r.count - 1'b1);
  assign eg_node_last = eg_trail_last && ((seg_r.kind == S_B) || (seg_r.run_last == '0));
  assign eg_job_lost = i_eg_trail.lost && (i_eg_trail.count_a == '0) && (i_eg_trail.last == '0);

  // The entry of a trailer header is read in its own cycle, from the registered segment
  // and count, because the address leaves the unit.
  assign o_plan_rd_bank = seg_r.bank;
  assign o_plan_rd_addr = PLAN_IDX_W'(seg_r.first + PLAN_IDX_W'(run_k_r));

  always_comb begin
    eg_st_nxt        = eg_st_r;
    run_k_nxt        = run_k_r;
    seg_next         = 1'b0;
    eg_seal          = 1'b0;
    eg_load_copy     = 1'b0;
    pop              = 1'b0;
    o_plan_rd_req    = 1'b0;
    o_row_req[RR_EG] = 1'b0;
    o_row_job[RR_EG] = eg_job_num;
    o_release        = 1'b0;
    o_release_job    = eg_job_num;
    unique case (eg_st_r)
      G_IDLE: begin
        if (!q_empty_r) begin
          if (eg_is_run) begin
            // sealed here, so the trailer copied in the next cycle is final
            if (eg_head_free) begin
              eg_seal   = 1'b1;
              eg_st_nxt = G_LOAD;
            end
          end else if (eg_ready_job) begin
            o_row_req[RR_EG] = 1'b1;
            if (i_row_gnt[RR_EG]) begin
              eg_seal   = 1'b1;
              eg_st_nxt = G_WAIT;
            end
          end
        end
      end
      G_WAIT: begin
        if (i_row_valid[RR_EG]) begin
          eg_load_copy = 1'b1;
          eg_st_nxt    = G_OFFER;
        end
      end
      G_OFFER: begin
        if (i_eg_job_ready) begin
          pop = 1'b1;
          o_release = 1'b1;
          run_k_nxt = '0;
          if ((i_eg_trail.count_a == '0) && (i_eg_trail.last == '0) && !i_eg_trail_dbe) begin
            eg_st_nxt = G_IDLE;
          end else begin
            eg_st_nxt = G_SEG;
          end
        end
      end
      G_LOAD: begin
        // the record is copied and popped at once, its headers come from the copy
        eg_load_copy = 1'b1;
        pop          = 1'b1;
        run_k_nxt    = '0;
        eg_st_nxt    = G_SEG;
      end
      G_SEG: begin
        if (seg_r.kind == S_MID) begin
          eg_st_nxt = G_SEG_BANK;
        end else begin
          eg_st_nxt = G_TRAIL_READ;
        end
      end
      G_SEG_BANK: begin
        eg_st_nxt = G_SEG_INDEX;
      end
      G_SEG_INDEX: begin
        eg_st_nxt = G_TRAIL_READ;
      end
      G_TRAIL_READ: begin
        if (seg_r.count == '0) begin
          // a superframe without entries, or a trailer broken by a double error
          seg_next  = 1'b1;
          eg_st_nxt = next_none ? G_IDLE : G_SEG;
        end else begin
          o_plan_rd_req = 1'b1;
          if (i_plan_rd_gnt) eg_st_nxt = G_TRAIL_WAIT;
        end
      end
      G_TRAIL_WAIT: begin
        if (i_plan_rd_valid) eg_st_nxt = G_TRAIL_OFFER;
      end
      G_TRAIL_OFFER: begin
        if (i_eg_job_ready) begin
          if (!eg_trail_last) begin
            run_k_nxt = run_k_r + 1'b1;
            eg_st_nxt = G_TRAIL_READ;
          end else begin
            run_k_nxt = '0;
            seg_next  = 1'b1;
            eg_st_nxt = next_none ? G_IDLE : G_SEG;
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
  // order alone, so the fields that steer egress or name the burst are
  // triplicated. The rest is header data.
  localparam int EG_STEER_W = 1 + $bits(burst_status_e) + $bits(drop_cause_e) + $bits(code_entry_t);
  localparam int EG_ID_W = JOB_W + CARRIER_W + 1 + PLAN_IDX_W + SLOT_W;

  eg_job_t                  eg_data_r;
  logic    [EG_STEER_W-1:0] eg_steer_d;
  logic    [EG_STEER_W-1:0] eg_steer_r;
  logic    [   EG_ID_W-1:0] eg_id_r;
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

  tnd_tmr_reg #(
      .WIDTH(EG_ID_W)
  ) u_eg_id_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   ((eg_st_r == G_WAIT) && i_row_valid[RR_EG]),
      .i_d    ({eg_load.job, eg_load.carrier, eg_load.bank, eg_load.plan_idx, eg_load.slot}),
      .o_q    (eg_id_r),
      .o_err  (id_err)
  );

  always_comb begin
    eg_job_r = eg_data_r;
    {eg_job_r.payload, eg_job_r.status, eg_job_r.cause, eg_job_r.code_entry} = eg_steer_r;
    {eg_job_r.job, eg_job_r.carrier, eg_job_r.bank, eg_job_r.plan_idx, eg_job_r.slot} = eg_id_r;
  end

  assign unused_eg_data = ^{eg_data_r.payload, eg_data_r.status, eg_data_r.cause, eg_data_r.code_entry,
                            eg_data_r.job, eg_data_r.carrier, eg_data_r.bank, eg_data_r.plan_idx,
                            eg_data_r.slot};

  assign o_release_chain = eg_chain_r;

  always_comb begin
    eg_run_hdr.carrier    = i_eg_copy_id.carrier;
    eg_run_hdr.bank       = seg_r.bank;
    eg_run_hdr.plan_idx   = PLAN_IDX_W'(seg_r.first + PLAN_IDX_W'(run_k_r));
    eg_run_hdr.slot       = seg_r.slot;
    eg_run_hdr.modulation = i_plan_rd_dbe ? mod_e'(0) : mod_e'(i_plan_rd_entry.modulation);
    eg_run_hdr.code       = i_plan_rd_dbe ? '0 : i_plan_rd_entry.code;
    eg_run_hdr.uw         = i_plan_rd_dbe ? '0 : i_plan_rd_entry.uw;
    eg_run_hdr.dbe        = i_eg_trail_dbe || i_plan_rd_dbe || seg_r.stale;
    eg_run_hdr.lost       = i_eg_trail.lost && eg_node_last;
  end

  // A trailer header can wait for a whole switch stall, so its fields are
  // triplicated. Status, cause and payload flag are the same for every
  // trailer header and are set as it is offered.
  tnd_tmr_reg #(
      .WIDTH($bits(trail_hdr_t))
  ) u_eg_trail_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   ((eg_st_r == G_TRAIL_WAIT) && i_plan_rd_valid),
      .i_d    (eg_run_hdr),
      .o_q    (eg_trail_r),
      .o_err  (trail_err)
  );

  always_comb begin
    eg_trail_hdr            = '0;
    eg_trail_hdr.valid      = 1'b1;
    eg_trail_hdr.carrier    = eg_trail_r.carrier;
    eg_trail_hdr.bank       = eg_trail_r.bank;
    eg_trail_hdr.plan_idx   = eg_trail_r.plan_idx;
    eg_trail_hdr.slot       = eg_trail_r.slot;
    eg_trail_hdr.modulation = eg_trail_r.modulation;
    eg_trail_hdr.code       = eg_trail_r.code;
    eg_trail_hdr.uw         = eg_trail_r.uw;
    eg_trail_hdr.status     = ST_DROPPED;
    eg_trail_hdr.cause      = CAUSE_NO_JOB;
    eg_trail_hdr.dbe        = eg_trail_r.dbe;
    eg_trail_hdr.lost       = eg_trail_r.lost;
  end

  always_comb begin
    if (eg_st_r == G_TRAIL_OFFER) begin
      o_eg_job = eg_trail_hdr;
    end else begin
      o_eg_job       = eg_job_r;
      o_eg_job.valid = (eg_st_r == G_OFFER);
      o_eg_job.lost  = eg_job_lost;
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
      (eg_st_r == G_TRAIL_OFFER) |-> (seg_r.count != '0) && (PLAN_CNT_W'(run_k_r) < seg_r.count));
  a_pop_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> eg_head_free);
  a_no_dispatch_skip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tr_disp |-> !i_f_skip[tr_job_num] || i_f_ctrl[tr_job_num]);
`endif

endmodule
