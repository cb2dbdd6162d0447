module tnd_tr_lane_ctrl
  import tnd_pkg::*;
  import tnd_tr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // job start and bias
    input  logic                    i_start,
    /* verilator lint_off UNUSEDSIGNAL */
    // carrier, modulation, code, fraction, snapshot and shifts are used elsewhere in the unit
    input  tr_job_t                 i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_bias_valid,
    input  logic        [POS_W-1:0] i_first_pos,
    input  logic signed [ACC_W-1:0] i_acc_init,
    input  logic                    i_bias_dbe,
    output logic                    o_idle,

    // symbol issue
    output logic                       o_run,
    output logic                       o_sym_ok,
    input  logic                       i_issue,
    input  logic        [   POS_W-1:0] i_next_pos,
    input  logic                       i_issue_last,
    output logic        [   POS_W-1:0] o_pos,
    output logic        [SAMPLE_W-1:0] o_ent_limit,
    output logic        [   LEN_W-1:0] o_k,
    output logic        [   LEN_W-1:0] o_n_symbols,
    output logic signed [OFFSET_W-1:0] o_offset,
    output logic        [2*WORD_W-1:0] o_ring,

    // symbol output and gardner history
    input  logic                     i_out_valid,
    input  logic   [      LEN_W-1:0] i_out_k,
    input  logic                     i_out_last,
    input  entry_t                   i_out_symbol,
    output entry_t                   o_prev,
    output logic                     o_out_ok,
    output logic   [WORD_ADDR_W-1:0] o_push_addr,
    output logic   [     WORD_W-1:0] o_word,
    input  logic                     i_word_done,

    // loop filter and offset sum
    input  logic                      i_loop_valid,
    input  logic                      i_loop_last,
    input  logic signed [    V_W-1:0] i_v,
    input  logic signed [INTEG_W-1:0] i_integ,
    output logic signed [    V_W-1:0] o_v,
    output logic signed [INTEG_W-1:0] o_integ,
    input  logic                      i_acc_valid,
    input  logic signed [  ACC_W-1:0] i_acc,
    output logic signed [  ACC_W-1:0] o_acc,

    // sample and link reads
    output logic                   o_rd_want,
    output logic                   o_rd_link,
    output logic                   o_rd_slot,
    output logic [WORD_ADDR_W-1:0] o_rd_addr,
    input  logic                   i_rd_take,
    input  logic                   i_rsp_word,
    input  logic                   i_rsp_link,
    input  logic                   i_rsp_slot,
    input  logic [     WORD_W-1:0] i_rsp_data,
    input  logic [     PAGE_W-1:0] i_rsp_next,
    input  logic                   i_rsp_sbe,
    input  logic                   i_rsp_dbe,

    // symbol pages
    output logic              o_page_want,
    output logic              o_page_first,
    output logic [PAGE_W-1:0] o_page_tail,
    input  logic              i_page_gnt,
    input  logic [PAGE_W-1:0] i_page,

    // sample page release
    output logic              o_free_want,
    output logic [PAGE_W-1:0] o_free_page,
    output logic [PAGE_W-1:0] o_free_tail,
    input  logic              i_free_take,

    // result
    output logic    o_rsp_want,
    output tr_rsp_t o_rsp,
    input  logic    i_rsp_take,

    output logic o_tmr_err
);

  typedef enum logic [2:0] {
    LANE_IDLE   = 3'd0,
    LANE_START  = 3'd1,
    LANE_RUN    = 3'd2,
    LANE_FINISH = 3'd3,
    LANE_REPORT = 3'd4
  } lane_state_e;

  typedef struct packed {
    lane_state_e                state;
    logic [JOB_W-1:0]           job;
    logic                       gen;
    logic [LEN_W-1:0]           n_symbols;
    logic [SAMPLE_W-1:0]        ent_limit;
    logic signed [OFFSET_W-1:0] offset;
    logic [LEN_W-1:0]           k;
    logic [POS_W-1:0]           pos;
    logic signed [V_W-1:0]      v;
    logic signed [INTEG_W-1:0]  integ;
    logic signed [ACC_W-1:0]    acc;
    entry_t                     prev;
    logic                       sym_ok;
    logic [WIDX_W-1:0]          wbase;
    logic [WIDX_W-1:0]          wreq;
    logic [1:0]                 wvalid;
    logic [1:0]                 wpend;
    logic [2:0][PAGE_W-1:0]     pq;
    logic [1:0]                 pq_n;
    logic [PIDX_W-1:0]          page_base;
    logic                       link_pend;
    logic                       free_pend;
    logic [PAGE_W-1:0]          free_page;
    logic [PAGE_W-1:0]          free_tail;
    logic [PAGE_W-1:0]          link_page;
    logic [PAGE_W-1:0]          chain_tail;
    logic [OWORD_W-1:0]         out_word;
    logic [PIDX_W-1:0]          alloc_idx;
    logic [1:0][PAGE_W-1:0]     opg;
    logic [1:0]                 opg_valid;
    logic [PAGE_W-1:0]          out_head;
    logic [PAGE_W-1:0]          out_tail;
    logic [2:0]                 in_fifo;
    logic                       tail_done;
    logic                       sbe;
    logic                       dbe;
    logic                       link_dbe;
  } lane_t;

  lane_t lane_nxt, lane_r;

  tnd_tmr_reg #(
      .WIDTH($bits(lane_t))
  ) u_lane_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (lane_nxt),
      .o_q    (lane_r),
      .o_err  (o_tmr_err)
  );

  // sample and output word storage
  logic        [    2*WORD_W-1:0]                ring_r;
  logic        [WORD_ENTRIES-1:0][2*ENTRY_W-1:0] out_buf_r;

  // derived sizes
  logic        [      WIDX_W-1:0]                n_words;
  logic        [      PIDX_W-1:0]                n_pages;
  logic        [      PIDX_W-1:0]                n_out_pages;
  logic        [    SAMPLE_W-1:0]                n_int;
  logic signed [        WIDX_W:0]                word_lo;
  logic signed [        WIDX_W:0]                word_hi;
  logic                                          lo_ok;
  logic                                          hi_ok;
  logic                                          retire;
  logic                                          page_cross;
  logic                                          cross_real;
  logic                                          rel;
  logic                                          want_word;
  logic                                          want_link;
  logic        [             1:0]                pq_last;
  logic                                          drain_pop;

  assign n_words     = WIDX_W'((lane_r.ent_limit + SAMPLE_W'(WORD_ENTRIES - 1)) >> 5);
  assign n_pages     = PIDX_W'((lane_r.ent_limit + SAMPLE_W'(PAGE_ENTRIES - 1)) >> 6);
  assign n_out_pages = PIDX_W'(({1'b0, lane_r.n_symbols} + (LEN_W + 1)'(PAGE_ENTRIES - 1)) >> 6);
  assign n_int       = lane_r.pos[POS_W-1:FRAC_W];

  function automatic logic word_ready(input logic signed [WIDX_W:0] word,
                                      input logic [WIDX_W-1:0] wbase, input logic [1:0] wvalid,
                                      input logic [WIDX_W-1:0] words);
    logic [WIDX_W-1:0] w;
    w = word[WIDX_W-1:0];
    if (word < 0) return 1'b1;
    if (w >= words) return 1'b1;
    if ((w == wbase) || (w == wbase + 1'b1)) return wvalid[w[0]];
    return 1'b0;
  endfunction

  // window words of the next symbol
  always_comb begin
    word_lo = (WIDX_W + 1)'((signed'({1'b0, n_int}) - (SAMPLE_W + 1)'(2)) >>> 5);
    word_hi = (WIDX_W + 1)'(({1'b0, n_int} + (SAMPLE_W + 1)'(2)) >> 5);
    lo_ok = word_ready(word_lo, lane_r.wbase, lane_r.wvalid, n_words);
    hi_ok = word_ready(word_hi, lane_r.wbase, lane_r.wvalid, n_words);
    cross_real = lane_r.wbase[0] && (PIDX_W'(lane_r.wbase >> 1) < n_pages);
    retire     = (lane_r.state == LANE_RUN) && (word_lo > signed'({1'b0, lane_r.wbase}))
              && !(cross_real && lane_r.free_pend);
    page_cross = retire && lane_r.wbase[0];
  end

  // read wishes, words first
  always_comb begin
    rel = lane_r.wreq[1] ^ lane_r.wbase[1];
    pq_last = lane_r.pq_n - 2'd1;
    want_word = (lane_r.state == LANE_RUN) && (lane_r.wreq < lane_r.wbase + WIDX_W'(2))
             && (lane_r.wreq < n_words) && (lane_r.pq_n > 2'(rel))
             && !lane_r.wpend[lane_r.wreq[0]] && !lane_r.wvalid[lane_r.wreq[0]];
    want_link = ((lane_r.state == LANE_RUN) || (lane_r.state == LANE_FINISH))
             && !lane_r.link_pend && (lane_r.pq_n != 2'd0) && (lane_r.pq_n != 2'd3)
             && (lane_r.page_base + PIDX_W'(lane_r.pq_n) < n_pages);
  end

  assign o_rd_want = want_word || want_link;
  assign o_rd_link = !want_word;
  assign o_rd_slot = lane_r.wreq[0];
  assign o_rd_addr = want_word ? {lane_r.pq[rel], lane_r.wreq[0]}
                               : WORD_ADDR_W'(lane_r.pq[pq_last]);

  // pages left at the end are released once no word read is in flight
  assign drain_pop = (lane_r.state == LANE_FINISH) && (lane_r.wpend == '0) && !lane_r.free_pend
                  && (lane_r.pq_n != 2'd0) && (lane_r.page_base < n_pages)
                  && ((lane_r.pq_n >= 2'd2) || (lane_r.page_base + 1'b1 == n_pages));

  // output word position
  logic [          4:0] out_entry;
  logic [2*ENTRY_W-1:0] out_bits;
  logic                 out_complete;
  logic                 out_page_slot;

  assign out_entry     = i_out_k[4:0];
  assign out_complete  = i_out_valid && ((out_entry == 5'd31) || i_out_last);
  assign out_page_slot = lane_r.out_word[1];

  // next state
  always_comb begin
    lane_nxt = lane_r;

    // symbol issue
    if (i_issue) begin
      lane_nxt.pos = i_next_pos;
      lane_nxt.k   = lane_r.k + 1'b1;
      if (i_issue_last) lane_nxt.state = LANE_FINISH;
    end
    if (i_acc_valid) lane_nxt.acc = i_acc;

    // a word below the window of the next symbol is retired
    if (retire) begin
      lane_nxt.wvalid[lane_r.wbase[0]] = 1'b0;
      lane_nxt.wbase = lane_r.wbase + 1'b1;
    end
    if (page_cross) lane_nxt.page_base = lane_r.page_base + 1'b1;

    // page release, one at a time
    // the last page read goes out as a chain to the capture tail, because a
    // plan length above n_symbols leaves further pages behind it
    if (i_free_take) lane_nxt.free_pend = 1'b0;
    if ((page_cross && cross_real) || drain_pop) begin
      lane_nxt.free_pend = 1'b1;
      lane_nxt.free_page = lane_r.pq[0];
      lane_nxt.free_tail = (lane_r.page_base + 1'b1 == n_pages) ? lane_r.chain_tail : lane_r.pq[0];
      lane_nxt.pq[0]     = lane_r.pq[1];
      lane_nxt.pq[1]     = lane_r.pq[2];
      lane_nxt.pq_n      = lane_r.pq_n - 1'b1;
    end
    if (drain_pop) lane_nxt.page_base = lane_r.page_base + 1'b1;

    // read requests
    if (i_rd_take) begin
      if (want_word) begin
        lane_nxt.wpend[lane_r.wreq[0]] = 1'b1;
        lane_nxt.wreq = lane_r.wreq + 1'b1;
      end else begin
        lane_nxt.link_pend = 1'b1;
        lane_nxt.link_page = lane_r.pq[pq_last];
      end
    end

    // read responses
    if (i_rsp_word) begin
      lane_nxt.wpend[i_rsp_slot]  = 1'b0;
      lane_nxt.wvalid[i_rsp_slot] = 1'b1;
    end
    if (i_rsp_link) begin
      lane_nxt.link_pend = 1'b0;
      if (i_rsp_dbe) begin
        // a broken link ends the chain at the pages already known
        lane_nxt.ent_limit  = SAMPLE_W'(lane_r.page_base + PIDX_W'(lane_r.pq_n)) << 6;
        lane_nxt.chain_tail = lane_r.link_page;
        lane_nxt.link_dbe   = 1'b1;
      end else begin
        lane_nxt.pq[lane_nxt.pq_n] = i_rsp_next;
        lane_nxt.pq_n = lane_nxt.pq_n + 1'b1;
      end
    end
    if (i_rsp_word || i_rsp_link) begin
      lane_nxt.sbe = lane_nxt.sbe || i_rsp_sbe;
      lane_nxt.dbe = lane_nxt.dbe || i_rsp_dbe;
    end

    // symbol pages
    if (i_page_gnt) begin
      lane_nxt.opg[lane_r.alloc_idx[0]]       = i_page;
      lane_nxt.opg_valid[lane_r.alloc_idx[0]] = 1'b1;
      if (lane_r.alloc_idx == '0) lane_nxt.out_head = i_page;
      lane_nxt.out_tail  = i_page;
      lane_nxt.alloc_idx = lane_r.alloc_idx + 1'b1;
    end

    // symbol output
    if (i_out_valid) lane_nxt.prev = i_out_symbol;
    if (out_complete) begin
      lane_nxt.out_word = lane_r.out_word + 1'b1;
      if (lane_r.out_word[0] || i_out_last) lane_nxt.opg_valid[out_page_slot] = 1'b0;
    end
    lane_nxt.in_fifo = lane_r.in_fifo + 3'(out_complete) - 3'(i_word_done);

    // loop filter
    if (i_loop_valid) begin
      lane_nxt.v     = i_v;
      lane_nxt.integ = i_integ;
      if (i_loop_last) lane_nxt.tail_done = 1'b1;
    end

    // bias arrives six cycles after the start
    if (i_bias_valid) begin
      lane_nxt.pos   = i_first_pos;
      lane_nxt.acc   = i_acc_init;
      lane_nxt.dbe   = lane_r.dbe || i_bias_dbe;
      lane_nxt.state = (lane_r.n_symbols == '0) ? LANE_FINISH : LANE_RUN;
      if (lane_r.n_symbols == '0) lane_nxt.tail_done = 1'b1;
    end

    // all symbols written and all sample pages released
    if ((lane_r.state == LANE_FINISH) && lane_r.tail_done && (lane_r.in_fifo == '0)
        && !lane_r.free_pend && (lane_r.page_base >= n_pages) && !lane_r.link_pend
        && (lane_r.wpend == '0)) begin
      lane_nxt.state = LANE_REPORT;
    end
    if (i_rsp_take) lane_nxt.state = LANE_IDLE;

    // job start
    if (i_start) begin
      lane_nxt            = '0;
      lane_nxt.state      = LANE_START;
      lane_nxt.job        = i_job.job;
      lane_nxt.gen        = i_job.gen;
      lane_nxt.n_symbols  = i_job.n_symbols;
      lane_nxt.ent_limit  = (SAMPLE_W'(i_job.n_symbols) << 1) + SAMPLE_W'(2 * WINDOW_HALF);
      lane_nxt.offset     = i_job.offset;
      lane_nxt.pq[0]      = i_job.head;
      lane_nxt.chain_tail = i_job.tail;
      lane_nxt.pq_n       = 2'd1;
    end

    // issue readiness for the next slot of this lane
    lane_nxt.sym_ok = (lane_r.state == LANE_RUN) && lo_ok && hi_ok && !i_issue;
  end

  // sample ring and symbol assembly
  // entries past a burst's last symbol are zeroed where the word is queued, so
  // the word is never cleared here
  always_ff @(posedge i_clk) begin
    if (i_rsp_word && i_rsp_slot) ring_r[WORD_W+:WORD_W] <= i_rsp_data;
    if (i_rsp_word && !i_rsp_slot) ring_r[0+:WORD_W] <= i_rsp_data;
    for (int e = 0; e < WORD_ENTRIES; e++) begin
      if (i_out_valid && (out_entry == 5'(e))) out_buf_r[e] <= out_bits;
    end
  end

  // i in the low byte of an entry
  assign out_bits = {i_out_symbol.q, i_out_symbol.i};
  assign o_word = out_buf_r;

  assign o_push_addr = {lane_r.opg[out_page_slot], lane_r.out_word[0]};
  assign o_out_ok = lane_r.opg_valid[out_page_slot];

  assign o_idle = (lane_r.state == LANE_IDLE);
  assign o_run = (lane_r.state == LANE_RUN);
  assign o_sym_ok = lane_r.sym_ok;
  assign o_pos = lane_r.pos;
  assign o_ent_limit = lane_r.ent_limit;
  assign o_k = lane_r.k;
  assign o_n_symbols = lane_r.n_symbols;
  assign o_offset = lane_r.offset;
  assign o_ring = ring_r;
  assign o_prev = lane_r.prev;
  assign o_v = lane_r.v;
  assign o_integ = lane_r.integ;
  assign o_acc = lane_r.acc;

  assign o_page_want  = ((lane_r.state == LANE_RUN) || (lane_r.state == LANE_FINISH))
                     && (lane_r.alloc_idx < n_out_pages)
                     && (lane_r.alloc_idx <= PIDX_W'(lane_r.out_word >> 1) + 1'b1);
  assign o_page_first = (lane_r.alloc_idx == '0);
  assign o_page_tail = lane_r.out_tail;

  assign o_free_want = lane_r.free_pend;
  assign o_free_page = lane_r.free_page;
  assign o_free_tail = lane_r.free_tail;

  assign o_rsp_want = (lane_r.state == LANE_REPORT);
  assign o_rsp.valid = 1'b1;
  assign o_rsp.job = lane_r.job;
  assign o_rsp.gen = lane_r.gen;
  assign o_rsp.head = lane_r.out_head;
  assign o_rsp.tail = lane_r.out_tail;
  assign o_rsp.ctrl = lane_r.link_dbe;
  assign o_rsp.timing_offset = '0;
  assign o_rsp.sbe = lane_r.sbe;
  assign o_rsp.dbe = lane_r.dbe;

`ifndef SYNTHESIS
  a_issue_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue |-> (lane_r.state == LANE_RUN) && lane_r.sym_ok);
  a_issue_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue |-> (i_issue_last == (lane_r.k + 1'b1 == lane_r.n_symbols)));
  a_bias_before_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bias_valid |-> (lane_r.state == LANE_START) && (lane_r.k == '0));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (lane_r.state == LANE_IDLE));
  a_take_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_take |-> o_rd_want);
  a_word_rsp_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_word |-> lane_r.wpend[i_rsp_slot]);
  a_link_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_link |-> lane_r.link_pend);
  a_out_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_complete |-> lane_r.opg_valid[out_page_slot]);
  a_out_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_complete |-> (i_out_k[LEN_W-1:5] == lane_r.out_word));
  a_free_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_take |-> lane_r.free_pend);
  a_free_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lane_r.free_pend && (lane_r.pq_n != 2'd0) |-> (lane_r.free_page != lane_r.pq[0]));
  a_pop_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !((page_cross && cross_real) && drain_pop));
  a_pq_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (lane_r.pq_n != 2'd3) || !(i_rsp_link && !i_rsp_dbe) || (page_cross && cross_real) || drain_pop);
  a_fifo_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_word_done |-> (lane_r.in_fifo != '0));
  a_gnt_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_page_gnt |-> o_page_want);
`endif

endmodule
