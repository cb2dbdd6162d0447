module tnd_apb_slave
  import tnd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    output logic                    o_pready,
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pslverr,

    // one request per transfer, answered in the same or a later cycle
    output logic                    o_req,
    output logic                    o_req_write,
    output logic [  APB_ADDR_W-1:0] o_req_addr,
    output logic [  APB_DATA_W-1:0] o_req_wdata,
    output logic [APB_DATA_W/8-1:0] o_req_strb,
    input  logic                    i_done,
    input  logic [  APB_DATA_W-1:0] i_rdata,
    input  logic                    i_err,

    output logic o_tmr_err
);

  typedef enum logic {
    ST_IDLE = 1'b0,
    ST_WAIT = 1'b1
  } state_e;

  state_e state_nxt;
  state_e state_r;
  logic   state_q;

  assign state_r = state_e'(state_q);
  logic                    access;
  logic                    setup_write;
  logic [  APB_ADDR_W-1:0] setup_addr;
  logic [APB_DATA_W/8-1:0] setup_strb;
  logic [             1:0] tmr_err;

  assign access = i_psel && i_penable;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: if (access && !i_done) state_nxt = ST_WAIT;
      ST_WAIT: if (i_done) state_nxt = ST_IDLE;
      default: state_nxt = ST_IDLE;
    endcase
  end

  tnd_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(ST_IDLE)
  ) u_state_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (state_nxt),
      .o_q    (state_q),
      .o_err  (tmr_err[0])
  );

  // The transfer is decoded from the setup phase copy of PADDR, PWRITE and
  // PSTRB, which APB holds to the end of the access. The read path then
  // starts at a flip-flop, because the decode and the table read select
  // would not fit between the input and output port delays.
  tnd_tmr_reg #(
      .WIDTH(1 + APB_ADDR_W + APB_DATA_W / 8)
  ) u_setup_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({i_pwrite, i_paddr, i_pstrb}),
      .o_q    ({setup_write, setup_addr, setup_strb}),
      .o_err  (tmr_err[1])
  );

  assign o_tmr_err   = |tmr_err;

  // nothing is issued or answered while reset is asserted
  assign o_req       = i_rst_n && access && (state_r == ST_IDLE);
  assign o_req_write = setup_write;
  assign o_req_addr  = setup_addr;
  assign o_req_wdata = i_pwdata;
  assign o_req_strb  = setup_strb;

  assign o_pready    = i_rst_n && access && i_done;
  assign o_prdata    = (o_pready && !setup_write && !i_err) ? i_rdata : '0;
  assign o_pslverr   = o_pready && i_err;

`ifndef SYNTHESIS
  a_setup_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_penable) |-> $past(i_psel));
  a_setup_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> (i_paddr == setup_addr) &&
                   (i_pwrite == setup_write) && (i_pstrb == setup_strb));
  a_done_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> access);
  a_stable_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_WAIT) |-> $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ));
`endif

endmodule
