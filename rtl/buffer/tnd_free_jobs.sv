module tnd_free_jobs #(
    parameter int WIDTH   = 11,
    parameter int DEPTH   = 128,
    parameter int PTR_W   = $clog2(DEPTH),
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_data,
    output logic               o_empty,
    output logic               o_full,
    output logic [COUNT_W-1:0] o_count,
    output logic               o_tmr_err
);

  localparam int N_OUT = 2;

  logic [        1:0] tmr_err;
  logic               push;
  logic               pop;
  logic               bypass;

  // ram part: written at wr_ptr, read ahead into the output stage
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] wr_ptr_nxt;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] ram_count_r;
  logic [COUNT_W-1:0] ram_count_nxt;
  logic               read;
  logic [  WIDTH-1:0] rdata;

  // output stage of two words, the head in word 0
  logic [        1:0] out_n_r;
  logic [        1:0] out_n_nxt;
  logic               rd_pend_r;
  logic               rd_pend_nxt;
  logic [  WIDTH-1:0] out_r         [N_OUT];
  logic [  WIDTH-1:0] out_nxt       [N_OUT];

  assign push = i_push && !o_full;
  assign pop = i_pop && !o_empty;

  // read when the word fits the stage after this cycle's pop, counting a read in flight
  assign read = (ram_count_r != '0) && ((2'(rd_pend_r) + out_n_r) <= (2'd1 + 2'(pop)));

  // a word pushed while the ram part is empty goes straight to the stage if it fits, so
  // a released job can be granted in the next cycle
  assign bypass = push && (ram_count_r == '0) && !rd_pend_r && ((out_n_r - 2'(pop)) < 2'(N_OUT));

  assign wr_ptr_nxt = (push && !bypass) ? PTR_W'(wr_ptr_r + 1'b1) : wr_ptr_r;
  assign rd_ptr_nxt = read ? PTR_W'(rd_ptr_r + 1'b1) : rd_ptr_r;
  assign ram_count_nxt = ram_count_r + COUNT_W'(push && !bypass) - COUNT_W'(read);
  assign rd_pend_nxt = read;

  always_comb begin
    logic [1:0] n;
    out_nxt = out_r;
    n = out_n_r;
    if (pop) begin
      out_nxt[0] = out_r[1];
      n = n - 1'b1;
    end
    if (rd_pend_r) begin
      out_nxt[n[0]] = rdata;
      n = n + 1'b1;
    end
    if (bypass) begin
      out_nxt[n[0]] = i_data;
      n = n + 1'b1;
    end
    out_n_nxt = n;
  end

  tnd_tmr_reg #(
      .WIDTH(2 * PTR_W + COUNT_W)
  ) u_ptr_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({wr_ptr_nxt, rd_ptr_nxt, ram_count_nxt}),
      .o_q    ({wr_ptr_r, rd_ptr_r, ram_count_r}),
      .o_err  (tmr_err[0])
  );

  tnd_tmr_reg #(
      .WIDTH(3)
  ) u_out_n_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({out_n_nxt, rd_pend_nxt}),
      .o_q    ({out_n_r, rd_pend_r}),
      .o_err  (tmr_err[1])
  );

  // words of the stage carry their code, like the ram words
  always_ff @(posedge i_clk) begin
    out_r <= out_nxt;
  end

  tnd_rf2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .MACRO("fakeregfile_128x64")
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (read),
      .i_raddr(rd_ptr_r),
      .o_rdata(rdata),
      .i_we   (push && !bypass),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_data)
  );

  assign o_data    = out_r[0];
  assign o_empty   = (out_n_r == '0);
  assign o_count   = ram_count_r + COUNT_W'(out_n_r) + COUNT_W'(rd_pend_r);
  assign o_full    = (int'(o_count) == DEPTH);
  assign o_tmr_err = |tmr_err;

`ifndef SYNTHESIS
  a_pop_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full);
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(out_n_r) + int'(rd_pend_r) <= N_OUT);
`endif

endmodule
