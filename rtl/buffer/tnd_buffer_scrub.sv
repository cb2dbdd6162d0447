module tnd_buffer_scrub
  import tnd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    input  scrub_req_t i_scrub,
    output logic       o_scrub_done,

    // scrubber slot of the buffer port
    output buf_rd_req_t o_scrub_rd,
    input  logic        i_scrub_rd_ready,
    input  buf_rd_rsp_t i_scrub_rd,
    output buf_wr_t     o_scrub_wb,
    input  logic        i_scrub_wb_ready,

    output logic o_tmr_err
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_READ,
    ST_WAIT,
    ST_FIX
  } state_e;

  state_e              state_r;
  state_e              state_nxt;
  logic   [       1:0] state_q;
  logic   [WORD_W-1:0] fix_data_r;

  assign state_r = state_e'(state_q);

  // the scrub read carries no link, and a double error is counted by the port
  logic unused_rsp;
  assign unused_rsp = ^{i_scrub_rd.next, i_scrub_rd.dbe};

  always_comb begin
    state_nxt    = state_r;
    o_scrub_done = 1'b0;
    case (state_r)
      ST_IDLE: if (i_scrub.valid && i_enable) state_nxt = ST_READ;
      ST_READ: if (i_scrub_rd_ready) state_nxt = ST_WAIT;
      ST_WAIT: begin
        if (i_scrub_rd.valid) begin
          if (i_scrub_rd.sbe) begin
            state_nxt = ST_FIX;
          end else begin
            state_nxt    = ST_IDLE;
            o_scrub_done = 1'b1;
          end
        end
      end
      default: begin
        if (i_scrub_wb_ready) begin
          state_nxt    = ST_IDLE;
          o_scrub_done = 1'b1;
        end
      end
    endcase
  end

  tnd_tmr_reg #(
      .WIDTH(2)
  ) u_state_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (state_nxt),
      .o_q    (state_q),
      .o_err  (o_tmr_err)
  );

  always_ff @(posedge i_clk) begin
    if ((state_r == ST_WAIT) && i_scrub_rd.valid) fix_data_r <= i_scrub_rd.data;
  end

  // the port drops the write-back when a functional write reached the word first
  always_comb begin
    o_scrub_rd       = '0;
    o_scrub_rd.valid = (state_r == ST_READ);
    o_scrub_rd.addr  = WORD_ADDR_W'(i_scrub.addr);
    o_scrub_wb       = '0;
    o_scrub_wb.valid = (state_r == ST_FIX);
    o_scrub_wb.addr  = WORD_ADDR_W'(i_scrub.addr);
    o_scrub_wb.data  = fix_data_r;
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_scrub.valid |-> int'(i_scrub.addr) < BUF_WORDS);
  a_addr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r != ST_IDLE) |-> i_scrub.valid && $stable(
      i_scrub.addr
  ));
`endif

endmodule
