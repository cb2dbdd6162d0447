module fifo_check #(
    parameter int DEPTH   = 4,
    parameter int WIDTH   = 4,
    parameter bit OUT_REG = 1'b0,
    parameter int COUNT_W = $clog2(DEPTH + 1),
    parameter int PTR_W   = $clog2(DEPTH)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push,
    input logic [WIDTH-1:0] i_data,
    input logic             i_pop,
    input logic             i_pick
);

  logic [  WIDTH-1:0] data;
  logic               empty;
  logic               full;
  logic [COUNT_W-1:0] count;
  logic               unused_tmr_err;

  tnd_fifo #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .OUT_REG(OUT_REG)
  ) u_fifo (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (i_push),
      .i_data   (i_data),
      .i_pop    (i_pop),
      .o_data   (data),
      .o_empty  (empty),
      .o_full   (full),
      .o_count  (count),
      .o_tmr_err(unused_tmr_err)
  );

  // reference count and one watched word, picked at any push
  logic               first = 1'b1;
  logic [COUNT_W-1:0] model_count;
  logic               watching;
  logic [COUNT_W-1:0] ahead;
  logic [  WIDTH-1:0] watched;
  logic [  PTR_W-1:0] watched_slot;

  always_ff @(posedge i_clk) begin
    first <= 1'b0;
    if (!i_rst_n) begin
      model_count <= '0;
      watching    <= 1'b0;
    end else begin
      model_count <= model_count + COUNT_W'(i_push) - COUNT_W'(i_pop);
      if (watching) begin
        if (i_pop) begin
          if (ahead == '0) watching <= 1'b0;
          else ahead <= ahead - 1'b1;
        end
      end else if (i_push && i_pick) begin
        watching <= 1'b1;
        watched  <= i_data;
        ahead    <= model_count - COUNT_W'(i_pop);
      end
    end
  end

  always_comb begin
    if (first) assume (!i_rst_n);

    // the users of the fifo never push when full or pop when empty
    assume (!(i_push && full));
    assume (!(i_pop && empty));

    if (!first && i_rst_n) begin
      assert (count == model_count);
      assert (empty == (model_count == '0));
      assert (full == (int'(model_count) == DEPTH));
      if (watching) assert (ahead < model_count);
      if (watching && (ahead == '0)) assert (data == watched);

      // induction helpers, which tie the pointers and the array to the model
      assert (int'(model_count) <= DEPTH);
      assert (int'(u_fifo.wr_ptr_r) < DEPTH && int'(u_fifo.rd_ptr_r) < DEPTH);
      assert ((int'(u_fifo.rd_ptr_r) + int'(model_count)) % DEPTH == int'(u_fifo.wr_ptr_r));
      if (watching) assert (u_fifo.mem[watched_slot] == watched);
    end
  end

  assign watched_slot = PTR_W'((int'(u_fifo.rd_ptr_r) + int'(ahead)) % DEPTH);

  if (OUT_REG) begin : g_head_check
    always_comb begin
      if (!first && i_rst_n && !empty)
        assert (u_fifo.g_head_r.head_r == u_fifo.mem[u_fifo.rd_ptr_r]);
    end
  end

endmodule
