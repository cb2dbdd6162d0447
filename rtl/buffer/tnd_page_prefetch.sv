module tnd_page_prefetch
  import tnd_pkg::*;
  import tnd_buffer_pkg::*;
#(
    parameter int DEPTH   = PREFETCH_DEPTH,
    parameter int PTR_W   = $clog2(DEPTH),
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [ PAGE_W-1:0] i_page,
    input  logic [        1:0] i_pop,
    output logic [ PAGE_W-1:0] o_page0,
    output logic               o_sbe0,
    output logic               o_dbe0,
    output logic [ PAGE_W-1:0] o_page1,
    output logic               o_sbe1,
    output logic               o_dbe1,
    output logic [COUNT_W-1:0] o_count,

    // entries kept for the reclaim walk
    input  logic              i_keep,
    input  logic [PAGE_W-1:0] i_probe,
    output logic              o_held,

    output logic o_tmr_err
);

  logic [LINK_W-1:0] mem[DEPTH];
  logic [PAGE_CHECK_W-1:0] push_check;
  logic [PTR_W-1:0] wr_ptr_nxt, wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt, rd_ptr_r;
  logic [COUNT_W-1:0] count_nxt, count_r;
  logic [LINK_W-1:0] word0;
  logic [LINK_W-1:0] word1;
  logic [       3:0] tmr_err;

  tnd_secded_enc #(
      .DATA_W(PAGE_W)
  ) u_enc (
      .i_data (i_page),
      .o_check(push_check)
  );

  always_ff @(posedge i_clk) begin
    if (i_push) mem[wr_ptr_r] <= {push_check, i_page};
  end

  // pointers wrap at a power of two
  assign wr_ptr_nxt = wr_ptr_r + PTR_W'(i_push);
  assign rd_ptr_nxt = rd_ptr_r + PTR_W'(i_pop);
  assign count_nxt  = count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);

  tnd_tmr_reg #(
      .WIDTH(PTR_W)
  ) u_wr_ptr_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (wr_ptr_nxt),
      .o_q    (wr_ptr_r),
      .o_err  (tmr_err[0])
  );

  tnd_tmr_reg #(
      .WIDTH(PTR_W)
  ) u_rd_ptr_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (rd_ptr_nxt),
      .o_q    (rd_ptr_r),
      .o_err  (tmr_err[1])
  );

  tnd_tmr_reg #(
      .WIDTH(COUNT_W)
  ) u_count_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (count_nxt),
      .o_q    (count_r),
      .o_err  (tmr_err[2])
  );

  // head words, read a cycle ahead
  // the two words at the read pointer are registered so the grants start at a
  // flop rather than a 64-way read. the next pointer is known only late in the
  // cycle, so the words at the next four positions are read from the current
  // pointer and the pop count selects among them. a word pushed this cycle is
  // forwarded.
  logic [LINK_W-1:0] push_word;
  logic [LINK_W-1:0] ahead[4];
  logic [LINK_W-1:0] word0_r;
  logic [LINK_W-1:0] word1_r;

  assign push_word = {push_check, i_page};

  for (genvar k = 0; k < 4; k++) begin : g_ahead
    logic [PTR_W-1:0] ptr;
    assign ptr      = rd_ptr_r + PTR_W'(k);
    assign ahead[k] = (i_push && (wr_ptr_r == ptr)) ? push_word : mem[ptr];
  end

  always_ff @(posedge i_clk) begin
    word0_r <= ahead[i_pop];
    word1_r <= ahead[i_pop+1];
  end

  assign word0 = word0_r;
  assign word1 = word1_r;

  tnd_secded_dec #(
      .DATA_W(PAGE_W)
  ) u_dec0 (
      .i_data (word0[PAGE_W-1:0]),
      .i_check(word0[LINK_W-1:PAGE_W]),
      .o_data (o_page0),
      .o_sbe  (o_sbe0),
      .o_dbe  (o_dbe0)
  );

  tnd_secded_dec #(
      .DATA_W(PAGE_W)
  ) u_dec1 (
      .i_data (word1[PAGE_W-1:0]),
      .i_check(word1[LINK_W-1:PAGE_W]),
      .o_data (o_page1),
      .o_sbe  (o_sbe1),
      .o_dbe  (o_dbe1)
  );

  // kept entries
  // the walk keeps the entries present at its start, popped or not, and no
  // entry is pushed until it ends, so each keeps its word in mem. an entry
  // within one bit of the probe's codeword holds the probed page.
  logic [       PTR_W-1:0] keep_rd_r;
  logic [     COUNT_W-1:0] keep_count_r;
  logic [PAGE_CHECK_W-1:0] probe_check;
  logic [       DEPTH-1:0] held;

  tnd_tmr_reg #(
      .WIDTH(PTR_W + COUNT_W)
  ) u_keep_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_keep),
      .i_d    ({rd_ptr_r, count_r}),
      .o_q    ({keep_rd_r, keep_count_r}),
      .o_err  (tmr_err[3])
  );

  tnd_secded_enc #(
      .DATA_W(PAGE_W)
  ) u_probe_enc (
      .i_data (i_probe),
      .o_check(probe_check)
  );

  for (genvar k = 0; k < DEPTH; k++) begin : g_held
    logic [LINK_W-1:0] diff;
    logic [ PTR_W-1:0] age;
    assign diff    = mem[k] ^ {probe_check, i_probe};
    assign age     = PTR_W'(k) - keep_rd_r;
    assign held[k] = (COUNT_W'(age) < keep_count_r) && ((diff & (diff - 1'b1)) == '0);
  end

  assign o_held    = |held;
  assign o_count   = count_r;
  assign o_tmr_err = |tmr_err;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(count_r) + int'(i_push) - int'(i_pop) <= DEPTH);
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(i_pop) <= int'(count_r));
  a_ptr_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      PTR_W'(wr_ptr_r - rd_ptr_r) == PTR_W'(count_r));
  a_head_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (word0_r == mem[rd_ptr_r]) && (word1_r == mem[PTR_W'(rd_ptr_r + 1'b1)]));
  a_pow2 :
  assert property (@(posedge i_clk) (1 << PTR_W) == DEPTH);
`endif

endmodule
