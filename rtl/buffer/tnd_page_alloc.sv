module tnd_page_alloc
  import tnd_pkg::*;
  import tnd_buffer_pkg::*;
#(
    parameter int LWR_DEPTH = 8,
    parameter int FREE_DEPTH = 8,
    parameter int FE_FREE_DEPTH = N_CARRIERS,
    // these two shadow the package sizes so that a proof can shrink them
    /* verilator lint_off VARHIDDEN */
    parameter int N_PAGES = tnd_pkg::N_PAGES,
    parameter int PREFETCH_DEPTH = tnd_pkg::PREFETCH_DEPTH
    /* verilator lint_on VARHIDDEN */
) (
    input logic i_clk,
    input logic i_rst_n,

    // allocation, granted in the cycle of the request
    input  logic              i_fe_page_req,
    output logic              o_fe_page_gnt,
    output logic [PAGE_W-1:0] o_fe_page,
    input  logic              i_tr_page_req,
    output logic              o_tr_page_gnt,
    output logic [PAGE_W-1:0] o_tr_page,

    // queued link writes and frees
    input link_wr_t    i_fe_link_wr,
    input link_wr_t    i_tr_link_wr,
    input chain_free_t i_fe_chain_free,
    input chain_free_t i_tr_page_free,
    input chain_free_t i_cr_page_free,
    input chain_free_t i_job_chain_free,

    // link reads of the buffer clients
    input  logic [N_RD_CLIENTS-1:0]             i_lrd_req,
    input  logic [N_RD_CLIENTS-1:0][PAGE_W-1:0] i_lrd_page,
    output logic [N_RD_CLIENTS-1:0]             o_lrd_gnt,
    output logic [N_RD_CLIENTS-1:0]             o_lrd_valid,
    output logic [      PAGE_W-1:0]             o_lrd_next,
    output logic                                o_lrd_sbe,
    output logic                                o_lrd_dbe,

    // buffer words are cleared up to this page
    input logic [PAGE_W-1:0] i_clear_page,
    input logic              i_clear_done,

    // scrub visit of one link word
    input  scrub_req_t i_scrub,
    output logic       o_scrub_done,

    // reclaim walk, run once the rest of the unit is idle
    input logic i_reclaim_req,
    input logic i_unit_idle,

    output logic      o_tr_link_idle,
    output prot_cnt_t o_prot,
    output logic      o_init_done
);

  localparam int N_FREE = 4;
  localparam int URGENT = PREFETCH_DEPTH / 2;
  localparam int PF_CNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int N_TMR = 8;
  localparam int IDLE_W = 6;
  localparam logic [PAGE_W-1:0] POISON_PAGE = '1;

  if (N_PAGES >= 2 ** PAGE_W) begin : g_poison_check
    $error("POISON_PAGE must not be a page");
  end

  typedef enum logic [3:0] {
    OP_NONE,
    OP_INIT,
    OP_LWR_FE,
    OP_LWR_TR,
    OP_SPLICE,
    OP_REFILL,
    OP_CLIENT,
    OP_SCRUB_RD,
    OP_SCRUB_WB,
    OP_RECLAIM,
    OP_POISON
  } link_op_e;

  logic [ N_TMR-1:0] tmr_err;

  // initialization
  logic [PAGE_W-1:0] init_page_r;
  logic [PAGE_W-1:0] init_page_nxt;
  logic              build_done_r;
  logic              build_done_nxt;
  logic              init_done_r;
  logic              init_done_nxt;

  // free list
  logic [PAGE_W-1:0] fl_head_r;
  logic [PAGE_W-1:0] fl_head_nxt;
  logic [PAGE_W-1:0] fl_tail_r;
  logic [PAGE_W-1:0] fl_tail_nxt;
  logic              fl_empty_r;
  logic              fl_empty_nxt;
  logic              refill_busy_r;
  logic              refill_busy_nxt;
  logic              poison_pend_r;
  logic              poison_pend_nxt;
  logic [PAGE_W-1:0] poison_page_r;
  logic [PAGE_W-1:0] poison_page_nxt;

  // queue heads
  logic [PAGE_W-1:0] lwr_fe_page;
  logic [PAGE_W-1:0] lwr_fe_next;
  logic [PAGE_W-1:0] lwr_tr_page;
  logic [PAGE_W-1:0] lwr_tr_next;
  logic              lwr_fe_empty;
  logic              lwr_tr_empty;
  logic              lwr_turn_r;
  logic              lwr_turn_nxt;
  logic              free_any;
  logic [PAGE_W-1:0] splice_head;
  logic [PAGE_W-1:0] splice_tail;
  logic [PCNT_W-1:0] queue_sbe;
  logic [PCNT_W-1:0] queue_dbe;
  logic [PCNT_W-1:0] queue_fatal;
  logic              lwr_fe_poison;
  logic              lwr_tr_poison;
  logic              ram_poison;

  logic [       1:0] client_turn_r;
  logic [       1:0] client_turn_nxt;
  logic [       1:0] client_sel;
  logic              client_any;

  // scrub read, check and write-back
  typedef enum logic [1:0] {
    SCRUB_IDLE,
    SCRUB_CHECK,
    SCRUB_FIX
  } scrub_state_e;

  scrub_state_e                    scrub_state_r;
  scrub_state_e                    scrub_state_nxt;
  logic         [             1:0] scrub_state_q;
  logic                            scrub_cancel_r;
  logic                            scrub_cancel_nxt;
  logic         [      PAGE_W-1:0] scrub_page;
  logic                            scrub_hit;
  logic         [      PAGE_W-1:0] scrub_next_r;

  // prefetch
  logic                            pf_push;
  logic         [             1:0] pf_pop;
  logic         [      PAGE_W-1:0] pf_page0;
  logic         [      PAGE_W-1:0] pf_page1;
  logic                            pf_sbe0;
  logic                            pf_dbe0;
  logic                            pf_sbe1;
  logic                            pf_dbe1;
  logic         [    PF_CNT_W-1:0] pf_count;
  logic                            pf_discard;
  logic                            clear_ok0;
  logic                            clear_ok1;

  // reclaim walk
  logic                            reclaim_req_r;
  logic                            reclaim_req_nxt;
  logic         [      IDLE_W-1:0] idle_count_r;
  logic         [      IDLE_W-1:0] idle_count_nxt;
  logic                            idle;
  logic                            walk_start;
  logic                            walk_r;
  logic                            walk_nxt;
  logic         [      PAGE_W-1:0] walk_page_r;
  logic         [      PAGE_W-1:0] walk_page_nxt;
  logic                            walk_last_r;
  logic                            walk_last_nxt;
  logic                            append_valid_r;
  logic                            append_valid_nxt;
  logic         [      PAGE_W-1:0] append_page_r;
  logic         [      PAGE_W-1:0] append_page_nxt;
  logic                            append_held_r;
  logic                            append_held_nxt;
  logic                            append_done;
  logic                            walk_load;
  logic                            walk_held;

  // link ram
  link_op_e                        op;
  logic                            ram_en;
  logic                            ram_we;
  logic         [      PAGE_W-1:0] ram_addr;
  logic         [      PAGE_W-1:0] ram_wnext;
  logic         [PAGE_CHECK_W-1:0] ram_wcheck;
  logic         [      LINK_W-1:0] ram_rdata;
  logic         [      PAGE_W-1:0] rd_next;
  logic                            rd_sbe;
  logic                            rd_dbe;
  logic                            rd_poison;
  logic                            rd_link_dbe;
  logic                            lrd_new_r;

  logic                            lrd_pend_r;
  logic         [             1:0] lrd_client_r;
  logic         [N_RD_CLIENTS-1:0] lrd_valid_r;
  logic         [      PAGE_W-1:0] lrd_next_r;
  logic                            lrd_sbe_r;
  logic                            lrd_dbe_r;

  logic                            refill_ok;
  logic                            refill_urgent;

  // link write and free queues
  tnd_link_queues #(
      .LWR_DEPTH    (LWR_DEPTH),
      .FREE_DEPTH   (FREE_DEPTH),
      .FE_FREE_DEPTH(FE_FREE_DEPTH)
  ) u_link_queues (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (init_done_r),
      .i_fe_link_wr    (i_fe_link_wr),
      .i_tr_link_wr    (i_tr_link_wr),
      .i_fe_chain_free (i_fe_chain_free),
      .i_tr_page_free  (i_tr_page_free),
      .i_cr_page_free  (i_cr_page_free),
      .i_job_chain_free(i_job_chain_free),
      .o_lwr_fe_page   (lwr_fe_page),
      .o_lwr_fe_next   (lwr_fe_next),
      .o_lwr_fe_poison (lwr_fe_poison),
      .o_lwr_fe_empty  (lwr_fe_empty),
      .i_lwr_fe_take   (op == OP_LWR_FE),
      .o_lwr_tr_page   (lwr_tr_page),
      .o_lwr_tr_next   (lwr_tr_next),
      .o_lwr_tr_poison (lwr_tr_poison),
      .o_lwr_tr_empty  (lwr_tr_empty),
      .i_lwr_tr_take   (op == OP_LWR_TR),
      .o_free_any      (free_any),
      .o_splice_head   (splice_head),
      .o_splice_tail   (splice_tail),
      .i_splice        (op == OP_SPLICE),
      .o_sbe           (queue_sbe),
      .o_dbe           (queue_dbe),
      .o_fatal         (queue_fatal),
      .o_tmr_err       (tmr_err[0])
  );

  // round-robin pick of the link read clients
  function automatic logic [1:0] client_index(input logic [1:0] turn, input logic [1:0] k);
    logic [2:0] idx;
    idx = 3'(turn) + 3'(k);
    if (int'(idx) >= N_RD_CLIENTS) idx = idx - 3'(N_RD_CLIENTS);
    return idx[1:0];
  endfunction

  always_comb begin
    client_sel = client_turn_r;
    client_any = 1'b0;
    for (int k = N_RD_CLIENTS - 1; k >= 0; k--) begin
      if (i_lrd_req[client_index(client_turn_r, 2'(k))]) begin
        client_sel = client_index(client_turn_r, 2'(k));
        client_any = 1'b1;
      end
    end
  end

  // one link ram operation a cycle; link writes go first so that every
  // later refill or client read of that page sees them
  assign refill_ok     = build_done_r && !fl_empty_r && !refill_busy_r && !poison_pend_r
                         && !walk_r && (int'(pf_count) < PREFETCH_DEPTH);
  assign refill_urgent = refill_ok && (int'(pf_count) < URGENT);

  // the scrub write-back goes first to keep the arbitration off the path of
  // the scrub done flag
  always_comb begin
    if (!build_done_r) begin
      op = OP_INIT;
    end else if (scrub_state_r == SCRUB_FIX) begin
      op = OP_SCRUB_WB;
    end else if (poison_pend_r) begin
      op = OP_POISON;
    end else if (!lwr_fe_empty && (lwr_tr_empty || !lwr_turn_r)) begin
      op = OP_LWR_FE;
    end else if (!lwr_tr_empty) begin
      op = OP_LWR_TR;
    end else if (free_any) begin
      op = OP_SPLICE;
    end else if (refill_urgent) begin
      op = OP_REFILL;
    end else if (client_any) begin
      op = OP_CLIENT;
    end else if (append_valid_r && !append_held_r) begin
      op = OP_RECLAIM;
    end else if (refill_ok) begin
      op = OP_REFILL;
    end else if (i_scrub.valid && init_done_r && (scrub_state_r == SCRUB_IDLE) && !refill_busy_r) begin
      op = OP_SCRUB_RD;
    end else begin
      op = OP_NONE;
    end
  end

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wnext = '0;
    unique case (op)
      OP_INIT: begin
        ram_en    = 1'b1;
        ram_we    = 1'b1;
        ram_addr  = init_page_r;
        ram_wnext = init_page_r + 1'b1;
      end
      OP_LWR_FE: begin
        ram_en    = 1'b1;
        ram_we    = 1'b1;
        ram_addr  = lwr_fe_page;
        ram_wnext = lwr_fe_next;
      end
      OP_LWR_TR: begin
        ram_en    = 1'b1;
        ram_we    = 1'b1;
        ram_addr  = lwr_tr_page;
        ram_wnext = lwr_tr_next;
      end
      OP_SPLICE: begin
        // an empty list takes the chain as it is
        ram_en    = !fl_empty_r;
        ram_we    = 1'b1;
        ram_addr  = fl_tail_r;
        ram_wnext = splice_head;
      end
      OP_REFILL: begin
        ram_en   = (fl_head_r != fl_tail_r);
        ram_addr = fl_head_r;
      end
      OP_CLIENT: begin
        ram_en   = 1'b1;
        ram_addr = i_lrd_page[client_sel];
      end
      OP_SCRUB_RD: begin
        ram_en   = 1'b1;
        ram_addr = scrub_page;
      end
      OP_RECLAIM: begin
        ram_en    = !fl_empty_r;
        ram_we    = 1'b1;
        ram_addr  = fl_tail_r;
        ram_wnext = append_page_r;
      end
      OP_SCRUB_WB: begin
        ram_en    = !scrub_cancel_r;
        ram_we    = 1'b1;
        ram_addr  = scrub_page;
        ram_wnext = scrub_next_r;
      end
      OP_POISON: begin
        ram_en    = 1'b1;
        ram_we    = 1'b1;
        ram_addr  = poison_page_r;
        ram_wnext = POISON_PAGE;
      end
      default: begin
      end
    endcase

    if (ram_poison) ram_wnext = POISON_PAGE;
  end

  always_comb begin
    o_lrd_gnt = '0;
    o_lrd_gnt[client_sel] = (op == OP_CLIENT);
  end

  assign lwr_turn_nxt = (op == OP_LWR_FE) ? 1'b1 : (op == OP_LWR_TR) ? 1'b0 : lwr_turn_r;
  assign client_turn_nxt = (op == OP_CLIENT) ?
                           ((int'(client_sel) == N_RD_CLIENTS - 1) ? 2'd0 : client_sel + 1'b1) :
                           client_turn_r;

  tnd_secded_enc #(
      .DATA_W(PAGE_W)
  ) u_enc (
      .i_data (ram_wnext),
      .o_check(ram_wcheck)
  );

  // a link write whose next page was lost stores the unused page number
  // POISON_PAGE with valid check bits, so its reader sees a double error
  assign ram_poison = ((op == OP_LWR_FE) && lwr_fe_poison) || ((op == OP_LWR_TR) && lwr_tr_poison);

  tnd_spram #(
      .DEPTH(N_PAGES),
      .WIDTH(LINK_W),
      .MACRO("fakeram_512x8")
  ) u_link_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en && i_rst_n),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata({ram_wcheck, ram_wnext}),
      .o_rdata(ram_rdata)
  );

  tnd_secded_dec #(
      .DATA_W(PAGE_W)
  ) u_dec (
      .i_data (ram_rdata[PAGE_W-1:0]),
      .i_check(ram_rdata[LINK_W-1:PAGE_W]),
      .o_data (rd_next),
      .o_sbe  (rd_sbe),
      .o_dbe  (rd_dbe)
  );

  // a poisoned link was counted when its write left the queue, so its reader is
  // flagged without counting again. Inverted check bits cannot mark it, because
  // a double error in the data bits can give the same syndrome.
  assign rd_poison = !rd_dbe && (rd_next == POISON_PAGE);
  assign rd_link_dbe = rd_dbe || rd_poison;

  // a link write to the scrubbed page after its read wins over the
  // write-back, which would restore the old link. A word with a single error
  // always goes on to the write-back state, where the cancel drops the write.
  assign scrub_page = i_scrub.addr[PAGE_W-1:0];
  assign scrub_hit  = ((op == OP_POISON) && (poison_page_r == scrub_page))
                      || ((op == OP_LWR_FE) && (lwr_fe_page == scrub_page))
                      || ((op == OP_LWR_TR) && (lwr_tr_page == scrub_page))
                      || (((op == OP_SPLICE) || (op == OP_RECLAIM)) && !fl_empty_r
                          && (fl_tail_r == scrub_page));

  always_comb begin
    scrub_state_nxt  = scrub_state_r;
    scrub_cancel_nxt = scrub_cancel_r || scrub_hit;
    o_scrub_done     = 1'b0;
    case (scrub_state_r)
      SCRUB_IDLE: begin
        scrub_cancel_nxt = 1'b0;
        if (op == OP_SCRUB_RD) scrub_state_nxt = SCRUB_CHECK;
      end
      SCRUB_CHECK: begin
        if (rd_sbe || rd_dbe) begin
          scrub_state_nxt = SCRUB_FIX;
        end else begin
          scrub_state_nxt = SCRUB_IDLE;
          o_scrub_done    = 1'b1;
        end
      end
      default: begin
        scrub_state_nxt = SCRUB_IDLE;
        o_scrub_done    = 1'b1;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    // a broken link is written back as the poison page, so its reader sees the double error
    // without counting it again
    if (scrub_state_r == SCRUB_CHECK) scrub_next_r <= rd_dbe ? POISON_PAGE : rd_next;
  end

  tnd_tmr_reg #(
      .WIDTH(3)
  ) u_scrub_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({scrub_cancel_nxt, scrub_state_nxt}),
      .o_q    ({scrub_cancel_r, scrub_state_q}),
      .o_err  (tmr_err[5])
  );

  assign scrub_state_r = scrub_state_e'(scrub_state_q);

  // free list update
  always_comb begin
    fl_head_nxt     = fl_head_r;
    fl_tail_nxt     = fl_tail_r;
    fl_empty_nxt    = fl_empty_r;
    refill_busy_nxt = 1'b0;

    if (refill_busy_r) begin
      if (rd_link_dbe) fl_empty_nxt = 1'b1;
      else fl_head_nxt = rd_next;
    end

    if (op == OP_REFILL) begin
      if (fl_head_r == fl_tail_r) fl_empty_nxt = 1'b1;
      else refill_busy_nxt = 1'b1;
    end

    if (op == OP_SPLICE) begin
      fl_tail_nxt = splice_tail;
      if (fl_empty_r || (refill_busy_r && rd_link_dbe)) begin
        fl_head_nxt  = splice_head;
        fl_empty_nxt = 1'b0;
      end
    end

    if (op == OP_RECLAIM) begin
      fl_tail_nxt = append_page_r;
      if (fl_empty_r) begin
        fl_head_nxt  = append_page_r;
        fl_empty_nxt = 1'b0;
      end
    end

    // the walk starts a new list
    if (walk_start) fl_empty_nxt = 1'b1;
  end

  // a page that a refill takes is written with the poison link in the next free cycle,
  // ahead of every queued link write. Its owner's first link write comes at least three
  // cycles after the grant, so the poison always lands first, and a link write lost with
  // its keys leaves the poison rather than the page's old free-list successor
  assign poison_pend_nxt = (op == OP_REFILL) || (poison_pend_r && (op != OP_POISON));
  assign poison_page_nxt = (op == OP_REFILL) ? fl_head_r : poison_page_r;

  tnd_tmr_reg #(
      .WIDTH(1 + PAGE_W)
  ) u_poison_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({poison_pend_nxt, poison_page_nxt}),
      .o_q    ({poison_pend_r, poison_page_r}),
      .o_err  (tmr_err[7])
  );

  // reclaim walk
  // every fatal error may have lost pages. once the unit is idle every page
  // outside the prefetch fifo is free or lost, so all of them are appended
  // to a new list and the prefetch entries are left where they are.
  assign idle = i_unit_idle && init_done_r && i_clear_done && lwr_fe_empty && lwr_tr_empty
                && !free_any && !refill_busy_r && !poison_pend_r;
  assign idle_count_nxt = !idle ? '0 : (&idle_count_r) ? idle_count_r : idle_count_r + 1'b1;
  assign walk_start = reclaim_req_r && !walk_r && idle && (&idle_count_r) && (op != OP_REFILL);
  assign reclaim_req_nxt = (reclaim_req_r && !walk_start) || i_reclaim_req;

  assign append_done = append_valid_r && (append_held_r || (op == OP_RECLAIM));
  assign walk_load = walk_r && !walk_last_r && (!append_valid_r || append_done);

  always_comb begin
    walk_nxt         = walk_r;
    walk_page_nxt    = walk_page_r;
    walk_last_nxt    = walk_last_r;
    append_valid_nxt = append_valid_r && !append_done;
    append_page_nxt  = append_page_r;
    append_held_nxt  = append_held_r;
    if (walk_start) begin
      walk_nxt      = 1'b1;
      walk_page_nxt = '0;
      walk_last_nxt = 1'b0;
    end else if (walk_load) begin
      append_valid_nxt = 1'b1;
      append_page_nxt  = walk_page_r;
      append_held_nxt  = walk_held;
      walk_page_nxt    = walk_page_r + 1'b1;
      walk_last_nxt    = (int'(walk_page_r) == N_PAGES - 1);
    end else if (walk_r && walk_last_r && (!append_valid_r || append_done)) begin
      walk_nxt = 1'b0;
    end
  end

  tnd_tmr_reg #(
      .WIDTH(IDLE_W + 2 * PAGE_W + 5)
  ) u_walk_r (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_we(1'b1),
      .i_d({
        idle_count_nxt,
        reclaim_req_nxt,
        walk_nxt,
        walk_page_nxt,
        walk_last_nxt,
        append_valid_nxt,
        append_page_nxt,
        append_held_nxt
      }),
      .o_q({
        idle_count_r,
        reclaim_req_r,
        walk_r,
        walk_page_r,
        walk_last_r,
        append_valid_r,
        append_page_r,
        append_held_r
      }),
      .o_err(tmr_err[6])
  );


  tnd_tmr_reg #(
      .WIDTH(PAGE_W)
  ) u_fl_head_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (fl_head_nxt),
      .o_q    (fl_head_r),
      .o_err  (tmr_err[1])
  );

  // after the build the list holds every page, 0 first
  tnd_tmr_reg #(
      .WIDTH      (PAGE_W),
      .RESET_VALUE(PAGE_W'(N_PAGES - 1))
  ) u_fl_tail_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (fl_tail_nxt),
      .o_q    (fl_tail_r),
      .o_err  (tmr_err[2])
  );

  assign init_page_nxt  = (op == OP_INIT) ? init_page_r + 1'b1 : init_page_r;
  assign build_done_nxt = build_done_r || ((op == OP_INIT) && (int'(init_page_r) == N_PAGES - 1));
  assign init_done_nxt  = init_done_r || (build_done_r && (int'(pf_count) == PREFETCH_DEPTH));

  tnd_tmr_reg #(
      .WIDTH(PAGE_W + 7)
  ) u_ctrl_r (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_we(1'b1),
      .i_d({
        init_page_nxt,
        build_done_nxt,
        init_done_nxt,
        fl_empty_nxt,
        refill_busy_nxt,
        lwr_turn_nxt,
        client_turn_nxt
      }),
      .o_q({
        init_page_r, build_done_r, init_done_r, fl_empty_r, refill_busy_r, lwr_turn_r, client_turn_r
      }),
      .o_err(tmr_err[3])
  );

  // prefetch of free pages and same-cycle grants
  assign pf_push    = (op == OP_REFILL);
  assign pf_discard = (pf_count != '0) && pf_dbe0;

  // a page is granted only once the buffer clear has passed it
  assign clear_ok0 = i_clear_done || (pf_page0 < i_clear_page);
  assign clear_ok1 = i_clear_done || (pf_page1 < i_clear_page);

  always_comb begin
    o_fe_page_gnt = init_done_r && !pf_discard && i_fe_page_req && (pf_count != '0) && clear_ok0;
    o_tr_page_gnt = init_done_r && !pf_discard && i_tr_page_req &&
                    (i_fe_page_req ? ((int'(pf_count) >= 2) && !pf_dbe1 && o_fe_page_gnt && clear_ok1)
                                   : ((pf_count != '0) && clear_ok0));
    o_fe_page = pf_page0;
    o_tr_page = i_fe_page_req ? pf_page1 : pf_page0;
    pf_pop = pf_discard ? 2'd1 : 2'(o_fe_page_gnt) + 2'(o_tr_page_gnt);
  end

  tnd_page_prefetch #(
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (pf_push),
      .i_page   (fl_head_r),
      .i_pop    (pf_pop),
      .o_page0  (pf_page0),
      .o_sbe0   (pf_sbe0),
      .o_dbe0   (pf_dbe0),
      .o_page1  (pf_page1),
      .o_sbe1   (pf_sbe1),
      .o_dbe1   (pf_dbe1),
      .o_count  (pf_count),
      .i_keep   (walk_start),
      .i_probe  (walk_page_r),
      .o_held   (walk_held),
      .o_tmr_err(tmr_err[4])
  );

  // client link read responses, two cycles after the grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lrd_pend_r  <= 1'b0;
      lrd_valid_r <= '0;
      lrd_sbe_r   <= 1'b0;
      lrd_dbe_r   <= 1'b0;
      lrd_new_r   <= 1'b0;
    end else begin
      lrd_pend_r  <= (op == OP_CLIENT);
      lrd_valid_r <= '0;
      if (lrd_pend_r) lrd_valid_r[lrd_client_r] <= 1'b1;
      lrd_sbe_r <= lrd_pend_r && rd_sbe;
      lrd_dbe_r <= lrd_pend_r && rd_link_dbe;
      lrd_new_r <= lrd_pend_r && rd_dbe;
    end
  end

  always_ff @(posedge i_clk) begin
    lrd_client_r <= client_sel;
    lrd_next_r   <= rd_next;
  end

  assign o_lrd_valid = lrd_valid_r;
  assign o_lrd_next  = lrd_next_r;
  assign o_lrd_sbe   = lrd_sbe_r;
  assign o_lrd_dbe   = lrd_dbe_r;

  assign o_tr_link_idle = lwr_tr_empty;
  assign o_init_done    = init_done_r;

  // a broken free list or prefetch entry loses pages until reset
  always_comb begin
    o_prot = '0;
    o_prot.tmr_err = |tmr_err;
    o_prot.sbe = queue_sbe + count_ones({
          2'b00,
          refill_busy_r && rd_sbe,
          lrd_sbe_r,
          o_fe_page_gnt && pf_sbe0,
          o_tr_page_gnt && (i_fe_page_req ? pf_sbe1 : pf_sbe0),
          (scrub_state_r == SCRUB_CHECK) && rd_sbe
        });
    o_prot.dbe = queue_dbe + count_ones({
          3'b000,
          refill_busy_r && rd_dbe,
          lrd_new_r,
          pf_discard,
          (scrub_state_r == SCRUB_CHECK) && rd_dbe
        });
    o_prot.fatal = queue_fatal + count_ones({
          3'b000,
          refill_busy_r && rd_dbe,
          lrd_new_r,
          pf_discard,
          (scrub_state_r == SCRUB_CHECK) && rd_dbe
        });
  end

`ifndef SYNTHESIS
  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_fe_page_gnt || o_tr_page_gnt) |-> init_done_r);
  a_refill_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refill_busy_r |-> !fl_empty_r);
  a_gnt_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_lrd_gnt));
  a_gnt_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_lrd_gnt & ~i_lrd_req) == '0);

  // page ownership: every page is on the free list, in the prefetch, or owned
  // by a requester; a page moves only along list -> prefetch -> owned -> list
  typedef enum logic [1:0] {
    PS_LIST,
    PS_PREFETCH,
    PS_OWNED,
    PS_LOST
  } page_state_e;

  chain_free_t [N_FREE-1:0] free_in;

  assign free_in[0] = i_fe_chain_free;
  assign free_in[1] = i_tr_page_free;
  assign free_in[2] = i_cr_page_free;
  assign free_in[3] = i_job_chain_free;

  page_state_e              page_state   [N_PAGES];
  logic                     walk_owed    [N_PAGES];
  logic        [PAGE_W-1:0] shadow_next  [N_PAGES];
  logic                     own_err_r;
  int                       owned_count;
  logic                     fresh        [N_PAGES];
  logic                     fresh_read;
  logic        [       1:0] fresh_read_r;

  function automatic logic release_chain(input logic [PAGE_W-1:0] head,
                                         input logic [PAGE_W-1:0] tail);
    logic [PAGE_W-1:0] p;
    logic              bad;
    p   = head;
    bad = 1'b0;
    for (int n = 0; n < N_PAGES; n++) begin
      if (page_state[p] != PS_OWNED) bad = 1'b1;
      else owned_count = owned_count - 1;
      page_state[p] = PS_LIST;
      if (p == tail) return bad;
      p = shadow_next[p];
    end
    return 1'b1;
  endfunction

  // the model updates in place, so it uses blocking assignments
  /* verilator lint_off BLKSEQ */
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < N_PAGES; p++) begin
        page_state[p] = PS_LIST;
        walk_owed[p]  = 1'b0;
        fresh[p]      = 1'b0;
      end
      own_err_r <= 1'b0;
      owned_count = 0;
      fresh_read_r <= '0;
    end else begin
      // a client read of a page that its owner has not linked yet
      fresh_read = (op == OP_CLIENT) && (int'(i_lrd_page[client_sel]) < N_PAGES)
                   && (page_state[i_lrd_page[client_sel]] == PS_OWNED)
                   && fresh[i_lrd_page[client_sel]];
      fresh_read_r <= {fresh_read_r[0], fresh_read};

      // the walk owes every page outside the prefetch fifo at its start. a page
      // still owned then is a leak, and a later free or grant of it by its old
      // owner shows up as a page in the wrong state.
      if (walk_start) begin
        for (int p = 0; p < N_PAGES; p++) walk_owed[p] = (page_state[p] != PS_PREFETCH);
      end
      if (i_fe_link_wr.valid && init_done_r) begin
        shadow_next[i_fe_link_wr.page] = i_fe_link_wr.next;
        fresh[i_fe_link_wr.page] = 1'b0;
      end
      if (i_tr_link_wr.valid && init_done_r) begin
        shadow_next[i_tr_link_wr.page] = i_tr_link_wr.next;
        fresh[i_tr_link_wr.page] = 1'b0;
      end
      if (pf_push) begin
        if (page_state[fl_head_r] != PS_LIST) own_err_r <= 1'b1;
        page_state[fl_head_r] = PS_PREFETCH;
      end
      if (o_fe_page_gnt) begin
        if (page_state[o_fe_page] != PS_PREFETCH) own_err_r <= 1'b1;
        page_state[o_fe_page] = PS_OWNED;
        fresh[o_fe_page] = 1'b1;
        owned_count = owned_count + 1;
      end
      if (o_tr_page_gnt) begin
        if (page_state[o_tr_page] != PS_PREFETCH) own_err_r <= 1'b1;
        page_state[o_tr_page] = PS_OWNED;
        fresh[o_tr_page] = 1'b1;
        owned_count = owned_count + 1;
      end
      if (pf_discard) page_state[pf_page0] = PS_LOST;
      if (op == OP_RECLAIM) begin
        if (!walk_owed[append_page_r]) own_err_r <= 1'b1;
        walk_owed[append_page_r]  = 1'b0;
        page_state[append_page_r] = PS_LIST;
      end
      if (walk_r && !walk_nxt) begin
        for (int p = 0; p < N_PAGES; p++) if (walk_owed[p]) own_err_r <= 1'b1;
      end
      for (int f = 0; f < N_FREE; f++) begin
        if (free_in[f].valid && init_done_r && release_chain(free_in[f].head, free_in[f].tail))
          own_err_r <= 1'b1;
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  a_poison_before_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      poison_pend_r |-> !(!lwr_fe_empty && (lwr_fe_page == poison_page_r))
      && !(!lwr_tr_empty && (lwr_tr_page == poison_page_r)));

  // the page a refill read takes is written with the poison link in the next
  // cycle, or in the cycle after when a scrub write-back goes first
  logic              owed_r;
  logic              owed_late_r;
  logic [PAGE_W-1:0] owed_page_r;
  logic              poison_write;

  assign poison_write = ram_en && ram_we && (ram_addr == owed_page_r) && (ram_wnext == POISON_PAGE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r      <= 1'b0;
      owed_late_r <= 1'b0;
    end else begin
      owed_r      <= pf_push || (owed_r && !poison_write);
      owed_late_r <= owed_r && !poison_write;
    end
    if (pf_push) owed_page_r <= fl_head_r;
  end

  a_poison_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      owed_r |-> poison_write || ((op == OP_SCRUB_WB) && !owed_late_r));

  // a granted page reads as a broken link until its owner's first link write
  a_fresh_link_broken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fresh_read_r[1] |-> o_lrd_dbe && (o_lrd_valid != '0));

  // grants of a cycle differ and lie behind the buffer clear
  a_grant_pages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fe_page_gnt && o_tr_page_gnt |-> o_fe_page != o_tr_page);
  a_grant_clear_fe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fe_page_gnt |-> (int'(o_fe_page) < N_PAGES) && (i_clear_done || (o_fe_page < i_clear_page)));
  a_grant_clear_tr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tr_page_gnt |-> (int'(o_tr_page) < N_PAGES) && (i_clear_done || (o_tr_page < i_clear_page)));

  // page return: once the queues have had time to drain with no grant, free
  // or link write, a request finds a page that no owner holds. The wait gives
  // one operation to every queue entry and 16 cycles for the refill. The
  // check stops at the first double error or reclaim request, because both
  // can lose pages.
  localparam int RETURN_WAIT = 2 * LWR_DEPTH + FE_FREE_DEPTH + 3 * FREE_DEPTH + 16;

  logic quiet;
  int   calm_r;
  logic return_due;
  logic lossy;
  logic lossy_r;

  always_comb begin
    quiet = !o_fe_page_gnt && !o_tr_page_gnt && !i_fe_link_wr.valid && !i_tr_link_wr.valid;
    for (int f = 0; f < N_FREE; f++) quiet = quiet && !free_in[f].valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      calm_r  <= 0;
      lossy_r <= 1'b0;
    end else begin
      calm_r  <= !quiet ? 0 : (calm_r > RETURN_WAIT) ? calm_r : calm_r + 1;
      lossy_r <= lossy;
    end
  end

  assign lossy = lossy_r || (o_prot.dbe != '0) || (o_prot.fatal != '0) || i_reclaim_req || reclaim_req_r
                 || walk_r;
  assign return_due = (calm_r >= RETURN_WAIT) && init_done_r && i_clear_done && !lossy
                      && (owned_count < N_PAGES);

  a_page_return_fe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      return_due && i_fe_page_req |-> o_fe_page_gnt);
  a_page_return_tr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      return_due && i_tr_page_req && !i_fe_page_req |-> o_tr_page_gnt);

  a_no_refill_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_r |-> !pf_push);

  a_page_ownership :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !own_err_r);
`endif

endmodule
