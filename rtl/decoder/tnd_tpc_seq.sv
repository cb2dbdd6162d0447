module tnd_tpc_seq
  import tnd_pkg::*;
  import tnd_tpc_pkg::*;
#(
    parameter int BANKS = tnd_tpc_pkg::N_BANKS
) (
    input logic i_clk,
    input logic i_rst_n,

    // tile entering the load stage
    input tile_step_t i_step,
    input logic       i_kill,

    // engine control
    output logic               o_ld_valid,
    output logic               o_ld_first,
    output logic               o_ld_last,
    output logic [GROUP_W-1:0] o_ld_group,
    output logic [ BANK_W-1:0] o_ld_bank,
    output logic               o_ld_long,
    output logic               o_ts_valid,
    output logic [        3:0] o_ts_pattern,
    output logic               o_op_valid,
    output logic [GROUP_W-1:0] o_op_group,
    output logic [ BETA_W-1:0] o_op_beta,

    // tile leaving the engines, two cycles after the output stage
    output tile_step_t o_wr_step,

    output logic o_tmr_err
);

  localparam int OP_DELAY = 3;

  logic [5:0] tmr_err;

  logic [BANK_W-1:0] bank_nxt, bank_q;
  logic ts_active_nxt, ts_active_q;
  logic [3:0] pattern_nxt, pattern_q;
  logic op_active_nxt, op_active_q;
  logic [GROUP_W-1:0] op_group_nxt, op_group_q;

  // tags travel as data beside the vectors
  // An early stop clears the live bit of every vector in flight, so the
  // speculative next pass never writes.
  line_tag_t                 ld_tag_q;
  line_tag_t                 ld_tag_nxt;
  line_tag_t                 ld_tag;
  line_tag_t                 ts_tag_q;
  line_tag_t                 ts_tag_nxt;
  line_tag_t                 delay_tag_q   [OP_DELAY];
  logic       [OP_DELAY-1:0] delay_start_q;
  line_tag_t                 op_tag_q;
  line_tag_t                 op_tag_nxt;
  tile_step_t                wr_step_q;
  tile_step_t                wr_step_d_q;

  logic                      ld_end;
  logic                      ts_end;
  logic                      op_start;
  logic                      op_end;

  // load

  assign o_ld_valid = i_step.valid;
  assign o_ld_first = i_step.first;
  assign o_ld_last = i_step.last;
  assign o_ld_group = i_step.group;
  assign o_ld_bank = bank_q;
  assign o_ld_long = i_step.tag.long_code;

  assign ld_end = i_step.valid && i_step.last;

  always_comb begin
    ld_tag = i_step.first ? i_step.tag : ld_tag_q;
    ld_tag.sbe = ld_tag.sbe || i_step.tag.sbe;
    ld_tag.dbe = ld_tag.dbe || i_step.tag.dbe;
    // errors of the line's reads, at most two a tile
    ld_tag.sbe_count = (i_step.first ? '0 : ld_tag_q.sbe_count) + i_step.tag.sbe_count;
    ld_tag.dbe_count = (i_step.first ? '0 : ld_tag_q.dbe_count) + i_step.tag.dbe_count;
    if (i_kill) ld_tag.live = 1'b0;
  end

  assign bank_nxt = !ld_end ? bank_q : (bank_q == BANK_W'(BANKS - 1)) ? '0 : bank_q + BANK_W'(1);

  // test patterns

  assign ts_end = ts_active_q && (pattern_q == 4'd15);
  assign ts_active_nxt = ld_end || (ts_active_q && !ts_end);
  assign pattern_nxt = ld_end ? '0 : ts_active_q ? pattern_q + 4'd1 : pattern_q;

  assign o_ts_valid = ts_active_q;
  assign o_ts_pattern = pattern_q;

  // output stage starts four cycles after the last pattern

  assign op_start = delay_start_q[OP_DELAY-1];
  assign op_end = op_active_q && (op_group_q == last_group(op_tag_q.long_code));

  assign op_active_nxt = op_start || (op_active_q && !op_end);
  assign op_group_nxt = op_start ? '0 : op_active_q ? op_group_q + GROUP_W'(1) : op_group_q;

  assign o_op_valid = op_active_q;
  // one cycle early, each engine registers its own copy
  assign o_op_group = op_group_nxt;
  assign o_op_beta = op_tag_q.beta;

  // held tags steer the stages, so they are state
  always_comb begin
    ld_tag_nxt = ld_tag_q;
    if (i_step.valid) ld_tag_nxt = ld_tag;
    else if (i_kill) ld_tag_nxt.live = 1'b0;

    ts_tag_nxt = ts_tag_q;
    if (ld_end) ts_tag_nxt = ld_tag;
    else if (i_kill) ts_tag_nxt.live = 1'b0;

    op_tag_nxt = op_tag_q;
    if (op_start) op_tag_nxt = delay_tag_q[OP_DELAY-1];
    if (i_kill) op_tag_nxt.live = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    delay_start_q  <= {delay_start_q[OP_DELAY-2:0], ts_end};
    delay_tag_q[0] <= ts_tag_q;
    for (int d = 1; d < OP_DELAY; d++) delay_tag_q[d] <= delay_tag_q[d-1];
    if (i_kill) begin
      for (int d = 0; d < OP_DELAY; d++) delay_tag_q[d].live <= 1'b0;
    end

    wr_step_q.valid <= op_active_q;
    wr_step_q.first <= (op_group_q == '0);
    wr_step_q.last  <= op_end;
    wr_step_q.group <= op_group_q;
    wr_step_q.tag   <= op_tag_q;
    if (i_kill) wr_step_q.tag.live <= 1'b0;

    wr_step_d_q <= wr_step_q;
    if (i_kill) wr_step_d_q.tag.live <= 1'b0;
  end

  assign o_wr_step = wr_step_d_q;

  // state

  tnd_tmr_reg #(
      .WIDTH(BANK_W)
  ) u_bank_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (bank_nxt),
      .o_q    (bank_q),
      .o_err  (tmr_err[0])
  );

  tnd_tmr_reg #(
      .WIDTH(1 + 4)
  ) u_test_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({ts_active_nxt, pattern_nxt}),
      .o_q    ({ts_active_q, pattern_q}),
      .o_err  (tmr_err[1])
  );

  tnd_tmr_reg #(
      .WIDTH(1 + GROUP_W)
  ) u_output_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({op_active_nxt, op_group_nxt}),
      .o_q    ({op_active_q, op_group_q}),
      .o_err  (tmr_err[2])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(line_tag_t))
  ) u_ld_tag_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (ld_tag_nxt),
      .o_q    (ld_tag_q),
      .o_err  (tmr_err[3])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(line_tag_t))
  ) u_ts_tag_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (ts_tag_nxt),
      .o_q    (ts_tag_q),
      .o_err  (tmr_err[4])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(line_tag_t))
  ) u_op_tag_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (op_tag_nxt),
      .o_q    (op_tag_q),
      .o_err  (tmr_err[5])
  );

  assign o_tmr_err = |tmr_err;

`ifndef SYNTHESIS
  // a vector every slot at most, so the stages never overlap
  a_ld_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ld_end |-> !ts_active_q || ts_end);
  a_op_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_start |-> !op_active_q || op_end);
  a_ld_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step.valid && !i_step.first |-> $past(
      i_step.valid
  ) && (i_step.group == $past(
      i_step.group
  ) + GROUP_W'(1)));
`endif

endmodule
