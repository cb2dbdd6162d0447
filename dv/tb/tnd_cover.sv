// one cover property a point, because Verilator merges the points of a generate loop
`define TND_COVER(name, condition) \
  name : cover property (@(posedge i_clk) disable iff (!i_rst_n) condition);

`define TND_COVER_MEM(name, sbe, dbe) \
  logic name``_sbe_r; \
  logic name``_dbe_r; \
  always_ff @(posedge i_clk) begin \
    name``_sbe_r <= (sbe); \
    name``_dbe_r <= (dbe); \
  end \
  `TND_COVER(c_sbe_``name, name``_sbe_r) \
  `TND_COVER(c_dbe_``name, name``_dbe_r)

module tnd_cover
  import tnd_pkg::*;
#(
    parameter int N_PROT = 11
) (
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic                                i_sw_tvalid,
    input logic                                i_sw_tready,
    input logic        [         AXO_W-1:0]    i_sw_tdata,
    input logic                                i_sw_tlast,
    input logic        [               1:0]    i_sw_tuser,
    input code_entry_t [       N_CODES-1:0]    i_code_table,
    input prot_evt_t   [        N_PROT-1:0]    i_prot,
    input scrub_req_t  [       N_SCRUB-1:0]    i_scrub,
    input scrub_req_t                          i_scrub_ccfg,
    input logic                                i_plan_bank,
    input job_req_t                            i_job_req,
    input job_rsp_t                            i_job_rsp,
    input job_close_t                          i_job_close,
    input logic                                i_fe_page_req,
    input logic                                i_fe_page_gnt,
    input logic        [       N_WDOGS-1:0][WDOG_W-1:0] i_wdog_count
);

  localparam int RUN_W = 6;
  // largest counts of top-throughput (4,639 and 1,396); the timing watchdog never counts there
  localparam int WDOG_CR_SEEN = 4600;
  localparam int WDOG_EG_SEEN = 1300;

  // protection sources, numbered as in tnd_top
  localparam int P_INGRESS = 0;
  localparam int P_NOTCH = 1;
  localparam int P_DETECTOR = 2;
  localparam int P_BUFFER = 3;
  localparam int P_ASSEMBLY = 7;
  localparam int P_DECODER = 8;
  localparam int P_EGRESS = 9;
  localparam int P_SCRUB = 10;

  // header beat
  logic                 header_beat;
  logic                 first_beat_r;
  logic [          2:0] status;
  logic [          3:0] cause;
  logic [    MOD_W-1:0] modulation;
  logic [   CODE_W-1:0] code;
  logic                 decoded;
  logic                 no_job;
  logic                 granted;
  logic                 front_upset;
  logic                 long_code;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) first_beat_r <= 1'b1;
    else if (i_sw_tvalid && i_sw_tready) first_beat_r <= i_sw_tlast;
  end

  assign header_beat = i_sw_tvalid && i_sw_tready && first_beat_r;
  assign status      = i_sw_tdata[26:24];
  assign cause       = i_sw_tdata[31:28];
  assign modulation  = i_sw_tdata[18:17];
  assign code        = i_sw_tdata[21:19];
  assign decoded     = header_beat && (status == 3'd0);
  assign long_code   = i_code_table[code].long_code;
  assign no_job      = i_job_req.valid && !i_job_req.drop && !i_job_rsp.gnt;
  assign granted     = i_job_req.valid && i_job_rsp.gnt;
  assign front_upset = i_prot[P_INGRESS].tmr_err || i_prot[P_NOTCH].tmr_err
                     || i_prot[P_DETECTOR].tmr_err;

  // captures open, granted and not yet closed
  logic [JOB_W:0] open_r;
  logic           plan_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r      <= '0;
      plan_bank_r <= 1'b0;
    end else begin
      open_r      <= open_r + (JOB_W + 1)'(i_job_rsp.gnt)
                     - (JOB_W + 1)'(i_job_close.valid && (open_r != '0));
      plan_bank_r <= i_plan_bank;
    end
  end

  // consecutive capture page grants
  logic [RUN_W-1:0] grant_run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) grant_run_r <= '0;
    else if (i_fe_page_req && i_fe_page_gnt && !(&grant_run_r)) grant_run_r <= grant_run_r + 1'b1;
    else if (!(i_fe_page_req && i_fe_page_gnt)) grant_run_r <= '0;
  end

  // header status and drop cause
  `TND_COVER(c_status_decoded, header_beat && (status == 3'd0))
  `TND_COVER(c_status_crc_failed, header_beat && (status == 3'd1))
  `TND_COVER(c_status_not_detected, header_beat && (status == 3'd2))
  `TND_COVER(c_status_dropped, header_beat && (status == 3'd3))

  `TND_COVER(c_cause_buf_full, header_beat && (status == 3'd3) && (cause == 4'd1))
  `TND_COVER(c_cause_no_job, header_beat && (status == 3'd3) && (cause == 4'd2))
  `TND_COVER(c_cause_plan_overlap, header_beat && (status == 3'd3) && (cause == 4'd3))
  `TND_COVER(c_cause_plan_unsorted, header_beat && (status == 3'd3) && (cause == 4'd4))
  `TND_COVER(c_cause_plan_short, header_beat && (status == 3'd3) && (cause == 4'd5))
  `TND_COVER(c_cause_ctrl_mem, header_beat && (status == 3'd3) && (cause == 4'd6))
  `TND_COVER(c_cause_disabled, header_beat && (status == 3'd3) && (cause == 4'd7))
  `TND_COVER(c_cause_plan_bad, header_beat && (status == 3'd3) && (cause == 4'd8))
  `TND_COVER(c_cause_not_reached, header_beat && (status == 3'd3) && (cause == 4'd9))

  // modulation and code length of decoded bursts
  `TND_COVER(c_short_qpsk, decoded && (modulation == 2'd0) && (long_code == 1'b0))
  `TND_COVER(c_long_qpsk, decoded && (modulation == 2'd0) && (long_code == 1'b1))
  `TND_COVER(c_short_8psk, decoded && (modulation == 2'd1) && (long_code == 1'b0))
  `TND_COVER(c_long_8psk, decoded && (modulation == 2'd1) && (long_code == 1'b1))
  `TND_COVER(c_short_16apsk, decoded && (modulation == 2'd2) && (long_code == 1'b0))
  `TND_COVER(c_long_16apsk, decoded && (modulation == 2'd2) && (long_code == 1'b1))

  // single and double errors by protection source
  `TND_COVER(c_sbe_ingress, i_prot[P_INGRESS].sbe)
  `TND_COVER(c_dbe_ingress, i_prot[P_INGRESS].dbe)
  `TND_COVER(c_sbe_notch, i_prot[P_NOTCH].sbe)
  `TND_COVER(c_dbe_notch, i_prot[P_NOTCH].dbe)
  `TND_COVER(c_sbe_detector, i_prot[P_DETECTOR].sbe)
  `TND_COVER(c_dbe_detector, i_prot[P_DETECTOR].dbe)
  `TND_COVER(c_sbe_buffer, i_prot[P_BUFFER].sbe)
  `TND_COVER(c_dbe_buffer, i_prot[P_BUFFER].dbe)
  `TND_COVER(c_sbe_assembly, i_prot[P_ASSEMBLY].sbe)
  `TND_COVER(c_dbe_assembly, i_prot[P_ASSEMBLY].dbe)
  `TND_COVER(c_sbe_decoder, i_prot[P_DECODER].sbe)
  `TND_COVER(c_dbe_decoder, i_prot[P_DECODER].dbe)
  `TND_COVER(c_sbe_egress, i_prot[P_EGRESS].sbe)
  `TND_COVER(c_dbe_egress, i_prot[P_EGRESS].dbe)
  `TND_COVER(c_sbe_scrub, i_prot[P_SCRUB].sbe)
  `TND_COVER(c_dbe_scrub, i_prot[P_SCRUB].dbe)

  // single and double errors by memory and queue, each where its reader counts it. The names
  // reach up into tnd_top, because the bind would need a port for every one. Each flag is
  // registered before it is covered, because the logic fed by a public memory array settles
  // only after the cover property has sampled it.
  `TND_COVER_MEM(ccfg,
                 (u_control.u_tables.o_sbe != '0),
                 (u_control.u_tables.o_dbe != '0))
  `TND_COVER_MEM(ingress_ctx,
                 u_ingress.prot_r.sbe,
                 u_ingress.prot_r.dbe)
  `TND_COVER_MEM(notch_ctx,
                 u_notch_bank.prot_r.sbe,
                 u_notch_bank.prot_r.dbe)
  `TND_COVER_MEM(plan,
                 u_burst_detector.u_sequencer.plan_sbe_new || u_burst_detector.u_sequencer.sweep_prot.sbe ||
                   u_burst_detector.u_plan_store.o_prot.sbe,
                 u_burst_detector.u_sequencer.plan_dbe_new || u_burst_detector.u_sequencer.sweep_prot.dbe ||
                   u_burst_detector.u_plan_store.o_prot.dbe)
  `TND_COVER_MEM(seq_ctx_a,
                 u_burst_detector.u_sequencer.p2.visit && u_burst_detector.u_sequencer.a_sbe,
                 u_burst_detector.u_sequencer.p2.visit && u_burst_detector.u_sequencer.a_dbe)
  `TND_COVER_MEM(seq_ctx_c,
                 u_burst_detector.u_sequencer.c_sbe || u_burst_detector.u_sequencer.own_sbe,
                 u_burst_detector.u_sequencer.c_dbe || u_burst_detector.u_sequencer.own_dbe)
  `TND_COVER_MEM(staging,
                 u_burst_detector.u_sequencer.s_sbe_used,
                 u_burst_detector.u_sequencer.s_dbe_used)
  `TND_COVER_MEM(uw_request,
                 u_burst_detector.u_uw_correlator.q_pop && u_burst_detector.u_uw_correlator.q_sbe,
                 u_burst_detector.u_uw_correlator.q_pop && u_burst_detector.u_uw_correlator.q_dbe)
  `TND_COVER_MEM(uw_tag,
                 u_burst_detector.u_uw_correlator.q_pop && u_burst_detector.u_uw_correlator.tag_sbe,
                 u_burst_detector.u_uw_correlator.q_pop && u_burst_detector.u_uw_correlator.tag_dbe)
  `TND_COVER_MEM(uw_spill,
                 u_burst_detector.u_uw_correlator.spill_pop &&
                   (u_burst_detector.u_uw_correlator.spill_sbe != '0),
                 u_burst_detector.u_uw_correlator.spill_pop &&
                   (u_burst_detector.u_uw_correlator.spill_dbe != '0))
  `TND_COVER_MEM(buffer_word,
                 u_burst_buffer.u_port.prot_sbe_r,
                 u_burst_buffer.u_port.prot_dbe_r)
  `TND_COVER_MEM(read_request,
                 ((u_burst_buffer.u_port.rq_pop
                   & u_burst_buffer.u_port.rq_sbe) != '0),
                 ((u_burst_buffer.u_port.rq_pop
                   & u_burst_buffer.u_port.rq_dbe) != '0))
  `TND_COVER_MEM(write_data,
                 u_burst_buffer.u_port.wq_pop && u_burst_buffer.u_port.wq_data_sbe,
                 u_burst_buffer.u_port.wq_pop && u_burst_buffer.u_port.wq_data_dbe)
  `TND_COVER_MEM(write_address,
                 u_burst_buffer.u_port.wq_pop && u_burst_buffer.u_port.wq_addr_sbe,
                 u_burst_buffer.u_port.wq_pop && u_burst_buffer.u_port.wq_addr_dbe)
  `TND_COVER_MEM(write_key,
                 u_burst_buffer.u_port.wq_pop && u_burst_buffer.u_port.wq_key_sbe,
                 u_burst_buffer.u_port.wq_pop && u_burst_buffer.u_port.wq_key_dbe)
  `TND_COVER_MEM(page_link,
                 u_burst_buffer.u_page_alloc.refill_busy_r && u_burst_buffer.u_page_alloc.rd_sbe ||
                   u_burst_buffer.u_page_alloc.lrd_sbe_r,
                 u_burst_buffer.u_page_alloc.refill_busy_r && u_burst_buffer.u_page_alloc.rd_dbe ||
                   u_burst_buffer.u_page_alloc.lrd_new_r)
  `TND_COVER_MEM(prefetch,
                 u_burst_buffer.u_page_alloc.o_fe_page_gnt && u_burst_buffer.u_page_alloc.pf_sbe0 ||
                   u_burst_buffer.u_page_alloc.o_tr_page_gnt &&
                   (u_burst_buffer.u_page_alloc.i_fe_page_req ? u_burst_buffer.u_page_alloc.pf_sbe1
                    : u_burst_buffer.u_page_alloc.pf_sbe0),
                 u_burst_buffer.u_page_alloc.pf_discard)
  `TND_COVER_MEM(link_write,
                 u_burst_buffer.u_page_alloc.u_link_queues.lwr_fe_sbe ||
                   u_burst_buffer.u_page_alloc.u_link_queues.lwr_tr_sbe,
                 u_burst_buffer.u_page_alloc.u_link_queues.lwr_fe_dbe ||
                   u_burst_buffer.u_page_alloc.u_link_queues.lwr_tr_dbe)
  `TND_COVER_MEM(free_queue,
                 ((u_burst_buffer.u_page_alloc.u_link_queues.free_pop
                   & u_burst_buffer.u_page_alloc.u_link_queues.free_sbe) != '0),
                 (u_burst_buffer.u_page_alloc.u_link_queues.free_dbe != '0))
  `TND_COVER_MEM(job_row,
                 u_burst_buffer.u_job_manager.merging && u_burst_buffer.u_job_manager.row_sbe,
                 u_burst_buffer.u_job_manager.merging && u_burst_buffer.u_job_manager.row_dbe)
  `TND_COVER_MEM(free_job,
                 u_burst_buffer.u_job_manager.alloc && u_burst_buffer.u_job_manager.fj_sbe,
                 u_burst_buffer.u_job_manager.fj_discard)
  `TND_COVER_MEM(job_event,
                 ((u_burst_buffer.u_job_manager.u_events.i_pop
                   & u_burst_buffer.u_job_manager.u_events.entry_sbe) != '0),
                 ((u_burst_buffer.u_job_manager.u_events.i_pop
                   & u_burst_buffer.u_job_manager.u_events.entry_dbe) != '0))
  `TND_COVER_MEM(job_event_key,
                 ((u_burst_buffer.u_job_manager.u_events.i_pop
                   & u_burst_buffer.u_job_manager.u_events.key_sbe) != '0),
                 ((u_burst_buffer.u_job_manager.u_events.i_pop
                   & u_burst_buffer.u_job_manager.u_events.key_dbe) != '0)
                   || (u_burst_buffer.u_job_manager.u_events.drop != '0))
  `TND_COVER_MEM(order_link,
                 u_burst_buffer.u_order_queue.nr_sbe[2] && u_burst_buffer.u_order_queue.nr_use[2],
                 u_burst_buffer.u_order_queue.nr_dbe[2] && u_burst_buffer.u_order_queue.nr_use[2])
  `TND_COVER_MEM(burst_id,
                 u_burst_buffer.u_order_queue.id_sbe && u_burst_buffer.u_order_queue.id_use,
                 u_burst_buffer.u_order_queue.id_dbe && u_burst_buffer.u_order_queue.id_use)
  `TND_COVER_MEM(drop_run,
                 (u_burst_buffer.u_order_queue.u_drop_runs.o_prot.sbe != '0),
                 (u_burst_buffer.u_order_queue.u_drop_runs.o_prot.dbe != '0))
  `TND_COVER_MEM(bias,
                 u_timing_recovery.u_start.u_bias_table.sbe_r,
                 u_timing_recovery.u_start.u_bias_table.dbe_r)
  `TND_COVER_MEM(cr_symbol,
                 u_carrier_recovery.u_output.sym_pop && u_carrier_recovery.u_output.sym_sbe,
                 u_carrier_recovery.u_output.sym_pop && u_carrier_recovery.u_output.sym_dbe)
  `TND_COVER_MEM(cwset,
                 i_prot[P_ASSEMBLY].sbe,
                 i_prot[P_ASSEMBLY].dbe)
  `TND_COVER_MEM(llr,
                 u_tpc_decoder.step_s2.valid && u_tpc_decoder.i_llr_rd_sbe,
                 u_tpc_decoder.step_s2.valid && u_tpc_decoder.i_llr_rd_dbe)
  `TND_COVER_MEM(extrinsic,
                 u_tpc_decoder.xw_sbe_s2,
                 u_tpc_decoder.xw_dbe_s2)
  `TND_COVER_MEM(rin,
                 (u_tpc_decoder.eng_sbe != '0),
                 (u_tpc_decoder.eng_dbe != '0))
  `TND_COVER_MEM(payload,
                 u_egress.fifo_sbe,
                 u_egress.fifo_dbe)

  // scrubber visits by target
  `TND_COVER(c_scrub_buffer, i_scrub[SC_BUFFER].valid)
  `TND_COVER(c_scrub_link, i_scrub[SC_LINK].valid)
  `TND_COVER(c_scrub_ccfg, i_scrub_ccfg.valid)
  `TND_COVER(c_scrub_job, i_scrub[SC_JOB].valid)
  `TND_COVER(c_scrub_plan, i_scrub[SC_PLAN].valid)
  `TND_COVER(c_scrub_xw, i_scrub[SC_XW].valid)
  `TND_COVER(c_scrub_payload, i_scrub[SC_PAYLOAD].valid)
  `TND_COVER(c_scrub_llr, i_scrub[SC_LLR].valid)

  // shadow switch with a capture open across it
  `TND_COVER(c_switch_straddle, (i_plan_bank != plan_bank_r) && (open_r != '0))

  // egress stalled while a window open finds no free job
  `TND_COVER(c_stall_no_job, no_job && i_sw_tvalid && !i_sw_tready)

  // review cases
  `TND_COVER(c_start_zero, granted && (i_job_req.entry.start == '0))
  `TND_COVER(c_partial_pilot_group, granted && (i_job_req.n_data[7:0] != '0))
  `TND_COVER(c_page_grant_run, int'(grant_run_r) >= 32)
  `TND_COVER(c_payload_dbe_beat, i_sw_tvalid && i_sw_tready && i_sw_tuser[1])
  `TND_COVER(c_pipeline_upset, front_upset)

  // the largest watchdog counts of the run, reported at its end
  logic [N_WDOGS-1:0][WDOG_W-1:0] wdog_peak_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wdog_peak_r <= '0;
    end else begin
      for (int w = 0; w < N_WDOGS; w++) begin
        if (i_wdog_count[w] > wdog_peak_r[w]) wdog_peak_r[w] <= i_wdog_count[w];
      end
    end
  end

  final
    $display("watchdog peaks: timing %0d of 16384, carrier %0d of 65536, egress %0d of 65536",
             wdog_peak_r[0], wdog_peak_r[1], wdog_peak_r[2]);

  // the largest watchdog counts that normal traffic reaches, far below the bounds
  `TND_COVER(c_wdog_carrier_margin, i_wdog_count[1] >= WDOG_W'(WDOG_CR_SEEN))
  `TND_COVER(c_wdog_egress_margin, i_wdog_count[2] >= WDOG_W'(WDOG_EG_SEEN))

endmodule

`undef TND_COVER
`undef TND_COVER_MEM

bind tnd_top tnd_cover #(
    .N_PROT(N_PROT)
) u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_sw_tvalid  (o_sw_tvalid),
    .i_sw_tready  (i_sw_tready),
    .i_sw_tdata   (o_sw_tdata),
    .i_sw_tlast   (o_sw_tlast),
    .i_sw_tuser   (o_sw_tuser),
    .i_code_table (code_table),
    .i_prot       (prot),
    .i_scrub      (scrub),
    // the control unit scrubs the carrier configuration itself, so its visit is not on the port
    .i_scrub_ccfg (u_control.scrub_req[SC_CCFG]),
    .i_plan_bank  (plan_bank),
    .i_job_req    (job_req),
    .i_job_rsp    (job_rsp),
    .i_job_close  (job_close),
    .i_fe_page_req(fe_page_req),
    .i_fe_page_gnt(fe_page_gnt),
    .i_wdog_count (wdog_count)
);
