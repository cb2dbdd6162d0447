module tnd_ctx_ram
  import tnd_pkg::*;
#(
    parameter int                 DATA_W      = 32,
    parameter int                 DEPTH       = N_CARRIERS,
    parameter string              MACRO       = "fakeregfile_32x46",
    parameter logic  [DATA_W-1:0] RESET_VALUE = '0,
    parameter int                 WRITE_STAGE = FE_ST_WRITE,
    parameter int                 ADDR_W      = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // stage 1 read, corrected word in stage 2
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [DATA_W-1:0] o_s2_data,
    output logic              o_s2_sbe,
    output logic              o_s2_dbe,

    // write back in the last stage
    input logic              i_we,
    input logic              i_token,
    input logic [ADDR_W-1:0] i_waddr,
    input logic [DATA_W-1:0] i_wdata,

    output logic o_init_done,
    output logic o_tmr_err
);

  localparam int CHECK_W = secded_check_w(DATA_W);
  localparam int RAM_W = DATA_W + CHECK_W;
  localparam int INIT_W = ADDR_W + 1;

  // initialization, one word a cycle after reset

  logic [INIT_W-1:0] init_count;
  logic              init_done;
  logic              init_err;

  assign init_done = init_count[INIT_W-1];

  tnd_tmr_reg #(
      .WIDTH(INIT_W)
  ) u_init_count_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (!init_done),
      .i_d    (init_count + INIT_W'(1)),
      .o_q    (init_count),
      .o_err  (init_err)
  );

  // memory

  logic [  RAM_W-1:0] ram_rdata;
  logic [  RAM_W-1:0] ram_wdata;
  logic               ram_we;
  logic [ ADDR_W-1:0] ram_waddr;
  logic [ DATA_W-1:0] read_data;
  logic               read_dbe;
  logic [ DATA_W-1:0] write_data;
  logic [CHECK_W-1:0] write_check;

  tnd_rf2p #(
      .DEPTH(DEPTH),
      .WIDTH(RAM_W),
      .MACRO(MACRO)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (i_re),
      .i_raddr(i_raddr),
      .o_rdata(ram_rdata),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata)
  );

  // read and correction

  logic s2_read;
  logic read_err;

  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_s2_read_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (i_re),
      .o_q    (s2_read),
      .o_err  (read_err)
  );

  tnd_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_data (ram_rdata[DATA_W-1:0]),
      .i_check(ram_rdata[RAM_W-1:DATA_W]),
      .o_data (read_data),
      .o_sbe  (o_s2_sbe),
      .o_dbe  (read_dbe)
  );

  // a stage without a read gives the reset row, because the macro holds unknown data until
  // its first read and the triplicated copies that load this word must stay known after reset
  assign o_s2_data  = (!s2_read || read_dbe) ? RESET_VALUE : read_data;
  assign o_s2_dbe   = read_dbe;

  // write back and init

  assign write_data = init_done ? i_wdata : RESET_VALUE;

  tnd_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data (write_data),
      .o_check(write_check)
  );

  assign ram_we    = init_done ? i_we : 1'b1;
  assign ram_waddr = init_done ? i_waddr : init_count[ADDR_W-1:0];

  // a token writes back the check bits of the word it read, so an upset of its
  // data in flight is caught as a correctable error at the next read
  logic [CHECK_W-1:0] read_check;
  logic [CHECK_W-1:0] carried_check[3:WRITE_STAGE];
  logic               token_write;

  tnd_secded_enc #(
      .DATA_W(DATA_W)
  ) u_read_enc (
      .i_data (o_s2_data),
      .o_check(read_check)
  );

  always_ff @(posedge i_clk) begin
    carried_check[3] <= read_check;
    for (int s = 4; s <= WRITE_STAGE; s++) carried_check[s] <= carried_check[s-1];
  end

  assign token_write = init_done && i_we && i_token;
  assign ram_wdata   = {token_write ? carried_check[WRITE_STAGE] : write_check, write_data};

  assign o_init_done = init_done;
  assign o_tmr_err   = init_err || read_err;

`ifndef SYNTHESIS
  a_no_read_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_re |-> init_done);

  a_no_write_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done |-> !i_we);
`endif

endmodule
