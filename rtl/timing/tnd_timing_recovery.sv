module tnd_timing_recovery
  import tnd_pkg::*;
  import tnd_tr_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the loop shifts and the scrub pacing are used; the code table is not needed here
    input cfg_t                      i_cfg,
    input code_entry_t [N_CODES-1:0] i_code_table,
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

  // per-lane signals
  logic    [LANES-1:0]                  lane_idle;
  logic    [LANES-1:0]                  lane_run;
  logic    [LANES-1:0]                  lane_sym_ok;
  logic    [LANES-1:0][      POS_W-1:0] lane_pos;
  logic    [LANES-1:0][   SAMPLE_W-1:0] lane_ent_limit;
  logic    [LANES-1:0][      LEN_W-1:0] lane_k;
  logic    [LANES-1:0]                  lane_last;
  logic    [LANES-1:0][   2*WORD_W-1:0] lane_ring;
  entry_t  [LANES-1:0]                  lane_prev;
  logic    [LANES-1:0]                  lane_out_ok;
  logic    [LANES-1:0][WORD_ADDR_W-1:0] lane_push_addr;
  logic    [LANES-1:0][     WORD_W-1:0] lane_push_data;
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
  logic    [LANES-1:0]                  rd_take;
  logic    [LANES-1:0]                  rsp_word;
  logic    [LANES-1:0]                  rsp_link;
  logic    [LANES-1:0]                  page_gnt;
  logic    [LANES-1:0]                  free_take;
  logic    [LANES-1:0]                  rsp_take;

  // control registers
  typedef struct packed {
    logic [START_CYCLES:1]                s;
    logic [LANE_W-1:0]                    lane;
    notch_state_t [N_NOTCH-1:0]           notch;
    logic [N_NOTCH-1:0][NOTCH_FRAC_W-1:0] notch_frac;
    logic signed [EDGE_W-1:0]             lo;
    logic signed [BIAS_DIFF_W-1:0]        diff;
    logic signed [CURVE_W-1:0]            curve;
    logic [NOTCH_FRAC_W-1:0]              frac;
    logic signed [EDGE_W-1:0]             prod_lo;
    logic signed [BIAS_PROD_W-1:0]        prod;
    logic signed [CURVE_PROD_W-1:0]       curve_prod;
    logic signed [BIAS_W-1:0]             bias0;
    logic signed [BIAS_SUM_W-1:0]         bias_sum;
    logic                                 dbe;
  } start_t;

  typedef struct packed {
    link_wr_t    link_wr;
    chain_free_t page_free;
    tr_rsp_t     rsp;
  } port_t;

  start_t start_nxt, start_r;
  port_t port_nxt, port_r;
  buf_rd_req_t rd_nxt, rd_r;
  logic [LANE_W-1:0] slot_nxt, slot_r;
  logic [LANE_W-1:0] rr_nxt, rr_r;
  logic [N_ST:1] sv_nxt, sv_r;
  logic       init_r;
  logic [7:0] tmr_err;

  tnd_tmr_reg #(
      .WIDTH($bits(start_t))
  ) u_start_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (start_nxt),
      .o_q    (start_r),
      .o_err  (tmr_err[0])
  );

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

  // job intake and bias lookup
  logic                                      any_idle;
  logic        [     LANE_W-1:0]             idle_lane;
  logic                                      accept;
  logic        [            1:0][       7:0] look_addr;
  logic        [            1:0][BIAS_W-1:0] look_data;
  logic                                      look_sbe;
  logic                                      look_dbe;
  logic                                      look_notch;
  logic signed [BIAS_PROD_W-1:0]             prod;
  logic signed [ BIAS_ACC_W-1:0]             bias_acc;
  logic signed [     EDGE_W-1:0]             edge_lo;
  logic signed [     EDGE_W-1:0]             edge_hi;
  logic signed [    CURVE_W-1:0]             curve;
  prot_evt_t                                 bias_prot;

  // an entry is edge + 2048 x curve, so the curve field carries the edge's sign borrow
  assign edge_lo = signed'(look_data[0][EDGE_W-1:0]);
  assign edge_hi = signed'(look_data[1][EDGE_W-1:0]);
  assign curve   = signed'(look_data[0][BIAS_W-1:EDGE_W] + CURVE_W'(look_data[0][EDGE_W-1]));

  // (2f + 1) x diff + 8, by shifts and adds
  always_comb begin
    prod = BIAS_PROD_W'(start_r.diff) + BIAS_PROD_W'(8);
    for (int b = 0; b < NOTCH_FRAC_W; b++)
    if (start_r.frac[b]) prod = prod + (BIAS_PROD_W'(start_r.diff) <<< (b + 1));
  end

  // 2 x curve x (2f + 1)(15 - 2f), by shifts and adds; the weight is symmetric in f
  function automatic logic signed [CURVE_PROD_W-1:0] curve_weight(
      input logic signed [CURVE_W-1:0] value, input logic [NOTCH_FRAC_W-1:0] frac);
    logic signed [CURVE_PROD_W-1:0] c;
    c = CURVE_PROD_W'(value);
    unique case (frac[2] ? ~frac[1:0] : frac[1:0])
      2'd0:    return (c <<< 5) - (c <<< 1);
      2'd1:    return (c <<< 6) + (c <<< 4) - (c <<< 1);
      2'd2:    return (c <<< 7) - (c <<< 4) - (c <<< 1);
      default: return (c <<< 7) - (c <<< 1);
    endcase
  endfunction

  // 16 x (bias so far + edge) + products, one sum ahead of the shift so it maps to a
  // carry-save tree; bias so far is 0 for notch 0
  assign bias_acc = ((start_r.s[5] ? BIAS_ACC_W'(start_r.bias0) : BIAS_ACC_W'(0)) <<< 4)
                  + (BIAS_ACC_W'(start_r.prod_lo) <<< 4) + BIAS_ACC_W'(start_r.prod)
                  + BIAS_ACC_W'(start_r.curve_prod);

  assign any_idle = |lane_idle;
  assign idle_lane = pick(lane_idle, '0);

  assign o_job_ready = i_rst_n && init_r && any_idle && (start_r.s == '0);
  assign accept = o_job_ready && i_job.valid;
  assign start = accept ? lane_bit(idle_lane) : '0;

  always_comb begin
    start_nxt   = start_r;
    start_nxt.s = {start_r.s[START_CYCLES-1:1], accept};
    if (accept) begin
      start_nxt.lane       = idle_lane;
      start_nxt.notch      = i_job.snap.notch;
      start_nxt.notch_frac = i_job.snap.notch_frac;
      start_nxt.dbe        = 1'b0;
    end

    // entries of notch 0 arrive in s2, of notch 1 in s3; each notch then takes
    // a cycle for the products and one for the sum
    if (start_r.s[2] || start_r.s[3]) begin
      start_nxt.lo    = edge_lo;
      start_nxt.diff  = BIAS_DIFF_W'(edge_hi) - BIAS_DIFF_W'(edge_lo);
      start_nxt.curve = curve;
      start_nxt.frac  = start_r.notch_frac[start_r.s[3]];
      start_nxt.dbe   = start_r.dbe || look_dbe;
    end
    // a released notch contributes zero terms
    if (start_r.s[3] || start_r.s[4]) begin
      start_nxt.prod       = '0;
      start_nxt.curve_prod = '0;
      start_nxt.prod_lo    = '0;
      if (start_r.notch[start_r.s[4]].engaged) begin
        start_nxt.prod       = prod;
        start_nxt.curve_prod = curve_weight(start_r.curve, start_r.frac);
        start_nxt.prod_lo    = start_r.lo;
      end
    end
    if (start_r.s[4]) start_nxt.bias0 = BIAS_W'(bias_acc >>> 4);
    if (start_r.s[5]) start_nxt.bias_sum = BIAS_SUM_W'(bias_acc >>> 4);
  end

  // notch 0 in the cycle after the take, notch 1 in the next
  assign look_notch   = start_r.s[2];
  assign look_addr[0] = {start_r.notch[look_notch].ksel, start_r.notch[look_notch].bin};
  assign look_addr[1] = {start_r.notch[look_notch].ksel, start_r.notch[look_notch].bin + 1'b1};

  assign bias_valid   = start_r.s[START_CYCLES] ? lane_bit(start_r.lane) : '0;

  tnd_bias_table u_bias_table (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tbus          (i_tbus),
      .o_tbus_rsp      (o_tbus_rsp),
      .i_look          (start_r.s[1] || start_r.s[2]),
      .i_look_addr     (look_addr),
      .o_look_data     (look_data),
      .o_look_sbe      (look_sbe),
      .o_look_dbe      (look_dbe),
      .i_scrub_enable  (i_cfg.scrub_enable),
      .i_scrub_interval(i_cfg.scrub_interval),
      .o_prot          (bias_prot)
  );

  // issue slot and stall
  logic                           out_complete;
  logic                           wq_full;
  logic                           wq_empty;
  logic                           issue_ok;
  logic                           freeze_issue;
  logic                           freeze_out;
  logic                           adv;

  logic [     N_ST:1][LANE_W-1:0] st_lane;
  logic [ST_SYMBOL:1][ LEN_W-1:0] st_k;
  logic [ST_SYMBOL:1]             st_first;
  logic [     N_ST:1]             st_last;

  // a lane that has not issued yet may miss its slot, since none of its symbols is in flight
  assign issue_ok     = lane_run[slot_r] && lane_sym_ok[slot_r];
  assign freeze_issue = lane_run[slot_r] && !lane_sym_ok[slot_r] && (lane_k[slot_r] != '0);
  assign out_complete = sv_r[ST_SYMBOL] && ((st_k[ST_SYMBOL][4:0] == 5'd31) || st_last[ST_SYMBOL]);
  assign freeze_out   = out_complete && (wq_full || !lane_out_ok[st_lane[ST_SYMBOL]]);
  assign adv          = !freeze_issue && !freeze_out;

  assign issue        = (adv && issue_ok) ? lane_bit(slot_r) : '0;
  assign out_valid    = (adv && sv_r[ST_SYMBOL]) ? lane_bit(st_lane[ST_SYMBOL]) : '0;
  assign loop_valid   = (adv && sv_r[N_ST]) ? lane_bit(st_lane[N_ST]) : '0;

  always_comb begin
    slot_nxt = adv ? slot_r + 1'b1 : slot_r;
    rr_nxt   = rr_r + 1'b1;
    sv_nxt   = sv_r;
    if (adv) sv_nxt = {sv_r[N_ST-1:1], issue_ok};
  end

  // sample window of the issuing lane
  logic        [2*WORD_W-1:0] win_ring;
  logic        [SAMPLE_W-1:0] win_n;
  entry_t      [         4:0] win;
  logic signed [SAMPLE_W+1:0] win_idx  [5];

  always_comb begin
    win_ring = lane_ring[slot_r];
    win_n    = lane_pos[slot_r][POS_W-1:FRAC_W];
    for (int d = 0; d < 5; d++) begin
      win_idx[d] = (SAMPLE_W + 2)'({2'b0, win_n}) + (SAMPLE_W + 2)'(d - 2);
      win[d] = '0;
      if ((win_idx[d] >= 0) && (win_idx[d] < (SAMPLE_W + 2)'({2'b0, lane_ent_limit[slot_r]}))) begin
        win[d].i = win_ring[{win_idx[d][5:0], 4'(SAMPLE_I_LSB)}+:ENTRY_W];
        win[d].q = win_ring[{win_idx[d][5:0], 4'(SAMPLE_Q_LSB)}+:ENTRY_W];
      end
    end
  end

  // stage 1 registers and sideband
  logic signed [ENTRY_W-1:0] s1_sym_i[4];
  logic signed [ENTRY_W-1:0] s1_sym_q[4];
  logic signed [ENTRY_W-1:0] s1_mid_i[4];
  logic signed [ENTRY_W-1:0] s1_mid_q[4];
  logic        [ FRAC_W-1:0] s1_mu;

  always_ff @(posedge i_clk) begin
    if (adv) begin
      for (int d = 0; d < 4; d++) begin
        s1_sym_i[d] <= win[d+1].i;
        s1_sym_q[d] <= win[d+1].q;
        s1_mid_i[d] <= win[d].i;
        s1_mid_q[d] <= win[d].q;
      end
      s1_mu       <= lane_pos[slot_r][FRAC_W-1:0];
      st_lane[1]  <= slot_r;
      st_k[1]     <= lane_k[slot_r];
      st_first[1] <= (lane_k[slot_r] == '0);
      st_last[1]  <= lane_last[slot_r];
      for (int s = 2; s <= N_ST; s++) begin
        st_lane[s] <= st_lane[s-1];
        st_last[s] <= st_last[s-1];
      end
      for (int s = 2; s <= ST_SYMBOL; s++) begin
        st_k[s]     <= st_k[s-1];
        st_first[s] <= st_first[s-1];
      end
    end
  end

  // interpolation, stages 1 to 8
  entry_t symbol;
  entry_t mid;

  tnd_farrow u_farrow_sym_i (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (adv),
      .i_x  (s1_sym_i),
      .i_mu (s1_mu),
      .o_y  (symbol.i)
  );

  tnd_farrow u_farrow_sym_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (adv),
      .i_x  (s1_sym_q),
      .i_mu (s1_mu),
      .o_y  (symbol.q)
  );

  tnd_farrow u_farrow_mid_i (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (adv),
      .i_x  (s1_mid_i),
      .i_mu (s1_mu),
      .o_y  (mid.i)
  );

  tnd_farrow u_farrow_mid_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (adv),
      .i_x  (s1_mid_q),
      .i_mu (s1_mu),
      .o_y  (mid.q)
  );

  // timing error, stages 8 to 10
  logic signed [ERR_W-1:0] error;

  tnd_gardner u_gardner (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_en    (adv),
      .i_first (st_first[ST_SYMBOL]),
      .i_symbol(symbol),
      .i_prev  (lane_prev[st_lane[ST_SYMBOL]]),
      .i_mid   (mid),
      .o_error (error)
  );

  // loop gains, shifts rounded half up
  function automatic logic signed [ERR_W-1:0] shift_round(input logic signed [ERR_W-1:0] value,
                                                          input logic [3:0] shift);
    logic signed [ERR_W:0] half;
    if (shift == '0) return value;
    half = ((ERR_W + 1)'(value) >>> (shift - 1'b1)) + (ERR_W + 1)'(1);
    return ERR_W'(half >>> 1);
  endfunction

  logic signed [ERR_W-1:0] err_p_r;
  logic signed [ERR_W-1:0] err_i_r;

  // loop shifts of each lane's burst, from its job
  logic [LANES-1:0][7:0] shift_nxt, shift_r;
  logic [7:0] err_shift;
  logic shift_err;

  always_comb begin
    shift_nxt = shift_r;
    if (accept) shift_nxt[idle_lane] = {i_job.kp_shift, i_job.ki_shift};
  end

  tnd_tmr_reg #(
      .WIDTH(LANES * 8)
  ) u_shift_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (shift_nxt),
      .o_q    (shift_r),
      .o_err  (shift_err)
  );

  assign err_shift = shift_r[st_lane[N_ST-1]];

  always_ff @(posedge i_clk) begin
    if (adv) begin
      err_p_r <= shift_round(error, err_shift[7:4]);
      err_i_r <= shift_round(error, err_shift[3:0]);
    end
  end

  logic rsp_slot;
  logic rsp_dbe;

  // lanes
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    tnd_tr_lane_ctrl u_lane (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_start     (start[l]),
        .i_job       (i_job),
        .i_bias_valid(bias_valid[l]),
        .i_bias_sum  (start_r.bias_sum),
        .i_bias_dbe  (start_r.dbe),
        .o_idle      (lane_idle[l]),
        .o_run       (lane_run[l]),
        .o_sym_ok    (lane_sym_ok[l]),
        .i_issue     (issue[l]),
        .o_pos       (lane_pos[l]),
        .o_ent_limit (lane_ent_limit[l]),
        .o_k         (lane_k[l]),
        .o_last      (lane_last[l]),
        .o_ring      (lane_ring[l]),
        .i_out_valid (out_valid[l]),
        .i_out_k     (st_k[ST_SYMBOL]),
        .i_out_last  (st_last[ST_SYMBOL]),
        .i_out_symbol(symbol),
        .o_prev      (lane_prev[l]),
        .o_out_ok    (lane_out_ok[l]),
        .o_push_addr (lane_push_addr[l]),
        .o_push_data (lane_push_data[l]),
        .i_word_done (word_done[l]),
        .i_loop_valid(loop_valid[l]),
        .i_loop_last (st_last[N_ST]),
        .i_err_p     (err_p_r),
        .i_err_i     (err_i_r),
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
        .i_rsp_dbe   (rsp_dbe),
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

  // symbol word queue to the buffer; the lane and address carry a code of
  // their own, the symbols none
  logic [DEST_W-1:0] wq_dest;
  logic [WORD_W-1:0] wq_word;
  logic [LANE_W-1:0] wq_lane;
  logic              wq_pop;
  logic              wq_err;
  logic              wq_dest_err;
  logic              wq_dest_empty;
  logic              wq_dest_full;
  logic              wq_dest_sbe;
  logic              wq_dest_dbe;
  logic [       2:0] wq_count;

  assign wq_pop = !wq_empty && i_wr_ready;

  tnd_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(4)
  ) u_word_queue (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (adv && out_complete),
      .i_data   (lane_push_data[st_lane[ST_SYMBOL]]),
      .i_pop    (wq_pop),
      .o_data   (wq_word),
      .o_empty  (wq_empty),
      .o_full   (wq_full),
      .o_count  (wq_count),
      .o_tmr_err(wq_err)
  );

  tnd_ecc_fifo #(
      .WIDTH(DEST_W),
      .DEPTH(4)
  ) u_word_dest (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (adv && out_complete),
      .i_data   ({st_lane[ST_SYMBOL], lane_push_addr[st_lane[ST_SYMBOL]]}),
      .i_pop    (wq_pop),
      .o_data   (wq_dest),
      .o_empty  (wq_dest_empty),
      .o_full   (wq_dest_full),
      .o_sbe    (wq_dest_sbe),
      .o_dbe    (wq_dest_dbe),
      .o_tmr_err(wq_dest_err)
  );

  assign wq_lane    = wq_dest[DEST_W-1-:LANE_W];
  assign word_done  = wq_pop ? lane_bit(wq_lane) : '0;
  assign o_wr.valid = !wq_empty;
  assign o_wr.addr  = wq_dest[WORD_ADDR_W-1:0];
  assign o_wr.data  = wq_word;

  // sample and link reads, tagged in request order
  logic              rd_load;
  logic [LANE_W-1:0] rd_lane;
  logic [ TAG_W-1:0] tag_out;
  logic              tag_empty;
  logic              tag_full;
  logic              tag_err;
  logic              tag_sbe;
  logic              tag_dbe;
  logic [LANE_W-1:0] rsp_lane;
  logic              rsp_is_link;
  logic              queue_sbe_r;
  logic              queue_dbe_r;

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

  tnd_ecc_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(16)
  ) u_tag_queue (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (rd_load),
      .i_data   ({rd_lane, lane_rd_link[rd_lane], lane_rd_slot[rd_lane]}),
      .i_pop    (i_rd.valid),
      .o_data   (tag_out),
      .o_empty  (tag_empty),
      .o_full   (tag_full),
      .o_sbe    (tag_sbe),
      .o_dbe    (tag_dbe),
      .o_tmr_err(tag_err)
  );

  // a tag with a double-bit error is followed as read, the lane flags its
  // burst, and the error is fatal since the word may have reached another
  // lane; a symbol word's lane and address are treated the same way
  assign {rsp_lane, rsp_is_link, rsp_slot} = tag_out;
  assign rsp_dbe = i_rd.dbe || tag_dbe;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_sbe_r <= 1'b0;
      queue_dbe_r <= 1'b0;
    end else begin
      queue_sbe_r <= (i_rd.valid && tag_sbe) || (wq_pop && wq_dest_sbe);
      queue_dbe_r <= (i_rd.valid && tag_dbe) || (wq_pop && wq_dest_dbe);
    end
  end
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
    if (|lane_rsp_want) port_nxt.rsp = lane_rsp[rsp_sel];
  end

  assign o_link_wr   = port_r.link_wr;
  assign o_page_free = port_r.page_free;
  assign o_rsp       = port_r.rsp;

  // the counts and the lookup sbe (already in the table's own events) are not needed
  logic unused_ok;
  assign unused_ok      = ^{wq_count, look_sbe, bias_prot.fatal};

  // protection
  assign tmr_err[5]     = wq_err || wq_dest_err;
  assign tmr_err[6]     = tag_err;
  assign tmr_err[7]     = |lane_tmr_err;

  assign o_prot.tmr_err = (|tmr_err) || bias_prot.tmr_err || shift_err;
  assign o_prot.sbe     = bias_prot.sbe || queue_sbe_r;
  assign o_prot.dbe     = bias_prot.dbe || queue_dbe_r;
  assign o_prot.fatal   = queue_dbe_r;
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
      if (i_rd.valid && rsp_is_link && !rsp_dbe) held_r[i_rd.next] <= 1'b1;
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
    i_rd.valid && rsp_is_link && !rsp_dbe |-> !held_r[i_rd.next]);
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sv_r[ST_SYMBOL] |-> (st_lane[ST_SYMBOL] == slot_r));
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
  a_accept_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> lane_idle[idle_lane]);
  a_gnt_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_page_gnt |-> o_page_req);
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_job_ready);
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
