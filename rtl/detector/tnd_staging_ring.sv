module tnd_staging_ring
  import tnd_pkg::*;
#(
    parameter int DATA_W = 541
) (
    input logic i_clk,
    input logic i_rst_n,

    // read, corrected word one cycle later
    input  logic                 i_rd_en,
    input  logic [CARRIER_W-1:0] i_rd_carrier,
    output logic [   DATA_W-1:0] o_rd_data,
    output logic                 o_rd_sbe,
    output logic                 o_rd_dbe,

    // check bits of a word, computed a cycle before its write
    input  logic [                DATA_W-1:0] i_code_data,
    output logic [secded_check_w(DATA_W)-1:0] o_code_check,

    // write
    input logic                              i_wr_en,
    input logic [             CARRIER_W-1:0] i_wr_carrier,
    input logic [                DATA_W-1:0] i_wr_data,
    input logic [secded_check_w(DATA_W)-1:0] i_wr_check,

    // ring insert and word rotation, combinational
    input  logic   [WORD_W-1:0] i_ring,
    input  logic                i_insert,
    input  logic   [       4:0] i_ring_pos,
    input  entry_t              i_sample,
    input  logic   [       4:0] i_rotate,
    output logic   [WORD_W-1:0] o_ring,
    output logic   [WORD_W-1:0] o_word
);

  localparam int CHECK_W = secded_check_w(DATA_W);
  localparam int ROW_W = DATA_W + CHECK_W;
  localparam int ENTRY_BITS = 2 * ENTRY_W;


  logic [ROW_W-1:0] rd_row;
  logic             rd_en_r;
  logic             rd_sbe;
  logic             rd_dbe;

  tnd_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data (i_code_data),
      .o_check(o_code_check)
  );

  tnd_rf2p #(
      .DEPTH(N_CARRIERS),
      .WIDTH(ROW_W),
      .MACRO("fakeregfile_32x46")
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (i_rd_en),
      .i_raddr(i_rd_carrier),
      .o_rdata(rd_row),
      .i_we   (i_wr_en),
      .i_waddr(i_wr_carrier),
      .i_wdata({i_wr_check, i_wr_data})
  );

  tnd_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_data (rd_row[DATA_W-1:0]),
      .i_check(rd_row[ROW_W-1:DATA_W]),
      .o_data (o_rd_data),
      .o_sbe  (rd_sbe),
      .o_dbe  (rd_dbe)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_en_r <= 1'b0;
    end else begin
      rd_en_r <= i_rd_en;
    end
  end

  assign o_rd_sbe = rd_en_r && rd_sbe;
  assign o_rd_dbe = rd_en_r && rd_dbe;

  // insert at the ring position
  always_comb begin
    o_ring = i_ring;
    if (i_insert) o_ring[{i_ring_pos, 4'b0000}+:ENTRY_BITS] = i_sample;
  end

  // word entry e is ring position rotate + e
  always_comb begin
    for (int e = 0; e < WORD_ENTRIES; e++) begin
      o_word[e*ENTRY_BITS+:ENTRY_BITS] = o_ring[{5'(i_rotate+5'(e)), 4'b0000}+:ENTRY_BITS];
    end
  end

`ifndef SYNTHESIS
  a_wr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> !$isunknown(i_wr_carrier));
  a_rd_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> !$isunknown(i_rd_carrier));
`endif

endmodule
