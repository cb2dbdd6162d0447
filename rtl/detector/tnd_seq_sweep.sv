module tnd_seq_sweep
  import tnd_pkg::*;
#(
    parameter int CARRIERS = N_CARRIERS
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_tick,
    input logic                i_plan_bank,
    input logic [  SLOT_W-1:0] i_slot_prev,
    input logic [CARRIERS-1:0] i_silent,

    // walk position written by stage 8
    input logic                  i_walk_we,
    input logic [ CARRIER_W-1:0] i_walk_carrier,
    input logic [PLAN_CNT_W-1:0] i_walk_pos,
    input logic                  i_walk_more,
    input logic                  i_walk_found,

    // carriers that may not act
    output logic [CARRIERS-1:0] o_hold,

    // plan index and plan port, shared with stage 2
    output logic                         o_idx_bank,
    output logic        [ CARRIER_W-1:0] o_idx_carrier,
    input  plan_index_t                  i_idx,
    input  logic                         i_pipe_rd,
    output logic                         o_rd_en,
    output logic                         o_rd_bank,
    output logic        [PLAN_IDX_W-1:0] o_rd_addr,
    input  plan_entry_t                  i_plan_entry,
    input  logic                         i_plan_sbe,
    input  logic                         i_plan_dbe,
    input  logic                         i_plan_marked,

    // drop request, sent when stage 6 sends none
    input  logic     i_pipe_req,
    output job_req_t o_job_req,

    output logic o_bank_hold,
    output logic o_bank_hold_bank,
    output logic o_busy,

    output prot_evt_t o_prot
);

  localparam int WAIT_W = 4;
  localparam int WALK_W = PLAN_CNT_W + 2;

  typedef struct packed {
    logic                  valid;
    logic [CARRIER_W-1:0]  carrier;
    logic [PLAN_IDX_W-1:0] plan_idx;
    logic                  silent;
    logic                  found;
  } read_t;

  typedef struct packed {
    logic                  valid;
    logic [CARRIER_W-1:0]  carrier;
    logic [PLAN_IDX_W-1:0] plan_idx;
    logic                  silent;
    plan_entry_t           entry;
  } drop_t;

  logic [WAIT_W-1:0] wait_nxt, wait_r;
  logic                bank_r;
  logic [CARRIERS-1:0] silent_r;
  logic [CARRIERS-1:0] held_nxt, held_r;
  logic [ CARRIERS-1:0]                 owed;
  logic [ CARRIERS-1:0]                 walk_we;
  logic [ CARRIERS-1:0][    WALK_W-1:0] walk_d;
  logic [ CARRIERS-1:0][    WALK_W-1:0] walk_q;
  logic [ CARRIERS-1:0]                 walk_err;
  logic [ CARRIERS-1:0][PLAN_CNT_W-1:0] walk_pos;
  logic [ CARRIERS-1:0]                 walk_more;
  logic [ CARRIERS-1:0]                 walk_found;
  logic                                 snapshot;
  logic                                 running;
  logic [CARRIER_W-1:0]                 carrier;
  logic                                 done_carrier;
  logic                                 start_read;
  read_t read_nxt, read_r;
  drop_t drop_nxt, drop_r;
  logic       send;
  logic [4:0] tmr_err;

  // wait until every sample of the ended superframe has written its position
  always_comb begin
    wait_nxt = (wait_r != '0) ? wait_r - 1'b1 : wait_r;
    if (i_tick) wait_nxt = WAIT_W'(8);
  end

  tnd_tmr_reg #(
      .WIDTH(WAIT_W)
  ) u_wait_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (wait_nxt),
      .o_q    (wait_r),
      .o_err  (tmr_err[0])
  );

  tnd_tmr_reg #(
      .WIDTH(1 + CARRIERS)
  ) u_tick_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_tick),
      .i_d    ({i_plan_bank, i_silent}),
      .o_q    ({bank_r, silent_r}),
      .o_err  (tmr_err[1])
  );

  assign snapshot = (wait_r == WAIT_W'(1));

  // walk positions
  for (genvar c = 0; c < CARRIERS; c++) begin : g_walk
    assign walk_pos[c]   = walk_q[c][WALK_W-1:2];
    assign walk_more[c]  = walk_q[c][1];
    assign walk_found[c] = walk_q[c][0];
    assign owed[c]       = silent_r[c] || walk_more[c];

    tnd_tmr_reg #(
        .WIDTH(WALK_W)
    ) u_walk_r (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (walk_we[c]),
        .i_d    (walk_d[c]),
        .o_q    (walk_q[c]),
        .o_err  (walk_err[c])
    );
  end

  // the sweep owns the position of a carrier it holds, so stage 8 leaves it alone
  always_comb begin
    walk_we = '0;
    walk_d  = walk_q;
    for (int c = 0; c < CARRIERS; c++) begin
      if (i_walk_we && (i_walk_carrier == CARRIER_W'(c)) && !held_r[c]
          && !(snapshot && owed[c])) begin
        walk_we[c] = 1'b1;
        walk_d[c]  = {i_walk_pos, i_walk_more, i_walk_found};
      end
      if (snapshot && silent_r[c]) begin
        walk_we[c] = 1'b1;
        walk_d[c]  = {PLAN_CNT_W'(0), 2'b10};
      end
    end
    if (start_read) begin
      walk_we[carrier] = 1'b1;
      walk_d[carrier]  = {walk_pos[carrier] + 1'b1, 2'b10};
    end
    if (done_carrier) begin
      walk_we[carrier] = 1'b1;
      walk_d[carrier]  = {PLAN_CNT_W'(0), 2'b10};
    end
  end

  // lowest held carrier first
  always_comb begin
    carrier = '0;
    for (int c = CARRIERS - 1; c >= 0; c--) begin
      if (held_r[c]) carrier = CARRIER_W'(c);
    end
  end

  assign running       = (held_r != '0) && !read_r.valid && !drop_r.valid;
  assign o_idx_bank    = bank_r;
  assign o_idx_carrier = carrier;
  assign done_carrier  = running && (walk_pos[carrier] >= i_idx.count);
  assign start_read    = running && !done_carrier && !i_pipe_rd;

  always_comb begin
    held_nxt = held_r;
    if (snapshot) held_nxt = owed;
    if (done_carrier) held_nxt[carrier] = 1'b0;
  end

  tnd_tmr_reg #(
      .WIDTH(CARRIERS)
  ) u_held_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (held_nxt),
      .o_q    (held_r),
      .o_err  (tmr_err[2])
  );

  assign o_hold = held_r;

  // plan read, corrected entry one cycle later
  assign o_rd_en = start_read;
  assign o_rd_bank = bank_r;
  assign o_rd_addr = i_idx.first + walk_pos[carrier][PLAN_IDX_W-1:0];

  always_comb begin
    read_nxt          = '0;
    read_nxt.valid    = start_read;
    read_nxt.carrier  = carrier;
    read_nxt.plan_idx = o_rd_addr;
    read_nxt.silent   = silent_r[carrier];
    read_nxt.found    = walk_found[carrier];
  end

  tnd_tmr_reg #(
      .WIDTH($bits(read_t))
  ) u_read_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (read_nxt),
      .o_q    (read_r),
      .o_err  (tmr_err[3])
  );

  // drop request, waiting while stage 6 uses the request port
  assign send = drop_r.valid && !i_pipe_req;

  always_comb begin
    drop_nxt = drop_r;
    if (send) drop_nxt.valid = 1'b0;
    if (read_r.valid) begin
      drop_nxt.valid    = 1'b1;
      drop_nxt.carrier  = read_r.carrier;
      drop_nxt.plan_idx = read_r.plan_idx;
      drop_nxt.silent   = read_r.silent;
      drop_nxt.entry    = i_plan_entry;
    end
  end

  tnd_tmr_reg #(
      .WIDTH($bits(drop_t))
  ) u_drop_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (drop_nxt),
      .o_q    (drop_r),
      .o_err  (tmr_err[4])
  );

  always_comb begin
    o_job_req          = '0;
    o_job_req.valid    = send;
    o_job_req.carrier  = drop_r.carrier;
    o_job_req.bank     = bank_r;
    o_job_req.plan_idx = drop_r.plan_idx;
    o_job_req.slot     = i_slot_prev;
    o_job_req.entry    = drop_r.entry;
    o_job_req.drop     = 1'b1;
    o_job_req.cause    = drop_r.silent ? CAUSE_NO_SAMPLE : CAUSE_NOT_REACHED;
  end

  assign o_busy           = (wait_r != '0) || (held_r != '0) || read_r.valid || drop_r.valid;
  assign o_bank_hold      = o_busy;
  assign o_bank_hold_bank = bank_r;

  assign o_prot.tmr_err   = |tmr_err || |walk_err;
  // the entry fetched before the tick was counted by the pipeline
  assign o_prot.sbe       = read_r.valid && !read_r.found && i_plan_sbe;
  assign o_prot.dbe       = read_r.valid && !read_r.found && i_plan_dbe && !i_plan_marked;
  assign o_prot.fatal     = read_r.valid && !read_r.found && i_plan_dbe && !i_plan_marked;

`ifndef SYNTHESIS
  a_no_tick_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tick |-> !o_busy);
  a_read_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_en |-> !i_pipe_rd);
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_r.valid |-> !drop_r.valid);
`endif

endmodule
