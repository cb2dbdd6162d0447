module tnd_tpc_stop
  import tnd_pkg::*;
  import tnd_tpc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // tile written by the engines
    input tile_step_t                 i_wr_step,
    input logic       [TILE_LLRS-1:0] i_wr_hd,

    output dec_done_t o_done,
    input  logic      i_done_ready,
    output logic      o_kill,

    output logic o_tmr_err
);

  localparam int ACC_W = SYN_W + 1;

  logic [3:0] tmr_err;

  logic [VEC_MAX-1:0][ACC_W-1:0] acc_nxt, acc_q;
  logic sbe_nxt, sbe_q;
  logic dbe_nxt, dbe_q;
  dec_done_t done_nxt, done_q;
  logic kill_nxt, kill_q;

  logic write;
  logic pass_first;
  logic pass_last;
  logic all_zero;
  logic finish;

  assign write = i_wr_step.valid && i_wr_step.tag.live;
  assign pass_first = (i_wr_step.tag.line == '0) && (i_wr_step.group == '0);
  assign pass_last = (i_wr_step.tag.line == last_group(
      i_wr_step.tag.long_code
  )) && (i_wr_step.group == last_group(
      i_wr_step.tag.long_code
  ));

  // syndromes across the pass direction
  // The tile's group is its index across the lines and the line gives the
  // positions along them, whatever the pass direction.

  always_comb begin
    logic [ACC_W-1:0] term;
    logic             bit_value;
    acc_nxt   = (write && pass_first) ? '0 : acc_q;
    term      = '0;
    bit_value = 1'b0;
    for (int k = 0; k < TILE_DIM; k++) begin
      term = '0;
      for (int l = 0; l < TILE_DIM; l++) begin
        bit_value = i_wr_step.tag.pass[0] ? i_wr_hd[k*TILE_DIM+l] : i_wr_hd[l*TILE_DIM+k];
        if (bit_value)
          term = term ^ {1'b1, hcol(i_wr_step.tag.long_code, {i_wr_step.tag.line, 2'(l)})};
      end
      acc_nxt[{i_wr_step.group, 2'(k)}] = acc_nxt[{i_wr_step.group, 2'(k)}] ^ term;
    end
  end

  assign all_zero = (acc_nxt == '0);

  // end of decoding

  assign finish   = write && pass_last && (i_wr_step.tag.final_pass || (i_wr_step.tag.early_stop && all_zero));

  always_comb begin
    sbe_nxt = sbe_q;
    dbe_nxt = dbe_q;
    if (write) begin
      sbe_nxt = (pass_first && (i_wr_step.tag.pass == '0) ? 1'b0 : sbe_q) || i_wr_step.tag.sbe;
      dbe_nxt = (pass_first && (i_wr_step.tag.pass == '0) ? 1'b0 : dbe_q) || i_wr_step.tag.dbe;
    end

    done_nxt = done_q;
    if (i_done_ready) done_nxt.valid = 1'b0;
    if (finish) begin
      done_nxt.valid      = 1'b1;
      done_nxt.job        = i_wr_step.tag.job;
      done_nxt.iterations = ITER_W'(i_wr_step.tag.pass[PASS_W-1:1]) + ITER_W'(1);
      done_nxt.sbe        = sbe_nxt;
      done_nxt.dbe        = dbe_nxt;
      done_nxt.ctrl       = i_wr_step.tag.ctrl;
    end

    kill_nxt = finish && !i_wr_step.tag.final_pass;
  end

  assign o_done = done_q;
  assign o_kill = kill_q;

  // state

  tnd_tmr_reg #(
      .WIDTH(VEC_MAX * ACC_W)
  ) u_acc_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (write),
      .i_d    (acc_nxt),
      .o_q    (acc_q),
      .o_err  (tmr_err[0])
  );

  tnd_tmr_reg #(
      .WIDTH(2)
  ) u_dbe_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({sbe_nxt, dbe_nxt}),
      .o_q    ({sbe_q, dbe_q}),
      .o_err  (tmr_err[1])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(dec_done_t))
  ) u_done_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (done_nxt),
      .o_q    (done_q),
      .o_err  (tmr_err[2])
  );

  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_kill_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (kill_nxt),
      .o_q    (kill_q),
      .o_err  (tmr_err[3])
  );

  assign o_tmr_err = |tmr_err;

  logic unused_stop;
  assign unused_stop = ^{i_wr_step.first, i_wr_step.last, i_wr_step.tag.alpha, i_wr_step.tag.beta};

`ifndef SYNTHESIS
  // egress takes a result before the next one can end
  a_done_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish |-> !done_q.valid || i_done_ready);
  a_done_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done.valid && !i_done_ready |=> o_done.valid && $stable(
      o_done
  ));
  a_pass_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write && !pass_first |-> !$past(
      write
  ) || ($past(
      i_wr_step.tag.pass
  ) == i_wr_step.tag.pass));
`endif

endmodule
