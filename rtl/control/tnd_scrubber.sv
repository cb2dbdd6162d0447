module tnd_scrubber
  import tnd_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_enable,
    input logic [7:0] i_interval,

    // one visit at a time, held until its owner answers
    output scrub_req_t [N_SCRUB-1:0] o_req,
    input  logic       [N_SCRUB-1:0] i_done,

    output logic o_pass,
    output logic o_tmr_err
);

  localparam int TARGET_W = $clog2(N_SCRUB);
  localparam int XW_WORDS = 2 ** TILE_ADDR_W;
  localparam int PAYLOAD_WORDS = 128;
  localparam int LLR_WORDS = 2 * 2 ** TILE_ADDR_W;

  logic [    TARGET_W-1:0] target_r;
  logic [    TARGET_W-1:0] target_nxt;
  logic [SCRUB_ADDR_W-1:0] addr_r;
  logic [SCRUB_ADDR_W-1:0] addr_nxt;
  logic [             7:0] wait_r;
  logic [             7:0] wait_nxt;
  logic                    busy_r;
  logic                    busy_nxt;
  logic                    start;
  logic                    done;
  logic                    last_word;
  logic                    last_target;
  logic [SCRUB_ADDR_W-1:0] last_addr;
  logic [             2:0] tmr_err;

  // last word of each memory
  always_comb begin
    case (int'(target_r))
      SC_BUFFER:  last_addr = SCRUB_ADDR_W'(BUF_WORDS - 1);
      SC_LINK:    last_addr = SCRUB_ADDR_W'(N_PAGES - 1);
      SC_CCFG:    last_addr = SCRUB_ADDR_W'(2 * N_CARRIERS - 1);
      SC_JOB:     last_addr = SCRUB_ADDR_W'(N_JOBS - 1);
      SC_PLAN:    last_addr = SCRUB_ADDR_W'(2 * PLAN_DEPTH - 1);
      SC_XW:      last_addr = SCRUB_ADDR_W'(XW_WORDS - 1);
      SC_PAYLOAD: last_addr = SCRUB_ADDR_W'(PAYLOAD_WORDS - 1);
      default:    last_addr = SCRUB_ADDR_W'(LLR_WORDS - 1);
    endcase
  end

  assign start       = i_enable && !busy_r && (wait_r >= i_interval);
  assign done        = busy_r && i_done[target_r];
  assign last_word   = (addr_r == last_addr);
  assign last_target = (int'(target_r) == N_SCRUB - 1);

  always_comb begin
    busy_nxt   = busy_r;
    wait_nxt   = wait_r;
    addr_nxt   = addr_r;
    target_nxt = target_r;

    if (start) busy_nxt = 1'b1;
    else if (done) busy_nxt = 1'b0;

    if (!i_enable || start || busy_r) wait_nxt = '0;
    else if (wait_r != 8'hff) wait_nxt = wait_r + 1'b1;

    // next word, then next memory
    if (done) begin
      if (last_word) begin
        addr_nxt   = '0;
        target_nxt = last_target ? '0 : target_r + 1'b1;
      end else begin
        addr_nxt = addr_r + 1'b1;
      end
    end
  end

  tnd_tmr_reg #(
      .WIDTH(1 + TARGET_W)
  ) u_target_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({busy_nxt, target_nxt}),
      .o_q    ({busy_r, target_r}),
      .o_err  (tmr_err[0])
  );

  tnd_tmr_reg #(
      .WIDTH(SCRUB_ADDR_W)
  ) u_addr_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (addr_nxt),
      .o_q    (addr_r),
      .o_err  (tmr_err[1])
  );

  tnd_tmr_reg #(
      .WIDTH(8)
  ) u_wait_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (wait_nxt),
      .o_q    (wait_r),
      .o_err  (tmr_err[2])
  );

  always_comb begin
    for (int t = 0; t < N_SCRUB; t++) begin
      o_req[t].valid = busy_r && (int'(target_r) == t);
      o_req[t].addr  = addr_r;
    end
  end

  assign o_pass    = done && last_word && last_target;
  assign o_tmr_err = |tmr_err;

`ifndef SYNTHESIS
  a_target_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(target_r) < N_SCRUB);
  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) addr_r <= last_addr);
  a_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                 (i_done & ~(N_SCRUB'(busy_r) << target_r)) == '0);
`endif

endmodule
