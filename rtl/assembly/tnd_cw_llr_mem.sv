module tnd_cw_llr_mem
  import tnd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                   i_tile_done,
    input  logic                   i_tile_half,
    input  logic [TILE_ADDR_W-1:0] i_tile_addr,
    input  logic [     TILE_W-1:0] i_tile,
    output logic                   o_wr_en,
    output logic                   o_wr_half,

    input  logic                   i_rd_en,
    input  logic                   i_rd_half,
    input  logic [TILE_ADDR_W-1:0] i_rd_addr,
    output logic [     TILE_W-1:0] o_rd_data,
    output logic                   o_rd_sbe,
    output logic                   o_rd_dbe,
    output logic                   o_rd_valid,

    input  scrub_req_t i_scrub,
    output logic       o_scrub_done,
    output prot_evt_t  o_scrub_evt,

    output logic o_clear_done,
    output logic o_tmr_err
);

  localparam int CHECK_W = secded_check_w(TILE_W);
  localparam int TILE_WORD_W = TILE_W + CHECK_W;
  localparam int LO_W = 64;
  localparam int HI_W = TILE_WORD_W - LO_W;
  localparam int SCRUB_W = TILE_ADDR_W + 1;

  logic [     TILE_W-1:0] wr_data;
  logic [TILE_ADDR_W-1:0] wr_addr;
  logic [    CHECK_W-1:0] wr_check;
  logic [TILE_WORD_W-1:0] wr_word;
  logic [TILE_WORD_W-1:0] rd_word       [2];
  logic                   wr_en;
  logic                   wr_half;
  logic                   rd_valid_r1;
  logic                   rd_valid_r2;
  logic                   rd_half_r1;
  logic [     TILE_W-1:0] rd_data;
  logic                   rd_sbe;
  logic                   rd_dbe;
  logic [     TILE_W-1:0] enc_data;

  // clear after reset and scrub
  logic [TILE_ADDR_W-1:0] clear_addr_r;
  logic                   clear_done_r;
  logic [    SCRUB_W-1:0] scrub_addr;
  logic                   scrub_half;
  logic                   scrub_half_r;
  logic                   scrub_rd;
  logic                   scrub_wb;
  logic                   scrub_rd_free;
  logic                   scrub_wb_free;
  logic                   scrub_hit;
  logic [     TILE_W-1:0] scrub_fix;
  logic [     TILE_W-1:0] scrub_data;
  logic                   scrub_sbe;
  logic                   scrub_dbe;

  // tile write, one cycle after the tile completes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en <= 1'b0;
    end else begin
      wr_en <= i_tile_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tile_done) begin
      wr_half <= i_tile_half;
      wr_addr <= i_tile_addr;
      wr_data <= i_tile;
    end
  end

  // every word is written with a zero codeword after reset, so a scrub read of a
  // word no codeword has reached yet finds no error
  tnd_clear_walk #(
      .DEPTH(2 ** TILE_ADDR_W)
  ) u_clear (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_addr (clear_addr_r),
      .o_done (clear_done_r),
      .o_err  (o_tmr_err)
  );

  // one encoder for tile writes, the clear and scrub write-backs, which never share a cycle
  always_comb begin
    if (!clear_done_r) enc_data = '0;
    else if (wr_en) enc_data = wr_data;
    else enc_data = scrub_data;
  end

  tnd_secded_enc #(
      .DATA_W(TILE_W)
  ) u_enc (
      .i_data (enc_data),
      .o_check(wr_check)
  );

  assign wr_word = {wr_check, enc_data};

  for (genvar h = 0; h < 2; h++) begin : g_half
    logic                   ram_en;
    logic                   ram_we;
    logic                   tile_we;
    logic                   tile_rd;
    logic                   scrub_on;
    logic [TILE_ADDR_W-1:0] ram_addr;

    assign tile_we  = wr_en && (wr_half == 1'(h));
    assign tile_rd  = i_rd_en && (i_rd_half == 1'(h));
    assign scrub_on = (scrub_half == 1'(h)) && (scrub_rd || scrub_wb);
    assign ram_we   = !clear_done_r || tile_we || (scrub_wb && (scrub_half == 1'(h)));
    assign ram_en   = ram_we || tile_rd || scrub_on;

    always_comb begin
      if (!clear_done_r) ram_addr = clear_addr_r;
      else if (tile_we) ram_addr = wr_addr;
      else if (tile_rd) ram_addr = i_rd_addr;
      else ram_addr = scrub_addr[TILE_ADDR_W-1:0];
    end

    tnd_spram #(
        .DEPTH(256),
        .WIDTH(LO_W),
        .MACRO("fakeram_256x64")
    ) u_ram_lo (
        .i_clk  (i_clk),
        .i_en   (ram_en),
        .i_we   (ram_we),
        .i_addr (ram_addr),
        .i_wdata(wr_word[LO_W-1:0]),
        .o_rdata(rd_word[h][LO_W-1:0])
    );

    tnd_spram #(
        .DEPTH(256),
        .WIDTH(HI_W),
        .MACRO("fakeram7_256x32")
    ) u_ram_hi (
        .i_clk  (i_clk),
        .i_en   (ram_en),
        .i_we   (ram_we),
        .i_addr (ram_addr),
        .i_wdata(wr_word[TILE_WORD_W-1:LO_W]),
        .o_rdata(rd_word[h][TILE_WORD_W-1:LO_W])
    );
  end

  // read correction, two cycles from request to data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r1 <= 1'b0;
      rd_valid_r2 <= 1'b0;
    end else begin
      rd_valid_r1 <= i_rd_en;
      rd_valid_r2 <= rd_valid_r1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) rd_half_r1 <= i_rd_half;
  end

  tnd_secded_dec #(
      .DATA_W(TILE_W)
  ) u_dec (
      .i_data (rd_word[rd_half_r1][TILE_W-1:0]),
      .i_check(rd_word[rd_half_r1][TILE_WORD_W-1:TILE_W]),
      .o_data (rd_data),
      .o_sbe  (rd_sbe),
      .o_dbe  (rd_dbe)
  );

  always_ff @(posedge i_clk) begin
    if (rd_valid_r1) begin
      o_rd_data <= rd_data;
      o_rd_sbe  <= rd_sbe;
      o_rd_dbe  <= rd_dbe;
    end
  end

  // scrub visit in the cycles the tile writes and decoder reads leave the half free
  assign scrub_half = scrub_addr[TILE_ADDR_W];
  assign scrub_rd_free = !(wr_en && (wr_half == scrub_half)) && !(i_rd_en && (i_rd_half == scrub_half));
  assign scrub_wb_free = !wr_en && !(i_rd_en && (i_rd_half == scrub_half));
  assign scrub_hit = wr_en && (wr_half == scrub_half) && (wr_addr == scrub_addr[TILE_ADDR_W-1:0]);

  // the check selects its half from a register, which keeps the request port off the
  // path through the decoder to the visit's result
  always_ff @(posedge i_clk) begin
    if (scrub_rd) scrub_half_r <= scrub_half;
  end

  tnd_secded_dec #(
      .DATA_W(TILE_W)
  ) u_scrub_dec (
      .i_data (rd_word[scrub_half_r][TILE_W-1:0]),
      .i_check(rd_word[scrub_half_r][TILE_WORD_W-1:TILE_W]),
      .o_data (scrub_fix),
      .o_sbe  (scrub_sbe),
      .o_dbe  (scrub_dbe)
  );

  // a data memory visit never marks a word
  logic scrub_mark;
  logic unused_scrub_mark;
  assign unused_scrub_mark = scrub_mark;

  // a tile write to the word after the scrub read cancels the write-back, and a visit
  // gives up after 64 busy cycles so a long decode does not hold the walk
  tnd_scrub_visit #(
      .DATA_W    (TILE_W),
      .ADDR_W    (SCRUB_W),
      .CONTROL   (1'b0),
      .WAIT_LIMIT(64)
  ) u_scrub (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_enable (clear_done_r),
      .i_req    (i_scrub),
      .i_skip   (1'b0),
      .o_done   (o_scrub_done),
      .o_addr   (scrub_addr),
      .i_rd_free(scrub_rd_free),
      .o_rd     (scrub_rd),
      .i_sbe    (scrub_sbe),
      .i_dbe    (scrub_dbe),
      .i_marked (1'b0),
      .i_fix    (scrub_fix),
      .i_wb_free(scrub_wb_free),
      .o_wb     (scrub_wb),
      .o_wb_mark(scrub_mark),
      .o_wb_data(scrub_data),
      .i_hit    (scrub_hit),
      .o_evt    (o_scrub_evt)
  );

  assign o_wr_en      = wr_en;
  assign o_wr_half    = wr_half;
  assign o_rd_valid   = rd_valid_r2;
  assign o_clear_done = clear_done_r;

`ifndef SYNTHESIS
  a_read_not_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_en && i_rd_en |-> i_rd_half != wr_half);
  a_clear_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !clear_done_r |-> !wr_en && !i_rd_en);
  a_scrub_wb_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    scrub_wb |-> !wr_en && !(i_rd_en && (i_rd_half == scrub_half)));
`endif

endmodule
