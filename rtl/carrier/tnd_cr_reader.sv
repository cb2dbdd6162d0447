module tnd_cr_reader
  import tnd_pkg::*;
  import tnd_cr_pkg::*;
#(
    parameter int CREDITS    = 4,
    parameter int TAG_DEPTH  = 8,
    parameter int LINK_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_start,
    input logic [PAGE_W-1:0] i_head,
    input logic [       3:0] i_n_pilots,
    input logic [       7:0] i_remainder,

    output buf_rd_req_t o_rd,
    input  logic        i_rd_ready,
    input  buf_rd_rsp_t i_rd,
    output chain_free_t o_page_free,

    output chain_word_t o_word,
    output logic        o_word_valid,
    input  logic        i_word_pop,

    output logic o_done,
    output logic o_sbe,
    output logic o_dbe,
    output logic o_link_dbe,
    output logic o_tmr_err
);

  localparam int PAGE_IDX_W = 7;
  localparam int WORD_DATA_W = $bits(chain_word_t) - 2 * ENTRY_IDX_W;

  typedef enum logic [2:0] {
    RD_IDLE = 3'd0,
    RD_SEG  = 3'd1,
    RD_LINK = 3'd2,
    RD_WAIT = 3'd3,
    RD_FREE = 3'd4,
    RD_DONE = 3'd5
  } rd_state_e;

  typedef struct packed {
    logic [PAGE_W-1:0]     page;
    logic [PAGE_IDX_W-1:0] index;
  } cursor_t;

  typedef struct packed {
    rd_state_e             state;
    logic [SEG_W-1:0]      seg;
    logic [3:0]            n_pilots;
    logic [7:0]            remainder;
    logic [WORD_IDX_W-1:0] word;
    cursor_t               ref_cursor;
    cursor_t               data_cursor;
    logic [2:0]            credits;
    logic                  sbe;
    logic                  dbe;
    logic                  link_dbe;
  } rd_ctrl_t;

  typedef struct packed {
    logic                   link;
    logic                   data_cursor;
    logic [ENTRY_IDX_W-1:0] first;
    logic [ENTRY_IDX_W-1:0] last;
  } tag_t;

  rd_ctrl_t                               ctrl_nxt;
  rd_ctrl_t                               ctrl_r;
  logic                                   ctrl_err;

  seg_e                                   kind;
  logic        [               POS_W-1:0] first_pos;
  logic        [               POS_W-1:0] last_pos;
  logic                                   use_data;
  cursor_t                                cursor;
  logic                                   need_link;
  logic                                   last_word;
  logic                                   last_seg;

  tag_t                                   tag_in;
  tag_t                                   tag_out;
  logic                                   tag_push;
  logic                                   tag_empty;
  logic                                   tag_full;
  logic        [ $clog2(TAG_DEPTH+1)-1:0] tag_count;
  logic                                   tag_err;

  logic                                   word_push;
  logic                                   word_empty;
  logic                                   word_full;
  logic        [   $clog2(CREDITS+1)-1:0] word_count;
  logic                                   word_err;
  logic                                   range_empty;
  logic                                   range_full;
  logic        [   $clog2(CREDITS+1)-1:0] range_count;
  logic                                   range_err;

  // links already read by the cursor ahead, kept for the one behind
  logic                                   other_ahead;
  logic                                   link_known;
  logic                                   link_take;
  logic                                   link_push;
  logic        [              PAGE_W-1:0] link_page;
  logic                                   link_empty;
  logic                                   link_full;
  logic        [$clog2(LINK_DEPTH+1)-1:0] link_count;
  logic                                   link_err;

  chain_free_t                            free_nxt;
  chain_free_t                            free_r;

  // segment and word under request
  assign kind = seg_kind(ctrl_r.seg, ctrl_r.n_pilots);
  assign first_pos = seg_start(ctrl_r.seg, ctrl_r.n_pilots);
  assign last_pos = first_pos + POS_W'(seg_length(
      ctrl_r.seg, ctrl_r.n_pilots, ctrl_r.remainder
  )) - 1'b1;
  assign use_data = (kind == SEG_DATA);
  assign cursor = use_data ? ctrl_r.data_cursor : ctrl_r.ref_cursor;
  assign need_link = cursor.index < PAGE_IDX_W'(ctrl_r.word >> 1);
  assign other_ahead = use_data ? (ctrl_r.ref_cursor.index > cursor.index)
                                : (ctrl_r.data_cursor.index > cursor.index);
  assign last_word = (ctrl_r.word == last_pos[POS_W-1:ENTRY_IDX_W]);
  assign last_seg = (ctrl_r.seg + 1'b1 == seg_count(ctrl_r.n_pilots, ctrl_r.remainder));

  // a link the other cursor has passed is taken from the link queue once every read
  // of this burst has returned, so no page is freed under a read still in flight
  assign link_known = need_link && other_ahead && !ctrl_r.link_dbe;
  assign link_take = (ctrl_r.state == RD_SEG) && link_known && tag_empty;

  always_comb begin
    o_rd = '0;
    o_rd.valid = (ctrl_r.state == RD_SEG) && !link_known
               && (need_link ? !ctrl_r.link_dbe : (ctrl_r.credits < 3'(CREDITS))) && !tag_full;
    o_rd.link = need_link;
    o_rd.addr = need_link ? WORD_ADDR_W'(cursor.page) : {cursor.page, ctrl_r.word[0]};
  end

  always_comb begin
    tag_in.link = need_link;
    tag_in.data_cursor = use_data;
    tag_in.first       = (ctrl_r.word == first_pos[POS_W-1:ENTRY_IDX_W]) ? first_pos[ENTRY_IDX_W-1:0] : '0;
    tag_in.last = last_word ? last_pos[ENTRY_IDX_W-1:0] : '1;
  end

  assign tag_push = o_rd.valid && i_rd_ready;

  tnd_tmr_fifo #(
      .WIDTH($bits(tag_t)),
      .DEPTH(TAG_DEPTH)
  ) u_tags (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (1'b0),
      .i_push   (tag_push),
      .i_data   (tag_in),
      .i_pop    (i_rd.valid),
      .o_data   (tag_out),
      .o_empty  (tag_empty),
      .o_full   (tag_full),
      .o_count  (tag_count),
      .o_tmr_err(tag_err)
  );

  // returned words wait for the issue stage, their entry range in three copies
  assign word_push = i_rd.valid && !tag_out.link;

  tnd_fifo #(
      .WIDTH(WORD_DATA_W),
      .DEPTH(CREDITS)
  ) u_words (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (word_push),
      .i_data   (i_rd.data),
      .i_pop    (i_word_pop),
      .o_data   (o_word.data),
      .o_empty  (word_empty),
      .o_full   (word_full),
      .o_count  (word_count),
      .o_tmr_err(word_err)
  );

  tnd_tmr_fifo #(
      .WIDTH(2 * ENTRY_IDX_W),
      .DEPTH(CREDITS)
  ) u_ranges (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (1'b0),
      .i_push   (word_push),
      .i_data   ({tag_out.first, tag_out.last}),
      .i_pop    (i_word_pop),
      .o_data   ({o_word.first, o_word.last}),
      .o_empty  (range_empty),
      .o_full   (range_full),
      .o_count  (range_count),
      .o_tmr_err(range_err)
  );

  assign o_word_valid = !word_empty;

  // a link read by the cursor ahead goes into the queue when the other cursor has yet
  // to pass it
  assign link_push = i_rd.valid && tag_out.link && !i_rd.dbe && !ctrl_r.link_dbe
                   && (tag_out.data_cursor ? (ctrl_r.ref_cursor.index <= ctrl_r.data_cursor.index)
                                           : (ctrl_r.data_cursor.index <= ctrl_r.ref_cursor.index));

  tnd_tmr_fifo #(
      .WIDTH(PAGE_W),
      .DEPTH(LINK_DEPTH)
  ) u_links (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (i_start),
      .i_push   (link_push),
      .i_data   (i_rd.next),
      .i_pop    (link_take),
      .o_data   (link_page),
      .o_empty  (link_empty),
      .o_full   (link_full),
      .o_count  (link_count),
      .o_tmr_err(link_err)
  );

  always_comb begin
    cursor_t moved;
    logic [PAGE_IDX_W-1:0] other_index;
    ctrl_nxt         = ctrl_r;
    free_nxt         = '0;
    moved            = tag_out.data_cursor ? ctrl_r.data_cursor : ctrl_r.ref_cursor;
    other_index      = tag_out.data_cursor ? ctrl_r.ref_cursor.index : ctrl_r.data_cursor.index;

    // credits count words requested and not yet taken by the issue stage
    ctrl_nxt.credits = ctrl_r.credits + 3'(tag_push && !need_link) - 3'(i_word_pop);

    case (ctrl_r.state)
      RD_IDLE, RD_DONE: begin
        if (i_start) begin
          ctrl_nxt.state       = RD_SEG;
          ctrl_nxt.seg         = '0;
          ctrl_nxt.n_pilots    = i_n_pilots;
          ctrl_nxt.remainder   = i_remainder;
          ctrl_nxt.word        = '0;
          ctrl_nxt.ref_cursor  = '{page: i_head, index: '0};
          ctrl_nxt.data_cursor = '{page: i_head, index: '0};
          ctrl_nxt.sbe         = 1'b0;
          ctrl_nxt.dbe         = 1'b0;
          ctrl_nxt.link_dbe    = 1'b0;
        end
      end

      RD_SEG: begin
        // after a broken link no link is read again, so the error is read and counted once;
        // a cursor that needs a link stays on its page and only steps its index
        if (need_link && ctrl_r.link_dbe) begin
          if (use_data) ctrl_nxt.data_cursor.index = ctrl_r.data_cursor.index + 1'b1;
          else ctrl_nxt.ref_cursor.index = ctrl_r.ref_cursor.index + 1'b1;
        end else if (link_take) begin
          // the page left behind is freed, since the other cursor is past it
          free_nxt.valid = 1'b1;
          free_nxt.head  = cursor.page;
          free_nxt.tail  = cursor.page;
          if (use_data) ctrl_nxt.data_cursor = '{page: link_page, index: cursor.index + 1'b1};
          else ctrl_nxt.ref_cursor = '{page: link_page, index: cursor.index + 1'b1};
        end else if (tag_push) begin
          if (need_link) begin
            ctrl_nxt.state = RD_LINK;
          end else if (!last_word) begin
            ctrl_nxt.word = ctrl_r.word + 1'b1;
          end else if (last_seg) begin
            ctrl_nxt.state = RD_WAIT;
          end else begin
            ctrl_nxt.seg  = ctrl_r.seg + 1'b1;
            ctrl_nxt.word = seg_start(ctrl_r.seg + 1'b1, ctrl_r.n_pilots) [POS_W-1:ENTRY_IDX_W];
          end
        end
      end

      RD_WAIT: begin
        if (tag_empty) ctrl_nxt.state = RD_FREE;
      end

      RD_FREE: begin
        // the rear cursor's page up to the front cursor's page, as one chain
        free_nxt.valid = !ctrl_r.link_dbe;
        if (ctrl_r.ref_cursor.index < ctrl_r.data_cursor.index) begin
          free_nxt.head = ctrl_r.ref_cursor.page;
          free_nxt.tail = ctrl_r.data_cursor.page;
        end else begin
          free_nxt.head = ctrl_r.data_cursor.page;
          free_nxt.tail = ctrl_r.ref_cursor.page;
        end
        ctrl_nxt.state = RD_DONE;
      end

      default: begin
      end
    endcase

    // responses: a link moves its cursor and may free the page it leaves
    // a broken link leaves the cursor on its page and stops every later release of the
    // burst, so the pages past it stay owned rather than a wrong page being freed
    if (i_rd.valid) begin
      if (tag_out.link) begin
        if ((other_index > moved.index) && !ctrl_r.link_dbe && !i_rd.dbe) begin
          free_nxt.valid = 1'b1;
          free_nxt.head  = moved.page;
          free_nxt.tail  = moved.page;
        end
        if (!i_rd.dbe) moved.page = i_rd.next;
        moved.index       = moved.index + 1'b1;
        ctrl_nxt.dbe      = ctrl_r.dbe || i_rd.dbe;
        ctrl_nxt.link_dbe = ctrl_r.link_dbe || i_rd.dbe;
        if (tag_out.data_cursor) begin
          ctrl_nxt.data_cursor = moved;
        end else begin
          ctrl_nxt.ref_cursor = moved;
        end
        if (ctrl_r.state == RD_LINK) ctrl_nxt.state = RD_SEG;
      end else begin
        ctrl_nxt.sbe = ctrl_r.sbe || i_rd.sbe;
        ctrl_nxt.dbe = ctrl_r.dbe || i_rd.dbe;
      end
    end
  end

  tnd_tmr_reg #(
      .WIDTH($bits(rd_ctrl_t))
  ) u_ctrl_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (ctrl_nxt),
      .o_q    (ctrl_r),
      .o_err  (ctrl_err)
  );

  // release pulses leave from a register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '0;
    end else begin
      free_r <= free_nxt;
    end
  end

  assign o_page_free = free_r;
  assign o_done      = (ctrl_r.state == RD_DONE);
  assign o_sbe       = ctrl_r.sbe;
  assign o_dbe       = ctrl_r.dbe;
  assign o_link_dbe  = ctrl_r.link_dbe;
  assign o_tmr_err   = ctrl_err || tag_err || word_err || range_err || link_err;

  logic unused_counts;
  assign unused_counts = ^{word_count, word_full, tag_count, range_empty, range_full, range_count,
                           link_count};

`ifndef SYNTHESIS
  a_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd.valid && !i_rd_ready |=> o_rd.valid && $stable(
      o_rd
  ));
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd.valid |-> !tag_empty);
  a_words_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_push |-> !word_full);
  a_ranges_follow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) range_count == word_count);
  a_link_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_push |-> !link_full);
  a_link_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_known |-> !link_empty);
  a_link_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd.valid && o_rd.link |-> !other_ahead);
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctrl_r.credits <= 3'(CREDITS));
  a_one_broken_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctrl_r.link_dbe |-> !(o_rd.valid && o_rd.link));
  a_broken_link_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctrl_r.link_dbe |-> ctrl_r.dbe);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> (ctrl_r.state == RD_IDLE) || (ctrl_r.state == RD_DONE));
`endif

endmodule
