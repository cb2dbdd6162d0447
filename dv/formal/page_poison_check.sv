module page_poison_check
  import tnd_pkg::*;
  import tnd_buffer_pkg::*;
#(
    parameter int PAGES = 3,
    parameter int PREFETCH = 2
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
    input logic [PAGE_W-1:0] i_clear_page,
    input logic i_clear_done,
    input logic i_reclaim_req,
    input logic i_unit_idle
);

  logic                         unused_fe_gnt;
  logic      [      PAGE_W-1:0] unused_fe_page;
  logic                         unused_tr_gnt;
  logic      [      PAGE_W-1:0] unused_tr_page;
  logic      [N_RD_CLIENTS-1:0] unused_lrd_gnt;
  logic      [N_RD_CLIENTS-1:0] unused_lrd_valid;
  logic      [      PAGE_W-1:0] unused_lrd_next;
  logic                         unused_lrd_sbe;
  logic                         unused_lrd_dbe;
  logic                         unused_scrub_done;
  logic                         unused_tr_link_idle;
  prot_cnt_t                    unused_prot;
  logic                         unused_init_done;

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
      .o_fe_page_gnt   (unused_fe_gnt),
      .o_fe_page       (unused_fe_page),
      .i_tr_page_req   (i_tr_page_req),
      .o_tr_page_gnt   (unused_tr_gnt),
      .o_tr_page       (unused_tr_page),
      .i_fe_link_wr    (i_fe_link_wr),
      .i_tr_link_wr    (i_tr_link_wr),
      .i_fe_chain_free (i_fe_chain_free),
      .i_tr_page_free  (i_tr_page_free),
      .i_cr_page_free  (i_cr_page_free),
      .i_job_chain_free(i_job_chain_free),
      .i_lrd_req       (i_lrd_req),
      .i_lrd_page      (i_lrd_page),
      .o_lrd_gnt       (unused_lrd_gnt),
      .o_lrd_valid     (unused_lrd_valid),
      .o_lrd_next      (unused_lrd_next),
      .o_lrd_sbe       (unused_lrd_sbe),
      .o_lrd_dbe       (unused_lrd_dbe),
      .i_clear_page    (i_clear_page),
      .i_clear_done    (i_clear_done),
      .i_scrub         (i_scrub),
      .o_scrub_done    (unused_scrub_done),
      .i_reclaim_req   (i_reclaim_req),
      .i_unit_idle     (i_unit_idle),
      .o_tr_link_idle  (unused_tr_link_idle),
      .o_prot          (unused_prot),
      .o_init_done     (unused_init_done)
  );

  // the page that a refill read pushes into the prefetch fifo is written with
  // the poison link in the next cycle. No word is corrupted here, so no scrub
  // write-back can come first.
  localparam logic [PAGE_W-1:0] POISON_PAGE = '1;

  logic              first = 1'b1;
  logic              poison_owed;
  logic [PAGE_W-1:0] poison_owed_page;
  logic              poison_write;

  assign poison_write = u_alloc.ram_en && u_alloc.ram_we && (u_alloc.ram_addr == poison_owed_page)
                        && (u_alloc.ram_wnext == POISON_PAGE);

  always_ff @(posedge i_clk) begin
    first <= 1'b0;
    if (!i_rst_n) poison_owed <= 1'b0;
    else poison_owed <= u_alloc.pf_push;
    if (u_alloc.pf_push) poison_owed_page <= u_alloc.fl_head_r;
  end

  always_comb begin
    assume (i_rst_n == !first);
    if (!first && i_rst_n && poison_owed) assert (poison_write);
  end

endmodule
