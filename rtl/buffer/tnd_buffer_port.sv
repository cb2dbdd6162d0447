module tnd_buffer_port
  import tnd_pkg::*;
  import tnd_buffer_pkg::*;
#(
    parameter int RD_DEPTH = 2,
    parameter int WR_DEPTH = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // capture writes, never refused
    input buf_wr_t i_fe_wr,

    // read clients (detector, timing, carrier)
    input  buf_rd_req_t [N_RD_CLIENTS-1:0] i_rd,
    output logic        [N_RD_CLIENTS-1:0] o_rd_ready,
    output buf_rd_rsp_t [N_RD_CLIENTS-1:0] o_rd,

    // symbol writes
    input  buf_wr_t i_tr_wr,
    output logic    o_tr_wr_ready,
    output logic    o_tr_wr_idle,
    output logic    o_tr_wr_lost,

    // link reads, served by the allocator
    output logic [N_RD_CLIENTS-1:0]             o_lrd_req,
    output logic [N_RD_CLIENTS-1:0][PAGE_W-1:0] o_lrd_page,
    input  logic [N_RD_CLIENTS-1:0]             i_lrd_gnt,
    input  logic [N_RD_CLIENTS-1:0]             i_lrd_valid,
    input  logic [      PAGE_W-1:0]             i_lrd_next,
    input  logic                                i_lrd_sbe,
    input  logic                                i_lrd_dbe,

    // scrubber slot: one read outstanding, then its write-back
    input  buf_rd_req_t i_scrub_rd,
    output logic        o_scrub_rd_ready,
    output buf_rd_rsp_t o_scrub_rd,
    input  buf_wr_t     i_scrub_wb,
    output logic        o_scrub_wb_ready,

    // words below the clear pointer hold codewords
    output logic [PAGE_W-1:0] o_clear_page,
    output logic              o_clear_done,

    output prot_cnt_t o_prot
);

  localparam int N_DATA = 5;
  localparam int SEL_W = 3;
  localparam int DC_TRWR = 3;
  localparam int DC_SCRUB = 4;
  localparam int REQ_W = 1 + WORD_ADDR_W;
  localparam int WR_W = WORD_ADDR_W + WORD_W;
  localparam int N_TMR = 10;

  // a marked word is read with syndrome 768 and odd parity, which no data or
  // check bit position gives, so it lies three flips away from every codeword
  localparam logic [WORD_CHECK_W-1:0] WORD_MARK = WORD_CHECK_W'(11'b111_0000_0000);

  logic [       N_TMR-1:0]                  tmr_err;

  // client queues
  logic [N_RD_CLIENTS-1:0][      REQ_W-1:0] rq_data;
  logic [N_RD_CLIENTS-1:0]                  rq_empty;
  logic [N_RD_CLIENTS-1:0]                  rq_full;
  logic [N_RD_CLIENTS-1:0]                  rq_pop;
  logic [N_RD_CLIENTS-1:0]                  rq_link;
  logic [N_RD_CLIENTS-1:0][WORD_ADDR_W-1:0] rq_addr;
  logic [N_RD_CLIENTS-1:0]                  rq_sbe;
  logic [N_RD_CLIENTS-1:0]                  rq_dbe;

  logic [        WR_W-1:0]                  wq_data;
  logic                                     wq_empty;
  logic                                     wq_full;
  logic                                     wq_pop;
  logic                                     wq_data_sbe;
  logic                                     wq_data_dbe;
  logic                                     wq_addr_sbe;
  logic                                     wq_addr_dbe;
  logic                                     wq_addr_empty;
  logic                                     wq_addr_full;
  logic [ WORD_ADDR_W-1:0]                  wq_key;
  logic                                     wq_key_sbe;
  logic                                     wq_key_dbe;
  logic                                     wq_key_empty;
  logic                                     wq_key_full;
  logic                                     wq_lost;

  // arbitration
  logic [      N_DATA-1:0]                  want;
  logic [       SEL_W-1:0]                  turn_r;
  logic [       SEL_W-1:0]                  turn_nxt;
  logic [       SEL_W-1:0]                  sel;
  logic                                     sel_any;
  logic                                     grant_fe;
  logic                                     grant_client;
  logic                                     scrub_is_wb;

  logic                                     op_valid;
  logic                                     op_we;
  logic [ WORD_ADDR_W-1:0]                  op_addr;
  logic [      WORD_W-1:0]                  op_wdata;
  logic                                     op_scrub_rd;
  logic                                     op_poison;
  logic                                     op_bad_req;

  // scrub write-back cancel
  logic                                     scrub_pend_r;
  logic                                     scrub_pend_nxt;
  logic [ WORD_ADDR_W-1:0]                  scrub_addr_r;
  logic [ WORD_ADDR_W-1:0]                  scrub_addr_nxt;
  logic                                     scrub_cancel_r;
  logic                                     scrub_cancel_nxt;
  logic                                     scrub_wb_drop;

  // write-back of a word a client read found broken
  logic                                     fix_pend_r;
  logic                                     fix_pend_nxt;
  logic                                     fix_wrote_r;
  logic                                     fix_mark_r;
  logic                                     fix_mark_nxt;
  logic [ WORD_ADDR_W-1:0]                  fix_addr_r;
  logic [ WORD_ADDR_W-1:0]                  fix_addr_nxt;
  logic [      WORD_W-1:0]                  fix_data_r;
  logic                                     fix_go;
  logic                                     fix_match;
  logic                                     fix_take;
  logic                                     fix_stale;
  logic                                     client_rd;
  logic                                     scrub_rd;
  logic [ WORD_ADDR_W-1:0]                  s2_addr_r;

  // clear walk after reset
  logic [ WORD_ADDR_W-1:0]                  clear_addr_r;
  logic [ WORD_ADDR_W-1:0]                  clear_addr_nxt;
  logic                                     clear_done_r;
  logic                                     clear_done_nxt;
  logic                                     clear_write;

  // ram stage and read return
  logic                                     s1_valid_r;
  logic                                     s1_we_r;
  logic [ WORD_ADDR_W-1:0]                  s1_addr_r;
  logic [      WORD_W-1:0]                  s1_wdata_r;
  logic [       SEL_W-1:0]                  s1_client_r;
  logic [WORD_CHECK_W-1:0]                  s1_check;
  logic                                     s1_poison_r;
  logic                                     s1_bad_req_r;
  logic                                     s2_bad_req_r;
  logic                                     s2_valid_r;
  logic [       SEL_W-1:0]                  s2_client_r;
  logic [      WORD_W-1:0]                  ram_rdata;
  logic [WORD_CHECK_W-1:0]                  ram_rcheck;
  logic [      WORD_W-1:0]                  dec_data;
  logic                                     dec_sbe;
  logic                                     dec_dbe;
  logic [WORD_CHECK_W-1:0]                  rd_check;
  logic                                     rd_marked;
  logic                                     rd_sbe;
  logic                                     rd_dbe;

  logic [N_RD_CLIENTS-1:0]                  rsp_valid_r;
  logic [N_RD_CLIENTS-1:0]                  rsp_sbe_r;
  logic [N_RD_CLIENTS-1:0]                  rsp_dbe_r;
  logic                                     scrub_rsp_valid_r;
  logic [      WORD_W-1:0]                  rsp_data_r;
  logic [      PAGE_W-1:0]                  rsp_next_r;
  logic                                     prot_sbe_r;
  logic                                     prot_dbe_r;
  logic [      PCNT_W-1:0]                  queue_sbe_r;
  logic [      PCNT_W-1:0]                  queue_dbe_r;
  logic [      PCNT_W-1:0]                  queue_fatal_r;

  // a request with a double-bit error takes the word path and is answered
  // with dbe, so the client sees an uncorrectable read of its own request
  for (genvar c = 0; c < N_RD_CLIENTS; c++) begin : g_rq
    tnd_ecc_fifo #(
        .WIDTH(REQ_W),
        .DEPTH(RD_DEPTH)
    ) u_rq (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_push   (i_rd[c].valid && o_rd_ready[c]),
        .i_data   ({i_rd[c].link, i_rd[c].addr}),
        .i_pop    (rq_pop[c]),
        .o_data   (rq_data[c]),
        .o_empty  (rq_empty[c]),
        .o_full   (rq_full[c]),
        .o_sbe    (rq_sbe[c]),
        .o_dbe    (rq_dbe[c]),
        .o_tmr_err(tmr_err[c])
    );
    assign rq_link[c]    = rq_data[c][REQ_W-1] && !rq_dbe[c];
    assign rq_addr[c]    = rq_dbe[c] ? '0 : rq_data[c][WORD_ADDR_W-1:0];
    assign o_rd_ready[c] = i_enable && !rq_full[c];
    assign o_lrd_req[c]  = !rq_empty[c] && rq_link[c];
    assign o_lrd_page[c] = rq_addr[c][PAGE_W-1:0];
  end

  logic unused_scrub_link;

  assign unused_scrub_link = i_scrub_rd.link;

  // symbol writes: address and data carry codes of their own, so a data
  // error is written on as a marked word at the right address
  tnd_ecc_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(WR_DEPTH)
  ) u_wq (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (i_tr_wr.valid && o_tr_wr_ready),
      .i_data   (i_tr_wr.data),
      .i_pop    (wq_pop),
      .o_data   (wq_data[WORD_W-1:0]),
      .o_empty  (wq_empty),
      .o_full   (wq_full),
      .o_sbe    (wq_data_sbe),
      .o_dbe    (wq_data_dbe),
      .o_tmr_err(tmr_err[3])
  );

  tnd_ecc_fifo #(
      .WIDTH(WORD_ADDR_W),
      .DEPTH(WR_DEPTH)
  ) u_wq_addr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (i_tr_wr.valid && o_tr_wr_ready),
      .i_data   (i_tr_wr.addr),
      .i_pop    (wq_pop),
      .o_data   (wq_data[WR_W-1:WORD_W]),
      .o_empty  (wq_addr_empty),
      .o_full   (wq_addr_full),
      .o_sbe    (wq_addr_sbe),
      .o_dbe    (wq_addr_dbe),
      .o_tmr_err(tmr_err[7])
  );

  // the address is kept once more under a code of its own, so a word whose
  // address entry is lost still reaches its page and is written marked there
  tnd_ecc_fifo #(
      .WIDTH(WORD_ADDR_W),
      .DEPTH(WR_DEPTH)
  ) u_wq_key (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (i_tr_wr.valid && o_tr_wr_ready),
      .i_data   (i_tr_wr.addr),
      .i_pop    (wq_pop),
      .o_data   (wq_key),
      .o_empty  (wq_key_empty),
      .o_full   (wq_key_full),
      .o_sbe    (wq_key_sbe),
      .o_dbe    (wq_key_dbe),
      .o_tmr_err(tmr_err[8])
  );

  assign wq_lost       = wq_addr_dbe && wq_key_dbe;
  assign o_tr_wr_ready = i_enable && !wq_full;
  assign o_tr_wr_idle  = wq_empty;
  assign o_tr_wr_lost  = wq_pop && wq_lost;

  // capture writes take the port at once; the others share it round-robin
  always_comb begin
    for (int c = 0; c < N_RD_CLIENTS; c++) want[c] = !rq_empty[c] && !rq_link[c];
    want[DC_TRWR]  = !wq_empty;
    want[DC_SCRUB] = i_scrub_rd.valid || i_scrub_wb.valid || fix_pend_r;
  end

  always_comb begin
    sel     = turn_r;
    sel_any = 1'b0;
    for (int k = N_DATA - 1; k >= 0; k--) begin
      if (want[data_index(turn_r, SEL_W'(k))]) begin
        sel     = data_index(turn_r, SEL_W'(k));
        sel_any = 1'b1;
      end
    end
  end

  function automatic logic [SEL_W-1:0] data_index(input logic [SEL_W-1:0] base,
                                                  input logic [SEL_W-1:0] k);
    logic [SEL_W:0] idx;
    idx = (SEL_W + 1)'(base) + (SEL_W + 1)'(k);
    if (int'(idx) >= N_DATA) idx = idx - (SEL_W + 1)'(N_DATA);
    return idx[SEL_W-1:0];
  endfunction

  assign grant_fe     = i_fe_wr.valid && i_enable;
  assign clear_write  = !grant_fe && !clear_done_r;
  assign grant_client = !grant_fe && sel_any && clear_done_r;
  assign scrub_is_wb  = i_scrub_wb.valid;
  assign turn_nxt     = grant_client ? data_index(sel, SEL_W'(1)) : turn_r;

  always_comb begin
    rq_pop = i_lrd_gnt;
    for (int c = 0; c < N_RD_CLIENTS; c++) begin
      if (grant_client && (int'(sel) == c)) rq_pop[c] = 1'b1;
    end
  end

  assign wq_pop           = grant_client && (int'(sel) == DC_TRWR);
  assign fix_go           = grant_client && (int'(sel) == DC_SCRUB) && fix_pend_r;
  assign o_scrub_wb_ready = grant_client && (int'(sel) == DC_SCRUB) && !fix_pend_r && scrub_is_wb;
  assign o_scrub_rd_ready = grant_client && (int'(sel) == DC_SCRUB) && !fix_pend_r && !scrub_is_wb;

  always_comb begin
    op_valid    = 1'b0;
    op_we       = 1'b0;
    op_addr     = '0;
    op_wdata    = '0;
    op_scrub_rd = 1'b0;
    op_poison   = 1'b0;
    op_bad_req  = 1'b0;
    if (grant_fe) begin
      op_valid = 1'b1;
      op_we    = 1'b1;
      op_addr  = i_fe_wr.addr;
      op_wdata = i_fe_wr.data;
    end else if (grant_client) begin
      op_valid = 1'b1;
      if (int'(sel) < N_RD_CLIENTS) begin
        op_addr    = rq_addr[sel[1:0]];
        op_bad_req = rq_dbe[sel[1:0]];
      end else if (int'(sel) == DC_TRWR) begin
        // a lost address takes the key's, and the word is marked so that its
        // burst carries the error; with both lost the write is dropped
        op_valid  = !wq_lost;
        op_we     = 1'b1;
        op_addr   = wq_addr_dbe ? wq_key : wq_data[WR_W-1:WORD_W];
        op_wdata  = wq_data[WORD_W-1:0];
        op_poison = wq_data_dbe || wq_addr_dbe;
      end else if (fix_pend_r) begin
        op_we     = 1'b1;
        op_addr   = fix_addr_r;
        op_wdata  = fix_data_r;
        op_poison = fix_mark_r;
      end else if (scrub_is_wb) begin
        op_valid = !scrub_wb_drop;
        op_we    = 1'b1;
        op_addr  = i_scrub_wb.addr;
        op_wdata = i_scrub_wb.data;
      end else begin
        op_addr     = i_scrub_rd.addr;
        op_scrub_rd = 1'b1;
      end
    end else if (clear_write) begin
      op_valid = 1'b1;
      op_we    = 1'b1;
      op_addr  = clear_addr_r;
    end
  end

  // a functional write to the word that the scrubber has read cancels its
  // write-back, which would otherwise restore the old contents, and a
  // write-back without its read is dropped as well
  assign scrub_wb_drop = !scrub_pend_r || scrub_cancel_r || (i_scrub_wb.addr != scrub_addr_r);

  always_comb begin
    scrub_pend_nxt   = scrub_pend_r;
    scrub_addr_nxt   = scrub_addr_r;
    scrub_cancel_nxt = scrub_cancel_r;
    if (op_valid && op_we && !o_scrub_wb_ready && scrub_pend_r && (op_addr == scrub_addr_r)) begin
      scrub_cancel_nxt = 1'b1;
    end
    if (o_scrub_wb_ready) begin
      scrub_pend_nxt   = 1'b0;
      scrub_cancel_nxt = 1'b0;
    end
    if (op_scrub_rd) begin
      scrub_pend_nxt   = 1'b1;
      scrub_addr_nxt   = op_addr;
      scrub_cancel_nxt = 1'b0;
    end
  end

  // a client read that finds a new error has the word written back in the scrubber's slot,
  // corrected or marked, so no later read counts it again. Reads of the word before the
  // write-back lands are the same error. One write-back is held at a time, and a capture or
  // symbol write of the word first cancels it
  assign client_rd = s2_valid_r && (int'(s2_client_r) < N_RD_CLIENTS);
  assign scrub_rd = s2_valid_r && (int'(s2_client_r) == DC_SCRUB);
  assign fix_match = (fix_pend_r || fix_wrote_r) && (s2_addr_r == fix_addr_r);
  assign fix_take = client_rd && (rd_sbe || dec_dbe) && !fix_match && !fix_pend_r && !fix_stale;

  // a write of the word granted since the read has already replaced it
  assign fix_stale = (s1_valid_r && s1_we_r && (s1_addr_r == s2_addr_r))
                   || (op_valid && op_we && (op_addr == s2_addr_r));

  always_comb begin
    fix_pend_nxt = fix_pend_r;
    fix_addr_nxt = fix_addr_r;
    fix_mark_nxt = fix_mark_r;
    if (fix_go || (op_valid && op_we && fix_pend_r && (op_addr == fix_addr_r))) fix_pend_nxt = 1'b0;
    if (fix_take) begin
      fix_pend_nxt = 1'b1;
      fix_addr_nxt = s2_addr_r;
      fix_mark_nxt = dec_dbe;
    end
  end

  tnd_tmr_reg #(
      .WIDTH(WORD_ADDR_W + 3)
  ) u_fix_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({fix_pend_nxt, fix_go, fix_mark_nxt, fix_addr_nxt}),
      .o_q    ({fix_pend_r, fix_wrote_r, fix_mark_r, fix_addr_r}),
      .o_err  (tmr_err[9])
  );

  always_ff @(posedge i_clk) begin
    if (fix_take) fix_data_r <= dec_data;
  end

  tnd_tmr_reg #(
      .WIDTH(SEL_W)
  ) u_turn_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (turn_nxt),
      .o_q    (turn_r),
      .o_err  (tmr_err[4])
  );

  tnd_tmr_reg #(
      .WIDTH(WORD_ADDR_W + 2)
  ) u_scrub_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({scrub_pend_nxt, scrub_cancel_nxt, scrub_addr_nxt}),
      .o_q    ({scrub_pend_r, scrub_cancel_r, scrub_addr_r}),
      .o_err  (tmr_err[5])
  );

  // every word gets a zero codeword in cycles that capture writes leave
  // free; pages ahead of the walk are not granted, so it never meets a
  // functional write
  assign clear_addr_nxt = clear_write ? clear_addr_r + 1'b1 : clear_addr_r;
  assign clear_done_nxt = clear_done_r || (clear_write && (int'(clear_addr_r) == BUF_WORDS - 1));

  tnd_tmr_reg #(
      .WIDTH(WORD_ADDR_W + 1)
  ) u_clear_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({clear_done_nxt, clear_addr_nxt}),
      .o_q    ({clear_done_r, clear_addr_r}),
      .o_err  (tmr_err[6])
  );

  assign o_clear_page = clear_addr_r[WORD_ADDR_W-1:1];
  assign o_clear_done = clear_done_r;

  // ram access one cycle after the grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= op_valid;
      s2_valid_r <= s1_valid_r && !s1_we_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_we_r      <= op_we;
    s1_addr_r    <= op_addr;
    s1_wdata_r   <= op_wdata;
    s1_poison_r  <= op_poison;
    s1_bad_req_r <= op_bad_req;
    s2_bad_req_r <= s1_bad_req_r;
    s2_addr_r    <= s1_addr_r;
    s1_client_r  <= grant_fe ? SEL_W'(DC_TRWR) : sel;
    s2_client_r  <= s1_client_r;
  end

  tnd_secded_enc #(
      .DATA_W(WORD_W)
  ) u_enc (
      .i_data (s1_wdata_r),
      .o_check(s1_check)
  );

  tnd_spram #(
      .DEPTH(BUF_WORDS),
      .WIDTH(WORD_W),
      .MACRO("fakeram7_256x256")
  ) u_data_ram (
      .i_clk  (i_clk),
      .i_en   (s1_valid_r && i_rst_n),
      .i_we   (s1_we_r),
      .i_addr (s1_addr_r),
      .i_wdata(s1_wdata_r),
      .o_rdata(ram_rdata)
  );

  // marked words
  tnd_spram #(
      .DEPTH(BUF_WORDS),
      .WIDTH(WORD_CHECK_W),
      .MACRO("fakeram_512x8")
  ) u_check_ram (
      .i_clk  (i_clk),
      .i_en   (s1_valid_r && i_rst_n),
      .i_we   (s1_we_r),
      .i_addr (s1_addr_r),
      .i_wdata(s1_poison_r ? s1_check ^ WORD_MARK : s1_check),
      .o_rdata(ram_rcheck)
  );

  tnd_secded_dec #(
      .DATA_W(WORD_W)
  ) u_dec (
      .i_data (ram_rdata),
      .i_check(ram_rcheck),
      .o_data (dec_data),
      .o_sbe  (dec_sbe),
      .o_dbe  (dec_dbe)
  );

  // the decoder takes a marked word for a single error at a position that
  // does not exist, so the mark is found by its syndrome and was counted
  // when its write left the queue
  tnd_secded_enc #(
      .DATA_W(WORD_W)
  ) u_rd_enc (
      .i_data (ram_rdata),
      .o_check(rd_check)
  );

  assign rd_marked = (rd_check ^ ram_rcheck) == WORD_MARK;
  assign rd_sbe    = dec_sbe && !rd_marked;
  assign rd_dbe    = dec_dbe || rd_marked;

  // responses three cycles after the grant on either path
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r       <= '0;
      scrub_rsp_valid_r <= 1'b0;
      prot_sbe_r        <= 1'b0;
      prot_dbe_r        <= 1'b0;
      queue_sbe_r       <= '0;
      queue_dbe_r       <= '0;
      queue_fatal_r     <= '0;
    end else begin
      for (int c = 0; c < N_RD_CLIENTS; c++) begin
        rsp_valid_r[c] <= i_lrd_valid[c] || (s2_valid_r && (int'(s2_client_r) == c));
      end
      scrub_rsp_valid_r <= s2_valid_r && (int'(s2_client_r) == DC_SCRUB);
      // a scrub read leaves a double error in a data word to the word's reader
      prot_sbe_r <= (client_rd || scrub_rd) && rd_sbe && !fix_match;
      prot_dbe_r <= client_rd && dec_dbe && !fix_match;
      queue_sbe_r <= count_ones(
          {
            1'b0,
            rq_pop & rq_sbe,
            wq_pop && wq_data_sbe,
            wq_pop && wq_addr_sbe,
            wq_pop && wq_key_sbe
          }
      );
      queue_dbe_r <= count_ones(
          {
            1'b0,
            rq_pop & rq_dbe,
            wq_pop && wq_data_dbe,
            wq_pop && wq_addr_dbe,
            wq_pop && wq_key_dbe
          }
      );
      queue_fatal_r <= count_ones({3'b000, rq_pop & rq_dbe, wq_pop && wq_lost});
    end
  end

  always_ff @(posedge i_clk) begin
    rsp_data_r <= dec_data;
    rsp_next_r <= i_lrd_next;
    for (int c = 0; c < N_RD_CLIENTS; c++) begin
      rsp_sbe_r[c] <= i_lrd_valid[c] ? i_lrd_sbe : rd_sbe;
      rsp_dbe_r[c] <= i_lrd_valid[c] ? i_lrd_dbe : (rd_dbe || s2_bad_req_r);
    end
  end

  always_comb begin
    for (int c = 0; c < N_RD_CLIENTS; c++) begin
      o_rd[c].valid = rsp_valid_r[c];
      o_rd[c].data  = rsp_data_r;
      o_rd[c].next  = rsp_next_r;
      o_rd[c].sbe   = rsp_valid_r[c] && rsp_sbe_r[c];
      o_rd[c].dbe   = rsp_valid_r[c] && rsp_dbe_r[c];
    end
    o_scrub_rd.valid = scrub_rsp_valid_r;
    o_scrub_rd.data  = rsp_data_r;
    o_scrub_rd.next  = '0;
    o_scrub_rd.sbe   = scrub_rsp_valid_r && prot_sbe_r;
    o_scrub_rd.dbe   = scrub_rsp_valid_r && prot_dbe_r;
  end

  // data and request errors are flagged to the reader; a write with both addresses lost is fatal
  always_comb begin
    o_prot         = '0;
    o_prot.tmr_err = |tmr_err;
    o_prot.sbe     = PCNT_W'(prot_sbe_r) + queue_sbe_r;
    o_prot.dbe     = PCNT_W'(prot_dbe_r) + queue_dbe_r;
    o_prot.fatal   = queue_fatal_r;
  end

`ifndef SYNTHESIS
  for (genvar c = 0; c < N_RD_CLIENTS; c++) begin : g_a_rq
    a_rd_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd[c].valid && !o_rd_ready[c] |=> i_rd[c].valid && $stable(
        i_rd[c]
    ));
    a_link_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd[c].valid && i_rd[c].link |-> int'(i_rd[c].addr) < N_PAGES);
    a_word_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd[c].valid && !i_rd[c].link |-> int'(i_rd[c].addr) < BUF_WORDS);
    a_one_rsp :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_lrd_valid[c] && s2_valid_r && (int'(s2_client_r) == c)));
  end
  a_wr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tr_wr.valid && !o_tr_wr_ready |=> i_tr_wr.valid && $stable(
      i_tr_wr
  ));
  a_wq_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wq_empty == wq_addr_empty) && (wq_full == wq_addr_full)
      && (wq_empty == wq_key_empty) && (wq_full == wq_key_full));
  a_wq_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_pop |-> !wq_empty);
  a_clear_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !clear_done_r && i_fe_wr.valid |-> i_fe_wr.addr[WORD_ADDR_W-1:1] < o_clear_page);
  a_clear_scrub :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !clear_done_r |-> !i_scrub_rd.valid && !i_scrub_wb.valid);
  a_fe_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fe_wr.valid |-> int'(i_fe_wr.addr) < BUF_WORDS);
  a_tr_wr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tr_wr.valid |-> int'(i_tr_wr.addr) < BUF_WORDS);
  a_fe_skid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fe_wr.valid |=> s1_valid_r && s1_we_r && (s1_addr_r == $past(
      i_fe_wr.addr
  )));
  a_scrub_cancel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scrub_pend_r && op_valid && op_we && !o_scrub_wb_ready && (op_addr == scrub_addr_r)
      |=> scrub_cancel_r || !scrub_pend_r);
`endif

endmodule
