module tnd_seq_ctx_c
  import tnd_pkg::*;
  import tnd_seq_pkg::*;
#(
    parameter int CARRIERS = N_CARRIERS
) (
    input logic i_clk,
    input logic i_rst_n,

    // stage 2 read, row in stage 3
    input  logic                   i_re,
    input  logic   [CARRIER_W-1:0] i_raddr,
    output ctx_c_t                 o_c,
    output logic                   o_lost,

    // code bits of a row, computed in stage 8
    input  ctx_c_t                i_code_data,
    output logic   [C_CODE_W-1:0] o_code,

    // side read, row in the next cycle, counting nothing
    input  logic                   i_side_re,
    input  logic   [CARRIER_W-1:0] i_side_raddr,
    output ctx_c_t                 o_side_c,
    output logic                   o_side_lost,

    // stage 9 write, with the code bits of stage 8
    input logic                   i_we,
    input logic   [CARRIER_W-1:0] i_waddr,
    input ctx_c_t                 i_wdata,
    input logic   [ C_CODE_W-1:0] i_wcode,

    output logic o_c_sbe,
    output logic o_c_dbe,
    output logic o_own_sbe,
    output logic o_own_dbe,
    output logic o_tmr_err
);

  localparam int C_W = $bits(ctx_c_t);
  localparam int C_CHECK_W = secded_check_w(C_W);
  localparam int OWN_W = $bits(ctx_own_t);
  localparam int OWN_CHECK_W = secded_check_w(OWN_W);
  localparam int ROW_W = C_W + C_CHECK_W + OWN_W + OWN_CHECK_W;

  logic     [      ROW_W-1:0] rd_row;
  logic     [  C_CHECK_W-1:0] wr_check;
  logic     [OWN_CHECK_W-1:0] wr_own_check;
  ctx_own_t                   wr_own;
  ctx_c_t                     rd_c;
  ctx_own_t                   rd_own;
  logic                       c_sbe;
  logic                       c_dbe;
  logic                       own_sbe;
  logic                       own_dbe;
  logic                       c_rd_en_r;
  logic                       c_tmr_err;
  logic                       side_tmr_err;

  // flops, one row per carrier, with a second read port for side visits
  logic     [      ROW_W-1:0] mem          [CARRIERS];
  logic     [      ROW_W-1:0] side_row;
  ctx_c_t                     side_c;
  logic                       side_sbe;
  logic                       side_dbe;
  logic                       side_rd_en_r;

  always_ff @(posedge i_clk) begin
    if (i_we) mem[i_waddr] <= {i_wcode, i_wdata};
    if (i_re) rd_row <= mem[i_raddr];
    if (i_side_re) side_row <= mem[i_side_raddr];
  end

  // encode
  assign wr_own = '{
          job_ok: i_code_data.job_ok,
          aborted: i_code_data.aborted,
          det_sent: i_code_data.det_sent,
          live: i_code_data.live
      };

  tnd_secded_enc #(
      .DATA_W(C_W)
  ) u_enc (
      .i_data (i_code_data),
      .o_check(wr_check)
  );

  tnd_secded_enc #(
      .DATA_W(OWN_W)
  ) u_own_enc (
      .i_data (wr_own),
      .o_check(wr_own_check)
  );

  assign o_code = {wr_own_check, wr_own, wr_check};

  // decode
  tnd_secded_dec #(
      .DATA_W(C_W)
  ) u_dec (
      .i_data (rd_row[C_W-1:0]),
      .i_check(rd_row[C_W+:C_CHECK_W]),
      .o_data (rd_c),
      .o_sbe  (c_sbe),
      .o_dbe  (c_dbe)
  );

  tnd_secded_dec #(
      .DATA_W(OWN_W)
  ) u_own_dec (
      .i_data (rd_row[C_W+C_CHECK_W+:OWN_W]),
      .i_check(rd_row[ROW_W-1-:OWN_CHECK_W]),
      .o_data (rd_own),
      .o_sbe  (own_sbe),
      .o_dbe  (own_dbe)
  );

  // the read strobe gates the loss and the error reports, so it is voted
  tnd_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_c_rd_en_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (i_re),
      .o_q    (c_rd_en_r),
      .o_err  (c_tmr_err)
  );

  assign o_tmr_err = c_tmr_err || side_tmr_err;

  // a lost row restarts from the reset row, and the capture keeps what it owns from the
  // second code, so the abort frees exactly the chain and job the capture holds. Without a
  // read the row is the reset row too, so the stage records never load unwritten flops.
  always_comb begin
    o_c = rd_c;
    if (!c_rd_en_r) begin
      o_c = '0;
    end else if (c_dbe) begin
      o_c = '0;
      if (!own_dbe) begin
        o_c.job_ok   = rd_own.job_ok;
        o_c.aborted  = rd_own.aborted;
        o_c.det_sent = rd_own.det_sent;
        o_c.live     = rd_own.live;
      end
    end
  end

  tnd_secded_dec #(
      .DATA_W(C_W)
  ) u_side_dec (
      .i_data (side_row[C_W-1:0]),
      .i_check(side_row[C_W+:C_CHECK_W]),
      .o_data (side_c),
      .o_sbe  (side_sbe),
      .o_dbe  (side_dbe)
  );

  tnd_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_side_rd_en_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (i_side_re),
      .o_q    (side_rd_en_r),
      .o_err  (side_tmr_err)
  );

  // a single error is corrected and left for the carrier's next pipeline read to count
  logic unused_side;
  assign unused_side = ^{side_sbe, side_row[ROW_W-1:C_W+C_CHECK_W]};

  assign o_side_c    = (side_rd_en_r && !side_dbe) ? side_c : '0;
  assign o_side_lost = side_rd_en_r && side_dbe;

  assign o_lost    = c_rd_en_r && c_dbe;
  assign o_c_sbe   = c_rd_en_r && c_sbe;
  assign o_c_dbe   = c_rd_en_r && c_dbe;
  assign o_own_sbe = c_rd_en_r && own_sbe;
  assign o_own_dbe = c_rd_en_r && own_dbe;

`ifndef SYNTHESIS
  // the two codes carry the same ownership bits
  ctx_own_t own_of_c;

  assign own_of_c = '{
          job_ok: rd_c.job_ok,
          aborted: rd_c.aborted,
          det_sent: rd_c.det_sent,
          live: rd_c.live
      };

  a_own_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                    (c_rd_en_r && !c_sbe && !c_dbe && !own_sbe && !own_dbe) |-> (rd_own == own_of_c));
`endif

endmodule
