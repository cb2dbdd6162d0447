module tnd_link_queues
  import tnd_pkg::*;
  import tnd_buffer_pkg::*;
#(
    parameter int LWR_DEPTH = 8,
    parameter int FREE_DEPTH = 8,
    parameter int FE_FREE_DEPTH = N_CARRIERS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    input link_wr_t    i_fe_link_wr,
    input link_wr_t    i_tr_link_wr,
    input chain_free_t i_fe_chain_free,
    input chain_free_t i_tr_page_free,
    input chain_free_t i_cr_page_free,
    input chain_free_t i_job_chain_free,

    // queue heads, taken by the link ram
    output logic [PAGE_W-1:0] o_lwr_fe_page,
    output logic [PAGE_W-1:0] o_lwr_fe_next,
    output logic              o_lwr_fe_poison,
    output logic              o_lwr_fe_empty,
    input  logic              i_lwr_fe_take,
    output logic [PAGE_W-1:0] o_lwr_tr_page,
    output logic [PAGE_W-1:0] o_lwr_tr_next,
    output logic              o_lwr_tr_poison,
    output logic              o_lwr_tr_empty,
    input  logic              i_lwr_tr_take,
    output logic              o_free_any,
    output logic [PAGE_W-1:0] o_splice_head,
    output logic [PAGE_W-1:0] o_splice_tail,
    input  logic              i_splice,

    output logic [PCNT_W-1:0] o_sbe,
    output logic [PCNT_W-1:0] o_dbe,
    output logic [PCNT_W-1:0] o_fatal,
    output logic              o_tmr_err
);

  localparam int N_FREE = 4;
  localparam int LWR_W = 2 * PAGE_W;
  localparam int N_TMR = 11;

  logic        [ N_TMR-1:0]             tmr_err;

  logic        [ LWR_W-1:0]             lwr_fe_data;
  logic        [ LWR_W-1:0]             lwr_tr_data;
  logic                                 lwr_fe_empty;
  logic                                 lwr_tr_empty;
  logic                                 lwr_fe_full;
  logic                                 lwr_tr_full;
  logic                                 lwr_fe_pop;
  logic                                 lwr_tr_pop;

  chain_free_t [N_FREE-1:0]             free_in;
  logic        [N_FREE-1:0][ LWR_W-1:0] free_data;
  logic        [N_FREE-1:0]             free_empty;
  logic        [N_FREE-1:0]             free_full;
  logic        [N_FREE-1:0]             free_pop;
  logic        [       1:0]             free_turn_r;
  logic        [       1:0]             free_turn_nxt;
  logic        [       1:0]             free_sel;
  logic                                 free_any;
  logic        [PAGE_W-1:0]             splice_head;
  logic        [PAGE_W-1:0]             splice_tail;

  // queue heads with a double error are dropped without their operation
  logic                                 lwr_fe_raw_empty;
  logic                                 lwr_tr_raw_empty;
  logic                                 lwr_fe_sbe;
  logic                                 lwr_fe_dbe;
  logic                                 lwr_tr_sbe;
  logic                                 lwr_tr_dbe;

  // key copies of the link writes
  logic        [       1:0][PAGE_W-1:0] fe_key;
  logic        [       1:0][PAGE_W-1:0] tr_key;
  logic        [       1:0]             fe_key_sbe;
  logic        [       1:0]             fe_key_dbe;
  logic        [       1:0]             tr_key_sbe;
  logic        [       1:0]             tr_key_dbe;
  logic                                 fe_head_sbe;
  logic                                 fe_head_dbe;
  logic                                 tr_head_sbe;
  logic                                 tr_head_dbe;
  logic                                 fe_key_lost;
  logic        [       1:0]             fe_sbe_more;
  logic        [       1:0]             fe_dbe_more;
  logic        [       1:0]             tr_sbe_more;
  logic        [       1:0]             tr_dbe_more;
  logic                                 tr_key_lost;
  logic        [       3:0]             unused_key_empty;
  logic        [       3:0]             unused_key_full;
  logic        [N_FREE-1:0]             free_raw_empty;
  logic        [N_FREE-1:0]             free_sbe;
  logic        [N_FREE-1:0]             free_dbe;

  // link write and free queues
  tnd_ecc_fifo #(
      .WIDTH(LWR_W),
      .DEPTH(LWR_DEPTH)
  ) u_lwr_fe (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (i_fe_link_wr.valid && i_enable),
      .i_data   ({i_fe_link_wr.page, i_fe_link_wr.next}),
      .i_pop    (lwr_fe_pop),
      .o_data   (lwr_fe_data),
      .o_empty  (lwr_fe_raw_empty),
      .o_full   (lwr_fe_full),
      .o_sbe    (fe_head_sbe),
      .o_dbe    (fe_head_dbe),
      .o_tmr_err(tmr_err[0])
  );

  tnd_ecc_fifo #(
      .WIDTH(LWR_W),
      .DEPTH(LWR_DEPTH)
  ) u_lwr_tr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (i_tr_link_wr.valid && i_enable),
      .i_data   ({i_tr_link_wr.page, i_tr_link_wr.next}),
      .i_pop    (lwr_tr_pop),
      .o_data   (lwr_tr_data),
      .o_empty  (lwr_tr_raw_empty),
      .o_full   (lwr_tr_full),
      .o_sbe    (tr_head_sbe),
      .o_dbe    (tr_head_dbe),
      .o_tmr_err(tmr_err[1])
  );

  assign free_in[0] = i_fe_chain_free;
  assign free_in[1] = i_tr_page_free;
  assign free_in[2] = i_cr_page_free;
  assign free_in[3] = i_job_chain_free;

  for (genvar f = 0; f < N_FREE; f++) begin : g_free
    logic fifo_err;
    tnd_ecc_fifo #(
        .WIDTH(LWR_W),
        .DEPTH((f == 0) ? FE_FREE_DEPTH : FREE_DEPTH)
    ) u_free (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_push   (free_in[f].valid && i_enable),
        .i_data   ({free_in[f].head, free_in[f].tail}),
        .i_pop    (free_pop[f]),
        .o_data   (free_data[f]),
        .o_empty  (free_raw_empty[f]),
        .o_full   (free_full[f]),
        .o_sbe    (free_sbe[f]),
        .o_dbe    (free_dbe[f]),
        .o_tmr_err(fifo_err)
    );
    assign tmr_err[2+f] = fifo_err;
  end

  // the page of every link write is kept twice more, each copy with a code of
  // its own, so a double error in the entry leaves a readable page and the
  // link can be written as broken instead of left stale
  for (genvar k = 0; k < 2; k++) begin : g_lwr_fe_key
    tnd_ecc_fifo #(
        .WIDTH(PAGE_W),
        .DEPTH(LWR_DEPTH)
    ) u_fe_key (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_push   (i_fe_link_wr.valid && i_enable),
        .i_data   (i_fe_link_wr.page),
        .i_pop    (lwr_fe_pop),
        .o_data   (fe_key[k]),
        .o_empty  (unused_key_empty[k]),
        .o_full   (unused_key_full[k]),
        .o_sbe    (fe_key_sbe[k]),
        .o_dbe    (fe_key_dbe[k]),
        .o_tmr_err(tmr_err[7+k])
    );
  end

  for (genvar k = 0; k < 2; k++) begin : g_lwr_tr_key
    tnd_ecc_fifo #(
        .WIDTH(PAGE_W),
        .DEPTH(LWR_DEPTH)
    ) u_tr_key (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_push   (i_tr_link_wr.valid && i_enable),
        .i_data   (i_tr_link_wr.page),
        .i_pop    (lwr_tr_pop),
        .o_data   (tr_key[k]),
        .o_empty  (unused_key_empty[2+k]),
        .o_full   (unused_key_full[2+k]),
        .o_sbe    (tr_key_sbe[k]),
        .o_dbe    (tr_key_dbe[k]),
        .o_tmr_err(tmr_err[9+k])
    );
  end

  assign fe_key_lost  = fe_head_dbe && (&fe_key_dbe);
  assign tr_key_lost  = tr_head_dbe && (&tr_key_dbe);

  // errors count once, when the entry leaves
  assign lwr_fe_sbe   = lwr_fe_pop && (fe_head_sbe || (|fe_key_sbe));
  assign lwr_tr_sbe   = lwr_tr_pop && (tr_head_sbe || (|tr_key_sbe));
  assign lwr_fe_dbe   = lwr_fe_pop && (fe_head_dbe || (|fe_key_dbe));
  assign lwr_tr_dbe   = lwr_tr_pop && (tr_head_dbe || (|tr_key_dbe));

  assign lwr_fe_empty = lwr_fe_raw_empty || fe_key_lost;
  assign lwr_tr_empty = lwr_tr_raw_empty || tr_key_lost;
  assign free_empty   = free_raw_empty | free_dbe;

  // round-robin pick of the free queues
  always_comb begin
    free_sel = free_turn_r;
    free_any = 1'b0;
    for (int k = N_FREE - 1; k >= 0; k--) begin
      if (!free_empty[2'(free_turn_r+2'(k))]) begin
        free_sel = 2'(free_turn_r + 2'(k));
        free_any = 1'b1;
      end
    end
  end

  assign splice_head = free_data[free_sel][LWR_W-1:PAGE_W];
  assign splice_tail = free_data[free_sel][PAGE_W-1:0];

  assign lwr_fe_pop  = i_lwr_fe_take || (!lwr_fe_raw_empty && fe_key_lost);
  assign lwr_tr_pop  = i_lwr_tr_take || (!lwr_tr_raw_empty && tr_key_lost);

  always_comb begin
    free_pop = free_dbe;
    free_pop[free_sel] = free_pop[free_sel] || i_splice;
  end

  assign free_turn_nxt = i_splice ? free_sel + 1'b1 : free_turn_r;

  tnd_tmr_reg #(
      .WIDTH(2)
  ) u_turn_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (free_turn_nxt),
      .o_q    (free_turn_r),
      .o_err  (tmr_err[6])
  );

  assign o_lwr_fe_page = !fe_head_dbe ? lwr_fe_data[LWR_W-1:PAGE_W] : !fe_key_dbe[0] ? fe_key[0] : fe_key[1];
  assign o_lwr_fe_next = lwr_fe_data[PAGE_W-1:0];
  assign o_lwr_fe_poison = fe_head_dbe;
  assign o_lwr_fe_empty = lwr_fe_empty;
  assign o_lwr_tr_page = !tr_head_dbe ? lwr_tr_data[LWR_W-1:PAGE_W] : !tr_key_dbe[0] ? tr_key[0] : tr_key[1];
  assign o_lwr_tr_next = lwr_tr_data[PAGE_W-1:0];
  assign o_lwr_tr_poison = tr_head_dbe;
  assign o_lwr_tr_empty = lwr_tr_empty;
  assign o_free_any = free_any;
  assign o_splice_head = splice_head;
  assign o_splice_tail = splice_tail;

  // second and third broken word of one link write, so every word counts once
  assign fe_sbe_more = {2{lwr_fe_pop}} & {fe_head_sbe && fe_key_sbe[0], fe_key_sbe[1] && (fe_head_sbe || fe_key_sbe[0])};
  assign fe_dbe_more = {2{lwr_fe_pop}} & {fe_head_dbe && fe_key_dbe[0], fe_key_dbe[1] && (fe_head_dbe || fe_key_dbe[0])};
  assign tr_sbe_more = {2{lwr_tr_pop}} & {tr_head_sbe && tr_key_sbe[0], tr_key_sbe[1] && (tr_head_sbe || tr_key_sbe[0])};
  assign tr_dbe_more = {2{lwr_tr_pop}} & {tr_head_dbe && tr_key_dbe[0], tr_key_dbe[1] && (tr_head_dbe || tr_key_dbe[0])};

  // a key word alone is not fatal, the entry's own word and a free are
  assign o_sbe = count_ones(
      {1'b0, lwr_fe_sbe, lwr_tr_sbe, free_pop & free_sbe}
  ) + count_ones(
      {3'b0, fe_sbe_more, tr_sbe_more}
  );
  assign o_dbe = count_ones(
      {1'b0, lwr_fe_dbe, lwr_tr_dbe, free_dbe}
  ) + count_ones(
      {3'b0, fe_dbe_more, tr_dbe_more}
  );
  assign o_fatal = count_ones(
      {1'b0, lwr_fe_pop && fe_head_dbe, lwr_tr_pop && tr_head_dbe, free_dbe}
  );
  assign o_tmr_err = |tmr_err;

`ifndef SYNTHESIS
  a_lwr_fe_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fe_link_wr.valid && i_enable |-> !lwr_fe_full);
  a_lwr_tr_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tr_link_wr.valid && i_enable |-> !lwr_tr_full);
  for (genvar f = 0; f < N_FREE; f++) begin : g_a_free
    a_free_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) free_in[f].valid && i_enable |-> !free_full[f]);
  end
`endif

endmodule
