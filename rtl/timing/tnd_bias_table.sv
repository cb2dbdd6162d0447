module tnd_bias_table
  import tnd_pkg::*;
  import tnd_tr_pkg::*;
#(
    parameter int BIAS_W  = TABLE_W,
    parameter int DEPTH   = BIAS_DEPTH,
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
  // a table built with fewer rows than ADDR_W reaches repeats them over the address range
  localparam int ROW_SEL_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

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
  logic               look_next_r;
  logic [        4:0] tmr_err;

  logic               look;
  logic               serve;
  logic               in_range;
  /* verilator lint_off UNUSEDSIGNAL */
  // the bits above ROW_SEL_W select no row in a table of fewer rows
  logic [ ADDR_W-1:0] addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  ROW_W-1:0] row;
  logic [ BIAS_W-1:0] data;
  logic               sbe;
  logic               dbe;
  logic               scrub;
  logic               scrub_fix;
  logic               tbus_we;
  logic [ BIAS_W-1:0] wdata;
  logic [CHECK_W-1:0] wcheck;

  // the second notch is read in the cycle after the first
  assign look = i_look || look_next_r;

  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_look_next_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (i_look),
      .o_q    (look_next_r),
      .o_err  (tmr_err[4])
  );

  // table bus request, held while a lookup has the read port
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

  assign serve    = pend_r.valid && !look;
  assign in_range = (pend_r.addr < TBL_ADDR_W'(DEPTH));
  assign tbus_we  = serve && pend_r.write && in_range;

  // scrub walk in read cycles left by lookups and the bus, paced by the scrub interval
  assign scrub = !look && !pend_r.valid && i_scrub_enable && (scrub_wait_r >= i_scrub_interval);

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

  // one read port: lookup, then bus, then scrub
  always_comb begin
    if (i_look) addr = i_look_addr[0];
    else if (look_next_r) addr = i_look_addr[1];
    else if (pend_r.valid) addr = pend_r.addr[ADDR_W-1:0];
    else addr = scrub_addr_r;
  end

  assign row = mem[addr[ROW_SEL_W-1:0]];

  tnd_secded_dec #(
      .DATA_W(BIAS_W)
  ) u_dec (
      .i_data (row[BIAS_W-1:0]),
      .i_check(row[ROW_W-1:BIAS_W]),
      .o_data (data),
      .o_sbe  (sbe),
      .o_dbe  (dbe)
  );

  // a corrected scrub read is written back in the next cycle, unless the bus writes then
  logic              fix_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ADDR_W-1:0] fix_addr_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BIAS_W-1:0] fix_data_r;

  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_fix_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (scrub && sbe),
      .o_q    (fix_r),
      .o_err  (tmr_err[3])
  );

  always_ff @(posedge i_clk) begin
    fix_addr_r <= scrub_addr_r;
    fix_data_r <= data;
  end

  assign scrub_fix = fix_r && !tbus_we;
  assign wdata     = tbus_we ? pend_r.wdata : fix_data_r;

  tnd_secded_enc #(
      .DATA_W(BIAS_W)
  ) u_enc (
      .i_data (wdata),
      .o_check(wcheck)
  );

  // storage, cleared by reset so it holds valid code words
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < DEPTH; k++) mem[k] <= '0;
    end else if (tbus_we) begin
      mem[pend_r.addr[ROW_SEL_W-1:0]] <= {wcheck, wdata};
    end else if (scrub_fix) begin
      mem[fix_addr_r[ROW_SEL_W-1:0]] <= {wcheck, wdata};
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
      look_sbe_r <= look && sbe;
      look_dbe_r <= look && dbe;
      sbe_r      <= (look || read_a || scrub) && sbe;
      dbe_r      <= (look || read_a || scrub) && dbe;
    end
  end

  always_ff @(posedge i_clk) begin
    rdata_r <= read_a ? data : '0;
    if (i_look) look_data_r[0] <= data;
    if (look_next_r) look_data_r[1] <= data;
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
  a_look_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_look |-> !look_next_r);
  a_err_with_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_r |-> ack_r);
  a_no_write_race :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tbus_we && scrub_fix));
`endif

endmodule
