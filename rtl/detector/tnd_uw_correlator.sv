module tnd_uw_correlator
  import tnd_pkg::*;
  import tnd_uw_pkg::*;
#(
    parameter int OFFSETS = N_OFFSETS
) (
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
    output prot_evt_t o_prot,

    // request taken, for the UW store of carrier recovery
    output det_req_t o_take
);

  localparam int REQ_W = 1 + JOB_W + CARRIER_W + UW_IDX_W + 3 * PAGE_W;
  localparam int TAG_W = 1 + JOB_W + CARRIER_W;
  localparam int SPILL_DEPTH = 4;
  localparam int PEND_W = 4;

  logic [      8:0] tmr_err;

  // request queue, and a copy of each request's job and carrier under its own code
  logic             q_empty;
  logic             q_full;
  logic             q_pop;
  req_t             q_req;
  logic             q_sbe;
  logic             q_dbe;
  logic [TAG_W-1:0] tag_out;
  logic             tag_sbe;
  logic             tag_dbe;
  logic             tag_empty;
  logic             tag_full;
  logic             front_pop;
  logic             lost_take;
  logic             unit_busy;

  tnd_ecc_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(N_CARRIERS)
  ) u_queue (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (i_req.valid && !q_full),
      .i_data   ({i_req.gen, i_req.job, i_req.carrier, i_req.uw, i_req.page}),
      .i_pop    (q_pop),
      .o_data   (q_req),
      .o_empty  (q_empty),
      .o_full   (q_full),
      .o_sbe    (q_sbe),
      .o_dbe    (q_dbe),
      .o_tmr_err(tmr_err[4])
  );

  tnd_ecc_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(N_CARRIERS)
  ) u_tag (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (i_req.valid && !q_full),
      .i_data   ({i_req.gen, i_req.job, i_req.carrier}),
      .i_pop    (q_pop),
      .o_data   (tag_out),
      .o_empty  (tag_empty),
      .o_full   (tag_full),
      .o_sbe    (tag_sbe),
      .o_dbe    (tag_dbe),
      .o_tmr_err(tmr_err[5])
  );

  // a request word with a double-bit error is answered from its tag without reads, and
  // only once every earlier request has its result
  assign lost_take = !q_empty && q_dbe && !unit_busy;
  assign q_pop     = front_pop || lost_take;

  // spill queue, two copies of each request's job and carrier
  logic [TAG_W-1:0] spill_out   [2];
  logic [      1:0] spill_empty;
  logic [      1:0] spill_full;
  logic [      1:0] spill_sbe;
  logic [      1:0] spill_dbe;
  logic             spill_pop;
  logic             spill_taken;
  logic             spill_drop;
  logic [TAG_W-1:0] spill_tag;

  for (genvar c = 0; c < 2; c++) begin : g_spill
    tnd_ecc_fifo #(
        .WIDTH(TAG_W),
        .DEPTH(SPILL_DEPTH)
    ) u_spill (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_push   (i_req.valid && q_full && !spill_full[0]),
        .i_data   ({i_req.gen, i_req.job, i_req.carrier}),
        .i_pop    (spill_pop),
        .o_data   (spill_out[c]),
        .o_empty  (spill_empty[c]),
        .o_full   (spill_full[c]),
        .o_sbe    (spill_sbe[c]),
        .o_dbe    (spill_dbe[c]),
        .o_tmr_err(tmr_err[6+c])
    );
  end

  // both copies broken leaves no job to answer, so the entry is dropped
  assign spill_tag  = spill_dbe[0] ? spill_out[1] : spill_out[0];
  assign spill_drop = !spill_empty[0] && (&spill_dbe);
  assign spill_pop  = spill_taken || spill_drop;

  // buffer reads and entry pairs

  pair_t pair;
  logic  front_busy;
  logic  meta_we;
  meta_t meta_in;
  logic  search_done;

  tnd_uw_front u_front (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_uw_threshold(i_uw_threshold),
      .i_uw_table    (i_uw_table),
      .i_req_valid   (!q_empty && !q_dbe),
      .i_req         (q_req),
      .o_pop         (front_pop),
      .o_rd          (o_rd),
      .i_rd_ready    (i_rd_ready),
      .i_rd          (i_rd),
      .o_pair        (pair),
      .o_meta_we     (meta_we),
      .o_meta        (meta_in),
      .i_search_done (search_done),
      .o_busy        (front_busy),
      .o_tmr_err     (tmr_err[0])
  );

  assign o_take = '{
          valid: front_pop,
          job: q_req.job,
          gen: q_req.gen,
          carrier: q_req.carrier,
          uw: q_req.uw,
          page: q_req.page
      };

  // differential correlation over 33 offsets

  logic signed [   ACC_W-1:0] acc_re   [OFFSETS];
  logic signed [   ACC_W-1:0] acc_im   [OFFSETS];
  logic                       acc_we;
  logic                       acc_done;
  logic        [ENERGY_W-1:0] energy;

  tnd_uw_accum #(
      .OFFSETS(OFFSETS)
  ) u_accum (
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

  logic search_run;
  logic search_busy;
  logic cordic_busy;
  logic back_start;
  meta_t meta;
  best_t best;
  logic signed [UW_FRAC_W-1:0] frac;
  logic frac_busy;

  tnd_uw_search #(
      .OFFSETS(OFFSETS)
  ) u_search (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_meta_we    (meta_we),
      .i_meta       (meta_in),
      .i_acc_re     (acc_re),
      .i_acc_im     (acc_im),
      .i_done       (acc_done),
      .i_energy     (energy),
      .o_run        (search_run),
      .o_busy       (search_busy),
      .o_search_done(search_done),
      .o_start      (back_start),
      .o_meta       (meta),
      .o_best       (best),
      .o_frac       (frac),
      .o_frac_busy  (frac_busy),
      .o_tmr_err    (tmr_err[2])
  );

  tnd_uw_cordic u_cordic (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (back_start),
      .i_uw_threshold (meta.threshold),
      .i_job          (meta.job),
      .i_gen          (meta.gen),
      .i_carrier      (meta.carrier),
      .i_sbe          (meta.sbe),
      .i_dbe          (meta.dbe),
      .i_energy       (meta.energy),
      .i_mag          (best.mag),
      .i_re           (best.re),
      .i_im           (best.im),
      .i_d            (best.d),
      .i_frac         (frac),
      .i_frac_busy    (frac_busy),
      .i_lost_valid   (lost_take && !tag_dbe),
      .i_lost_job     (tag_out[CARRIER_W+:JOB_W]),
      .i_lost_gen     (tag_out[CARRIER_W+JOB_W]),
      .i_lost_carrier (tag_out[CARRIER_W-1:0]),
      .i_spill_valid  (!spill_empty[0] && !spill_drop),
      .i_spill_job    (spill_tag[CARRIER_W+:JOB_W]),
      .i_spill_gen    (spill_tag[CARRIER_W+JOB_W]),
      .i_spill_carrier(spill_tag[CARRIER_W-1:0]),
      .i_spill_dbe    (|spill_dbe),
      .o_spill_taken  (spill_taken),
      .o_det          (o_det),
      .o_busy         (cordic_busy),
      .o_tmr_err      (tmr_err[3])
  );

  assign unit_busy = front_busy || search_busy || cordic_busy;

  // the neighbours of the peak are used by the search alone
  logic unused_ok;
  assign unused_ok = ^{best.mag_lo, best.mag_hi, best.hi_wait};

  // protection events: every word read with an error counts, and a cycle that finds more
  // than one of a kind leaves the rest in a pending count, one a cycle
  logic [PEND_W-1:0] sbe_pend_r;
  logic [PEND_W-1:0] sbe_pend_nxt;
  logic [PEND_W-1:0] dbe_pend_r;
  logic [PEND_W-1:0] dbe_pend_nxt;
  logic [PEND_W-1:0] fatal_pend_r;
  logic [PEND_W-1:0] fatal_pend_nxt;

  function automatic logic [PEND_W-1:0] pend_step(input logic [PEND_W-1:0] pend,
                                                  input logic [3:0] found);
    logic [PEND_W:0] sum;
    sum = (PEND_W + 1)'(pend) - (PEND_W + 1)'(pend != '0);
    for (int k = 0; k < 4; k++) sum = sum + (PEND_W + 1)'(found[k]);
    return sum[PEND_W] ? '1 : sum[PEND_W-1:0];
  endfunction

  assign sbe_pend_nxt = pend_step(
      sbe_pend_r,
      {
        q_pop && q_sbe, q_pop && tag_sbe, spill_pop && spill_sbe[0], spill_pop && spill_sbe[1]
      }
  );
  assign dbe_pend_nxt = pend_step(
      dbe_pend_r,
      {
        q_pop && q_dbe, q_pop && tag_dbe, spill_pop && spill_dbe[0], spill_pop && spill_dbe[1]
      }
  );
  assign fatal_pend_nxt = pend_step(fatal_pend_r, {2'b00, q_pop && q_dbe, spill_drop});

  tnd_tmr_reg #(
      .WIDTH(3 * PEND_W)
  ) u_pend_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({sbe_pend_nxt, dbe_pend_nxt, fatal_pend_nxt}),
      .o_q    ({sbe_pend_r, dbe_pend_r, fatal_pend_r}),
      .o_err  (tmr_err[8])
  );

  assign o_prot.tmr_err = |tmr_err;
  assign o_prot.sbe     = (sbe_pend_r != '0);
  assign o_prot.dbe     = (dbe_pend_r != '0);
  assign o_prot.fatal   = (fatal_pend_r != '0);

`ifndef SYNTHESIS
  a_spill_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req.valid |-> !(q_full && spill_full[0]));
  a_acc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_we |-> !search_run);

  // the copies move in step
  a_tag_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                    (tag_empty == q_empty) && (tag_full == q_full));
  a_spill_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                    (spill_empty[1] == spill_empty[0]) && (spill_full[1] == spill_full[0]));

  // a broken request word never reaches the front
  a_no_broken_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) front_pop |-> !q_dbe);
`endif

endmodule
