module tnd_tpc_ctrl
  import tnd_pkg::*;
  import tnd_tpc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    input  cw_desc_t i_cw,
    output logic     o_cw_ready,
    output logic     o_release,
    output logic     o_release_half,

    // tile reads along the lines
    output tile_step_t                   o_step,
    output logic                         o_llr_rd_en,
    output logic                         o_llr_rd_half,
    output logic       [TILE_ADDR_W-1:0] o_rd_addr,
    output logic                         o_ext_rd_en,

    // decoding ended early, drop the rest of the codeword
    input logic i_kill,

    // egress progress on the previous codeword
    input logic               i_hd_rd_en,
    input logic [GROUP_W-1:0] i_hd_rd_row,
    input logic               i_hd_release,

    output logic o_tmr_err
);

  typedef struct packed {
    logic [JOB_W-1:0]               job;
    logic                           half;
    logic                           long_code;
    logic                           dbe;
    logic                           early_stop;
    logic [PASS_W-1:0]              last_pass;
    logic [N_HALF_ITER*ALPHA_W-1:0] alpha;
    logic [N_HALF_ITER*BETA_W-1:0]  beta;
  } cw_ctx_t;

  localparam int CTX_W = $bits(cw_ctx_t);
  localparam int WAIT_W = 5;

  logic [7:0] tmr_err;

  logic       init_q;
  logic busy_nxt, busy_q;
  cw_ctx_t ctx_nxt, ctx_q;
  logic [PASS_W-1:0] pass_nxt, pass_q;
  logic [GROUP_W-1:0] line_nxt, line_q;
  logic [GROUP_W-1:0] group_nxt, group_q;
  logic reading_nxt, reading_q;
  logic [WAIT_W-1:0] wait_nxt, wait_q;
  logic hd_wait_nxt, hd_wait_q;
  logic [GROUP_W:0] eg_row_nxt, eg_row_q;
  logic [1:0] rel_count_nxt, rel_count_q;
  logic rel_half_nxt, rel_half_q;

  logic               accept;
  logic               start_ok;
  logic               issue;
  logic               line_end;
  logic               complete;
  logic [GROUP_W-1:0] group;
  logic [GROUP_W-1:0] last_tile;
  logic [ ITER_W-1:0] iterations;

  // codeword acceptance

  assign o_cw_ready = init_q && !busy_q;
  assign accept     = i_cw.valid && o_cw_ready;

  always_comb begin
    iterations = i_cw.dec.max_iter;
    if (iterations == '0) iterations = ITER_W'(1);
    if (iterations > ITER_W'(4)) iterations = ITER_W'(4);

    ctx_nxt            = ctx_q;
    ctx_nxt.job        = i_cw.job;
    ctx_nxt.half       = i_cw.half;
    ctx_nxt.long_code  = i_cw.dec.code_entry.long_code;
    ctx_nxt.dbe        = i_cw.dbe;
    ctx_nxt.early_stop = i_cw.dec.early_stop;
    ctx_nxt.last_pass  = PASS_W'({iterations, 1'b0} - 4'd1);
    ctx_nxt.alpha      = i_cw.dec.alpha;
    ctx_nxt.beta       = i_cw.dec.beta;
  end

  // line issue

  assign last_tile = last_group(ctx_q.long_code);

  // the first pass overwrites decisions that egress may still be reading
  always_comb begin
    if (!hd_wait_q) start_ok = 1'b1;
    else if ((pass_q != '0) || (line_q == last_tile)) start_ok = 1'b0;
    else start_ok = (eg_row_q > {1'b0, line_q});
  end

  assign issue = busy_q && !i_kill && (reading_q || ((wait_q == '0) && start_ok));
  assign group = reading_q ? group_q : '0;
  assign line_end = issue && (group == last_tile);
  assign complete = (line_end && (line_q == last_tile) && (pass_q == ctx_q.last_pass)) || (busy_q && i_kill);

  always_comb begin
    busy_nxt    = busy_q;
    pass_nxt    = pass_q;
    line_nxt    = line_q;
    group_nxt   = group_q;
    reading_nxt = reading_q;
    wait_nxt    = (wait_q != '0) ? wait_q - WAIT_W'(1) : wait_q;

    if (accept) begin
      busy_nxt = 1'b1;
      pass_nxt = '0;
      line_nxt = '0;
    end

    if (issue) begin
      if (group == '0) begin
        if ((line_q == last_tile) && (pass_q != ctx_q.last_pass)) wait_nxt = WAIT_W'(PASS_GAP - 1);
        else wait_nxt = WAIT_W'(LINE_SLOT - 1);
      end
      reading_nxt = !line_end;
      group_nxt   = group + GROUP_W'(1);
      if (line_end) begin
        if (line_q == last_tile) begin
          line_nxt = '0;
          pass_nxt = pass_q + PASS_W'(1);
        end else begin
          line_nxt = line_q + GROUP_W'(1);
        end
      end
    end

    if (complete) begin
      busy_nxt    = 1'b0;
      reading_nxt = 1'b0;
    end
  end

  // egress progress and release

  always_comb begin
    hd_wait_nxt = hd_wait_q;
    eg_row_nxt  = eg_row_q;
    if (i_hd_release) hd_wait_nxt = 1'b0;
    if (i_hd_rd_en && ({1'b0, i_hd_rd_row} >= eg_row_q)) eg_row_nxt = {1'b0, i_hd_rd_row} + 5'd1;
    if (complete) begin
      hd_wait_nxt = 1'b1;
      eg_row_nxt  = '0;
    end

    rel_half_nxt  = complete ? ctx_q.half : rel_half_q;
    rel_count_nxt = complete ? 2'd3 : (rel_count_q != '0) ? rel_count_q - 2'd1 : rel_count_q;
  end

  assign o_release      = (rel_count_q == 2'd1);
  assign o_release_half = rel_half_q;

  // read step

  always_comb begin
    o_step                = '0;
    o_step.valid          = issue;
    o_step.first          = (group == '0);
    o_step.last           = (group == last_tile);
    o_step.group          = group;
    o_step.tag.live       = 1'b1;
    o_step.tag.job        = ctx_q.job;
    o_step.tag.long_code  = ctx_q.long_code;
    o_step.tag.pass       = pass_q;
    o_step.tag.final_pass = (pass_q == ctx_q.last_pass);
    o_step.tag.early_stop = ctx_q.early_stop;
    o_step.tag.line       = line_q;
    o_step.tag.alpha      = ctx_q.alpha[pass_q*ALPHA_W+:ALPHA_W];
    o_step.tag.beta       = ctx_q.beta[pass_q*BETA_W+:BETA_W];
    o_step.tag.dbe        = ctx_q.dbe;
    o_step.tag.ctrl       = ctx_q.dbe;
  end

  assign o_llr_rd_en   = issue;
  assign o_llr_rd_half = ctx_q.half;
  assign o_rd_addr     = pass_q[0] ? {group, line_q} : {line_q, group};
  assign o_ext_rd_en   = issue && (pass_q != '0);

  // state

  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_init_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (1'b1),
      .o_q    (init_q),
      .o_err  (tmr_err[0])
  );

  tnd_tmr_reg #(
      .WIDTH(1 + PASS_W + 2 * GROUP_W + 1 + WAIT_W)
  ) u_seq_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({busy_nxt, pass_nxt, line_nxt, group_nxt, reading_nxt, wait_nxt}),
      .o_q    ({busy_q, pass_q, line_q, group_q, reading_q, wait_q}),
      .o_err  (tmr_err[1])
  );

  tnd_tmr_reg #(
      .WIDTH(CTX_W)
  ) u_ctx_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (accept),
      .i_d    (ctx_nxt),
      .o_q    (ctx_q),
      .o_err  (tmr_err[2])
  );

  tnd_tmr_reg #(
      .WIDTH(1 + GROUP_W + 1)
  ) u_egress_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({hd_wait_nxt, eg_row_nxt}),
      .o_q    ({hd_wait_q, eg_row_q}),
      .o_err  (tmr_err[3])
  );

  tnd_tmr_reg #(
      .WIDTH(3)
  ) u_release_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({rel_count_nxt, rel_half_nxt}),
      .o_q    ({rel_count_q, rel_half_q}),
      .o_err  (tmr_err[4])
  );

  assign tmr_err[7:5] = '0;

  logic unused_cfg;
  assign unused_cfg = ^{i_cfg, i_cw.code, i_cw.dec.code_entry.short_rows, i_cw.dec.code_entry.short_cols};
  assign o_tmr_err = |tmr_err;

`ifndef SYNTHESIS
  // the next codeword is started only after egress let go of the previous one
  a_complete_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) complete |-> !hd_wait_q || i_hd_release);
  a_kill_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_kill |-> busy_q);
  a_no_accept_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !busy_q);
  a_egress_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hd_rd_en |-> hd_wait_q);
  a_step_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> (group <= last_tile) && (line_q <= last_tile));
  a_cw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cw.valid && !o_cw_ready |=> i_cw.valid);
`endif

endmodule
