module tnd_uw_correlator
  import tnd_pkg::*;
  import tnd_uw_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic [      7:0]               i_uw_threshold,
    input logic [N_UWS-1:0][2*UW_LEN-1:0] i_uw_table,

    // detection requests from the sequencer
    input det_req_t i_req,

    // buffer reads
    output buf_rd_req_t o_rd,
    input  logic        i_rd_ready,
    input  buf_rd_rsp_t i_rd,

    output det_rsp_t  o_det,
    output prot_evt_t o_prot
);

  localparam int REQ_W = JOB_W + CARRIER_W + UW_IDX_W + 3 * PAGE_W;
  localparam int SPILL_W = JOB_W + CARRIER_W;
  localparam int SPILL_DEPTH = 4;

  logic [        5:0] tmr_err;

  // request queue
  logic               q_empty;
  logic               q_full;
  logic               q_pop;
  logic               q_tmr_err;
  logic [SPILL_W-1:0] spill_out;
  logic               spill_empty;
  logic               spill_full;
  logic               spill_taken;
  logic               spill_tmr_err;
  logic               spill_sbe;
  logic               spill_dbe;
  req_t               q_req;
  logic               q_sbe;
  logic               q_dbe;
  logic               queue_sbe_r;
  logic               queue_dbe_r;

  // a request with a double-bit error is carried out as read and its answer
  // flagged; the error is fatal since the job number itself may be wrong
  tnd_ecc_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(N_CARRIERS)
  ) u_queue (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (i_req.valid && !q_full),
      .i_data   ({i_req.job, i_req.carrier, i_req.uw, i_req.page}),
      .i_pop    (q_pop),
      .o_data   (q_req),
      .o_empty  (q_empty),
      .o_full   (q_full),
      .o_sbe    (q_sbe),
      .o_dbe    (q_dbe),
      .o_tmr_err(q_tmr_err)
  );

  // requests beyond the queue wait here for a not-detected answer
  tnd_ecc_fifo #(
      .WIDTH(SPILL_W),
      .DEPTH(SPILL_DEPTH)
  ) u_spill (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (i_req.valid && q_full && !spill_full),
      .i_data   ({i_req.job, i_req.carrier}),
      .i_pop    (spill_taken),
      .o_data   (spill_out),
      .o_empty  (spill_empty),
      .o_full   (spill_full),
      .o_sbe    (spill_sbe),
      .o_dbe    (spill_dbe),
      .o_tmr_err(spill_tmr_err)
  );

  // buffer reads and entry pairs

  pair_t pair;
  logic  tag_we;
  meta_t tag;
  logic  search_done;

  tnd_uw_front u_front (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_uw_threshold(i_uw_threshold),
      .i_uw_table    (i_uw_table),
      .i_req_valid   (!q_empty),
      .i_req         (q_req),
      .i_req_dbe     (q_dbe),
      .o_pop         (q_pop),
      .o_rd          (o_rd),
      .i_rd_ready    (i_rd_ready),
      .i_rd          (i_rd),
      .o_pair        (pair),
      .o_tag_we      (tag_we),
      .o_tag         (tag),
      .i_search_done (search_done),
      .o_tmr_err     (tmr_err[0])
  );

  // differential correlation over 33 offsets

  logic signed [   ACC_W-1:0] acc_re   [N_OFFSETS];
  logic signed [   ACC_W-1:0] acc_im   [N_OFFSETS];
  logic                       acc_we;
  logic                       acc_done;
  logic        [ENERGY_W-1:0] energy;

  tnd_uw_accum u_accum (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_pair   (pair),
      .o_acc_re (acc_re),
      .o_acc_im (acc_im),
      .o_acc_we (acc_we),
      .o_done   (acc_done),
      .o_energy (energy),
      .o_tmr_err(tmr_err[1])
  );

  // peak search

  logic  search_run;
  logic  back_start;
  meta_t meta;
  best_t best;

  tnd_uw_search u_search (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tag_we     (tag_we),
      .i_tag        (tag),
      .i_acc_re     (acc_re),
      .i_acc_im     (acc_im),
      .i_done       (acc_done),
      .i_energy     (energy),
      .o_run        (search_run),
      .o_search_done(search_done),
      .o_start      (back_start),
      .o_meta       (meta),
      .o_best       (best),
      .o_tmr_err    (tmr_err[2])
  );

  tnd_uw_cordic u_cordic (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (back_start),
      .i_uw_threshold (meta.threshold),
      .i_job          (meta.job),
      .i_carrier      (meta.carrier),
      .i_sbe          (meta.sbe),
      .i_dbe          (meta.dbe),
      .i_energy       (meta.energy),
      .i_mag          (best.mag),
      .i_re           (best.re),
      .i_im           (best.im),
      .i_d            (best.d),
      .i_spill_valid  (!spill_empty),
      .i_spill_job    (spill_out[CARRIER_W+:JOB_W]),
      .i_spill_carrier(spill_out[CARRIER_W-1:0]),
      .i_spill_dbe    (spill_dbe),
      .o_spill_taken  (spill_taken),
      .o_det          (o_det),
      .o_tmr_err      (tmr_err[3])
  );

  assign tmr_err[4] = q_tmr_err;
  assign tmr_err[5] = spill_tmr_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_sbe_r <= 1'b0;
      queue_dbe_r <= 1'b0;
    end else begin
      queue_sbe_r <= (q_pop && q_sbe) || (spill_taken && spill_sbe);
      queue_dbe_r <= (q_pop && q_dbe) || (spill_taken && spill_dbe);
    end
  end

  assign o_prot.tmr_err = |tmr_err;
  assign o_prot.sbe     = queue_sbe_r;
  assign o_prot.dbe     = queue_dbe_r;
  assign o_prot.fatal   = queue_dbe_r;

`ifndef SYNTHESIS
  a_spill_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req.valid |-> !(q_full && spill_full));
  a_acc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_we |-> !search_run);
`endif

endmodule
