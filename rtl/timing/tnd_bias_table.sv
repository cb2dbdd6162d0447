module tnd_bias_table
  import tnd_pkg::*;
#(
    parameter int BIAS_W  = 16,
    parameter int DEPTH   = 4 * 64,
    parameter int ADDR_W  = $clog2(DEPTH),
    parameter int CHECK_W = secded_check_w(BIAS_W)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  tbus_req_t i_tbus,
    output tbus_rsp_t o_tbus_rsp,

    input  logic                   i_look,
    input  logic [1:0][ADDR_W-1:0] i_look_addr,
    output logic [1:0][BIAS_W-1:0] o_look_data,
    output logic                   o_look_sbe,
    output logic                   o_look_dbe,

    input logic       i_scrub_enable,
    input logic [7:0] i_scrub_interval,

    output prot_evt_t o_prot
);

  localparam int ROW_W = BIAS_W + CHECK_W;

  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [TBL_ADDR_W-1:0] addr;
    logic [BIAS_W-1:0]     wdata;
  } pend_t;

  // a packed vector, so synthesis keeps it in flops rather than inferring a memory
  logic [DEPTH-1:0][ROW_W-1:0] mem;

  pend_t pend_nxt, pend_r;
  logic [ADDR_W-1:0] scrub_addr_nxt, scrub_addr_r;
  logic [7:0] scrub_wait_nxt, scrub_wait_r;
  logic [        3:0] tmr_err;

  logic               serve;
  logic               in_range;
  logic [ ADDR_W-1:0] addr_a;
  logic [ ADDR_W-1:0] addr_b;
  logic [  ROW_W-1:0] row_a;
  logic [  ROW_W-1:0] row_b;
  logic [ BIAS_W-1:0] data_a;
  logic [ BIAS_W-1:0] data_b;
  logic               sbe_a;
  logic               dbe_a;
  logic               sbe_b;
  logic               dbe_b;
  logic               scrub;
  logic               scrub_fix;
  logic               tbus_we;
  logic [CHECK_W-1:0] wcheck;
  logic [CHECK_W-1:0] fix_check;

  // table bus request, held one cycle at most behind a lookup
  always_comb begin
    pend_nxt = pend_r;
    if (serve) pend_nxt.valid = 1'b0;
    if (i_tbus.valid && (i_tbus.table_id == TBL_BIAS) && !pend_r.valid) begin
      pend_nxt.valid = 1'b1;
      pend_nxt.write = i_tbus.write;
      pend_nxt.addr  = i_tbus.addr;
      pend_nxt.wdata = i_tbus.wdata[BIAS_W-1:0];
    end
  end

  assign serve    = pend_r.valid && !i_look;
  assign in_range = (pend_r.addr < TBL_ADDR_W'(DEPTH));
  assign tbus_we  = serve && pend_r.write && in_range;

  // scrub walk on port b, paced by the scrub interval
  assign scrub = !i_look && i_scrub_enable && (scrub_wait_r >= i_scrub_interval);

  always_comb begin
    scrub_addr_nxt = scrub ? scrub_addr_r + 1'b1 : scrub_addr_r;
    if (!i_scrub_enable || scrub) scrub_wait_nxt = '0;
    else if (scrub_wait_r != 8'hff) scrub_wait_nxt = scrub_wait_r + 1'b1;
    else scrub_wait_nxt = scrub_wait_r;
  end

  tnd_tmr_reg #(
      .WIDTH($bits(pend_t))
  ) u_pend_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (pend_nxt),
      .o_q    (pend_r),
      .o_err  (tmr_err[0])
  );

  tnd_tmr_reg #(
      .WIDTH(ADDR_W)
  ) u_scrub_addr_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (scrub_addr_nxt),
      .o_q    (scrub_addr_r),
      .o_err  (tmr_err[1])
  );

  tnd_tmr_reg #(
      .WIDTH(8)
  ) u_scrub_wait_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (scrub_wait_nxt),
      .o_q    (scrub_wait_r),
      .o_err  (tmr_err[2])
  );

  // two read ports
  assign addr_a = i_look ? i_look_addr[0] : pend_r.addr[ADDR_W-1:0];
  assign addr_b = i_look ? i_look_addr[1] : scrub_addr_r;
  assign row_a  = mem[addr_a];
  assign row_b  = mem[addr_b];

  tnd_secded_dec #(
      .DATA_W(BIAS_W)
  ) u_dec_a (
      .i_data (row_a[BIAS_W-1:0]),
      .i_check(row_a[ROW_W-1:BIAS_W]),
      .o_data (data_a),
      .o_sbe  (sbe_a),
      .o_dbe  (dbe_a)
  );

  tnd_secded_dec #(
      .DATA_W(BIAS_W)
  ) u_dec_b (
      .i_data (row_b[BIAS_W-1:0]),
      .i_check(row_b[ROW_W-1:BIAS_W]),
      .o_data (data_b),
      .o_sbe  (sbe_b),
      .o_dbe  (dbe_b)
  );

  tnd_secded_enc #(
      .DATA_W(BIAS_W)
  ) u_enc_w (
      .i_data (pend_r.wdata),
      .o_check(wcheck)
  );

  // a corrected scrub read is written back in the next cycle; a bus write to
  // that entry in either cycle, or any bus write in the second, cancels it
  logic              fix_nxt;
  logic              fix_r;
  logic [ADDR_W-1:0] fix_addr_r;
  logic [BIAS_W-1:0] fix_data_r;

  assign fix_nxt = scrub && sbe_b && !(tbus_we && (pend_r.addr[ADDR_W-1:0] == scrub_addr_r));

  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_fix_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (fix_nxt),
      .o_q    (fix_r),
      .o_err  (tmr_err[3])
  );

  always_ff @(posedge i_clk) begin
    fix_addr_r <= scrub_addr_r;
    fix_data_r <= data_b;
  end

  tnd_secded_enc #(
      .DATA_W(BIAS_W)
  ) u_enc_fix (
      .i_data (fix_data_r),
      .o_check(fix_check)
  );

  assign scrub_fix = fix_r && !tbus_we;

  // storage, cleared by reset so it holds valid code words
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < DEPTH; k++) mem[k] <= '0;
    end else if (tbus_we) begin
      mem[pend_r.addr[ADDR_W-1:0]] <= {wcheck, pend_r.wdata};
    end else if (scrub_fix) begin
      mem[fix_addr_r] <= {fix_check, fix_data_r};
    end
  end

  // registered results
  logic                          ack_r;
  logic                          err_r;
  logic [BIAS_W-1:0]             rdata_r;
  logic [       1:0][BIAS_W-1:0] look_data_r;
  logic                          look_sbe_r;
  logic                          look_dbe_r;
  logic                          sbe_r;
  logic                          dbe_r;
  logic                          read_a;

  assign read_a = serve && !pend_r.write && in_range;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_r      <= 1'b0;
      err_r      <= 1'b0;
      look_sbe_r <= 1'b0;
      look_dbe_r <= 1'b0;
      sbe_r      <= 1'b0;
      dbe_r      <= 1'b0;
    end else begin
      ack_r      <= serve;
      err_r      <= serve && !in_range;
      look_sbe_r <= i_look && (sbe_a || sbe_b);
      look_dbe_r <= i_look && (dbe_a || dbe_b);
      sbe_r      <= ((i_look || read_a) && sbe_a) || ((i_look || scrub) && sbe_b);
      dbe_r      <= ((i_look || read_a) && dbe_a) || ((i_look || scrub) && dbe_b);
    end
  end

  always_ff @(posedge i_clk) begin
    rdata_r <= read_a ? data_a : '0;
    if (i_look) look_data_r <= {data_b, data_a};
  end

  assign o_tbus_rsp.ack   = ack_r;
  assign o_tbus_rsp.err   = err_r;
  assign o_tbus_rsp.rdata = TBL_DATA_W'(rdata_r);
  assign o_look_data      = look_data_r;
  assign o_look_sbe       = look_sbe_r;
  assign o_look_dbe       = look_dbe_r;

  assign o_prot.tmr_err   = |tmr_err;
  assign o_prot.sbe       = sbe_r;
  assign o_prot.dbe       = dbe_r;
  assign o_prot.fatal     = 1'b0;

`ifndef SYNTHESIS
  a_ack_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_r |=> !ack_r);
  a_ack_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_r.valid |-> ##[1:3] ack_r);
  a_err_with_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_r |-> ack_r);
  a_no_write_race :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tbus_we && scrub_fix));
`endif

endmodule
