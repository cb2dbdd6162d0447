module tnd_tpc_decoder
  import tnd_pkg::*;
#(
    // smaller values size the reduced layout only, the decoder does not work with them
    parameter int N_ENGINES = tnd_tpc_pkg::N_ENGINES,
    parameter int N_BANKS   = tnd_tpc_pkg::N_BANKS,
    parameter int N_TESTS   = tnd_tpc_pkg::N_TESTS
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // codeword from assembly
    input  cw_desc_t                   i_cw,
    output logic                       o_cw_ready,
    output logic                       o_release,
    output logic                       o_release_half,
    output logic                       o_llr_rd_en,
    output logic                       o_llr_rd_half,
    output logic     [TILE_ADDR_W-1:0] o_llr_rd_addr,
    input  logic     [     TILE_W-1:0] i_llr_rd_data,
    input  logic                       i_llr_rd_sbe,
    input  logic                       i_llr_rd_dbe,

    // decoded codeword to egress
    output dec_done_t                   o_done,
    input  logic                        i_done_ready,
    input  logic                        i_hd_rd_en,
    input  logic      [TILE_ADDR_W-1:0] i_hd_rd_addr,
    output logic      [  TILE_LLRS-1:0] o_hd_rd_data,
    output logic                        o_hd_rd_sbe,
    output logic                        o_hd_rd_dbe,
    input  logic                        i_hd_release,

    // scrub visit of one extrinsic and hard-decision word
    input  scrub_req_t i_scrub,
    output logic       o_scrub_done,
    output prot_evt_t  o_scrub_evt,

    output prot_evt_t o_prot,
    output logic      o_init_done
);

  import tnd_tpc_pkg::*;

  logic       [            5:0] tmr_err;

  tile_step_t                   step_s0;
  tile_step_t                   step_s1;
  tile_step_t                   step_s2;
  tile_step_t                   step_s3;
  logic                         use_ext_s1;
  logic                         use_ext_s2;
  logic                         kill;

  logic                         dec_rd_en;
  logic       [TILE_ADDR_W-1:0] rd_addr;
  logic                         xw_re;
  logic       [TILE_ADDR_W-1:0] xw_raddr;
  logic       [       XW_W-1:0] xw_rdata;
  logic                         xw_rd_s1;
  logic       [  XW_DATA_W-1:0] xw_fix;
  logic                         xw_sbe;
  logic                         xw_dbe;
  logic       [  XW_DATA_W-1:0] xw_s2;
  logic                         xw_sbe_s2;
  logic                         xw_dbe_s2;
  logic                         hd_rd_s1;
  logic                         first_pass_s2;

  // errors of a cycle and those still to be reported
  localparam int PEND_W = 8;
  localparam int SUM_W = PEND_W + 1;
  logic        [      SUM_W-1:0]                          sbe_sum;
  logic        [      SUM_W-1:0]                          dbe_sum;
  logic        [     PEND_W-1:0]                          sbe_pend_nxt;
  logic        [     PEND_W-1:0]                          sbe_pend_q;
  logic        [     PEND_W-1:0]                          dbe_pend_nxt;
  logic        [     PEND_W-1:0]                          dbe_pend_q;
  logic                                                   line_done;

  logic signed [  N_ENGINES-1:0][TILE_DIM-1:0][RIN_W-1:0] rin_s3;

  logic                                                   ld_valid;
  logic                                                   ld_first;
  logic                                                   ld_last;
  logic        [    GROUP_W-1:0]                          ld_group;
  logic        [     BANK_W-1:0]                          ld_bank;
  logic                                                   ld_long;
  logic                                                   ts_valid;
  logic        [            3:0]                          ts_pattern;
  logic                                                   op_valid;
  logic        [    GROUP_W-1:0]                          op_group;
  logic        [     BETA_W-1:0]                          op_beta;
  tile_step_t                                             wr_step;
  logic        [  N_ENGINES-1:0][TILE_DIM-1:0][EXT_W-1:0] eng_ext;
  logic        [  N_ENGINES-1:0][TILE_DIM-1:0]            eng_hd;
  logic        [  N_ENGINES-1:0]                          eng_sbe;
  logic        [  N_ENGINES-1:0]                          eng_dbe;
  tile_step_t                                             stop_step;

  logic        [  XW_DATA_W-1:0]                          wr_data;
  logic        [  TILE_LLRS-1:0]                          wr_hd;
  logic                                                   xw_we;
  logic        [TILE_ADDR_W-1:0]                          xw_waddr;

  logic        [TILE_ADDR_W-1:0]                          clear_addr_r;
  logic                                                   clear_done_r;
  logic                                                   scrub_rd;
  logic                                                   scrub_wb;
  logic        [TILE_ADDR_W-1:0]                          scrub_addr;
  logic        [  XW_DATA_W-1:0]                          scrub_data;
  logic                                                   ram_we;
  logic        [TILE_ADDR_W-1:0]                          ram_waddr;
  logic        [  XW_DATA_W-1:0]                          ram_wdata;
  logic        [ XW_CHECK_W-1:0]                          ram_wcheck;

  // line issue and hand-over, from the end of the clear
  cw_desc_t                                               cw_in;
  logic                                                   ctrl_cw_ready;

  always_comb begin
    cw_in       = i_cw;
    cw_in.valid = i_cw.valid && clear_done_r;
  end

  assign o_cw_ready = ctrl_cw_ready && clear_done_r;

  tnd_tpc_ctrl u_ctrl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_cw          (cw_in),
      .o_cw_ready    (ctrl_cw_ready),
      .o_release     (o_release),
      .o_release_half(o_release_half),
      .o_step        (step_s0),
      .o_llr_rd_en   (o_llr_rd_en),
      .o_llr_rd_half (o_llr_rd_half),
      .o_rd_addr     (rd_addr),
      .o_ext_rd_en   (dec_rd_en),
      .i_kill        (kill),
      .i_hd_rd_en    (i_hd_rd_en),
      .i_hd_rd_row   (i_hd_rd_addr[TILE_ADDR_W-1:GROUP_W]),
      .i_hd_release  (i_hd_release),
      .o_tmr_err     (tmr_err[0])
  );

  assign o_llr_rd_addr = rd_addr;

  // extrinsic and hard-decision RAM, read by the passes and by egress

  assign xw_re    = dec_rd_en || i_hd_rd_en || scrub_rd;
  assign xw_raddr = dec_rd_en ? rd_addr : i_hd_rd_en ? i_hd_rd_addr : scrub_addr;

  // every word is written with a zero codeword after reset, so a scrub read of a
  // word no codeword has reached yet finds no error
  tnd_clear_walk #(
      .DEPTH(2 ** TILE_ADDR_W)
  ) u_clear (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_addr (clear_addr_r),
      .o_done (clear_done_r),
      .o_err  (tmr_err[4])
  );

  assign ram_we    = !clear_done_r || xw_we || scrub_wb;
  assign ram_waddr = !clear_done_r ? clear_addr_r : xw_we ? xw_waddr : scrub_addr;
  assign ram_wdata = !clear_done_r ? '0 : xw_we ? wr_data : scrub_data;

  tnd_rf2p #(
      .DEPTH(256),
      .WIDTH(XW_W),
      .MACRO("fakeregfile_128x64")
  ) u_xw_ram (
      .i_clk  (i_clk),
      .i_re   (xw_re),
      .i_raddr(xw_raddr),
      .o_rdata(xw_rdata),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata({{(XW_W - XW_DATA_W - XW_CHECK_W){1'b0}}, ram_wcheck, ram_wdata})
  );

  tnd_secded_dec #(
      .DATA_W(XW_DATA_W)
  ) u_xw_dec (
      .i_data (xw_rdata[XW_DATA_W-1:0]),
      .i_check(xw_rdata[XW_DATA_W+:XW_CHECK_W]),
      .o_data (xw_fix),
      .o_sbe  (xw_sbe),
      .o_dbe  (xw_dbe)
  );

  logic unused_xw_pad;
  assign unused_xw_pad = ^xw_rdata[XW_W-1:XW_DATA_W+XW_CHECK_W];

  always_ff @(posedge i_clk) begin
    xw_rd_s1  <= dec_rd_en || i_hd_rd_en;
    hd_rd_s1  <= i_hd_rd_en;
    xw_s2     <= xw_fix;
    xw_sbe_s2 <= xw_rd_s1 && xw_sbe;
    xw_dbe_s2 <= xw_rd_s1 && xw_dbe;
  end

  assign o_hd_rd_data = xw_s2[XW_EXT_W+:TILE_LLRS];
  assign o_hd_rd_sbe = xw_sbe_s2;
  assign o_hd_rd_dbe = xw_dbe_s2;

  // a line counts the errors of its reads when it writes its results, egress reads and
  // the rin stores count at once
  assign line_done = wr_step.valid && wr_step.last && wr_step.tag.live;

  function automatic logic [SUM_W-1:0] error_sum(input logic [PEND_W-1:0] pending, input logic line,
                                                 input logic [ERR_CNT_W-1:0] count, input logic hd,
                                                 input logic [N_ENGINES-1:0] engines);
    logic [SUM_W-1:0] sum;
    sum = SUM_W'(pending) + (line ? SUM_W'(count) : '0) + SUM_W'(hd);
    for (int e = 0; e < N_ENGINES; e++) sum = sum + SUM_W'(engines[e]);
    return sum;
  endfunction

  function automatic logic [PEND_W-1:0] pend_left(input logic [SUM_W-1:0] sum);
    logic [SUM_W-1:0] left;
    left = (sum != '0) ? sum - SUM_W'(1) : '0;
    return (left > SUM_W'({PEND_W{1'b1}})) ? '1 : PEND_W'(left);
  endfunction

  assign sbe_sum = error_sum(
      sbe_pend_q, line_done, wr_step.tag.sbe_count, hd_rd_s1 && xw_sbe, eng_sbe
  );
  assign dbe_sum = error_sum(
      dbe_pend_q, line_done, wr_step.tag.dbe_count, hd_rd_s1 && xw_dbe, eng_dbe
  );
  assign sbe_pend_nxt = pend_left(sbe_sum);
  assign dbe_pend_nxt = pend_left(dbe_sum);

  tnd_tmr_reg #(
      .WIDTH(2 * PEND_W)
  ) u_pend_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({sbe_pend_nxt, dbe_pend_nxt}),
      .o_q    ({sbe_pend_q, dbe_pend_q}),
      .o_err  (tmr_err[5])
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_prot <= '0;
    end else begin
      o_prot.tmr_err <= |tmr_err;
      o_prot.sbe     <= (sbe_sum != '0);
      o_prot.dbe     <= (dbe_sum != '0);
      o_prot.fatal   <= 1'b0;
    end
  end

  assign first_pass_s2 = (step_s2.tag.pass == '0);

  // siso input: channel value plus weighted extrinsic value

  function automatic logic signed [RIN_W-1:0] siso_input(input logic signed [LLR_W-1:0] llr,
                                                         input logic signed [EXT_W-1:0] ext,
                                                         input logic [ALPHA_W-1:0] alpha);
    logic        [        EXT_W-2:0] mag;
    logic        [ALPHA_W+EXT_W-1:0] product;
    logic        [        EXT_W-1:0] scaled;
    logic signed [        RIN_W+1:0] sum;
    mag = ext[EXT_W-1] ? (EXT_W - 1)'(-ext) : (EXT_W - 1)'(ext);
    product = '0;
    for (int b = 0; b < ALPHA_W; b++) begin
      if (alpha[b]) product = product + ((ALPHA_W + EXT_W)'(mag) << b);
    end
    product = product + (ALPHA_W + EXT_W)'(16);
    scaled  = EXT_W'(product >> 5);
    sum     = (RIN_W + 2)'(llr) + (ext[EXT_W-1] ? -(RIN_W + 2)'(scaled) : (RIN_W + 2)'(scaled));
    if (sum > (RIN_W + 2)'(RIN_MAX)) sum = (RIN_W + 2)'(RIN_MAX);
    if (sum < -(RIN_W + 2)'(RIN_MAX)) sum = -(RIN_W + 2)'(RIN_MAX);
    return RIN_W'(sum);
  endfunction

  always_ff @(posedge i_clk) begin
    logic signed [TILE_LLRS-1:0][RIN_W-1:0] rin;
    for (int q = 0; q < TILE_LLRS; q++) begin
      logic signed [EXT_W-1:0] ext;
      ext    = use_ext_s2 ? xw_s2[q*EXT_W+:EXT_W] : '0;
      rin[q] = siso_input(i_llr_rd_data[q*LLR_W+:LLR_W], ext, step_s2.tag.alpha);
    end
    for (int e = 0; e < N_ENGINES; e++) begin
      for (int k = 0; k < TILE_DIM; k++) begin
        rin_s3[e][k] <= step_s2.tag.pass[0] ? rin[k*TILE_DIM+e] : rin[e*TILE_DIM+k];
      end
    end
  end

  // read steps follow the data, dropped if decoding has ended
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_s1    <= '0;
      step_s2    <= '0;
      step_s3    <= '0;
      use_ext_s1 <= 1'b0;
      use_ext_s2 <= 1'b0;
    end else begin
      step_s1 <= step_s0;
      use_ext_s1 <= dec_rd_en;
      step_s2 <= step_s1;
      use_ext_s2 <= use_ext_s1;
      step_s3 <= step_s2;
      step_s3.tag.sbe <= step_s2.tag.sbe || i_llr_rd_sbe || (use_ext_s2 && xw_sbe_s2);
      step_s3.tag.dbe <= step_s2.tag.dbe || i_llr_rd_dbe || (use_ext_s2 && xw_dbe_s2);
      // an llr tile counts in the first pass only, which reads it once
      step_s3.tag.sbe_count <= ERR_CNT_W'(i_llr_rd_sbe && first_pass_s2)
                             + ERR_CNT_W'(use_ext_s2 && xw_sbe_s2);
      step_s3.tag.dbe_count <= ERR_CNT_W'(i_llr_rd_dbe && first_pass_s2)
                             + ERR_CNT_W'(use_ext_s2 && xw_dbe_s2);
      if (kill) begin
        step_s1.tag.live <= 1'b0;
        step_s2.tag.live <= 1'b0;
        step_s3.tag.live <= 1'b0;
      end
    end
  end

  // engines

  tnd_tpc_seq #(
      .BANKS(N_BANKS)
  ) u_seq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_step      (step_s3),
      .i_kill      (kill),
      .o_ld_valid  (ld_valid),
      .o_ld_first  (ld_first),
      .o_ld_last   (ld_last),
      .o_ld_group  (ld_group),
      .o_ld_bank   (ld_bank),
      .o_ld_long   (ld_long),
      .o_ts_valid  (ts_valid),
      .o_ts_pattern(ts_pattern),
      .o_op_valid  (op_valid),
      .o_op_group  (op_group),
      .o_op_beta   (op_beta),
      .o_wr_step   (wr_step),
      .o_tmr_err   (tmr_err[1])
  );

  for (genvar e = 0; e < N_ENGINES; e++) begin : g_engine
    tnd_siso #(
        .BANKS(N_BANKS),
        .TESTS(N_TESTS)
    ) u_siso (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_ld_valid  (ld_valid),
        .i_ld_first  (ld_first),
        .i_ld_last   (ld_last),
        .i_ld_group  (ld_group),
        .i_ld_bank   (ld_bank),
        .i_ld_long   (ld_long),
        .i_ld_rin    (rin_s3[e]),
        .i_ts_valid  (ts_valid),
        .i_ts_pattern(ts_pattern),
        .i_op_valid  (op_valid),
        .i_op_group  (op_group),
        .i_op_beta   (op_beta),
        .o_ext       (eng_ext[e]),
        .o_hd        (eng_hd[e]),
        .o_sbe       (eng_sbe[e]),
        .o_dbe       (eng_dbe[e])
    );
  end

  // tile write

  always_comb begin
    wr_data = '0;
    for (int e = 0; e < N_ENGINES; e++) begin
      for (int k = 0; k < TILE_DIM; k++) begin
        int q;
        q                       = wr_step.tag.pass[0] ? k * TILE_DIM + e : e * TILE_DIM + k;
        wr_data[q*EXT_W+:EXT_W] = eng_ext[e][k];
        wr_data[XW_EXT_W+q]     = eng_hd[e][k];
      end
    end
  end

  assign wr_hd = wr_data[XW_EXT_W+:TILE_LLRS];
  assign xw_we = wr_step.valid && wr_step.tag.live;
  assign xw_waddr = wr_step.tag.pass[0] ? {wr_step.group, wr_step.tag.line} : {wr_step.tag.line, wr_step.group};

  tnd_secded_enc #(
      .DATA_W(XW_DATA_W)
  ) u_xw_enc (
      .i_data (ram_wdata),
      .o_check(ram_wcheck)
  );

  // a data memory visit never marks a word
  logic scrub_mark;
  logic unused_scrub_mark;
  assign unused_scrub_mark = scrub_mark;

  // scrub visit in the cycles both ports leave free; a tile write to the word
  // after the scrub read cancels the write-back, and a visit gives up after 64
  // busy cycles so a long decode does not hold the scrubber's walk
  tnd_scrub_visit #(
      .DATA_W    (XW_DATA_W),
      .ADDR_W    (TILE_ADDR_W),
      .CONTROL   (1'b0),
      .WAIT_LIMIT(64)
  ) u_scrub (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_enable (clear_done_r),
      .i_req    (i_scrub),
      .i_skip   (1'b0),
      .o_done   (o_scrub_done),
      .o_addr   (scrub_addr),
      .i_rd_free(!dec_rd_en && !i_hd_rd_en),
      .o_rd     (scrub_rd),
      .i_sbe    (xw_sbe),
      .i_dbe    (xw_dbe),
      .i_marked (1'b0),
      .i_fix    (xw_fix),
      .i_wb_free(clear_done_r && !xw_we),
      .o_wb     (scrub_wb),
      .o_wb_mark(scrub_mark),
      .o_wb_data(scrub_data),
      .i_hit    (xw_we && (xw_waddr == scrub_addr)),
      .o_evt    (o_scrub_evt)
  );

  // early stop and result; a rin store error comes out with the step it hit

  always_comb begin
    stop_step         = wr_step;
    stop_step.tag.dbe = wr_step.tag.dbe || (|eng_dbe);
  end

  tnd_tpc_stop u_stop (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr_step   (stop_step),
      .i_wr_hd     (wr_hd),
      .o_done      (o_done),
      .i_done_ready(i_done_ready),
      .o_kill      (kill),
      .o_tmr_err   (tmr_err[2])
  );

  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_init_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (clear_done_r),
      .o_q    (o_init_done),
      .o_err  (tmr_err[3])
  );

`ifndef SYNTHESIS
  // egress reads only while the passes leave the port free
  a_no_write_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !clear_done_r |-> !xw_we);
  a_line_errors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    line_done |-> (int'(wr_step.tag.sbe_count) <= 2 * VEC_MAX / TILE_DIM)
               && (int'(wr_step.tag.dbe_count) <= 2 * VEC_MAX / TILE_DIM));
  a_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(dec_rd_en && i_hd_rd_en));
  a_write_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    xw_we |-> !(o_done.valid && !i_done_ready && (wr_step.tag.pass == '0) && (wr_step.tag.line == '0)));
`endif

endmodule
