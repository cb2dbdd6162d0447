module tnd_drop_runs
  import tnd_pkg::*;
  import tnd_buffer_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // words of the next request's newest node, read a cycle ahead
    input logic [NODE_W-1:0] i_look_addr,
    input logic [NODE_W-1:0] i_look_node,
    input logic [SLOT_W-1:0] i_look_slot,

    // a request, its grant, or a request that got no job
    input  logic                  i_req,
    input  logic                  i_gnt,
    input  logic     [ JOB_W-1:0] i_gnt_job,
    input  job_req_t              i_job_req,
    input  logic                  i_cur_valid,
    input  logic     [NODE_W-1:0] i_cur_node,
    output logic                  o_new,
    output logic     [ RUN_W-1:0] o_new_run,
    output logic                  o_lost,

    // egress
    input  logic      [NODE_W-1:0] i_eg_node,
    input  logic                   i_seal,
    input  logic                   i_load,
    input  logic                   i_pop,
    input  logic                   i_eg_idle,
    input  logic                   i_idle,
    output burst_id_t              o_head_id,
    output logic                   o_head_id_sbe,
    output logic                   o_head_id_dbe,
    output burst_id_t              o_eg_id,
    output trail_t                 o_eg_trail,
    output logic                   o_eg_dbe,
    output logic                   o_hold,
    output logic                   o_busy,

    output prot_cnt_t o_prot
);

  localparam int ID_WORD_W = BURST_ID_W + BURST_ID_CHECK_W;
  localparam int TRAIL_WORD_W = TRAIL_W + TRAIL_CHECK_W;

  logic      [       ID_WORD_W-1:0] id_mem           [N_NODES];
  logic      [    TRAIL_WORD_W-1:0] trail_mem        [N_NODES];
  logic      [         N_NODES-1:0] open_r;
  logic      [         N_NODES-1:0] open_nxt;
  logic      [          N_RUNS-1:0] busy_r;
  logic      [          N_RUNS-1:0] busy_nxt;
  logic      [                 1:0] tmr_err;

  // per node: it counts a burst that egress has not sent
  logic      [         N_NODES-1:0] held_r;
  logic      [         N_NODES-1:0] held_nxt;
  logic                             eg_held_r;
  logic                             eg_held_nxt;
  logic                             hold_r;
  logic                             hold_nxt;

  // writes of the request stage
  logic                             id_wr_en;
  logic      [          NODE_W-1:0] id_wr_addr;
  burst_id_t                        id_wr_data;
  logic      [BURST_ID_CHECK_W-1:0] id_wr_check;
  logic                             trail_wr_en;
  logic      [          NODE_W-1:0] trail_wr_addr;
  trail_t                           trail_wr_data;
  logic      [   TRAIL_CHECK_W-1:0] trail_wr_check;

  // newest node of the request
  logic      [       ID_WORD_W-1:0] cur_id_word_r;
  logic      [    TRAIL_WORD_W-1:0] cur_trail_word_r;
  logic      [       ID_WORD_W-1:0] look_id_word;
  burst_id_t                        look_id;
  typedef struct packed {
    logic                  zero;
    logic                  close;
    logic [RUN_DIST_W-1:0] low;
  } dist_t;

  logic      [SLOT_W-RUN_DIST_W-1:0] look_high_less;
  dist_t                             look_dist;
  dist_t                             fwd_dist;
  dist_t                             next_dist;
  logic      [       RUN_DIST_W-1:0] dist_r;
  logic                              dist_zero_r;
  logic                              dist_small_r;
  burst_id_t                         cur_id;
  trail_t                            cur_trail;
  logic                              cur_id_sbe;
  logic                              cur_id_dbe;
  logic                              cur_trail_sbe;
  logic                              cur_trail_dbe;

  // egress copies
  logic      [        ID_WORD_W-1:0] eg_id_word_r;
  logic      [     TRAIL_WORD_W-1:0] eg_trail_word_r;
  logic      [        ID_WORD_W-1:0] head_id_word;
  logic      [     TRAIL_WORD_W-1:0] head_trail_word;
  trail_t                            head_trail;
  logic                              head_trail_sbe;
  logic                              head_trail_dbe;
  logic                              eg_id_sbe;
  logic                              eg_id_dbe;
  logic                              eg_trail_sbe;
  logic                              eg_trail_dbe;

  logic                              drop;
  logic                              live;
  logic                              has_run;
  logic                              join_a;
  logic                              join_b;
  logic                              join_later;
  logic                              join_run;
  logic                              free_any;
  logic      [            RUN_W-1:0] free_run;
  logic      [           NODE_W-1:0] join_node;

  // the request's other fields go to the job table
  logic                              look_sbe;
  logic                              look_dbe;
  logic                              unused_req;
  assign unused_req = ^{i_job_req.valid, i_job_req.cfg, i_job_req.dec, i_job_req.entry,
                        i_job_req.n_symbols, i_job_req.n_data, i_job_req.drop, i_job_req.cause};

  // the copies are counted at the load and the pop
  logic unused_copy;
  assign unused_copy = ^{eg_id_sbe, eg_trail_sbe, head_trail, cur_id_sbe, look_id.carrier,
                         look_id.bank, look_id.plan_idx, look_sbe, look_dbe, cur_id.slot};

  // superframes from earlier to later, when fewer than 2^RUN_DIST_W
  function automatic dist_t distance(input logic [SLOT_W-1:0] later,
                                     input logic [SLOT_W-1:0] earlier,
                                     input logic [SLOT_W-RUN_DIST_W-1:0] later_high_less);
    logic  [RUN_DIST_W:0] low;
    logic                 high_same;
    dist_t                result;
    low = {1'b0, later[RUN_DIST_W-1:0]} - {1'b0, earlier[RUN_DIST_W-1:0]};
    high_same = low[RUN_DIST_W] ? (later_high_less == earlier[SLOT_W-1:RUN_DIST_W])
                                : (later[SLOT_W-1:RUN_DIST_W] == earlier[SLOT_W-1:RUN_DIST_W]);
    result.low = low[RUN_DIST_W-1:0];
    result.close = high_same;
    result.zero = high_same && (low == '0);
    return result;
  endfunction

  function automatic logic [NODE_W-1:0] run_node(input logic [RUN_W-1:0] run);
    return {1'b1, (NODE_W - 1 - RUN_W)'(0), run};
  endfunction

  // identity and trailer words in flops with secded
  tnd_secded_enc #(
      .DATA_W(BURST_ID_W)
  ) u_id_enc (
      .i_data (id_wr_data),
      .o_check(id_wr_check)
  );

  tnd_secded_enc #(
      .DATA_W(TRAIL_W)
  ) u_trail_enc (
      .i_data (trail_wr_data),
      .o_check(trail_wr_check)
  );

  always_ff @(posedge i_clk) begin
    if (id_wr_en) id_mem[id_wr_addr] <= {id_wr_check, id_wr_data};
    if (trail_wr_en) trail_mem[trail_wr_addr] <= {trail_wr_check, trail_wr_data};
  end

  // newest node of the next request
  // read at the node the carrier had before this cycle's request. the request's writes are
  // forwarded when they land on the node the next request will use, which covers a new job
  // or record of the same carrier and a node reused by another carrier.
  assign look_id_word = id_mem[i_look_addr];

  tnd_secded_dec #(
      .DATA_W(BURST_ID_W)
  ) u_look_id_dec (
      .i_data (look_id_word[BURST_ID_W-1:0]),
      .i_check(look_id_word[ID_WORD_W-1:BURST_ID_W]),
      .o_data (look_id),
      .o_sbe  (look_sbe),
      .o_dbe  (look_dbe)
  );

  // superframes from the node to the next request, taken here so the join starts at a flop.
  // a forwarded identity always carries the slot of this cycle's request.
  // the low byte is subtracted and the high bits only compared, so no carry runs through the
  // decoded slot
  assign look_high_less = i_look_slot[SLOT_W-1:RUN_DIST_W] - 1'b1;
  assign look_dist = distance(i_look_slot, look_id.slot, look_high_less);
  assign fwd_dist = distance(i_look_slot, i_job_req.slot, look_high_less);
  assign next_dist = (id_wr_en && (id_wr_addr == i_look_node)) ? fwd_dist : look_dist;

  always_ff @(posedge i_clk) begin
    cur_id_word_r <= (id_wr_en && (id_wr_addr == i_look_node)) ? {id_wr_check, id_wr_data}
                                                                : id_mem[i_look_addr];
    cur_trail_word_r <= (trail_wr_en && (trail_wr_addr == i_look_node)) ? {trail_wr_check, trail_wr_data}
                                                                         : trail_mem[i_look_addr];
    dist_r <= next_dist.low;
    dist_zero_r <= next_dist.zero;
    dist_small_r <= next_dist.close;
  end

  tnd_secded_dec #(
      .DATA_W(BURST_ID_W)
  ) u_cur_id_dec (
      .i_data (cur_id_word_r[BURST_ID_W-1:0]),
      .i_check(cur_id_word_r[ID_WORD_W-1:BURST_ID_W]),
      .o_data (cur_id),
      .o_sbe  (cur_id_sbe),
      .o_dbe  (cur_id_dbe)
  );

  tnd_secded_dec #(
      .DATA_W(TRAIL_W)
  ) u_cur_trail_dec (
      .i_data (cur_trail_word_r[TRAIL_W-1:0]),
      .i_check(cur_trail_word_r[TRAIL_WORD_W-1:TRAIL_W]),
      .o_data (cur_trail),
      .o_sbe  (cur_trail_sbe),
      .o_dbe  (cur_trail_dbe)
  );

  // words at the queue head
  assign head_id_word    = id_mem[i_eg_node];
  assign head_trail_word = trail_mem[i_eg_node];

  tnd_secded_dec #(
      .DATA_W(BURST_ID_W)
  ) u_head_id_dec (
      .i_data (head_id_word[BURST_ID_W-1:0]),
      .i_check(head_id_word[ID_WORD_W-1:BURST_ID_W]),
      .o_data (o_head_id),
      .o_sbe  (o_head_id_sbe),
      .o_dbe  (o_head_id_dbe)
  );

  tnd_secded_dec #(
      .DATA_W(TRAIL_W)
  ) u_head_trail_dec (
      .i_data (head_trail_word[TRAIL_W-1:0]),
      .i_check(head_trail_word[TRAIL_WORD_W-1:TRAIL_W]),
      .o_data (head_trail),
      .o_sbe  (head_trail_sbe),
      .o_dbe  (head_trail_dbe)
  );

  // egress copies
  // taken after the seal, so the trailer is final; the node may be reused once it is popped
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      eg_id_word_r    <= head_id_word;
      eg_trail_word_r <= head_trail_word;
    end
  end

  tnd_secded_dec #(
      .DATA_W(BURST_ID_W)
  ) u_eg_id_dec (
      .i_data (eg_id_word_r[BURST_ID_W-1:0]),
      .i_check(eg_id_word_r[ID_WORD_W-1:BURST_ID_W]),
      .o_data (o_eg_id),
      .o_sbe  (eg_id_sbe),
      .o_dbe  (eg_id_dbe)
  );

  tnd_secded_dec #(
      .DATA_W(TRAIL_W)
  ) u_eg_trail_dec (
      .i_data (eg_trail_word_r[TRAIL_W-1:0]),
      .i_check(eg_trail_word_r[TRAIL_WORD_W-1:TRAIL_W]),
      .o_data (o_eg_trail),
      .o_sbe  (eg_trail_sbe),
      .o_dbe  (eg_trail_dbe)
  );

  assign o_eg_dbe = eg_id_dbe || eg_trail_dbe;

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

  // joining the newest node
  // the node may have been started by egress and reused by another carrier since, so it
  // must be open and of the request's carrier
  assign drop = i_req && !i_gnt;

  assign live = i_cur_valid && open_r[i_cur_node] && !cur_id_dbe && !cur_trail_dbe
                && (cur_id.carrier == i_job_req.carrier);

  assign has_run = (cur_trail.last != '0);

  // the next entry of the node's own superframe
  assign join_a = dist_zero_r && !has_run && (cur_id.bank == i_job_req.bank)
                  && (PLAN_IDX_W'(cur_id.plan_idx + 1'b1 + PLAN_IDX_W'(cur_trail.count_a)) == i_job_req.plan_idx);

  // the next entry of the run's last superframe
  assign join_b = has_run && dist_small_r && (dist_r == cur_trail.last) && (cur_trail.bank_b == i_job_req.bank)
                  && (PLAN_IDX_W'(cur_trail.first_b + PLAN_IDX_W'(cur_trail.count_b)) == i_job_req.plan_idx);

  // a superframe after every one the node counts becomes the run's last. after a lost burst
  // it would take that burst's header too, so a record is needed
  assign join_later = dist_small_r && !dist_zero_r && !cur_trail.lost
                      && (!has_run || (dist_r > cur_trail.last));

  assign join_run = drop && live && (join_a || join_b || join_later);

  assign o_new = drop && !join_run && free_any;
  assign o_new_run = free_run;
  assign o_lost = drop && !join_run && !free_any;

  always_comb begin
    id_wr_en            = 1'b0;
    id_wr_addr          = NODE_W'(i_gnt_job);
    id_wr_data.carrier  = i_job_req.carrier;
    id_wr_data.bank     = i_job_req.bank;
    id_wr_data.plan_idx = i_job_req.plan_idx;
    id_wr_data.slot     = i_job_req.slot;
    trail_wr_en         = 1'b0;
    trail_wr_addr       = i_cur_node;
    trail_wr_data       = cur_trail;
    if (i_req && i_gnt) begin
      id_wr_en      = 1'b1;
      trail_wr_en   = 1'b1;
      trail_wr_addr = NODE_W'(i_gnt_job);
      trail_wr_data = '0;
    end else if (join_run) begin
      trail_wr_en = 1'b1;
      if (join_a) begin
        trail_wr_data.count_a = cur_trail.count_a + 1'b1;
      end else if (join_b) begin
        trail_wr_data.count_b = cur_trail.count_b + 1'b1;
      end else begin
        if (!has_run) trail_wr_data.first = dist_r;
        trail_wr_data.last    = dist_r;
        trail_wr_data.count_b = TRAIL_COUNT_W'(1);
        trail_wr_data.bank_b  = i_job_req.bank;
        trail_wr_data.first_b = i_job_req.plan_idx;
      end
    end else if (o_new) begin
      // the record's identity is one entry ahead of its first burst, which starts segment a
      id_wr_en              = 1'b1;
      id_wr_addr            = run_node(free_run);
      id_wr_data.plan_idx   = i_job_req.plan_idx - 1'b1;
      trail_wr_en           = 1'b1;
      trail_wr_addr         = run_node(free_run);
      trail_wr_data         = '0;
      trail_wr_data.count_a = TRAIL_COUNT_W'(1);
    end else if (o_lost && live) begin
      // the carrier's newest node tells egress a header is missing
      trail_wr_en        = 1'b1;
      trail_wr_data.lost = 1'b1;
    end
  end

  // plan hold
  // kept apart from the identity and trailer words, so a double error in them can neither
  // release the plan while a header waits nor hold it for good. egress takes the node's
  // flag at the load, so the node can be granted again while its trailer is sent.
  assign join_node = o_new ? run_node(free_run) : i_cur_node;

  always_comb begin
    held_nxt    = held_r;
    eg_held_nxt = eg_held_r;

    if (i_load) begin
      eg_held_nxt         = held_r[i_eg_node];
      held_nxt[i_eg_node] = 1'b0;
    end else if (i_eg_idle) begin
      eg_held_nxt = 1'b0;
    end

    if (i_req && i_gnt) held_nxt[NODE_W'(i_gnt_job)] = 1'b0;
    if (join_run || o_new) held_nxt[join_node] = 1'b1;

    if (i_idle) begin
      held_nxt    = '0;
      eg_held_nxt = 1'b0;
    end
  end

  assign hold_nxt = (held_r != '0) || eg_held_r || join_run || o_new;
  assign o_hold   = hold_r;

  // open from the grant or the record's first burst until egress starts the node,
  // busy until egress has copied the record
  always_comb begin
    open_nxt = open_r;
    busy_nxt = busy_r;
    if (i_seal) open_nxt[i_eg_node] = 1'b0;
    if (i_pop && i_eg_node[NODE_W-1]) busy_nxt[i_eg_node[RUN_W-1:0]] = 1'b0;
    if (i_req && i_gnt) open_nxt[NODE_W'(i_gnt_job)] = 1'b1;
    if (o_new) begin
      open_nxt[run_node(free_run)] = 1'b1;
      busy_nxt[free_run]           = 1'b1;
    end
  end

  assign o_busy = |busy_r;

  tnd_tmr_reg #(
      .WIDTH(N_NODES + N_RUNS)
  ) u_state_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({open_nxt, busy_nxt}),
      .o_q    ({open_r, busy_r}),
      .o_err  (tmr_err[0])
  );

  tnd_tmr_reg #(
      .WIDTH(N_NODES + 2)
  ) u_hold_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({held_nxt, eg_held_nxt, hold_nxt}),
      .o_q    ({held_r, eg_held_r, hold_r}),
      .o_err  (tmr_err[1])
  );

  always_comb begin
    o_prot = '0;
    o_prot.tmr_err = |tmr_err;
    // a trailer counts when egress copies it, unless a join has written it back corrected
    // before; an identity counts when egress pops its node
    o_prot.sbe     = PCNT_W'(join_run && cur_trail_sbe) + PCNT_W'(i_load && head_trail_sbe)
                   + PCNT_W'(i_pop && o_head_id_sbe);
    o_prot.dbe = PCNT_W'(i_load && head_trail_dbe) + PCNT_W'(i_pop && o_head_id_dbe);
    o_prot.fatal = PCNT_W'(i_load && head_trail_dbe);
  end

`ifndef SYNTHESIS
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop |-> $onehot(
      {join_run, o_new, o_lost}
  ));
  a_join_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) join_run |-> open_r[i_cur_node]);
  a_seal_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_seal |-> open_r[i_eg_node]);
  a_pop_record_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop && i_eg_node[NODE_W-1] |-> busy_r[i_eg_node[RUN_W-1:0]] && !open_r[i_eg_node]);
  a_load_sealed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !open_r[i_eg_node]);
  a_load_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load |-> !(trail_wr_en && (trail_wr_addr == i_eg_node)) && !(id_wr_en && (id_wr_addr == i_eg_node)));
  a_open_record_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (open_r[N_NODES-1:N_JOBS] & ~busy_r) == '0);
  a_cur_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req && i_cur_valid |-> (cur_trail_word_r == trail_mem[i_cur_node]) && (cur_id_word_r == id_mem[i_cur_node]));
  a_run_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req && i_cur_valid && !cur_trail_dbe && has_run |-> (cur_trail.first != '0) && (cur_trail.first <= cur_trail.last));
  a_join_not_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !(join_run && (i_cur_node == i_eg_node)));
`endif

endmodule
