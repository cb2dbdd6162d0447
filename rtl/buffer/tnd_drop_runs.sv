module tnd_drop_runs
  import tnd_pkg::*;
  import tnd_buffer_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick,

    // the record of the next request, read a cycle ahead
    input logic [RUN_W-1:0] i_look_addr,
    input logic [RUN_W-1:0] i_look_run,

    // a request that got no job
    input  logic                 i_drop,
    input  job_req_t             i_job_req,
    input  logic                 i_cur_valid,
    input  logic     [RUN_W-1:0] i_cur_run,
    output logic                 o_new,
    output logic     [RUN_W-1:0] o_new_run,
    output logic                 o_lost,

    // egress
    input  logic                 i_seal,
    input  logic                 i_done,
    input  logic     [RUN_W-1:0] i_eg_run,
    output run_rec_t             o_eg_rec,
    output logic                 o_eg_dbe,

    output prot_cnt_t o_prot
);

  localparam int REC_W = RUN_REC_W + RUN_CHECK_W;

  logic     [      REC_W-1:0] rec_mem     [N_RUNS];
  logic     [     N_RUNS-1:0] busy_r;
  logic     [     N_RUNS-1:0] busy_nxt;
  logic     [     N_RUNS-1:0] open_r;
  logic     [     N_RUNS-1:0] open_nxt;
  logic     [     N_RUNS-1:0] live_r;
  logic     [     N_RUNS-1:0] live_nxt;
  logic                       tmr_err;

  logic                       wr_en;
  logic     [      RUN_W-1:0] wr_addr;
  run_rec_t                   wr_data;
  logic     [RUN_CHECK_W-1:0] wr_check;

  logic     [      REC_W-1:0] look_word;
  logic     [      REC_W-1:0] cur_word_r;
  logic     [      REC_W-1:0] eg_word;
  run_rec_t                   cur_rec;
  logic                       cur_sbe;
  logic                       cur_dbe;
  logic                       eg_sbe;
  logic                       eg_dbe;
  run_rec_t                   seal_rec;
  logic     [      REC_W-1:0] eg_word_r;
  logic                       eg_copy_sbe;
  logic                       live;
  logic                       join_run;
  logic                       free_any;
  logic     [      RUN_W-1:0] free_run;

  // the request's other fields go to the job table
  logic                       unused_req;
  assign unused_req = ^{i_job_req.valid, i_job_req.cfg, i_job_req.dec, i_job_req.entry.rsvd, i_job_req.entry.length,
                        i_job_req.entry.start, i_job_req.entry.carrier, i_job_req.n_symbols,
                        i_job_req.n_data, i_job_req.drop, i_job_req.cause};

  // the seal needs only the check, the single-bit fix is counted there
  logic unused_eg;
  assign unused_eg = ^{seal_rec, eg_copy_sbe};

  // records in flops with secded
  tnd_secded_enc #(
      .DATA_W(RUN_REC_W)
  ) u_enc (
      .i_data (wr_data),
      .o_check(wr_check)
  );

  always_ff @(posedge i_clk) begin
    if (wr_en) rec_mem[wr_addr] <= {wr_check, wr_data};
  end

  assign look_word = rec_mem[i_look_addr];
  assign eg_word   = rec_mem[i_eg_run];

  // record of the next request
  // read at the carrier's run before this cycle's request updates it. the
  // request's write is forwarded when it lands on the run the next request
  // will use, which covers a new run of the same carrier and a record reused
  // by another carrier.
  always_ff @(posedge i_clk) begin
    cur_word_r <= (wr_en && (wr_addr == i_look_run)) ? {wr_check, wr_data} : look_word;
  end

  tnd_secded_dec #(
      .DATA_W(RUN_REC_W)
  ) u_cur_dec (
      .i_data (cur_word_r[RUN_REC_W-1:0]),
      .i_check(cur_word_r[REC_W-1:RUN_REC_W]),
      .o_data (cur_rec),
      .o_sbe  (cur_sbe),
      .o_dbe  (cur_dbe)
  );

  // seal check
  tnd_secded_dec #(
      .DATA_W(RUN_REC_W)
  ) u_seal_dec (
      .i_data (eg_word[RUN_REC_W-1:0]),
      .i_check(eg_word[REC_W-1:RUN_REC_W]),
      .o_data (seal_rec),
      .o_sbe  (eg_sbe),
      .o_dbe  (eg_dbe)
  );

  // egress copy
  // the record at the egress run is registered with this cycle's write
  // forwarded. egress reads it only while its run stays at the queue head,
  // where the copy equals the record, and the run headers start at a flop.
  always_ff @(posedge i_clk) begin
    eg_word_r <= (wr_en && (wr_addr == i_eg_run)) ? {wr_check, wr_data} : eg_word;
  end

  tnd_secded_dec #(
      .DATA_W(RUN_REC_W)
  ) u_eg_dec (
      .i_data (eg_word_r[RUN_REC_W-1:0]),
      .i_check(eg_word_r[REC_W-1:RUN_REC_W]),
      .o_data (o_eg_rec),
      .o_sbe  (eg_copy_sbe),
      .o_dbe  (o_eg_dbe)
  );

  // lowest free record
  always_comb begin
    free_run = '0;
    free_any = 1'b0;
    for (int r = N_RUNS - 1; r >= 0; r--) begin
      if (!busy_r[r]) begin
        free_run = RUN_W'(r);
        free_any = 1'b1;
      end
    end
  end

  // the record may have been emitted and reused by another carrier since;
  // it stays live until egress takes it and open for growth until then or the tick
  assign live = i_cur_valid && live_r[i_cur_run] && !cur_dbe
                && (cur_rec.carrier == i_job_req.carrier);

  assign join_run = i_drop && live && open_r[i_cur_run] && !i_tick
                  && (cur_rec.bank == i_job_req.bank)
                  && (cur_rec.slot == i_job_req.slot)
                  && (PLAN_IDX_W'(cur_rec.first + PLAN_IDX_W'(cur_rec.count)) == i_job_req.plan_idx)
                  && (cur_rec.modulation == mod_e'(i_job_req.entry.modulation))
                  && (cur_rec.code == i_job_req.entry.code)
                  && (cur_rec.uw == i_job_req.entry.uw)
                  && (cur_rec.count != '1);

  assign o_new = i_drop && !join_run && free_any;
  assign o_new_run = free_run;
  assign o_lost = i_drop && !join_run && !free_any;

  always_comb begin
    wr_en   = 1'b0;
    wr_addr = i_cur_run;
    wr_data = cur_rec;
    if (join_run) begin
      wr_en         = 1'b1;
      wr_data.count = cur_rec.count + 1'b1;
    end else if (o_new) begin
      wr_en              = 1'b1;
      wr_addr            = free_run;
      wr_data.lost       = 1'b0;
      wr_data.count      = DROP_RUN_W'(1);
      wr_data.carrier    = i_job_req.carrier;
      wr_data.bank       = i_job_req.bank;
      wr_data.first      = i_job_req.plan_idx;
      wr_data.slot       = i_job_req.slot;
      wr_data.modulation = mod_e'(i_job_req.entry.modulation);
      wr_data.code       = i_job_req.entry.code;
      wr_data.uw         = i_job_req.entry.uw;
    end else if (o_lost && live) begin
      // no record: the carrier's open run tells egress a header is missing
      wr_en        = 1'b1;
      wr_data.lost = 1'b1;
    end
  end

  // busy until emitted, live until egress takes it, open until then or the tick
  always_comb begin
    busy_nxt = busy_r;
    open_nxt = open_r;
    live_nxt = live_r;
    if (i_tick) open_nxt = '0;
    if (i_seal) begin
      open_nxt[i_eg_run] = 1'b0;
      live_nxt[i_eg_run] = 1'b0;
    end
    if (i_done) busy_nxt[i_eg_run] = 1'b0;
    if (o_new) begin
      busy_nxt[free_run] = 1'b1;
      open_nxt[free_run] = 1'b1;
      live_nxt[free_run] = 1'b1;
    end
  end

  tnd_tmr_reg #(
      .WIDTH(3 * N_RUNS)
  ) u_state_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({busy_nxt, open_nxt, live_nxt}),
      .o_q    ({busy_r, open_r, live_r}),
      .o_err  (tmr_err)
  );

  always_comb begin
    o_prot         = '0;
    o_prot.tmr_err = tmr_err;
    // a record counts at its seal, which every record reaches, unless a join has written it back
    // corrected before
    o_prot.sbe     = PCNT_W'(join_run && cur_sbe) + PCNT_W'(i_seal && eg_sbe);
    o_prot.dbe     = PCNT_W'(i_seal && eg_dbe);
    o_prot.fatal   = o_prot.dbe;
  end

`ifndef SYNTHESIS
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drop |-> $onehot(
      {join_run, o_new, o_lost}
  ));
  a_join_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) join_run |-> busy_r[i_cur_run]);
  a_seal_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_seal |-> busy_r[i_eg_run]);
  a_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> busy_r[i_eg_run] && !live_r[i_eg_run]);
  a_open_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (open_r & ~live_r) == '0);
  a_eg_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_eg_run == $past(
      i_eg_run
  )) |-> (eg_word_r == eg_word));
  a_live_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (live_r & ~busy_r) == '0);
  a_cur_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drop && i_cur_valid |-> (cur_word_r == rec_mem[i_cur_run]));
`endif

endmodule
