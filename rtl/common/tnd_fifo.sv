module tnd_fifo #(
    parameter int WIDTH   = 32,
    parameter int DEPTH   = 4,
    parameter bit OUT_REG = 1'b0,
    parameter int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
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

  logic [WIDTH-1:0] mem[DEPTH];
  logic [PTR_W-1:0] wr_ptr_nxt, wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt, rd_ptr_r;
  logic [COUNT_W-1:0] count_nxt, count_r;
  logic [2:0] tmr_err;
  logic       push;
  logic       pop;

  assign push = i_push && !o_full;
  assign pop  = i_pop && !o_empty;

  function automatic logic [PTR_W-1:0] ptr_inc(input logic [PTR_W-1:0] ptr);
    return (int'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    wr_ptr_nxt = push ? ptr_inc(wr_ptr_r) : wr_ptr_r;
    rd_ptr_nxt = pop ? ptr_inc(rd_ptr_r) : rd_ptr_r;
    count_nxt  = count_r + COUNT_W'(push) - COUNT_W'(pop);
  end

  tnd_tmr_reg #(
      .WIDTH(PTR_W)
  ) u_wr_ptr_r (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_we(1'b1),
      .i_d(wr_ptr_nxt),
      .o_q(wr_ptr_r),
      .o_err(tmr_err[0])
  );
  tnd_tmr_reg #(
      .WIDTH(PTR_W)
  ) u_rd_ptr_r (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_we(1'b1),
      .i_d(rd_ptr_nxt),
      .o_q(rd_ptr_r),
      .o_err(tmr_err[1])
  );
  tnd_tmr_reg #(
      .WIDTH(COUNT_W)
  ) u_count_r (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_we(1'b1),
      .i_d(count_nxt),
      .o_q(count_r),
      .o_err(tmr_err[2])
  );

  always_ff @(posedge i_clk) begin
    if (push) mem[wr_ptr_r] <= i_data;
  end

  // a registered head keeps the entry read out of the array off the reader's path
  if (OUT_REG) begin : g_head_r
    logic [WIDTH-1:0] head_r;
    logic [WIDTH-1:0] head_nxt;
    logic [PTR_W-1:0] rd_ptr_inc;

    assign rd_ptr_inc = ptr_inc(rd_ptr_r);

    always_comb begin
      if (pop) head_nxt = (push && (wr_ptr_r == rd_ptr_inc)) ? i_data : mem[rd_ptr_inc];
      else head_nxt = (push && (wr_ptr_r == rd_ptr_r)) ? i_data : head_r;
    end

    always_ff @(posedge i_clk) begin
      head_r <= head_nxt;
    end

    assign o_data = head_r;

`ifndef SYNTHESIS
    a_head_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !o_empty |-> (head_r == mem[rd_ptr_r]));
`endif
  end else begin : g_head
    assign o_data = mem[rd_ptr_r];
  end

  assign o_empty   = (count_r == '0);
  assign o_full    = (int'(count_r) == DEPTH);
  assign o_count   = count_r;
  assign o_tmr_err = |tmr_err;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full);
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= DEPTH);
  a_ptr_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                    (int'(wr_ptr_r) - int'(rd_ptr_r) + DEPTH) % DEPTH == int'(count_r) % DEPTH);
`endif

endmodule
