module tnd_uw_front
  import tnd_pkg::*;
  import tnd_uw_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic [      7:0]               i_uw_threshold,
    input logic [N_UWS-1:0][2*UW_LEN-1:0] i_uw_table,

    // head of the request queue
    input  logic i_req_valid,
    input  req_t i_req,
    output logic o_pop,

    output buf_rd_req_t o_rd,
    input  logic        i_rd_ready,
    input  buf_rd_rsp_t i_rd,

    // entry pairs, and the request's job and flags at its last pair
    output pair_t o_pair,
    output logic  o_meta_we,
    output meta_t o_meta,
    input  logic  i_search_done,
    output logic  o_busy,
    output logic  o_tmr_err
);

  typedef enum logic {
    F_IDLE,
    F_RUN
  } front_state_e;

  logic [5:0] tmr_err;

  front_state_e state_nxt, state_r;
  logic state_q;
  front_t front_nxt, front_r;
  logic [WCNT_W-1:0] issue_nxt, issue_r;
  logic [WCNT_W-1:0] rsp_nxt, rsp_r;
  logic [PAIR_W-1:0] pair_nxt, pair_r;
  logic search_busy_nxt, search_busy_r;
  logic [WORD_W-1:0] slot           [N_WORDS];
  logic              pair_go;
  logic [      31:0] pair_bits;
  logic [       5:0] pair_m;
  logic [       1:0] sym_cur;
  logic [       1:0] sym_prev;
  logic [       1:0] phase_cur;
  logic [       1:0] phase_prev;
  logic [PAGE_W-1:0] rd_page;
  logic [PAGE_W-1:0] unused_rd_next;

  assign unused_rd_next = i_rd.next;

  // take a request, issue five reads, stream entry pairs
  assign o_pop = (state_r == F_IDLE) && i_req_valid;
  assign rd_page = front_r.page[issue_r[2:1]];
  assign pair_bits = slot[pair_r[PAIR_W-1:4]][{pair_r[3:0], 5'b00000}+:32];
  assign pair_m = 6'(pair_r - PAIR_W'(WINDOW_HALF));
  assign sym_cur = front_r.uw_bits[{pair_m, 1'b0}+:2];
  assign sym_prev = front_r.uw_bits[{pair_m-1'b1, 1'b0}+:2];
  assign phase_cur = {sym_cur[1], sym_cur[1] ^ sym_cur[0]};
  assign phase_prev = {sym_prev[1], sym_prev[1] ^ sym_prev[0]};
  assign pair_go    = (state_r == F_RUN) && (rsp_r > WCNT_W'(pair_r[PAIR_W-1:4]))
                    && ((pair_r < PAIR_W'(FIRST_M)) || !search_busy_r);

  always_comb begin
    o_rd       = '0;
    o_rd.valid = (state_r == F_RUN) && (issue_r < WCNT_W'(N_WORDS));
    o_rd.addr  = {rd_page, issue_r[0]};
  end

  always_comb begin
    state_nxt       = state_r;
    front_nxt       = front_r;
    issue_nxt       = issue_r;
    rsp_nxt         = rsp_r;
    pair_nxt        = pair_r;
    search_busy_nxt = search_busy_r;

    if (o_pop) begin
      state_nxt           = F_RUN;
      front_nxt.job       = i_req.job;
      front_nxt.gen       = i_req.gen;
      front_nxt.carrier   = i_req.carrier;
      front_nxt.uw_bits   = i_uw_table[i_req.uw];
      front_nxt.threshold = i_uw_threshold;
      front_nxt.page      = i_req.page;
      front_nxt.sbe       = 1'b0;
      front_nxt.dbe       = 1'b0;
      issue_nxt           = '0;
      rsp_nxt             = '0;
      pair_nxt            = '0;
    end

    if (o_rd.valid && i_rd_ready) issue_nxt = issue_r + 1'b1;
    if (i_rd.valid && (state_r == F_RUN)) begin
      rsp_nxt       = rsp_r + 1'b1;
      front_nxt.sbe = front_r.sbe || i_rd.sbe;
      front_nxt.dbe = front_r.dbe || i_rd.dbe;
    end

    if (pair_go) begin
      pair_nxt = pair_r + 1'b1;
      if (pair_r == PAIR_W'(N_PAIRS - 1)) begin
        state_nxt       = F_IDLE;
        search_busy_nxt = 1'b1;
      end
    end
    if (i_search_done) search_busy_nxt = 1'b0;
  end

  tnd_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(F_IDLE)
  ) u_state_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (state_nxt),
      .o_q    (state_q),
      .o_err  (tmr_err[0])
  );

  assign state_r = front_state_e'(state_q);

  tnd_tmr_reg #(
      .WIDTH($bits(front_t))
  ) u_front_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (front_nxt),
      .o_q    (front_r),
      .o_err  (tmr_err[1])
  );

  tnd_tmr_reg #(
      .WIDTH(WCNT_W)
  ) u_issue_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (issue_nxt),
      .o_q    (issue_r),
      .o_err  (tmr_err[2])
  );

  tnd_tmr_reg #(
      .WIDTH(WCNT_W)
  ) u_rsp_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (rsp_nxt),
      .o_q    (rsp_r),
      .o_err  (tmr_err[3])
  );

  tnd_tmr_reg #(
      .WIDTH(PAIR_W)
  ) u_pair_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (pair_nxt),
      .o_q    (pair_r),
      .o_err  (tmr_err[4])
  );

  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_search_busy_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (search_busy_nxt),
      .o_q    (search_busy_r),
      .o_err  (tmr_err[5])
  );

  assign o_busy    = (state_r == F_RUN) || search_busy_r;
  assign o_tmr_err = |tmr_err;

  // response words
  always_ff @(posedge i_clk) begin
    if (i_rd.valid) slot[rsp_r[2:0]] <= i_rd.data;
  end

  // pair selection
  always_comb begin
    o_pair            = '0;
    o_pair.valid      = pair_go;
    o_pair.first      = (pair_r == '0);
    o_pair.last       = (pair_r == PAIR_W'(N_PAIRS - 1));
    o_pair.corr       = (pair_r >= PAIR_W'(FIRST_M));
    o_pair.corr_first = (pair_r == PAIR_W'(FIRST_M));
    o_pair.rot        = phase_cur - phase_prev;
    o_pair.x0         = pair_bits[15:0];
    o_pair.x1         = pair_bits[31:16];
  end

  // the front may take the next request before the last pair is summed, so the
  // search keeps its own copy of the job and flags
  always_comb begin
    o_meta_we        = pair_go && (pair_r == PAIR_W'(N_PAIRS - 1));
    o_meta           = '0;
    o_meta.job       = front_r.job;
    o_meta.gen       = front_r.gen;
    o_meta.carrier   = front_r.carrier;
    o_meta.sbe       = front_nxt.sbe;
    o_meta.dbe       = front_nxt.dbe;
    o_meta.threshold = front_r.threshold;
  end

`ifndef SYNTHESIS
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                    i_rd.valid |-> ((state_r == F_RUN) && (rsp_r < issue_r)));
  a_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                    (o_rd.valid && !i_rd_ready) |=> (o_rd.valid && $stable(
      o_rd.addr
  )));
  a_no_rd_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd.valid |-> !o_rd.link);
`endif

endmodule
