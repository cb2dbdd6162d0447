module tnd_burst_buffer
  import tnd_pkg::*;
  import tnd_buffer_pkg::*;
#(
    parameter int PEND_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // capture side
    input  buf_wr_t                  i_fe_wr,
    input  logic                     i_fe_page_req,
    output logic                     o_fe_page_gnt,
    output logic        [PAGE_W-1:0] o_fe_page,
    input  link_wr_t                 i_fe_link_wr,
    input  chain_free_t              i_fe_chain_free,
    input  job_req_t                 i_job_req,
    output job_rsp_t                 o_job_rsp,
    input  job_snap_t                i_job_snap,
    input  job_close_t               i_job_close,

    // detector
    input  buf_rd_req_t i_det_rd,
    output logic        o_det_rd_ready,
    output buf_rd_rsp_t o_det_rd,
    input  det_rsp_t    i_det,

    // timing recovery
    output tr_job_t                  o_tr_job,
    input  logic                     i_tr_job_ready,
    input  buf_rd_req_t              i_tr_rd,
    output logic                     o_tr_rd_ready,
    output buf_rd_rsp_t              o_tr_rd,
    input  buf_wr_t                  i_tr_wr,
    output logic                     o_tr_wr_ready,
    input  logic                     i_tr_page_req,
    output logic                     o_tr_page_gnt,
    output logic        [PAGE_W-1:0] o_tr_page,
    input  link_wr_t                 i_tr_link_wr,
    input  chain_free_t              i_tr_page_free,
    input  tr_rsp_t                  i_tr,

    // carrier recovery
    output cr_job_t     o_cr_job,
    input  logic        i_cr_job_ready,
    input  buf_rd_req_t i_cr_rd,
    output logic        o_cr_rd_ready,
    output buf_rd_rsp_t o_cr_rd,
    input  chain_free_t i_cr_page_free,
    input  cr_rsp_t     i_cr,

    // egress, headers in order
    output eg_job_t o_eg_job,
    input  logic    i_eg_job_ready,
    input  logic    i_eg_idle,

    // watchdog counts and events of ended jobs
    output logic [N_WDOGS-1:0][WDOG_W-1:0] o_wdog_count,
    output logic                           o_stale,

    output logic o_lost_header,

    // plan entries of dropped headers, and the plan banks they hold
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

    // scrub visits of buffer words and page links
    input  scrub_req_t i_scrub_word,
    output logic       o_scrub_word_done,
    input  scrub_req_t i_scrub_link,
    output logic       o_scrub_link_done,
    input  scrub_req_t i_scrub_job,
    output logic       o_scrub_job_done,
    output prot_evt_t  o_scrub_evt,

    output prot_evt_t o_prot,
    output logic      o_init_done
);

  logic                                        alloc_init_done;
  logic                                        job_init_done;
  logic        [       PAGE_W-1:0]             clear_page;
  logic                                        clear_done;
  logic                                        init_done;
  prot_cnt_t                                   port_prot;
  prot_cnt_t                                   alloc_prot;
  prot_cnt_t                                   job_prot;
  logic                                        job_idle;
  logic                                        tr_idle;
  prot_cnt_t                                   queue_prot;
  prot_cnt_t   [              3:0]             count_r;
  logic                                        count_err;
  logic        [       PEND_W-1:0]             sbe_pend_r;
  logic        [       PEND_W-1:0]             sbe_pend_nxt;
  logic        [       PEND_W-1:0]             dbe_pend_r;
  logic        [       PEND_W-1:0]             dbe_pend_nxt;
  logic        [       PEND_W-1:0]             fatal_pend_r;
  logic        [       PEND_W-1:0]             fatal_pend_nxt;
  logic                                        pend_err;

  buf_rd_req_t [ N_RD_CLIENTS-1:0]             rd_req;
  logic        [ N_RD_CLIENTS-1:0]             rd_ready;
  buf_rd_rsp_t [ N_RD_CLIENTS-1:0]             rd_rsp;
  logic                                        tr_wr_idle;
  logic                                        tr_wr_lost;
  logic                                        tr_link_idle;
  logic        [ N_RD_CLIENTS-1:0]             lrd_req;
  logic        [ N_RD_CLIENTS-1:0][PAGE_W-1:0] lrd_page;
  logic        [ N_RD_CLIENTS-1:0]             lrd_gnt;
  logic        [ N_RD_CLIENTS-1:0]             lrd_valid;
  logic        [       PAGE_W-1:0]             lrd_next;
  logic                                        lrd_sbe;
  logic                                        lrd_dbe;

  buf_rd_req_t                                 scrub_rd;
  buf_wr_t                                     scrub_wb;
  logic                                        scrub_rd_ready;
  buf_rd_rsp_t                                 scrub_rsp;
  logic                                        scrub_wb_ready;
  logic                                        scrub_tmr_err;
  logic                                        reclaim_req;

  chain_free_t                                 job_chain_free;
  logic        [N_ROW_READERS-1:0]             row_req;
  logic        [N_ROW_READERS-1:0][ JOB_W-1:0] row_job;
  logic        [N_ROW_READERS-1:0]             row_gnt;
  logic        [N_ROW_READERS-1:0]             row_valid;
  job_row_t                                    row;
  logic                                        row_dbe;
  logic                                        tr_disp;
  logic        [        JOB_W-1:0]             tr_disp_job;
  logic                                        cr_disp;
  logic        [        JOB_W-1:0]             cr_disp_job;
  logic                                        release_job;
  logic        [        JOB_W-1:0]             release_num;
  logic        [       N_JOBS-1:0]             f_closed;
  logic        [       N_JOBS-1:0]             f_go;
  logic        [       N_JOBS-1:0]             f_skip;
  logic        [       N_JOBS-1:0]             f_tr;
  logic        [       N_JOBS-1:0]             f_cr;
  logic        [       N_JOBS-1:0]             f_crd;
  logic        [       N_JOBS-1:0]             f_ctrl;
  logic        [       N_JOBS-1:0]             f_det_wait;
  logic        [       N_JOBS-1:0]             f_det;
  logic        [       N_JOBS-1:0]             f_stall;
  logic        [       N_JOBS-1:0]             f_gen;
  chain_free_t                                 release_chain;
  logic                                        stall;
  logic        [        JOB_W-1:0]             stall_job;
  logic                                        stale;
  logic                                        stall_r;
  logic                                        stale_r;
  logic                                        event_err;

  logic                                        unused_inputs;

  // the configuration and the detector's carrier are not needed here
  assign unused_inputs  = ^{i_cfg, i_det.carrier};

  assign init_done      = alloc_init_done && job_init_done;
  assign o_init_done    = init_done;

  // buffer word port
  assign rd_req[CL_DET] = i_det_rd;
  assign rd_req[CL_TR]  = i_tr_rd;
  assign rd_req[CL_CR]  = i_cr_rd;

  assign o_det_rd_ready = rd_ready[CL_DET];
  assign o_tr_rd_ready  = rd_ready[CL_TR];
  assign o_cr_rd_ready  = rd_ready[CL_CR];
  assign o_det_rd       = rd_rsp[CL_DET];
  assign o_tr_rd        = rd_rsp[CL_TR];
  assign o_cr_rd        = rd_rsp[CL_CR];

  // scrub visit of a buffer word
  tnd_buffer_scrub u_scrub (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (init_done && clear_done),
      .i_scrub         (i_scrub_word),
      .o_scrub_done    (o_scrub_word_done),
      .o_scrub_rd      (scrub_rd),
      .i_scrub_rd_ready(scrub_rd_ready),
      .i_scrub_rd      (scrub_rsp),
      .o_scrub_wb      (scrub_wb),
      .i_scrub_wb_ready(scrub_wb_ready),
      .o_tmr_err       (scrub_tmr_err)
  );

  tnd_buffer_port u_port (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (init_done),
      .i_fe_wr         (i_fe_wr),
      .i_rd            (rd_req),
      .o_rd_ready      (rd_ready),
      .o_rd            (rd_rsp),
      .i_tr_wr         (i_tr_wr),
      .o_tr_wr_ready   (o_tr_wr_ready),
      .o_tr_wr_idle    (tr_wr_idle),
      .o_tr_wr_lost    (tr_wr_lost),
      .o_lrd_req       (lrd_req),
      .o_lrd_page      (lrd_page),
      .i_lrd_gnt       (lrd_gnt),
      .i_lrd_valid     (lrd_valid),
      .i_lrd_next      (lrd_next),
      .i_lrd_sbe       (lrd_sbe),
      .i_lrd_dbe       (lrd_dbe),
      .i_scrub_rd      (scrub_rd),
      .o_scrub_rd_ready(scrub_rd_ready),
      .o_scrub_rd      (scrub_rsp),
      .i_scrub_wb      (scrub_wb),
      .o_scrub_wb_ready(scrub_wb_ready),
      .o_clear_page    (clear_page),
      .o_clear_done    (clear_done),
      .o_prot          (port_prot)
  );

  // pages
  tnd_page_alloc u_page_alloc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_fe_page_req   (i_fe_page_req),
      .o_fe_page_gnt   (o_fe_page_gnt),
      .o_fe_page       (o_fe_page),
      .i_tr_page_req   (i_tr_page_req),
      .o_tr_page_gnt   (o_tr_page_gnt),
      .o_tr_page       (o_tr_page),
      .i_fe_link_wr    (i_fe_link_wr),
      .i_tr_link_wr    (i_tr_link_wr),
      .i_fe_chain_free (i_fe_chain_free),
      .i_tr_page_free  (i_tr_page_free),
      .i_cr_page_free  (i_cr_page_free),
      .i_job_chain_free(job_chain_free),
      .i_lrd_req       (lrd_req),
      .i_lrd_page      (lrd_page),
      .o_lrd_gnt       (lrd_gnt),
      .o_lrd_valid     (lrd_valid),
      .o_lrd_next      (lrd_next),
      .o_lrd_sbe       (lrd_sbe),
      .o_lrd_dbe       (lrd_dbe),
      .i_clear_page    (clear_page),
      .i_clear_done    (clear_done),
      .i_scrub         (i_scrub_link),
      .o_scrub_done    (o_scrub_link_done),
      .i_reclaim_req   (reclaim_req || stall_r),
      .i_unit_idle     (job_idle && tr_idle),
      .o_tr_link_idle  (tr_link_idle),
      .o_prot          (alloc_prot),
      .o_init_done     (alloc_init_done)
  );

  // job table
  tnd_job_manager u_job_manager (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (alloc_init_done),
      .i_job_req      (i_job_req),
      .o_job_rsp      (o_job_rsp),
      .i_job_snap     (i_job_snap),
      .i_job_close    (i_job_close),
      .i_det          (i_det),
      .i_tr           (i_tr),
      .i_tr_drained   (tr_wr_idle && tr_link_idle),
      .i_tr_wr_lost   (tr_wr_lost),
      .i_cr           (i_cr),
      .i_row_req      (row_req),
      .i_row_job      (row_job),
      .o_row_gnt      (row_gnt),
      .o_row_valid    (row_valid),
      .o_row          (row),
      .o_row_dbe      (row_dbe),
      .i_tr_disp      (tr_disp),
      .i_tr_disp_job  (tr_disp_job),
      .i_cr_disp      (cr_disp),
      .i_cr_disp_job  (cr_disp_job),
      .i_release      (release_job),
      .i_release_job  (release_num),
      .i_release_chain(release_chain),
      .i_stall        (stall),
      .i_stall_job    (stall_job),
      .o_f_closed     (f_closed),
      .o_f_go         (f_go),
      .o_f_skip       (f_skip),
      .o_f_tr         (f_tr),
      .o_f_cr         (f_cr),
      .o_f_crd        (f_crd),
      .o_f_ctrl       (f_ctrl),
      .o_f_det_wait   (f_det_wait),
      .o_f_det        (f_det),
      .o_f_stall      (f_stall),
      .o_f_gen        (f_gen),
      .o_chain_free   (job_chain_free),
      .o_stale        (stale),
      .i_scrub        (i_scrub_job),
      .o_scrub_done   (o_scrub_job_done),
      .o_scrub_evt    (o_scrub_evt),
      .o_idle         (job_idle),
      .o_prot         (job_prot),
      .o_init_done    (job_init_done)
  );

  // order queue, drop runs and dispatch
  tnd_order_queue u_order_queue (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (init_done),
      .i_job_idle       (job_idle),
      .i_job_req        (i_job_req),
      .i_job_rsp        (o_job_rsp),
      .i_job_close      (i_job_close),
      .i_tr_done        (i_tr.valid),
      .i_f_closed       (f_closed),
      .i_f_go           (f_go),
      .i_f_skip         (f_skip),
      .i_f_tr           (f_tr),
      .i_f_cr           (f_cr),
      .i_f_crd          (f_crd),
      .i_f_ctrl         (f_ctrl),
      .i_f_det_wait     (f_det_wait),
      .i_f_det          (f_det),
      .i_f_stall        (f_stall),
      .i_f_gen          (f_gen),
      .i_eg_idle        (i_eg_idle),
      .i_tr_page_refused(i_tr_page_req && !o_tr_page_gnt),
      .o_stall          (stall),
      .o_stall_job      (stall_job),
      .o_wdog_count     (o_wdog_count),
      .o_row_req        (row_req),
      .o_row_job        (row_job),
      .i_row_gnt        (row_gnt),
      .i_row_valid      (row_valid),
      .i_row            (row),
      .i_row_dbe        (row_dbe),
      .o_tr_job         (o_tr_job),
      .i_tr_job_ready   (i_tr_job_ready),
      .o_cr_job         (o_cr_job),
      .i_cr_job_ready   (i_cr_job_ready),
      .o_eg_job         (o_eg_job),
      .i_eg_job_ready   (i_eg_job_ready),
      .o_tr_disp        (tr_disp),
      .o_tr_disp_job    (tr_disp_job),
      .o_cr_disp        (cr_disp),
      .o_cr_disp_job    (cr_disp_job),
      .o_release        (release_job),
      .o_release_job    (release_num),
      .o_release_chain  (release_chain),
      .o_plan_rd_req    (o_plan_rd_req),
      .o_plan_rd_bank   (o_plan_rd_bank),
      .o_plan_rd_addr   (o_plan_rd_addr),
      .i_plan_rd_gnt    (i_plan_rd_gnt),
      .i_plan_rd_valid  (i_plan_rd_valid),
      .i_plan_rd_entry  (i_plan_rd_entry),
      .i_plan_rd_dbe    (i_plan_rd_dbe),
      .o_drop_hold      (o_drop_hold),
      .i_tick           (i_tick),
      .i_slot           (i_slot),
      .i_plan_bank      (i_plan_bank),
      .o_idx_bank       (o_idx_bank),
      .o_idx_carrier    (o_idx_carrier),
      .i_idx            (i_idx),
      .o_lost_header    (o_lost_header),
      .o_tr_idle        (tr_idle),
      .o_prot           (queue_prot)
  );

  // the counts are registered before they are added, because the job manager's report
  // follows the grant of i_job_req and the allocator's follows a queue read and its check
  tnd_tmr_reg #(
      .WIDTH(4 * $bits(prot_cnt_t))
  ) u_count_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({port_prot, alloc_prot, job_prot, queue_prot}),
      .o_q    (count_r),
      .o_err  (count_err)
  );

  // events of one cycle beyond the first of a kind wait in a pending count and leave one
  // a cycle, so every event reaches the counters. the count saturates far above any burst
  // of errors seen in one cycle
  function automatic logic [PEND_W-1:0] pend_step(input logic [PEND_W-1:0] pend,
                                                  input logic [PCNT_W+1:0] add);
    logic [PEND_W:0] sum;
    sum = (PEND_W + 1)'(pend) + (PEND_W + 1)'(add) - (PEND_W + 1)'(pend != '0);
    return sum[PEND_W] ? '1 : sum[PEND_W-1:0];
  endfunction

  always_comb begin
    logic [PCNT_W+1:0] sbe_add;
    logic [PCNT_W+1:0] dbe_add;
    logic [PCNT_W+1:0] fatal_add;
    sbe_add   = '0;
    dbe_add   = '0;
    fatal_add = '0;
    for (int u = 0; u < 4; u++) begin
      sbe_add   = sbe_add + (PCNT_W + 2)'(count_r[u].sbe);
      dbe_add   = dbe_add + (PCNT_W + 2)'(count_r[u].dbe);
      fatal_add = fatal_add + (PCNT_W + 2)'(count_r[u].fatal);
    end
    sbe_pend_nxt   = pend_step(sbe_pend_r, sbe_add);
    dbe_pend_nxt   = pend_step(dbe_pend_r, dbe_add);
    fatal_pend_nxt = pend_step(fatal_pend_r, fatal_add);
  end

  tnd_tmr_reg #(
      .WIDTH(3 * PEND_W)
  ) u_pend_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({sbe_pend_nxt, dbe_pend_nxt, fatal_pend_nxt}),
      .o_q    ({sbe_pend_r, dbe_pend_r, fatal_pend_r}),
      .o_err  (pend_err)
  );

  assign reclaim_req = (fatal_pend_r != '0);

  // an ending asks for the reclaim walk, and a discarded event reaches control, each
  // through a register
  tnd_tmr_reg #(
      .WIDTH(2)
  ) u_event_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({stall, stale}),
      .o_q    ({stall_r, stale_r}),
      .o_err  (event_err)
  );

  assign o_stale = stale_r;

  always_comb begin
    o_prot = '0;
    o_prot.sbe = (sbe_pend_r != '0);
    o_prot.dbe = (dbe_pend_r != '0);
    o_prot.fatal = (fatal_pend_r != '0);
    o_prot.tmr_err = count_err || pend_err || scrub_tmr_err || event_err || count_r[0].tmr_err
                     || count_r[1].tmr_err || count_r[2].tmr_err || count_r[3].tmr_err;
  end

`ifndef SYNTHESIS
  a_init_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_init_done |=> o_init_done);
  a_no_grant_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_init_done |-> !o_fe_page_gnt && !o_tr_page_gnt && !o_job_rsp.gnt);
  a_no_dispatch_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_init_done |-> !o_tr_job.valid && !o_cr_job.valid && !o_eg_job.valid);
  a_gnt_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fe_page_gnt && o_tr_page_gnt |-> o_fe_page != o_tr_page);
  a_lost_on_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lost_header |-> $past(
      i_job_req.valid && !o_job_rsp.gnt, 3
  ));
`endif

endmodule
