module tnd_scrub_visit
  import tnd_pkg::*;
#(
    parameter int DATA_W = 32,
    parameter int ADDR_W = 8,
    parameter logic CONTROL = 1'b0,
    // cycles a visit waits for its port before it ends unchecked, 0 for no limit
    parameter int WAIT_LIMIT = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    input  scrub_req_t              i_req,
    input  logic                    i_skip,
    output logic                    o_done,
    output logic       [ADDR_W-1:0] o_addr,

    // owner's port: the read is checked in the next cycle
    input  logic              i_rd_free,
    output logic              o_rd,
    input  logic              i_sbe,
    input  logic              i_dbe,
    input  logic              i_marked,
    input  logic [DATA_W-1:0] i_fix,

    // write-back of the corrected word
    input  logic              i_wb_free,
    output logic              o_wb,
    output logic              o_wb_mark,
    output logic [DATA_W-1:0] o_wb_data,

    // functional write of the visited word
    input logic i_hit,

    output prot_evt_t o_evt
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_CHECK,
    ST_FIX
  } state_e;

  state_e              state_r;
  state_e              state_nxt;
  logic   [       1:0] state_q;
  logic                cancel_r;
  logic                cancel_nxt;
  logic   [       1:0] tmr_err;
  logic   [DATA_W-1:0] fix_r;
  logic                mark_r;
  logic                found;
  logic   [       7:0] wait_r;
  logic   [       7:0] wait_nxt;
  logic                give_up;

  assign state_r = state_e'(state_q);
  assign o_addr  = ADDR_W'(i_req.addr);

  assign give_up = (WAIT_LIMIT != 0) && (int'(wait_r) >= WAIT_LIMIT);

  // a control memory word with a double error is written back marked, so its reader and
  // later visits take it as broken without counting it again; a marked word is left alone.
  // The error counts with its write-back, so a cancelled one leaves it to the next read
  assign found   = !i_marked && (i_sbe || (i_dbe && CONTROL));

  always_comb begin
    state_nxt  = state_r;
    cancel_nxt = cancel_r || i_hit;
    o_rd       = 1'b0;
    o_wb       = 1'b0;
    o_done     = 1'b0;
    case (state_r)
      ST_IDLE: begin
        cancel_nxt = i_hit;
        if (i_req.valid && i_enable && (i_skip || give_up)) begin
          o_done = 1'b1;
        end else if (i_req.valid && i_enable && i_rd_free) begin
          o_rd      = 1'b1;
          state_nxt = ST_CHECK;
        end
      end
      ST_CHECK: begin
        if (found && !cancel_nxt) begin
          state_nxt = ST_FIX;
        end else begin
          state_nxt = ST_IDLE;
          o_done    = 1'b1;
        end
      end
      default: begin
        if (cancel_nxt || give_up) begin
          state_nxt = ST_IDLE;
          o_done    = 1'b1;
        end else if (i_wb_free) begin
          o_wb      = 1'b1;
          state_nxt = ST_IDLE;
          o_done    = 1'b1;
        end
      end
    endcase
  end

  tnd_tmr_reg #(
      .WIDTH(3)
  ) u_state_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({cancel_nxt, state_nxt}),
      .o_q    ({cancel_r, state_q}),
      .o_err  (tmr_err[0])
  );

  // cycles spent waiting for the port in this visit
  always_comb begin
    wait_nxt = wait_r;
    if (o_done || o_rd || (WAIT_LIMIT == 0)) wait_nxt = '0;
    else if (i_req.valid && i_enable && (state_r != ST_CHECK) && (wait_r != '1))
      wait_nxt = wait_r + 1'b1;
  end

  tnd_tmr_reg #(
      .WIDTH(8)
  ) u_wait_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (wait_nxt),
      .o_q    (wait_r),
      .o_err  (tmr_err[1])
  );

  always_ff @(posedge i_clk) begin
    if (state_r == ST_CHECK) begin
      fix_r  <= i_fix;
      mark_r <= i_dbe;
    end
  end

  assign o_wb_data = fix_r;
  assign o_wb_mark = mark_r;

  always_comb begin
    o_evt         = '0;
    o_evt.tmr_err = |tmr_err;
    o_evt.sbe     = o_wb && !mark_r;
    o_evt.dbe     = o_wb && mark_r;
    o_evt.fatal   = o_wb && mark_r;
  end

`ifndef SYNTHESIS
  a_addr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                 (state_r != ST_IDLE) |-> i_req.valid && $stable(
      i_req.addr
  ));
  a_wb_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wb |-> i_wb_free && !i_hit);
`endif

endmodule
