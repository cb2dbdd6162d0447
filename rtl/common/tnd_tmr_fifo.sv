module tnd_tmr_fifo #(
    parameter int WIDTH   = 8,
    parameter int DEPTH   = 4,
    parameter int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_data,
    output logic               o_empty,
    output logic               o_full,
    output logic [COUNT_W-1:0] o_count,
    output logic               o_tmr_err
);

  typedef struct packed {
    logic [PTR_W-1:0]   wr_ptr;
    logic [PTR_W-1:0]   rd_ptr;
    logic [COUNT_W-1:0] count;
  } ptr_t;

  ptr_t             ptr_nxt;
  ptr_t             ptr_r;
  logic             ptr_err;
  logic [DEPTH-1:0] word_err;
  logic [WIDTH-1:0] word     [DEPTH];
  logic             push;
  logic             pop;

  assign push = i_push && !o_full && !i_clear;
  assign pop  = i_pop && !o_empty && !i_clear;

  function automatic logic [PTR_W-1:0] ptr_inc(input logic [PTR_W-1:0] ptr);
    return (int'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    ptr_nxt = ptr_r;
    if (i_clear) begin
      ptr_nxt = '0;
    end else begin
      if (push) ptr_nxt.wr_ptr = ptr_inc(ptr_r.wr_ptr);
      if (pop) ptr_nxt.rd_ptr = ptr_inc(ptr_r.rd_ptr);
      ptr_nxt.count = ptr_r.count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  tnd_tmr_reg #(
      .WIDTH($bits(ptr_t))
  ) u_ptr_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (ptr_nxt),
      .o_q    (ptr_r),
      .o_err  (ptr_err)
  );

  // every word is three voted copies
  for (genvar w = 0; w < DEPTH; w++) begin : g_word
    tnd_tmr_reg #(
        .WIDTH(WIDTH)
    ) u_word (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (push && (int'(ptr_r.wr_ptr) == w)),
        .i_d    (i_data),
        .o_q    (word[w]),
        .o_err  (word_err[w])
    );
  end

  assign o_data    = word[ptr_r.rd_ptr];
  assign o_empty   = (ptr_r.count == '0);
  assign o_full    = (int'(ptr_r.count) == DEPTH);
  assign o_count   = ptr_r.count;
  assign o_tmr_err = ptr_err || (|word_err);

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push && !i_clear |-> !o_full);
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop && !i_clear |-> !o_empty);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(ptr_r.count) <= DEPTH);
  a_ptr_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                    (int'(ptr_r.wr_ptr) - int'(ptr_r.rd_ptr) + DEPTH) % DEPTH
                    == int'(ptr_r.count) % DEPTH);
`endif

endmodule
