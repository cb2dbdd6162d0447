module page_alloc_check
  import tnd_pkg::*;
  import tnd_buffer_pkg::*;
#(
    parameter int PAGES = 3,
    parameter int PREFETCH = 2,
    parameter int RETURN_WAIT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_fe_page_req,
    input logic i_tr_page_req,

    input link_wr_t    i_fe_link_wr,
    input link_wr_t    i_tr_link_wr,
    input chain_free_t i_fe_chain_free,
    input chain_free_t i_tr_page_free,
    input chain_free_t i_cr_page_free,
    input chain_free_t i_job_chain_free,

    input logic [N_RD_CLIENTS-1:0]             i_lrd_req,
    input logic [N_RD_CLIENTS-1:0][PAGE_W-1:0] i_lrd_page,

    input scrub_req_t i_scrub,
    input logic       i_clear_step
);

  localparam int N_FREE = 4;
  localparam int WAIT_W = $clog2(RETURN_WAIT + 2);
  localparam int IDX_W = $clog2(PAGES);

  logic                         fe_gnt;
  logic      [      PAGE_W-1:0] fe_page;
  logic                         tr_gnt;
  logic      [      PAGE_W-1:0] tr_page;
  logic      [N_RD_CLIENTS-1:0] lrd_gnt;
  logic      [N_RD_CLIENTS-1:0] lrd_valid;
  logic      [      PAGE_W-1:0] unused_lrd_next;
  logic                         unused_lrd_sbe;
  logic                         lrd_dbe;
  logic                         unused_scrub_done;
  logic                         unused_tr_link_idle;
  prot_cnt_t                    unused_prot;
  logic                         init_done;
  logic      [      PAGE_W-1:0] clear_page;
  logic                         clear_done;

  tnd_page_alloc #(
      .LWR_DEPTH     (PAGES),
      .FREE_DEPTH    (PAGES),
      .FE_FREE_DEPTH (PAGES),
      .N_PAGES       (PAGES),
      .PREFETCH_DEPTH(PREFETCH)
  ) u_alloc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_fe_page_req   (i_fe_page_req),
      .o_fe_page_gnt   (fe_gnt),
      .o_fe_page       (fe_page),
      .i_tr_page_req   (i_tr_page_req),
      .o_tr_page_gnt   (tr_gnt),
      .o_tr_page       (tr_page),
      .i_fe_link_wr    (i_fe_link_wr),
      .i_tr_link_wr    (i_tr_link_wr),
      .i_fe_chain_free (i_fe_chain_free),
      .i_tr_page_free  (i_tr_page_free),
      .i_cr_page_free  (i_cr_page_free),
      .i_job_chain_free(i_job_chain_free),
      .i_lrd_req       (i_lrd_req),
      .i_lrd_page      (i_lrd_page),
      .o_lrd_gnt       (lrd_gnt),
      .o_lrd_valid     (lrd_valid),
      .o_lrd_next      (unused_lrd_next),
      .o_lrd_sbe       (unused_lrd_sbe),
      .o_lrd_dbe       (lrd_dbe),
      .i_clear_page    (clear_page),
      .i_clear_done    (clear_done),
      .i_scrub         (i_scrub),
      .o_scrub_done    (unused_scrub_done),
      .i_reclaim_req   (1'b0),
      .i_unit_idle     (1'b0),
      .o_tr_link_idle  (unused_tr_link_idle),
      .o_prot          (unused_prot),
      .o_init_done     (init_done)
  );

  // owners of the pages
  logic first = 1'b1;
  logic [PAGES-1:0] owned;
  logic [PAGES-1:0] linked;
  logic [PAGES-1:0] freed;
  logic [PAGE_W-1:0] link_to[PAGES];
  chain_free_t free_in[N_FREE];
  link_wr_t link_in[2];
  logic event_any;
  logic [WAIT_W-1:0] calm;

  assign free_in[0] = i_fe_chain_free;
  assign free_in[1] = i_tr_page_free;
  assign free_in[2] = i_cr_page_free;
  assign free_in[3] = i_job_chain_free;
  assign link_in[0] = i_fe_link_wr;
  assign link_in[1] = i_tr_link_wr;

  always_comb begin
    event_any = fe_gnt || tr_gnt || link_in[0].valid || link_in[1].valid;
    for (int f = 0; f < N_FREE; f++) event_any = event_any || free_in[f].valid;
  end

  always_ff @(posedge i_clk) begin
    first <= 1'b0;
    if (!i_rst_n) begin
      owned      <= '0;
      linked     <= '0;
      freed      <= '0;
      clear_page <= '0;
      calm       <= '0;
    end else begin
      for (int f = 0; f < N_FREE; f++) begin
        if (free_in[f].valid) begin
          owned[free_in[f].head[IDX_W-1:0]]  <= 1'b0;
          freed[free_in[f].head[IDX_W-1:0]]  <= 1'b1;
          owned[free_in[f].tail[IDX_W-1:0]]  <= 1'b0;
          freed[free_in[f].tail[IDX_W-1:0]]  <= 1'b1;
          linked[free_in[f].head[IDX_W-1:0]] <= 1'b0;
          linked[free_in[f].tail[IDX_W-1:0]] <= 1'b0;
        end
      end
      for (int w = 0; w < 2; w++) begin
        if (link_in[w].valid) begin
          linked[link_in[w].page[IDX_W-1:0]]  <= 1'b1;
          link_to[link_in[w].page[IDX_W-1:0]] <= link_in[w].next;
        end
      end
      if (fe_gnt) owned[fe_page[IDX_W-1:0]] <= 1'b1;
      if (tr_gnt) owned[tr_page[IDX_W-1:0]] <= 1'b1;
      if (!clear_done && i_clear_step) clear_page <= clear_page + 1'b1;
      calm <= event_any ? '0 : (int'(calm) > RETURN_WAIT) ? calm : calm + 1'b1;
    end
  end

  assign clear_done = (int'(clear_page) == PAGES);

  // what an owner may do
  always_comb begin
    assume (i_rst_n == !first);

    assume (int'(i_scrub.addr) < PAGES);
    for (int c = 0; c < N_RD_CLIENTS; c++) begin
      assume (int'(i_lrd_page[c]) < PAGES);
      if (!init_done) assume (!i_lrd_req[c]);
    end

    // a chain is one owned page or two owned pages joined by a link write
    for (int f = 0; f < N_FREE; f++) begin
      if (free_in[f].valid) begin
        assume (int'(free_in[f].head) < PAGES && int'(free_in[f].tail) < PAGES);
        assume (owned[free_in[f].head[IDX_W-1:0]] && owned[free_in[f].tail[IDX_W-1:0]]);
        assume (free_in[f].head == free_in[f].tail
                || (linked[free_in[f].head[IDX_W-1:0]] && link_to[free_in[f].head[IDX_W-1:0]] == free_in[f].tail));
        for (int g = f + 1; g < N_FREE; g++) begin
          if (free_in[g].valid) begin
            assume (free_in[f].head != free_in[g].head && free_in[f].head != free_in[g].tail);
            assume (free_in[f].tail != free_in[g].head && free_in[f].tail != free_in[g].tail);
          end
        end
      end
    end

    // each owned page gets at most one link write, to another owned page
    for (int w = 0; w < 2; w++) begin
      if (link_in[w].valid) begin
        assume (int'(link_in[w].page) < PAGES && int'(link_in[w].next) < PAGES);
        assume (link_in[w].page != link_in[w].next);
        assume (owned[link_in[w].page[IDX_W-1:0]] && owned[link_in[w].next[IDX_W-1:0]]);
        assume (!linked[link_in[w].page[IDX_W-1:0]]);
        for (int f = 0; f < N_FREE; f++) begin
          if (free_in[f].valid) begin
            assume (link_in[w].page != free_in[f].head && link_in[w].page != free_in[f].tail);
            assume (link_in[w].next != free_in[f].head && link_in[w].next != free_in[f].tail);
          end
        end
      end
    end
    if (link_in[0].valid && link_in[1].valid) assume (link_in[0].page != link_in[1].page);

    if (!first && i_rst_n) begin
      // grants only after init, of a free and cleared page, never twice
      if (fe_gnt || tr_gnt) assert (init_done);
      if (fe_gnt) begin
        assert (int'(fe_page) < PAGES);
        assert (!owned[fe_page[IDX_W-1:0]]);
        assert (clear_done || fe_page < clear_page);
      end
      if (tr_gnt) begin
        assert (int'(tr_page) < PAGES);
        assert (!owned[tr_page[IDX_W-1:0]]);
        assert (clear_done || tr_page < clear_page);
      end
      if (fe_gnt && tr_gnt) assert (fe_page != tr_page);

      // a freed page can be granted again once the queues have drained
      if ((RETURN_WAIT > 0) && (int'(calm) >= RETURN_WAIT) && init_done && clear_done && !(&owned)) begin
        if (i_fe_page_req) assert (fe_gnt);
        if (i_tr_page_req && !i_fe_page_req) assert (tr_gnt);
      end
    end
  end

  // a granted page reads as a broken link until its owner's first link write
  logic       fresh_read;
  logic       fresh_reuse_read;
  logic [1:0] fresh_read_q;

  always_comb begin
    fresh_read = 1'b0;
    fresh_reuse_read = 1'b0;
    for (int c = 0; c < N_RD_CLIENTS; c++) begin
      if (lrd_gnt[c] && owned[i_lrd_page[c][IDX_W-1:0]] && !linked[i_lrd_page[c][IDX_W-1:0]]) begin
        fresh_read = 1'b1;
        fresh_reuse_read = freed[i_lrd_page[c][IDX_W-1:0]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fresh_read_q <= '0;
    else fresh_read_q <= {fresh_read_q[0], fresh_read};
  end

  always_comb begin
    if (!first && i_rst_n && fresh_read_q[1]) assert ((lrd_valid != '0) && lrd_dbe);
  end

  // reach of the bound
  always_comb begin
    if (!first && i_rst_n) begin
      cover (fe_gnt && tr_gnt);
      cover (fe_gnt && freed[fe_page[IDX_W-1:0]]);
      cover (tr_gnt && freed[tr_page[IDX_W-1:0]]);
      cover (fresh_reuse_read);
      for (int f = 0; f < N_FREE; f++)
      cover (free_in[f].valid && free_in[f].head != free_in[f].tail);
    end
  end

  if (RETURN_WAIT > 0) begin : g_return_reach
    always_comb begin
      if (!first && i_rst_n)
        cover ((int'(calm) >= RETURN_WAIT) && fe_gnt && freed[fe_page[IDX_W-1:0]]);
    end
  end

endmodule
