module tnd_job_manager
  import tnd_pkg::*;
  import tnd_buffer_pkg::*;
#(
    parameter int FE_EVT_DEPTH = 32,
    parameter int BE_EVT_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // allocation at window open, granted in the same cycle
    input  job_req_t i_job_req,
    output job_rsp_t o_job_rsp,

    // row updates
    input job_snap_t  i_job_snap,
    input job_close_t i_job_close,
    input det_rsp_t   i_det,
    input tr_rsp_t    i_tr,
    input logic       i_tr_drained,
    input logic       i_tr_wr_lost,
    input cr_rsp_t    i_cr,

    // row reads for dispatch and headers
    input  logic     [N_ROW_READERS-1:0]            i_row_req,
    input  logic     [N_ROW_READERS-1:0][JOB_W-1:0] i_row_job,
    output logic     [N_ROW_READERS-1:0]            o_row_gnt,
    output logic     [N_ROW_READERS-1:0]            o_row_valid,
    output job_row_t                                o_row,
    output logic                                    o_row_dbe,

    // dispatch and release of jobs
    input logic                    i_tr_disp,
    input logic        [JOB_W-1:0] i_tr_disp_job,
    input logic                    i_cr_disp,
    input logic        [JOB_W-1:0] i_cr_disp_job,
    input logic                    i_release,
    input logic        [JOB_W-1:0] i_release_job,
    input chain_free_t             i_release_chain,

    // jobs ended by a watchdog
    input logic             i_stall,
    input logic [JOB_W-1:0] i_stall_job,

    // job state seen by the order queue
    output logic [N_JOBS-1:0] o_f_closed,
    output logic [N_JOBS-1:0] o_f_go,
    output logic [N_JOBS-1:0] o_f_skip,
    output logic [N_JOBS-1:0] o_f_tr,
    output logic [N_JOBS-1:0] o_f_cr,
    output logic [N_JOBS-1:0] o_f_crd,
    output logic [N_JOBS-1:0] o_f_ctrl,
    output logic [N_JOBS-1:0] o_f_det_wait,
    output logic [N_JOBS-1:0] o_f_det,
    output logic [N_JOBS-1:0] o_f_stall,
    output logic [N_JOBS-1:0] o_f_gen,

    output chain_free_t o_chain_free,
    output logic        o_stale,

    // scrub visit of one row
    input  scrub_req_t i_scrub,
    output logic       o_scrub_done,
    output prot_evt_t  o_scrub_evt,

    output logic      o_idle,
    output prot_cnt_t o_prot,
    output logic      o_init_done
);

  localparam int FJ_CHECK_W = secded_check_w(JOB_W);
  localparam int FJ_W = JOB_W + FJ_CHECK_W;
  localparam int N_TMR = 5;
  localparam logic [JOB_CHECK_W-1:0] ROW_MARK = JOB_CHECK_W'(secded_mark(JOB_DATA_W));

  typedef enum logic [1:0] {
    E_IDLE,
    E_MERGE,
    E_WRITE
  } eng_state_e;

  logic        [           N_TMR-1:0]             tmr_err;

  // init and free jobs
  logic        [           JOB_W-1:0]             init_job_r;
  logic        [           JOB_W-1:0]             init_job_nxt;
  logic                                           init_done_r;
  logic                                           init_done_nxt;
  logic        [      FJ_CHECK_W-1:0]             fj_check;
  logic        [            FJ_W-1:0]             fj_head;
  logic        [           JOB_W-1:0]             fj_job;
  logic                                           fj_sbe;
  logic                                           fj_dbe;
  logic                                           fj_empty;
  logic                                           fj_full;
  logic                                           fj_push;
  logic        [           JOB_W-1:0]             fj_push_job;
  logic                                           fj_pop;
  logic                                           fj_discard;
  logic        [$clog2(N_JOBS+1)-1:0]             unused_fj_count;

  // event queues
  job_snap_t                                      snap_q;
  job_close_t                                     close_q;
  det_rsp_t                                       det_q;
  tr_rsp_t                                        tr_q;
  cr_rsp_t                                        cr_q;
  logic        [                 4:0]             evq_empty;
  logic        [                 4:0]             evq_full;
  logic        [                 4:0]             evq_pop;

  // a queued event whose data are lost is merged as a control memory error
  logic        [                 4:0]             evq_lost;
  logic        [                 4:0]             evq_sbe;
  logic        [                 4:0]             evq_dbe;
  logic        [                 4:0]             evq_drop;
  logic        [                 4:0]             evq_fatal;

  // engine
  eng_state_e                                     state_r;
  eng_state_e                                     state_nxt;
  eng_op_e                                        op_r;
  eng_op_e                                        op_nxt;
  logic                                           lost_r;
  logic                                           lost_nxt;
  logic        [           JOB_W-1:0]             job_r;
  logic        [           JOB_W-1:0]             job_nxt;
  logic                                           ev_gen;
  logic                                           stale;
  eng_op_e                                        op_eff;
  logic        [                 1:0]             reader_r;
  logic        [                 1:0]             reader_nxt;
  logic        [                 1:0]             rd_turn_r;
  logic        [                 1:0]             rd_turn_nxt;
  logic        [                 1:0]             rd_sel;
  logic                                           rd_any;
  logic                                           start;

  job_snap_t                                      ev_snap_r;
  job_close_t                                     ev_close_r;
  det_rsp_t                                       ev_det_r;
  tr_rsp_t                                        ev_tr_r;
  cr_rsp_t                                        ev_cr_r;

  logic                                           alloc;
  job_row_t                                       alloc_row;
  logic                                           ram_en;
  logic                                           ram_we;
  logic        [           JOB_W-1:0]             ram_addr;
  logic        [      JOB_DATA_W-1:0]             ram_wdata;
  logic        [     JOB_CHECK_W-1:0]             ram_wcheck;
  logic        [       JOB_ROW_W-1:0]             ram_rdata;
  job_row_t                                       row_dec;
  logic                                           row_sbe;
  logic                                           row_dbe;
  logic                                           dec_sbe;
  logic                                           dec_dbe;
  logic                                           row_marked;
  job_row_t                                       merged;
  job_row_t                                       merged_r;

  // flags
  logic        [         N_FLAGS-1:0][N_JOBS-1:0] flags_r;
  logic        [         N_FLAGS-1:0][N_JOBS-1:0] flags_nxt;
  logic        [         N_FLAGS-1:0]             mflags;
  logic        [         N_FLAGS-1:0]             mflags_nxt;
  logic                                           merging;
  logic        [          N_JOBS-1:0]             in_tr;
  logic                                           free_chain;
  logic        [          PAGE_W-1:0]             free_head;
  logic        [          PAGE_W-1:0]             free_tail;
  logic                                           rel_free;
  chain_free_t                                    rel_pend_r;
  chain_free_t                                    rel_pend_nxt;

  // scrub visit
  logic                                           scrub_rd;
  logic                                           scrub_wb;
  logic        [           JOB_W-1:0]             scrub_job;
  job_row_t                                       scrub_data;
  logic                                           scrub_hit;
  logic                                           scrub_mark;

  // free-job fifo, filled during init and on every release
  assign fj_push     = !init_done_r || i_release;
  assign fj_push_job = init_done_r ? i_release_job : init_job_r;

  tnd_secded_enc #(
      .DATA_W(JOB_W)
  ) u_fj_enc (
      .i_data (fj_push_job),
      .o_check(fj_check)
  );

  // the free jobs stay in flops, because a register file macro would take the block past
  // its SRAM budget
  tnd_fifo #(
      .WIDTH  (FJ_W),
      .DEPTH  (N_JOBS),
      .OUT_REG(1'b1)
  ) u_free_jobs (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (fj_push),
      .i_data   ({fj_check, fj_push_job}),
      .i_pop    (fj_pop),
      .o_data   (fj_head),
      .o_empty  (fj_empty),
      .o_full   (fj_full),
      .o_count  (unused_fj_count),
      .o_tmr_err(tmr_err[0])
  );

  tnd_secded_dec #(
      .DATA_W(JOB_W)
  ) u_fj_dec (
      .i_data (fj_head[JOB_W-1:0]),
      .i_check(fj_head[FJ_W-1:JOB_W]),
      .o_data (fj_job),
      .o_sbe  (fj_sbe),
      .o_dbe  (fj_dbe)
  );

  // requests and events are taken once the whole unit is initialized
  logic ready;
  assign ready         = init_done_r && i_enable;

  // a corrupt free-job entry is dropped; that job stays out of use until reset
  assign fj_discard    = init_done_r && !fj_empty && fj_dbe;
  assign o_job_rsp.gnt = ready && i_job_req.valid && !fj_empty && !fj_dbe;
  assign o_job_rsp.job = fj_job;
  assign o_job_rsp.gen = flags_r[FL_GEN][fj_job];
  assign alloc         = o_job_rsp.gnt;
  assign fj_pop        = alloc || fj_discard;

  assign init_job_nxt  = init_done_r ? init_job_r : init_job_r + 1'b1;
  assign init_done_nxt = init_done_r || (int'(init_job_r) == N_JOBS - 1);

  always_comb begin
    alloc_row            = '0;
    alloc_row.status     = i_job_req.drop ? ST_DROPPED : ST_DECODED;
    alloc_row.cause      = i_job_req.drop ? i_job_req.cause : CAUSE_NONE;
    // a request dropped for cause 6 lost its plan entry to a double-bit error
    alloc_row.dbe        = i_job_req.drop && (i_job_req.cause == CAUSE_CTRL_MEM);
    alloc_row.carrier    = i_job_req.carrier;
    alloc_row.bank       = i_job_req.bank;
    alloc_row.plan_idx   = i_job_req.plan_idx;
    alloc_row.slot       = i_job_req.slot;
    alloc_row.modulation = mod_e'(i_job_req.entry.modulation);
    alloc_row.code       = i_job_req.entry.code;
    alloc_row.uw         = i_job_req.entry.uw;
    alloc_row.n_data     = i_job_req.n_data;
    alloc_row.n_symbols  = i_job_req.n_symbols;
    alloc_row.cfg        = i_job_req.cfg;
  end

  // event queues
  tnd_job_events #(
      .FE_DEPTH(FE_EVT_DEPTH),
      .BE_DEPTH(BE_EVT_DEPTH)
  ) u_events (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ready    (ready),
      .i_job_snap (i_job_snap),
      .i_job_close(i_job_close),
      .i_det      (i_det),
      .i_tr       (i_tr),
      .i_cr       (i_cr),
      .i_pop      (evq_pop),
      .o_snap     (snap_q),
      .o_close    (close_q),
      .o_det      (det_q),
      .o_tr       (tr_q),
      .o_cr       (cr_q),
      .o_empty    (evq_empty),
      .o_full     (evq_full),
      .o_lost     (evq_lost),
      .o_sbe      (evq_sbe),
      .o_dbe      (evq_dbe),
      .o_drop     (evq_drop),
      .o_fatal    (evq_fatal),
      .o_tmr_err  (tmr_err[1])
  );

  // one row operation at a time: read, merge, write back
  // detector results and snapshots go before closes, so a result that the
  // sequencer acted on is applied before the abort it caused
  always_comb begin
    rd_sel = rd_turn_r;
    rd_any = 1'b0;
    for (int k = N_ROW_READERS - 1; k >= 0; k--) begin
      if (i_row_req[reader_index(rd_turn_r, 2'(k))]) begin
        rd_sel = reader_index(rd_turn_r, 2'(k));
        rd_any = 1'b1;
      end
    end
  end

  function automatic logic [1:0] reader_index(input logic [1:0] base, input logic [1:0] k);
    logic [2:0] idx;
    idx = 3'(base) + 3'(k);
    if (int'(idx) >= N_ROW_READERS) idx = idx - 3'(N_ROW_READERS);
    return idx[1:0];
  endfunction

  always_comb begin
    state_nxt   = state_r;
    op_nxt      = op_r;
    lost_nxt    = lost_r;
    job_nxt     = job_r;
    reader_nxt  = reader_r;
    rd_turn_nxt = rd_turn_r;
    evq_pop     = '0;
    o_row_gnt   = '0;
    start       = 1'b0;
    unique case (state_r)
      E_IDLE: begin
        if (init_done_r && !alloc) begin
          start = 1'b1;
          if (!evq_empty[2]) begin
            op_nxt     = OP_DET;
            lost_nxt   = evq_lost[2];
            job_nxt    = det_q.job;
            evq_pop[2] = 1'b1;
          end else if (!evq_empty[3] && i_tr_drained) begin
            op_nxt     = OP_TR;
            lost_nxt   = evq_lost[3];
            job_nxt    = tr_q.job;
            evq_pop[3] = 1'b1;
          end else if (!evq_empty[4]) begin
            op_nxt     = OP_CR;
            lost_nxt   = evq_lost[4];
            job_nxt    = cr_q.job;
            evq_pop[4] = 1'b1;
          end else if (!evq_empty[0]) begin
            op_nxt     = OP_SNAP;
            lost_nxt   = evq_lost[0];
            job_nxt    = snap_q.job;
            evq_pop[0] = 1'b1;
          end else if (!evq_empty[1]) begin
            op_nxt     = OP_CLOSE;
            lost_nxt   = evq_lost[1];
            job_nxt    = close_q.job;
            evq_pop[1] = 1'b1;
          end else if (rd_any) begin
            op_nxt            = OP_READ;
            lost_nxt          = 1'b0;
            job_nxt           = i_row_job[rd_sel];
            reader_nxt        = rd_sel;
            o_row_gnt[rd_sel] = 1'b1;
            rd_turn_nxt       = reader_index(rd_sel, 2'd1);
          end else begin
            start = 1'b0;
          end
          if (start) state_nxt = E_MERGE;
        end
      end
      E_MERGE: begin
        // a dispatch read that finds an error writes the row back, so the next read
        // does not count it again; egress reads last and releases the job, so it never does
        state_nxt = E_WRITE;
        if ((op_eff == OP_READ) && (!(row_sbe || row_dbe)
                                    || ((op_r == OP_READ) && (reader_r == 2'(RR_EG))))) begin
          state_nxt = E_IDLE;
        end
      end
      E_WRITE: begin
        if (!alloc) state_nxt = E_IDLE;
      end
      default: state_nxt = E_IDLE;
    endcase
  end

  tnd_tmr_reg #(
      .WIDTH(2 + 3 + 1 + JOB_W + 2 + 2 + JOB_W + 1)
  ) u_eng_r (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_we(1'b1),
      .i_d({
        state_nxt, op_nxt, lost_nxt, job_nxt, reader_nxt, rd_turn_nxt, init_job_nxt, init_done_nxt
      }),
      .o_q({state_r, op_r, lost_r, job_r, reader_r, rd_turn_r, init_job_r, init_done_r}),
      .o_err(tmr_err[2])
  );

  // event payload, taken with the pop
  always_ff @(posedge i_clk) begin
    if (evq_pop[0]) ev_snap_r <= snap_q;
    if (evq_pop[1]) ev_close_r <= close_q;
    if (evq_pop[2]) ev_det_r <= det_q;
    if (evq_pop[3]) ev_tr_r <= tr_q;
    if (evq_pop[4]) ev_cr_r <= cr_q;
  end

  logic unused_dec;
  assign unused_dec = ^i_job_req.dec;

  // job table port: allocation writes first, then the engine
  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = job_r;
    ram_wdata = merged_r;
    if (!init_done_r) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = init_job_r;
      ram_wdata = '0;
    end else if (alloc) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = o_job_rsp.job;
      ram_wdata = alloc_row;
    end else if (start) begin
      ram_en   = 1'b1;
      ram_addr = job_nxt;
    end else if (state_r == E_WRITE) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
    end else if (scrub_rd) begin
      ram_en   = 1'b1;
      ram_addr = scrub_job;
    end else if (scrub_wb) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = scrub_job;
      ram_wdata = scrub_data;
    end
  end

  // scrub reads and write-backs take the cycles the port is idle; an allocation or
  // engine write of the row after the scrub read cancels the write-back
  assign scrub_hit = (alloc && (o_job_rsp.job == scrub_job))
                     || ((state_r == E_WRITE) && (job_r == scrub_job));

  tnd_scrub_visit_reg #(
      .DATA_W (JOB_DATA_W),
      .ADDR_W (JOB_W),
      .CONTROL(1'b1)
  ) u_scrub (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_enable (init_done_r),
      .i_req    (i_scrub),
      .i_skip   (1'b0),
      .o_done   (o_scrub_done),
      .o_addr   (scrub_job),
      .i_rd_free(init_done_r && !alloc && !start && (state_r != E_WRITE)),
      .o_rd     (scrub_rd),
      .i_sbe    (row_sbe),
      .i_dbe    (row_dbe),
      .i_marked (row_marked),
      .i_fix    (row_dec),
      .i_wb_free(init_done_r && !alloc && !start && (state_r != E_WRITE)),
      .o_wb     (scrub_wb),
      .o_wb_mark(scrub_mark),
      .o_wb_data(scrub_data),
      .i_hit    (scrub_hit),
      .o_evt    (o_scrub_evt)
  );

  tnd_secded_enc #(
      .DATA_W(JOB_DATA_W)
  ) u_row_enc (
      .i_data (ram_wdata),
      .o_check(ram_wcheck)
  );

  tnd_spram #(
      .DEPTH(N_JOBS),
      .WIDTH(JOB_ROW_W),
      .MACRO("fakeram7_128x64")
  ) u_job_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en && i_rst_n),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata({ram_wcheck ^ ((scrub_wb && scrub_mark) ? ROW_MARK : '0), ram_wdata}),
      .o_rdata(ram_rdata)
  );

  tnd_secded_dec #(
      .DATA_W(JOB_DATA_W)
  ) u_row_dec (
      .i_data (ram_rdata[JOB_DATA_W-1:0]),
      .i_check(ram_rdata[JOB_ROW_W-1:JOB_DATA_W]),
      .o_data (row_dec),
      .o_sbe  (dec_sbe),
      .o_dbe  (dec_dbe)
  );

  tnd_secded_mark #(
      .DATA_W(JOB_DATA_W)
  ) u_row_mark (
      .i_data  (ram_rdata[JOB_DATA_W-1:0]),
      .i_check (ram_rdata[JOB_ROW_W-1:JOB_DATA_W]),
      .o_marked(row_marked)
  );

  // a row the scrubber marked is broken as after a double error, which the visit counted
  assign row_sbe = dec_sbe && !row_marked;
  assign row_dbe = dec_dbe || row_marked;

  // merge one event into the row and the job's flags
  assign merging = (state_r == E_MERGE);

  always_comb begin
    for (int f = 0; f < N_FLAGS; f++) mflags[f] = flags_r[f][job_r];
  end

  // an event of an earlier use of the job, or of a use a watchdog has ended, is taken
  // as a plain read of the row
  always_comb begin
    unique case (op_r)
      OP_SNAP:  ev_gen = ev_snap_r.gen;
      OP_CLOSE: ev_gen = ev_close_r.gen;
      OP_DET:   ev_gen = ev_det_r.gen;
      OP_TR:    ev_gen = ev_tr_r.gen;
      OP_CR:    ev_gen = ev_cr_r.gen;
      default:  ev_gen = mflags[FL_GEN];
    endcase
  end

  assign stale   = (op_r != OP_READ) && ((ev_gen != mflags[FL_GEN]) || mflags[FL_STALL]);
  assign op_eff  = stale ? OP_READ : op_r;
  assign o_stale = merging && stale;

  tnd_job_merge u_merge (
      .i_op        (op_eff),
      .i_row       (row_dec),
      .i_row_dbe   (row_dbe),
      .i_lost      (lost_r && !stale),
      .i_flags     (mflags),
      .i_snap      (ev_snap_r),
      .i_close     (ev_close_r),
      .i_det       (ev_det_r),
      .i_tr        (ev_tr_r),
      .i_cr        (ev_cr_r),
      .o_row       (merged),
      .o_flags     (mflags_nxt),
      .o_free_chain(free_chain),
      .o_free_head (free_head),
      .o_free_tail (free_tail)
  );

  always_ff @(posedge i_clk) begin
    if (merging) merged_r <= merged;
  end

  // the port cannot name the job of a symbol write it drops, so every job in timing
  // recovery is marked; its timing result has not been merged, because that waits for
  // the write queue to drain
  assign in_tr = flags_r[FL_CLOSED] & flags_r[FL_GO] & ~flags_r[FL_SKIP] & ~flags_r[FL_CHAIN]
               & ~flags_r[FL_TR];

  // flag vectors; the generation survives the release and the grant, and turns over
  // after a use that a watchdog ended
  always_comb begin
    flags_nxt = flags_r;
    if (i_release) begin
      for (int f = 0; f < N_FLAGS; f++) begin
        if (f != FL_GEN) flags_nxt[f][i_release_job] = 1'b0;
      end
      if (flags_r[FL_STALL][i_release_job]) begin
        flags_nxt[FL_GEN][i_release_job] = !flags_r[FL_GEN][i_release_job];
      end
    end
    if (alloc) begin
      for (int f = 0; f < N_FLAGS; f++) begin
        if (f != FL_GEN) flags_nxt[f][o_job_rsp.job] = 1'b0;
      end
      flags_nxt[FL_CLOSED][o_job_rsp.job] = i_job_req.drop;
      flags_nxt[FL_SKIP][o_job_rsp.job]   = i_job_req.drop;
    end
    if (merging) begin
      for (int f = 0; f < N_FLAGS; f++) begin
        if (f != FL_GEN) flags_nxt[f][job_r] = mflags_nxt[f];
      end
    end
    if (i_tr_disp) flags_nxt[FL_CHAIN][i_tr_disp_job] = 1'b0;
    if (i_cr_disp) flags_nxt[FL_CRD][i_cr_disp_job] = 1'b1;

    // a watchdog ending, on top of any merge of the same job in this cycle
    if (i_stall) begin
      flags_nxt[FL_STALL][i_stall_job]  = 1'b1;
      flags_nxt[FL_CLOSED][i_stall_job] = 1'b1;
      flags_nxt[FL_DET][i_stall_job]    = 1'b1;
      flags_nxt[FL_SKIP][i_stall_job]   = 1'b1;
      if (flags_r[FL_CRD][i_stall_job]) flags_nxt[FL_CR][i_stall_job] = 1'b1;
    end

    if (i_tr_wr_lost) flags_nxt[FL_WR_LOST] = flags_nxt[FL_WR_LOST] | in_tr;
  end

  tnd_tmr_reg #(
      .WIDTH(N_FLAGS * N_JOBS)
  ) u_flags_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (flags_nxt),
      .o_q    (flags_r),
      .o_err  (tmr_err[3])
  );

  assign o_f_closed   = flags_r[FL_CLOSED];
  assign o_f_go       = flags_r[FL_GO];
  assign o_f_skip     = flags_r[FL_SKIP];
  assign o_f_tr       = flags_r[FL_TR];
  assign o_f_cr       = flags_r[FL_CR];
  assign o_f_crd      = flags_r[FL_CRD];
  assign o_f_ctrl     = flags_r[FL_CTRL];

  // a job closed normally is released only after its detector result, so a job skipped
  // for an error before that result never takes a result meant for an earlier burst
  assign o_f_det_wait = flags_r[FL_DUE] & ~flags_r[FL_DET];
  assign o_f_det      = flags_r[FL_DET];
  assign o_f_stall    = flags_r[FL_STALL];
  assign o_f_gen      = flags_r[FL_GEN];

  // row reads
  always_comb begin
    o_row_valid = '0;
    if (merging && (op_r == OP_READ)) o_row_valid[reader_r] = 1'b1;
  end
  assign o_row = row_dec;
  assign o_row_dbe = row_dbe;

  // the chain of an ended job waits for a cycle without a merge that frees a chain;
  // releases come at least three cycles apart, so one waiting chain is enough
  assign rel_free = i_release && i_release_chain.valid && flags_r[FL_STALL][i_release_job]
                    && flags_r[FL_CHAIN][i_release_job];

  always_comb begin
    rel_pend_nxt = rel_pend_r;
    if (!(merging && free_chain)) rel_pend_nxt.valid = 1'b0;
    if (rel_free) rel_pend_nxt = i_release_chain;
  end

  tnd_tmr_reg #(
      .WIDTH($bits(chain_free_t))
  ) u_rel_pend_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (rel_pend_nxt),
      .o_q    (rel_pend_r),
      .o_err  (tmr_err[4])
  );

  always_comb begin
    o_chain_free.valid = merging && free_chain;
    o_chain_free.head  = free_head;
    o_chain_free.tail  = free_tail;
    if (!(merging && free_chain)) o_chain_free = rel_pend_r;
  end

  // a row is checked once per read and every read that finds an error writes the row
  // back, so each error counts once
  always_comb begin
    o_prot = '0;
    o_prot.tmr_err = |tmr_err;
    o_prot.sbe = PCNT_W'(merging && row_sbe) + PCNT_W'(alloc && fj_sbe) + count_ones(7'(evq_sbe));
    o_prot.dbe = PCNT_W'(merging && row_dbe && !row_marked) + PCNT_W'(fj_discard) +
        count_ones(7'(evq_dbe)) + count_ones(7'(evq_drop));
    o_prot.fatal = PCNT_W'(merging && row_dbe && !row_marked) + PCNT_W'(fj_discard) +
        count_ones(7'(evq_fatal));
  end

  assign o_init_done = init_done_r;
  assign o_idle      = init_done_r && (int'(unused_fj_count) == N_JOBS) && (&evq_empty);

`ifndef SYNTHESIS
  logic [N_JOBS-1:0] busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      if (alloc) busy_r[o_job_rsp.job] <= 1'b1;
      if (i_release) busy_r[i_release_job] <= 1'b0;
    end
  end

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> !busy_r[o_job_rsp.job]);
  a_release_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> busy_r[i_release_job]);
  a_snap_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_snap.valid && ready |-> busy_r[i_job_snap.job]
      || (i_job_snap.gen != flags_r[FL_GEN][i_job_snap.job]));
  a_close_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_close.valid && ready |-> busy_r[i_job_close.job]
      || (i_job_close.gen != flags_r[FL_GEN][i_job_close.job]));
  a_det_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_det.valid && ready |-> busy_r[i_det.job] || (i_det.gen != flags_r[FL_GEN][i_det.job]));
  a_tr_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tr.valid && ready |-> busy_r[i_tr.job] || (i_tr.gen != flags_r[FL_GEN][i_tr.job]));
  a_cr_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cr.valid && ready |-> busy_r[i_cr.job] || (i_cr.gen != flags_r[FL_GEN][i_cr.job]));
  a_cr_result_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      merging && (op_eff == OP_CR) |-> mflags[FL_CRD] && !mflags[FL_CR]);
  a_eg_after_cr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_row_gnt[RR_EG] && flags_r[FL_CRD][i_row_job[RR_EG]] |-> flags_r[FL_CR][i_row_job[RR_EG]]);
  a_merge_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) merging && !stale |-> busy_r[job_r]);
  a_gnt_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_rsp.gnt |-> i_job_req.valid);
  a_fj_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fj_push |-> !fj_full);
  a_snap_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_snap.valid && ready |-> !evq_full[0]);
  a_close_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_close.valid && ready |-> !evq_full[1]);
  a_det_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_det.valid && ready |-> !evq_full[2]);
  a_tr_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tr.valid && ready |-> !evq_full[3]);
  a_cr_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cr.valid && ready |-> !evq_full[4]);
  a_no_grant_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ready |-> !o_job_rsp.gnt);
  a_release_pend_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rel_free |-> !rel_pend_r.valid
                   || !(merging && free_chain));
  a_stall_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stall |-> busy_r[i_stall_job]
                   && !flags_r[FL_STALL][i_stall_job]);
  a_job_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      init_done_r |-> int'(unused_fj_count) + $countones(
      busy_r
  ) <= N_JOBS);
`endif

endmodule
