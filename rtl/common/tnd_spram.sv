module tnd_spram #(
    parameter int    DEPTH  = 256,
    parameter int    WIDTH  = 64,
    parameter string MACRO  = "flops",
    parameter int    ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // macro shape by name; "flops" builds the array from registers
  localparam int MACRO_DEPTH =
      (MACRO == "fakeram7_256x256") ? 256 :
      (MACRO == "fakeram_512x8")    ? 512 :
      (MACRO == "fakeram7_128x64")  ? 128 :
      (MACRO == "fakeram_256x64")   ? 256 :
      (MACRO == "fakeram7_256x32")  ? 256 : DEPTH;
  localparam int MACRO_WIDTH =
      (MACRO == "fakeram7_256x256") ? 256 :
      (MACRO == "fakeram_512x8")    ? 8 :
      (MACRO == "fakeram7_128x64")  ? 64 :
      (MACRO == "fakeram_256x64")   ? 64 :
      (MACRO == "fakeram7_256x32")  ? 32 : WIDTH;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int MA_W = $clog2(MACRO_DEPTH);
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int FULL_W = COLS * MACRO_WIDTH;

  logic [ ROW_W-1:0] row;
  logic [ ROW_W-1:0] row_r;
  logic [  MA_W-1:0] macro_addr;
  logic [FULL_W-1:0] wdata_full;
  logic [FULL_W-1:0] rdata_row  [ROWS];

  if (ROWS > 1) begin : g_rows
    assign row        = ROW_W'(i_addr / ADDR_W'(MACRO_DEPTH));
    assign macro_addr = MA_W'(i_addr % ADDR_W'(MACRO_DEPTH));
  end else begin : g_one_row
    assign row        = '0;
    assign macro_addr = MA_W'(i_addr);
  end

  assign wdata_full = FULL_W'(i_wdata);

  // row select follows the read by one cycle like the macro output
  always_ff @(posedge i_clk) begin
    if (i_en && !i_we) row_r <= row;
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic ce;
    assign ce = i_en && (row == ROW_W'(r));
    for (genvar c = 0; c < COLS; c++) begin : g_col
      logic [MACRO_WIDTH-1:0] rd;
      logic [MACRO_WIDTH-1:0] wd;
      assign wd = wdata_full[c*MACRO_WIDTH+:MACRO_WIDTH];
      if (MACRO == "fakeram7_256x256") begin : g_m
        fakeram7_256x256 u_macro (
            .clk(i_clk),
            .ce_in(ce),
            .we_in(i_we),
            .addr_in(macro_addr),
            .wd_in(wd),
            .rd_out(rd)
        );
      end else if (MACRO == "fakeram_512x8") begin : g_m
        fakeram_512x8 u_macro (
            .clk(i_clk),
            .ce_in(ce),
            .we_in(i_we),
            .addr_in(macro_addr),
            .wd_in(wd),
            .rd_out(rd)
        );
      end else if (MACRO == "fakeram7_128x64") begin : g_m
        fakeram7_128x64 u_macro (
            .clk(i_clk),
            .ce_in(ce),
            .we_in(i_we),
            .addr_in(macro_addr),
            .wd_in(wd),
            .rd_out(rd)
        );
      end else if (MACRO == "fakeram_256x64") begin : g_m
        fakeram_256x64 u_macro (
            .clk(i_clk),
            .ce_in(ce),
            .we_in(i_we),
            .addr_in(macro_addr),
            .wd_in(wd),
            .rd_out(rd)
        );
      end else if (MACRO == "fakeram7_256x32") begin : g_m
        fakeram7_256x32 u_macro (
            .clk(i_clk),
            .ce_in(ce),
            .we_in(i_we),
            .addr_in(macro_addr),
            .wd_in(wd),
            .rd_out(rd)
        );
      end else begin : g_m
        logic [MACRO_WIDTH-1:0] mem  [MACRO_DEPTH];
        logic [MACRO_WIDTH-1:0] rd_r;
        always_ff @(posedge i_clk) begin
          if (ce && i_we) mem[macro_addr] <= wd;
          if (ce && !i_we) rd_r <= mem[macro_addr];
        end
        assign rd = rd_r;
      end
      assign rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH] = rd;
    end
  end

  if (ROWS > 1) begin : g_rmux
    assign o_rdata = rdata_row[row_r][WIDTH-1:0];
  end else begin : g_rsingle
    logic unused_row_r;
    assign unused_row_r = ^row_r;
    assign o_rdata = rdata_row[0][WIDTH-1:0];
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH));
`endif

endmodule
