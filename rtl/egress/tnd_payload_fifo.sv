module tnd_payload_fifo
  import tnd_pkg::*;
#(
    parameter int DEPTH = 128,
    parameter int PTR_W = $clog2(DEPTH) + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // writes past the commit point, kept or dropped as a whole
    input  logic             i_wr_valid,
    input  logic [AXO_W-1:0] i_wr_data,
    input  logic             i_commit,
    input  logic             i_rewind,
    output logic [PTR_W-1:0] o_free,

    // committed beats, show-ahead
    output logic             o_rd_valid,
    output logic [AXO_W-1:0] o_rd_data,
    output logic             o_rd_dbe,
    input  logic             i_rd_pop,

    // scrub visit of one word
    input  scrub_req_t i_scrub,
    output logic       o_scrub_done,
    output prot_evt_t  o_scrub_evt,

    output logic o_sbe,
    output logic o_dbe,
    output logic o_tmr_err
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int CHECK_W = secded_check_w(AXO_W);
  localparam int RAM_W = AXO_W + CHECK_W;
  localparam int AHEAD = 4;
  localparam int AHEAD_W = $clog2(AHEAD + 1);

  logic [2:0] tmr_err;

  logic [PTR_W-1:0] wr_nxt, wr_q;
  logic [PTR_W-1:0] commit_nxt, commit_q;
  logic [PTR_W-1:0] rd_nxt, rd_q;
  logic pending_nxt, pending_q;

  logic               ram_en;
  logic               ram_we;
  logic [ ADDR_W-1:0] ram_addr;
  logic [  RAM_W-1:0] ram_wdata;
  logic [  RAM_W-1:0] ram_rdata;
  logic [CHECK_W-1:0] wr_check;
  logic [  AXO_W-1:0] rd_fix;
  logic               rd_sbe;
  logic               rd_dbe;

  logic               read;
  logic               ahead_push;
  logic               ahead_empty;
  logic               ahead_full;
  logic [AHEAD_W-1:0] ahead_count;
  logic               ahead_err;

  logic               scrub_rd;
  logic               scrub_wb;
  logic [ ADDR_W-1:0] scrub_addr;
  logic [  AXO_W-1:0] scrub_data;
  logic               scrub_live;
  logic               scrub_free;
  logic [ ADDR_W-1:0] scrub_dist;
  logic [  AXO_W-1:0] enc_data;

  // one port: writes first, reads fill the look-ahead buffer

  assign read = !i_wr_valid && (rd_q != commit_q) && (int'(ahead_count) + int'(pending_q) < AHEAD);

  assign ram_en = i_wr_valid || read || scrub_rd || scrub_wb;
  assign ram_we = i_wr_valid || scrub_wb;
  assign ram_addr = i_wr_valid ? wr_q[ADDR_W-1:0] : read ? rd_q[ADDR_W-1:0] : scrub_addr;
  assign enc_data = i_wr_valid ? i_wr_data : scrub_data;
  assign ram_wdata = {wr_check, enc_data};

  tnd_secded_enc #(
      .DATA_W(AXO_W)
  ) u_enc (
      .i_data (enc_data),
      .o_check(wr_check)
  );

  tnd_spram #(
      .DEPTH(DEPTH),
      .WIDTH(RAM_W),
      .MACRO("fakeram7_128x64")
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  tnd_secded_dec #(
      .DATA_W(AXO_W)
  ) u_dec (
      .i_data (ram_rdata[AXO_W-1:0]),
      .i_check(ram_rdata[AXO_W+:CHECK_W]),
      .o_data (rd_fix),
      .o_sbe  (rd_sbe),
      .o_dbe  (rd_dbe)
  );

  // scrub visit: only words holding a beat not yet read are checked, so the words
  // never written since reset are skipped; a write of the word cancels the write-back
  assign scrub_free = !i_wr_valid && !read;
  assign scrub_dist = scrub_addr - rd_q[ADDR_W-1:0];
  assign scrub_live = PTR_W'(scrub_dist) < (wr_q - rd_q);

  // a data memory visit never marks a word
  logic scrub_mark;
  logic unused_scrub_mark;
  assign unused_scrub_mark = scrub_mark;

  tnd_scrub_visit #(
      .DATA_W (AXO_W),
      .ADDR_W (ADDR_W),
      .CONTROL(1'b0)
  ) u_scrub (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_enable (1'b1),
      .i_req    (i_scrub),
      .i_skip   (!scrub_live),
      .o_done   (o_scrub_done),
      .o_addr   (scrub_addr),
      .i_rd_free(scrub_free),
      .o_rd     (scrub_rd),
      .i_sbe    (rd_sbe),
      .i_dbe    (rd_dbe),
      .i_marked (1'b0),
      .i_fix    (rd_fix),
      .i_wb_free(scrub_free),
      .o_wb     (scrub_wb),
      .o_wb_mark(scrub_mark),
      .o_wb_data(scrub_data),
      .i_hit    (i_wr_valid && (wr_q[ADDR_W-1:0] == scrub_addr)),
      .o_evt    (o_scrub_evt)
  );

  assign ahead_push = pending_q;

  tnd_fifo #(
      .WIDTH(AXO_W + 1),
      .DEPTH(AHEAD)
  ) u_ahead (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (ahead_push),
      .i_data   ({rd_dbe, rd_fix}),
      .i_pop    (i_rd_pop),
      .o_data   ({o_rd_dbe, o_rd_data}),
      .o_empty  (ahead_empty),
      .o_full   (ahead_full),
      .o_count  (ahead_count),
      .o_tmr_err(ahead_err)
  );

  assign o_rd_valid = !ahead_empty;
  assign o_sbe      = pending_q && rd_sbe;
  assign o_dbe      = pending_q && rd_dbe;

  // pointers

  always_comb begin
    wr_nxt     = i_wr_valid ? wr_q + PTR_W'(1) : wr_q;
    commit_nxt = commit_q;
    if (i_commit) commit_nxt = wr_nxt;
    if (i_rewind) wr_nxt = commit_q;
    rd_nxt      = read ? rd_q + PTR_W'(1) : rd_q;
    pending_nxt = read;
  end

  assign o_free = PTR_W'(DEPTH) - (wr_q - rd_q);

  tnd_tmr_reg #(
      .WIDTH(3 * PTR_W)
  ) u_ptr_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({wr_nxt, commit_nxt, rd_nxt}),
      .o_q    ({wr_q, commit_q, rd_q}),
      .o_err  (tmr_err[0])
  );

  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_pending_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (pending_nxt),
      .o_q    (pending_q),
      .o_err  (tmr_err[1])
  );

  assign tmr_err[2] = ahead_err;
  assign o_tmr_err  = |tmr_err;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> o_free != '0);
  a_commit_rewind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_commit && i_rewind));
  a_ahead_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ahead_push |-> !ahead_full);
  a_read_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (commit_q - rd_q) <= (wr_q - rd_q));
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_pop |-> o_rd_valid);
`endif

endmodule
