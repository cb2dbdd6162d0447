module tnd_timing_recovery
  import tnd_pkg::*;
  import tnd_tr_pkg::*;
#(
    parameter int BUILT_LANES = N_TR_LANES,
    parameter int TAG_DEPTH   = 16,
    parameter int TABLE_DEPTH = BIAS_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the scrub pacing is used
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input  tr_job_t i_job,
    output logic    o_job_ready,

    output buf_rd_req_t              o_rd,
    input  logic                     i_rd_ready,
    input  buf_rd_rsp_t              i_rd,
    output buf_wr_t                  o_wr,
    input  logic                     i_wr_ready,
    output logic                     o_page_req,
    input  logic                     i_page_gnt,
    input  logic        [PAGE_W-1:0] i_page,
    output link_wr_t                 o_link_wr,
    output chain_free_t              o_page_free,
    output tr_rsp_t                  o_rsp,

    // bias table
    input  tbus_req_t i_tbus,
    output tbus_rsp_t o_tbus_rsp,

    output prot_evt_t o_prot,
    output logic      o_init_done
);

  localparam int LANES = N_TR_LANES;
  localparam int LANE_W = $clog2(LANES);
  localparam int N_ST = ST_LOOP;
  localparam int TAG_W = LANE_W + 2;
  localparam int DEST_W = LANE_W + WORD_ADDR_W;
  // the four lanes complete a word every 32 cycles at most, so two words are enough
  localparam int WQ_DEPTH = 2;
  localparam int WQ_COUNT_W = $clog2(WQ_DEPTH + 1);
  localparam int TAG_COUNT_W = $clog2(TAG_DEPTH + 1);

  // per-lane signals
  logic    [LANES-1:0]                  lane_idle;
  logic    [LANES-1:0]                  lane_run;
  logic    [LANES-1:0]                  lane_sym_ok;
  logic    [LANES-1:0][      POS_W-1:0] lane_pos;
  logic    [LANES-1:0][   SAMPLE_W-1:0] lane_ent_limit;
  logic    [LANES-1:0][      LEN_W-1:0] lane_k;
  logic    [LANES-1:0][      LEN_W-1:0] lane_n_symbols;
  logic    [LANES-1:0][   OFFSET_W-1:0] lane_offset;
  logic    [LANES-1:0][   2*WORD_W-1:0] lane_ring;
  entry_t  [LANES-1:0]                  lane_prev;
  logic    [LANES-1:0][        V_W-1:0] lane_v;
  logic    [LANES-1:0][    INTEG_W-1:0] lane_integ;
  logic    [LANES-1:0][      ACC_W-1:0] lane_acc;
  logic    [LANES-1:0]                  lane_out_ok;
  logic    [LANES-1:0][WORD_ADDR_W-1:0] lane_push_addr;
  logic    [LANES-1:0][     WORD_W-1:0] lane_word;
  logic    [LANES-1:0]                  lane_rd_want;
  logic    [LANES-1:0]                  lane_rd_link;
  logic    [LANES-1:0]                  lane_rd_slot;
  logic    [LANES-1:0][WORD_ADDR_W-1:0] lane_rd_addr;
  logic    [LANES-1:0]                  lane_page_want;
  logic    [LANES-1:0]                  lane_page_first;
  logic    [LANES-1:0][     PAGE_W-1:0] lane_page_tail;
  logic    [LANES-1:0]                  lane_free_want;
  logic    [LANES-1:0][     PAGE_W-1:0] lane_free_page;
  logic    [LANES-1:0][     PAGE_W-1:0] lane_free_tail;
  logic    [LANES-1:0]                  lane_rsp_want;
  tr_rsp_t [LANES-1:0]                  lane_rsp;
  logic    [LANES-1:0]                  lane_tmr_err;

  logic    [LANES-1:0]                  start;
  logic    [LANES-1:0]                  bias_valid;
  logic    [LANES-1:0]                  issue;
  logic    [LANES-1:0]                  out_valid;
  logic    [LANES-1:0]                  word_done;
  logic    [LANES-1:0]                  loop_valid;
  logic    [LANES-1:0]                  acc_valid;
  logic    [LANES-1:0]                  rd_take;
  logic    [LANES-1:0]                  rsp_word;
  logic    [LANES-1:0]                  rsp_link;
  logic    [LANES-1:0]                  page_gnt;
  logic    [LANES-1:0]                  free_take;
  logic    [LANES-1:0]                  rsp_take;

  // control registers
  typedef struct packed {
    link_wr_t    link_wr;
    chain_free_t page_free;
    tr_rsp_t     rsp;
  } port_t;

  port_t port_nxt, port_r;
  buf_rd_req_t rd_nxt, rd_r;
  logic [LANE_W-1:0] slot_nxt, slot_r;
  logic [LANE_W-1:0] rr_nxt, rr_r;
  logic [N_ST:1] sv_nxt, sv_r;
  logic       init_r;
  logic [7:0] tmr_err;

  tnd_tmr_reg #(
      .WIDTH($bits(port_t))
  ) u_port_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (port_nxt),
      .o_q    (port_r),
      .o_err  (tmr_err[1])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(buf_rd_req_t))
  ) u_rd_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (rd_nxt),
      .o_q    (rd_r),
      .o_err  (tmr_err[2])
  );

  tnd_tmr_reg #(
      .WIDTH(2 * LANE_W + N_ST)
  ) u_seq_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({slot_nxt, rr_nxt, sv_nxt}),
      .o_q    ({slot_r, rr_r, sv_r}),
      .o_err  (tmr_err[3])
  );

  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_init_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (1'b1),
      .o_q    (init_r),
      .o_err  (tmr_err[4])
  );

  // round-robin pick starting at rr_r
  function automatic logic [LANE_W-1:0] pick(input logic [LANES-1:0] want,
                                             input logic [LANE_W-1:0] first);
    logic [LANE_W-1:0] lane;
    pick = first;
    for (int j = LANES - 1; j >= 0; j--) begin
      lane = first + LANE_W'(j);
      if (want[lane]) pick = lane;
    end
  endfunction

  function automatic logic [LANES-1:0] lane_bit(input logic [LANE_W-1:0] lane);
    return LANES'(1) << lane;
  endfunction

  // job intake, first strobe, offset sum and gain
  logic                          accept;
  logic        [     LANE_W-1:0] idle_lane;
  logic        [      POS_W-1:0] first_pos;
  logic signed [      ACC_W-1:0] acc_init;
  logic        [LOOP_GAIN_W-1:0] gain;
  logic                          bias_dbe;
  prot_evt_t                     start_prot;

  tnd_tr_start #(
      .TABLE_DEPTH(TABLE_DEPTH)
  ) u_start (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_init          (init_r),
      .i_scrub_enable  (i_cfg.scrub_enable),
      .i_scrub_interval(i_cfg.scrub_interval),
      .i_job           (i_job),
      .i_lane_idle     (lane_idle),
      .o_job_ready     (o_job_ready),
      .o_accept        (accept),
      .o_start         (start),
      .o_start_lane    (idle_lane),
      .o_bias_valid    (bias_valid),
      .o_first_pos     (first_pos),
      .o_acc_init      (acc_init),
      .o_gain          (gain),
      .o_bias_dbe      (bias_dbe),
      .i_tbus          (i_tbus),
      .o_tbus_rsp      (o_tbus_rsp),
      .o_prot          (start_prot)
  );

  // position, offset sum, interpolation, detector and loop filter
  logic                      adv;
  logic        [  POS_W-1:0] next_pos;
  logic                      issue_last;
  logic        [ LANE_W-1:0] acc_lane;
  logic                      acc_window;
  logic signed [  ACC_W-1:0] acc_sum;
  entry_t                    symbol;
  logic        [ LANE_W-1:0] sym_lane;
  logic        [  LEN_W-1:0] sym_k;
  logic                      sym_last;
  logic        [ LANE_W-1:0] loop_lane;
  logic                      loop_last;
  logic signed [    V_W-1:0] loop_v;
  logic signed [INTEG_W-1:0] loop_integ;
  logic                      datapath_err;

  tnd_tr_datapath u_datapath (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_adv       (adv),
      .i_start     (start),
      .i_kp_shift  (i_job.kp_shift),
      .i_ki_shift  (i_job.ki_shift),
      .i_kp2_shift (i_job.kp2_shift),
      .i_ki2_shift (i_job.ki2_shift),
      .i_bias_valid(bias_valid),
      .i_gain      (gain),
      .i_slot      (slot_r),
      .i_ring      (lane_ring),
      .i_pos       (lane_pos),
      .i_ent_limit (lane_ent_limit),
      .i_k         (lane_k),
      .i_n_symbols (lane_n_symbols),
      .i_offset    (lane_offset),
      .i_prev      (lane_prev),
      .i_v         (lane_v),
      .i_integ     (lane_integ),
      .i_acc       (lane_acc),
      .o_next_pos  (next_pos),
      .o_issue_last(issue_last),
      .o_acc_lane  (acc_lane),
      .o_acc_window(acc_window),
      .o_acc       (acc_sum),
      .o_symbol    (symbol),
      .o_sym_lane  (sym_lane),
      .o_sym_k     (sym_k),
      .o_sym_last  (sym_last),
      .o_loop_lane (loop_lane),
      .o_loop_last (loop_last),
      .o_v         (loop_v),
      .o_integ     (loop_integ),
      .o_tmr_err   (datapath_err)
  );

  // issue slot and stall
  logic out_complete;
  logic wq_full;
  logic wq_empty;
  logic issue_ok;
  logic freeze_issue;
  logic freeze_out;

  // a lane that has not issued yet may miss its slot, since none of its symbols is in flight
  assign issue_ok     = lane_run[slot_r] && lane_sym_ok[slot_r];
  assign freeze_issue = lane_run[slot_r] && !lane_sym_ok[slot_r] && (lane_k[slot_r] != '0);
  assign out_complete = sv_r[ST_SYMBOL] && ((sym_k[4:0] == 5'd31) || sym_last);
  assign freeze_out   = out_complete && (wq_full || !lane_out_ok[sym_lane]);
  assign adv          = !freeze_issue && !freeze_out;

  assign issue        = (adv && issue_ok) ? lane_bit(slot_r) : '0;
  assign out_valid    = (adv && sv_r[ST_SYMBOL]) ? lane_bit(sym_lane) : '0;
  assign loop_valid   = (adv && sv_r[N_ST]) ? lane_bit(loop_lane) : '0;
  assign acc_valid    = (adv && sv_r[1] && acc_window) ? lane_bit(acc_lane) : '0;

  always_comb begin
    slot_nxt = adv ? slot_r + 1'b1 : slot_r;
    rr_nxt   = rr_r + 1'b1;
    sv_nxt   = sv_r;
    if (adv) sv_nxt = {sv_r[N_ST-1:1], issue_ok};
  end

  logic rsp_slot;

  // lanes
  for (genvar l = 0; l < BUILT_LANES; l++) begin : g_lane
    tnd_tr_lane_ctrl u_lane (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_start     (start[l]),
        .i_job       (i_job),
        .i_bias_valid(bias_valid[l]),
        .i_first_pos (first_pos),
        .i_acc_init  (acc_init),
        .i_bias_dbe  (bias_dbe),
        .o_idle      (lane_idle[l]),
        .o_run       (lane_run[l]),
        .o_sym_ok    (lane_sym_ok[l]),
        .i_issue     (issue[l]),
        .i_next_pos  (next_pos),
        .i_issue_last(issue_last),
        .o_pos       (lane_pos[l]),
        .o_ent_limit (lane_ent_limit[l]),
        .o_k         (lane_k[l]),
        .o_n_symbols (lane_n_symbols[l]),
        .o_offset    (lane_offset[l]),
        .o_ring      (lane_ring[l]),
        .i_out_valid (out_valid[l]),
        .i_out_k     (sym_k),
        .i_out_last  (sym_last),
        .i_out_symbol(symbol),
        .o_prev      (lane_prev[l]),
        .o_out_ok    (lane_out_ok[l]),
        .o_push_addr (lane_push_addr[l]),
        .o_word      (lane_word[l]),
        .i_word_done (word_done[l]),
        .i_loop_valid(loop_valid[l]),
        .i_loop_last (loop_last),
        .i_v         (loop_v),
        .i_integ     (loop_integ),
        .o_v         (lane_v[l]),
        .o_integ     (lane_integ[l]),
        .i_acc_valid (acc_valid[l]),
        .i_acc       (acc_sum),
        .o_acc       (lane_acc[l]),
        .o_rd_want   (lane_rd_want[l]),
        .o_rd_link   (lane_rd_link[l]),
        .o_rd_slot   (lane_rd_slot[l]),
        .o_rd_addr   (lane_rd_addr[l]),
        .i_rd_take   (rd_take[l]),
        .i_rsp_word  (rsp_word[l]),
        .i_rsp_link  (rsp_link[l]),
        .i_rsp_slot  (rsp_slot),
        .i_rsp_data  (i_rd.data),
        .i_rsp_next  (i_rd.next),
        .i_rsp_sbe   (i_rd.sbe),
        .i_rsp_dbe   (i_rd.dbe),
        .o_page_want (lane_page_want[l]),
        .o_page_first(lane_page_first[l]),
        .o_page_tail (lane_page_tail[l]),
        .i_page_gnt  (page_gnt[l]),
        .i_page      (i_page),
        .o_free_want (lane_free_want[l]),
        .o_free_page (lane_free_page[l]),
        .o_free_tail (lane_free_tail[l]),
        .i_free_take (free_take[l]),
        .o_rsp_want  (lane_rsp_want[l]),
        .o_rsp       (lane_rsp[l]),
        .i_rsp_take  (rsp_take[l]),
        .o_tmr_err   (lane_tmr_err[l])
    );
  end

  // A build of fewer lanes keeps every issue slot and lane index. A slot
  // without a lane is never idle, so no job starts there and it asks for nothing.
  for (genvar l = BUILT_LANES; l < LANES; l++) begin : g_no_lane
    logic unused_slot;

    assign {lane_idle[l], lane_run[l], lane_sym_ok[l], lane_pos[l], lane_ent_limit[l]} = '0;
    assign {lane_k[l], lane_n_symbols[l], lane_offset[l], lane_ring[l], lane_prev[l]} = '0;
    assign {lane_v[l], lane_integ[l], lane_acc[l], lane_out_ok[l], lane_push_addr[l]} = '0;
    assign {lane_word[l], lane_rd_want[l], lane_rd_link[l], lane_rd_slot[l], lane_rd_addr[l]} = '0;
    assign {lane_page_want[l], lane_page_first[l], lane_page_tail[l], lane_free_want[l]} = '0;
    assign {lane_free_page[l], lane_free_tail[l], lane_rsp_want[l], lane_rsp[l]} = '0;
    assign lane_tmr_err[l] = 1'b0;
    assign unused_slot = ^{start[l], bias_valid[l], issue[l], out_valid[l], word_done[l],
                           loop_valid[l], acc_valid[l], rd_take[l], rsp_word[l], rsp_link[l],
                           page_gnt[l], free_take[l], rsp_take[l]};
  end

  // symbol word of the writing lane with its last symbol, entries above it zero
  logic [WORD_ENTRIES-1:0][2*ENTRY_W-1:0] push_word;

  always_comb begin
    push_word = lane_word[sym_lane];
    for (int e = 0; e < WORD_ENTRIES; e++) begin
      if (sym_k[4:0] == 5'(e)) push_word[e] = {symbol.q, symbol.i};
      else if (sym_k[4:0] < 5'(e)) push_word[e] = '0;
    end
  end

  // symbol word queue to the buffer
  // the lane and address are kept in three copies, so no upset can send a word to
  // another lane or page; the symbols have no code
  logic [    DEST_W-1:0] wq_dest;
  logic [    WORD_W-1:0] wq_word;
  logic [    LANE_W-1:0] wq_lane;
  logic                  wq_pop;
  logic                  wq_err;
  logic                  wq_dest_err;
  logic                  wq_dest_empty;
  logic                  wq_dest_full;
  logic [WQ_COUNT_W-1:0] wq_count;
  logic [WQ_COUNT_W-1:0] wq_dest_count;

  assign wq_pop = !wq_empty && i_wr_ready;

  tnd_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(WQ_DEPTH)
  ) u_word_queue (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (adv && out_complete),
      .i_data   (push_word),
      .i_pop    (wq_pop),
      .o_data   (wq_word),
      .o_empty  (wq_empty),
      .o_full   (wq_full),
      .o_count  (wq_count),
      .o_tmr_err(wq_err)
  );

  tnd_tmr_fifo #(
      .WIDTH(DEST_W),
      .DEPTH(WQ_DEPTH)
  ) u_word_dest (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (1'b0),
      .i_push   (adv && out_complete),
      .i_data   ({sym_lane, lane_push_addr[sym_lane]}),
      .i_pop    (wq_pop),
      .o_data   (wq_dest),
      .o_empty  (wq_dest_empty),
      .o_full   (wq_dest_full),
      .o_count  (wq_dest_count),
      .o_tmr_err(wq_dest_err)
  );

  assign wq_lane    = wq_dest[DEST_W-1-:LANE_W];
  assign word_done  = wq_pop ? lane_bit(wq_lane) : '0;
  assign o_wr.valid = !wq_empty;
  assign o_wr.addr  = wq_dest[WORD_ADDR_W-1:0];
  assign o_wr.data  = wq_word;

  // sample and link reads, tagged in request order
  // tags are kept in three copies, so a response always reaches the lane that asked
  logic                   rd_load;
  logic [     LANE_W-1:0] rd_lane;
  logic [      TAG_W-1:0] tag_out;
  logic                   tag_empty;
  logic                   tag_full;
  logic [TAG_COUNT_W-1:0] tag_count;
  logic                   tag_err;
  logic [     LANE_W-1:0] rsp_lane;
  logic                   rsp_is_link;

  assign rd_lane = pick(lane_rd_want, rr_r);
  assign rd_load = (!rd_r.valid || i_rd_ready) && (|lane_rd_want) && !tag_full;
  assign rd_take = rd_load ? lane_bit(rd_lane) : '0;

  always_comb begin
    rd_nxt = rd_r;
    if (i_rd_ready) rd_nxt.valid = 1'b0;
    if (rd_load) begin
      rd_nxt.valid = 1'b1;
      rd_nxt.link  = lane_rd_link[rd_lane];
      rd_nxt.addr  = lane_rd_addr[rd_lane];
    end
  end

  assign o_rd = rd_r;

  tnd_tmr_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAG_DEPTH)
  ) u_tag_queue (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (1'b0),
      .i_push   (rd_load),
      .i_data   ({rd_lane, lane_rd_link[rd_lane], lane_rd_slot[rd_lane]}),
      .i_pop    (i_rd.valid),
      .o_data   (tag_out),
      .o_empty  (tag_empty),
      .o_full   (tag_full),
      .o_count  (tag_count),
      .o_tmr_err(tag_err)
  );

  assign {rsp_lane, rsp_is_link, rsp_slot} = tag_out;
  assign rsp_word = (i_rd.valid && !rsp_is_link) ? lane_bit(rsp_lane) : '0;
  assign rsp_link = (i_rd.valid && rsp_is_link) ? lane_bit(rsp_lane) : '0;

  // symbol page allocation and chain links
  logic [LANE_W-1:0] page_lane;
  logic [LANE_W-1:0] free_lane;
  logic [LANE_W-1:0] rsp_sel;

  assign page_lane  = pick(lane_page_want, rr_r);
  assign o_page_req = |lane_page_want;
  assign page_gnt   = i_page_gnt ? lane_bit(page_lane) : '0;

  assign free_lane  = pick(lane_free_want, rr_r);
  assign free_take  = (|lane_free_want) ? lane_bit(free_lane) : '0;

  assign rsp_sel    = pick(lane_rsp_want, rr_r);
  assign rsp_take   = (|lane_rsp_want) ? lane_bit(rsp_sel) : '0;

  // timing offset of the reporting lane: its sum shifted down by m + 1 and saturated
  logic signed [ ACC_W-1:0] rsp_acc;
  logic signed [ ACC_W-1:0] rsp_mean;
  logic signed [TOFF_W-1:0] timing_offset;

  always_comb begin
    rsp_acc  = lane_acc[rsp_sel];
    rsp_mean = rsp_acc >>> (avg_m(lane_n_symbols[rsp_sel]) + 1'b1);
    if (rsp_mean > ACC_W'(2 ** (TOFF_W - 1) - 1)) timing_offset = TOFF_W'(2 ** (TOFF_W - 1) - 1);
    else if (rsp_mean < -ACC_W'(2 ** (TOFF_W - 1))) timing_offset = TOFF_W'(-(2 ** (TOFF_W - 1)));
    else timing_offset = TOFF_W'(rsp_mean);
  end

  always_comb begin
    port_nxt = '0;
    if (i_page_gnt && !lane_page_first[page_lane]) begin
      port_nxt.link_wr.valid = 1'b1;
      port_nxt.link_wr.page  = lane_page_tail[page_lane];
      port_nxt.link_wr.next  = i_page;
    end
    if (|lane_free_want) begin
      port_nxt.page_free.valid = 1'b1;
      port_nxt.page_free.head  = lane_free_page[free_lane];
      port_nxt.page_free.tail  = lane_free_tail[free_lane];
    end
    if (|lane_rsp_want) begin
      port_nxt.rsp = lane_rsp[rsp_sel];
      port_nxt.rsp.timing_offset = timing_offset;
    end
  end

  assign o_link_wr   = port_r.link_wr;
  assign o_page_free = port_r.page_free;
  assign o_rsp       = port_r.rsp;

  logic unused_ok;
  assign unused_ok      = ^{wq_count, wq_dest_count, tag_count, accept, idle_lane};

  // protection
  assign tmr_err[0]     = datapath_err;
  assign tmr_err[5]     = wq_err || wq_dest_err;
  assign tmr_err[6]     = tag_err;
  assign tmr_err[7]     = |lane_tmr_err;

  assign o_prot.tmr_err = (|tmr_err) || start_prot.tmr_err;
  assign o_prot.sbe     = start_prot.sbe;
  assign o_prot.dbe     = start_prot.dbe;
  assign o_prot.fatal   = start_prot.fatal;
  assign o_init_done    = init_r;

`ifndef SYNTHESIS
  // sample pages read by the unit and capture tails of the jobs taken
  logic [N_PAGES-1:0] held_r;
  logic [N_PAGES-1:0] tail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      tail_r <= '0;
    end else begin
      if (accept) held_r[i_job.head] <= 1'b1;
      if (accept) tail_r[i_job.tail] <= 1'b1;
      if (i_rd.valid && rsp_is_link && !i_rd.dbe) held_r[i_rd.next] <= 1'b1;
      if (o_page_free.valid) held_r[o_page_free.head] <= 1'b0;
      if (o_page_free.valid) tail_r[o_page_free.tail] <= 1'b0;
    end
  end

  // a free starts at a page read here, and a longer chain runs to a capture
  // tail that no single free names
  a_free_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_page_free.valid |-> held_r[o_page_free.head]);
  a_free_chain_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_page_free.valid && (o_page_free.head != o_page_free.tail) |-> tail_r[o_page_free.tail]
        && !held_r[o_page_free.tail]);
  a_link_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd.valid && rsp_is_link && !i_rd.dbe |-> !held_r[i_rd.next]);
  a_head_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !held_r[i_job.head]);

  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(issue));
  a_one_symbol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(out_valid));
  a_issue_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (issue != '0) |-> (issue == lane_bit(
      slot_r
  )));
  a_symbol_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sv_r[ST_SYMBOL] |-> (sym_lane == slot_r));
  a_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd.valid && !i_rd_ready |=> o_rd.valid && $stable(
      o_rd.addr
  ) && $stable(
      o_rd.link
  ));
  a_wr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr.valid && !i_wr_ready |=> o_wr.valid && $stable(
      o_wr.addr
  ) && $stable(
      o_wr.data
  ));
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd.valid |-> !tag_empty);
  a_word_dest_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wq_dest_empty == wq_empty) && (wq_dest_full == wq_full));
  a_gnt_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_page_gnt |-> o_page_req);
  a_free_differs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_page_free.valid && port_nxt.page_free.valid |-> (o_page_free.head != port_nxt.page_free.head));
  for (genvar a = 0; a < LANES; a++) begin : g_own
    for (genvar b = a + 1; b < LANES; b++) begin : g_pair
      a_free_owner :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        lane_free_want[a] && lane_free_want[b] |-> (lane_free_page[a] != lane_free_page[b]));
    end
  end
`endif

endmodule
