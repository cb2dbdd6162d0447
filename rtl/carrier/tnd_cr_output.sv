module tnd_cr_output
  import tnd_pkg::*;
#(
    parameter int OUT_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic    i_push,
    input  dm_sym_t i_sym,
    output logic    o_full,
    output logic    o_empty,
    output dm_sym_t o_sym,
    input  logic    i_sym_ready,

    input  logic    i_end,
    input  cr_rsp_t i_rsp,
    output cr_rsp_t o_rsp,

    output prot_evt_t o_prot
);

  localparam int SYM_DATA_W = 2 * SYM_W + 5 + 4;

  logic    [         SYM_DATA_W-1:0] sym_bits;
  logic    [                    1:0] sym_flags;
  logic                              sym_pop;
  logic                              sym_sbe;
  logic                              sym_dbe;
  logic                              sym_err;
  logic                              flag_err;
  logic                              flag_empty;
  logic                              flag_full;
  logic    [$clog2(OUT_DEPTH+1)-1:0] flag_count;
  logic                              sym_dbe_nxt;
  logic                              sym_dbe_r;
  logic                              sym_dbe_err;
  logic                              queue_sbe_r;
  logic                              queue_dbe_r;
  cr_rsp_t                           rsp_nxt;
  cr_rsp_t                           rsp_r;
  logic                              unused_fields;

  // symbol values under a code, their framing in three copies; the burst's own fields
  // come from i_sym, which holds them until the queue has drained
  tnd_ecc_fifo #(
      .WIDTH(SYM_DATA_W),
      .DEPTH(OUT_DEPTH)
  ) u_symbols (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (i_push),
      .i_data   ({i_sym.i, i_sym.q, i_sym.noise_shift, i_sym.noise_mant}),
      .i_pop    (sym_pop),
      .o_data   (sym_bits),
      .o_empty  (o_empty),
      .o_full   (o_full),
      .o_sbe    (sym_sbe),
      .o_dbe    (sym_dbe),
      .o_tmr_err(sym_err)
  );

  tnd_tmr_fifo #(
      .WIDTH(2),
      .DEPTH(OUT_DEPTH)
  ) u_flags (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (1'b0),
      .i_push   (i_push),
      .i_data   ({i_sym.first, i_sym.last}),
      .i_pop    (sym_pop),
      .o_data   (sym_flags),
      .o_empty  (flag_empty),
      .o_full   (flag_full),
      .o_count  (flag_count),
      .o_tmr_err(flag_err)
  );

  assign sym_pop = i_sym_ready && !o_empty;

  always_comb begin
    o_sym = i_sym;
    o_sym.valid = !o_empty;
    {o_sym.first, o_sym.last} = sym_flags;
    {o_sym.i, o_sym.q, o_sym.noise_shift, o_sym.noise_mant} = sym_bits;
  end

  assign unused_fields = ^{i_sym.valid, flag_empty, flag_full, flag_count};

  // response pulse once the queue has drained
  always_comb begin
    rsp_nxt       = i_rsp;
    rsp_nxt.valid = i_end && o_empty;
    rsp_nxt.dbe   = i_rsp.dbe || sym_dbe_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
    end else begin
      rsp_r <= rsp_nxt;
    end
  end

  assign o_rsp = rsp_r;

  // a symbol that leaves with a double-bit error flags its burst
  always_comb begin
    sym_dbe_nxt = sym_dbe_r || (sym_pop && sym_dbe);
    if (rsp_nxt.valid) sym_dbe_nxt = 1'b0;
  end

  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_sym_dbe_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (sym_dbe_nxt),
      .o_q    (sym_dbe_r),
      .o_err  (sym_dbe_err)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_sbe_r <= 1'b0;
      queue_dbe_r <= 1'b0;
    end else begin
      queue_sbe_r <= sym_pop && sym_sbe;
      queue_dbe_r <= sym_pop && sym_dbe;
    end
  end

  assign o_prot = '{
          tmr_err: sym_err || flag_err || sym_dbe_err,
          sbe: queue_sbe_r,
          dbe: queue_dbe_r,
          fatal: 1'b0
      };

`ifndef SYNTHESIS
  a_sym_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sym.valid && !i_sym_ready |=> o_sym.valid && $stable(
      o_sym
  ));
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full);
  a_flags_follow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flag_empty == o_empty);
  a_rsp_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp.valid |=> !o_rsp.valid);
`endif

endmodule
