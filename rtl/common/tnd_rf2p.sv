module tnd_rf2p #(
    parameter int    DEPTH  = 32,
    parameter int    WIDTH  = 46,
    parameter string MACRO  = "flops",
    parameter int    ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata
);

  localparam int MACRO_DEPTH =
      (MACRO == "fakeregfile_32x46")  ? 32 :
      (MACRO == "fakeregfile_128x64") ? 128 :
      (MACRO == "fakeregfile_64x64")  ? 64 : DEPTH;
  localparam int MACRO_WIDTH =
      (MACRO == "fakeregfile_32x46")  ? 46 :
      (MACRO == "fakeregfile_128x64") ? 64 :
      (MACRO == "fakeregfile_64x64")  ? 64 : WIDTH;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int MA_W = $clog2(MACRO_DEPTH);
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int FULL_W = COLS * MACRO_WIDTH;

  logic [ ROW_W-1:0] rrow;
  logic [ ROW_W-1:0] wrow;
  logic [ ROW_W-1:0] rrow_r;
  logic [  MA_W-1:0] raddr_m;
  logic [  MA_W-1:0] waddr_m;
  logic [FULL_W-1:0] wdata_full;
  logic [FULL_W-1:0] rdata_row  [ROWS];

  if (ROWS > 1) begin : g_rows
    assign rrow    = ROW_W'(i_raddr / ADDR_W'(MACRO_DEPTH));
    assign wrow    = ROW_W'(i_waddr / ADDR_W'(MACRO_DEPTH));
    assign raddr_m = MA_W'(i_raddr % ADDR_W'(MACRO_DEPTH));
    assign waddr_m = MA_W'(i_waddr % ADDR_W'(MACRO_DEPTH));
  end else begin : g_one_row
    assign rrow    = '0;
    assign wrow    = '0;
    assign raddr_m = MA_W'(i_raddr);
    assign waddr_m = MA_W'(i_waddr);
  end

  assign wdata_full = FULL_W'(i_wdata);

  always_ff @(posedge i_clk) begin
    if (i_re) rrow_r <= rrow;
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic re;
    logic we;
    assign re = i_re && (rrow == ROW_W'(r));
    assign we = i_we && (wrow == ROW_W'(r));
    for (genvar c = 0; c < COLS; c++) begin : g_col
      logic [MACRO_WIDTH-1:0] rd;
      logic [MACRO_WIDTH-1:0] wd;
      assign wd = wdata_full[c*MACRO_WIDTH+:MACRO_WIDTH];
      if (MACRO == "fakeregfile_32x46") begin : g_m
        fakeregfile_32x46 u_macro (
            .rclk(i_clk),
            .ren_in(re),
            .raddr_in(raddr_m),
            .rdata_out(rd),
            .wclk(i_clk),
            .wen_in(we),
            .waddr_in(waddr_m),
            .wdata_in(wd),
            .wmask_in('1)
        );
      end else if (MACRO == "fakeregfile_128x64") begin : g_m
        fakeregfile_128x64 u_macro (
            .rclk(i_clk),
            .ren_in(re),
            .raddr_in(raddr_m),
            .rdata_out(rd),
            .wclk(i_clk),
            .wen_in(we),
            .waddr_in(waddr_m),
            .wdata_in(wd),
            .wmask_in('1)
        );
      end else if (MACRO == "fakeregfile_64x64") begin : g_m
        fakeregfile_64x64 u_macro (
            .rclk(i_clk),
            .ren_in(re),
            .raddr_in(raddr_m),
            .rdata_out(rd),
            .wclk(i_clk),
            .wen_in(we),
            .waddr_in(waddr_m),
            .wdata_in(wd),
            .wmask_in('1)
        );
      end else begin : g_m
        logic [MACRO_WIDTH-1:0] mem  [MACRO_DEPTH];
        logic [MACRO_WIDTH-1:0] rd_r;
        always_ff @(posedge i_clk) begin
          if (we) mem[waddr_m] <= wd;
          if (re) rd_r <= mem[raddr_m];
        end
        assign rd = rd_r;
      end
      assign rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH] = rd;
    end
  end

  if (ROWS > 1) begin : g_rmux
    assign o_rdata = rdata_row[rrow_r][WIDTH-1:0];
  end else begin : g_rsingle
    logic unused_rrow_r;
    assign unused_rrow_r = ^rrow_r;
    assign o_rdata = rdata_row[0][WIDTH-1:0];
  end

`ifndef SYNTHESIS
  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> (int'(i_raddr) < DEPTH));
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> (int'(i_waddr) < DEPTH));
`endif

endmodule
