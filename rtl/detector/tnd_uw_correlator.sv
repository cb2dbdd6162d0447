module tnd_uw_correlator
  import tnd_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic [      7:0]               i_uw_threshold,
    input logic [N_UWS-1:0][2*UW_LEN-1:0] i_uw_table,

    // detection requests from the sequencer
    input det_req_t i_req,

    // buffer reads
    output buf_rd_req_t o_rd,
    input  logic        i_rd_ready,
    input  buf_rd_rsp_t i_rd,

    output det_rsp_t  o_det,
    output prot_evt_t o_prot
);

  localparam int N_WORDS = DET_ENTRIES / WORD_ENTRIES;
  localparam int N_PAIRS = DET_ENTRIES / 2;
  localparam int PAIR_W = $clog2(N_PAIRS);
  localparam int WCNT_W = $clog2(N_WORDS + 1);
  localparam int FIRST_M = WINDOW_HALF + 1;
  localparam int Y_W = 2 * ENTRY_W + 1;
  localparam int ACC_W = 22;
  localparam int MAG_W = 22;
  localparam int ENERGY_W = 23;
  localparam int N_WIN = N_OFFSETS + 1;
  localparam int D_W = $clog2(N_OFFSETS + 1);
  localparam int REQ_W = JOB_W + CARRIER_W + UW_IDX_W + 3 * PAGE_W;
  localparam int SPILL_W = JOB_W + CARRIER_W;
  localparam int SPILL_DEPTH = 4;

  typedef struct packed {
    logic [JOB_W-1:0]       job;
    logic [CARRIER_W-1:0]   carrier;
    logic [UW_IDX_W-1:0]    uw;
    logic [2:0][PAGE_W-1:0] page;
  } req_t;

  typedef struct packed {
    logic [JOB_W-1:0]       job;
    logic [CARRIER_W-1:0]   carrier;
    logic [2*UW_LEN-1:0]    uw_bits;
    logic [7:0]             threshold;
    logic [2:0][PAGE_W-1:0] page;
    logic                   sbe;
    logic                   dbe;
  } front_t;

  typedef struct packed {
    logic [JOB_W-1:0]     job;
    logic [CARRIER_W-1:0] carrier;
    logic                 sbe;
    logic                 dbe;
    logic [7:0]           threshold;
    logic [ENERGY_W-1:0]  energy;
  } meta_t;

  typedef struct packed {
    logic [MAG_W-1:0]        mag;
    logic signed [ACC_W-1:0] re;
    logic signed [ACC_W-1:0] im;
    logic [D_W-1:0]          d;
  } best_t;

  typedef struct packed {
    logic       valid;
    logic       first;
    logic       last;
    logic       corr;
    logic       corr_first;
    logic [1:0] rot;
    entry_t     x0;
    entry_t     x1;
  } pair_t;

  typedef struct packed {
    logic                  valid;
    logic                  first;
    logic                  last;
    logic                  corr;
    logic                  corr_first;
    logic [1:0]            rot;
    logic signed [Y_W-1:0] y0_re;
    logic signed [Y_W-1:0] y0_im;
    logic signed [Y_W-1:0] y1_re;
    logic signed [Y_W-1:0] y1_im;
    logic [16:0]           energy;
  } prod_t;

  typedef struct packed {
    logic       valid;
    logic       last;
    logic       corr;
    logic       corr_first;
    logic [1:0] rot;
  } win_t;

  typedef struct packed {
    logic                    valid;
    logic                    last;
    logic [D_W-1:0]          d;
    logic signed [ACC_W-1:0] re;
    logic signed [ACC_W-1:0] im;
    logic [ACC_W-1:0]        abs_re;
    logic [ACC_W-1:0]        abs_im;
    logic [ACC_W-1:0]        hi;
    logic [ACC_W-1:0]        lo;
    logic [MAG_W-1:0]        mag;
  } search_t;

  typedef enum logic {
    F_IDLE,
    F_RUN
  } front_state_e;

  logic [         13:0] tmr_err;
  logic [N_OFFSETS-1:0] acc_err;

  // request queue
  logic                 q_empty;
  logic                 q_full;
  logic                 q_pop;
  logic                 q_tmr_err;
  logic [  SPILL_W-1:0] spill_out;
  logic                 spill_empty;
  logic                 spill_full;
  logic                 spill_taken;
  logic                 spill_tmr_err;
  logic                 spill_sbe;
  logic                 spill_dbe;
  logic [   PAGE_W-1:0] unused_rd_next;
  req_t                 q_req;
  logic                 q_sbe;
  logic                 q_dbe;
  logic                 queue_sbe_r;
  logic                 queue_dbe_r;

  // front
  front_state_e state_nxt, state_r;
  logic state_q;
  front_t front_nxt, front_r;
  logic [WCNT_W-1:0] issue_nxt, issue_r;
  logic [WCNT_W-1:0] rsp_nxt, rsp_r;
  logic [PAIR_W-1:0] pair_nxt, pair_r;
  logic search_busy_nxt, search_busy_r;
  logic [WORD_W-1:0] slot       [N_WORDS];
  logic              pair_go;
  logic [      31:0] pair_bits;
  logic [       5:0] pair_m;
  logic [       1:0] sym_cur;
  logic [       1:0] sym_prev;
  logic [       1:0] phase_cur;
  logic [       1:0] phase_prev;
  logic [PAGE_W-1:0] rd_page;

  // correlation pipeline
  pair_t pa_nxt, pa_r;
  prod_t pb_nxt, pb_r;
  win_t pc_r;
  entry_t prev0_r, prev1_r;
  logic signed [Y_W-1:0] win_re[N_WIN];
  logic signed [Y_W-1:0] win_im[N_WIN];
  logic [ENERGY_W-1:0] energy_nxt, energy_r;
  logic signed [ACC_W-1:0] acc_re    [N_OFFSETS];
  logic signed [ACC_W-1:0] acc_im    [N_OFFSETS];
  logic signed [ACC_W-1:0] acc_re_nxt[N_OFFSETS];
  logic signed [ACC_W-1:0] acc_im_nxt[N_OFFSETS];
  logic                    acc_we;

  // peak search
  logic srch_run_nxt, srch_run_r;
  logic [D_W-1:0] srch_idx_nxt, srch_idx_r;
  meta_t meta_nxt, meta_r;
  best_t best_nxt, best_r;
  // one record for every search stage; each stage fills its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  search_t s0_r, s1_r, s2_r, s3_r;
  search_t s0_nxt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    back_start;

  // a request with a double-bit error is carried out as read and its answer
  // flagged; the error is fatal since the job number itself may be wrong
  tnd_ecc_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(N_CARRIERS)
  ) u_queue (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (i_req.valid && !q_full),
      .i_data   ({i_req.job, i_req.carrier, i_req.uw, i_req.page}),
      .i_pop    (q_pop),
      .o_data   (q_req),
      .o_empty  (q_empty),
      .o_full   (q_full),
      .o_sbe    (q_sbe),
      .o_dbe    (q_dbe),
      .o_tmr_err(q_tmr_err)
  );

  assign unused_rd_next = i_rd.next;

  // requests beyond the queue wait here for a not-detected answer
  tnd_ecc_fifo #(
      .WIDTH(SPILL_W),
      .DEPTH(SPILL_DEPTH)
  ) u_spill (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (i_req.valid && q_full && !spill_full),
      .i_data   ({i_req.job, i_req.carrier}),
      .i_pop    (spill_taken),
      .o_data   (spill_out),
      .o_empty  (spill_empty),
      .o_full   (spill_full),
      .o_sbe    (spill_sbe),
      .o_dbe    (spill_dbe),
      .o_tmr_err(spill_tmr_err)
  );

  // front: take a request, issue five reads, stream entry pairs
  assign q_pop = (state_r == F_IDLE) && !q_empty;
  assign rd_page = front_r.page[issue_r[2:1]];
  assign pair_bits = slot[pair_r[PAIR_W-1:4]][{pair_r[3:0], 5'b00000}+:32];
  assign pair_m = 6'(pair_r - PAIR_W'(WINDOW_HALF));
  assign sym_cur = front_r.uw_bits[{pair_m, 1'b0}+:2];
  assign sym_prev = front_r.uw_bits[{pair_m-1'b1, 1'b0}+:2];
  assign phase_cur = {sym_cur[1], sym_cur[1] ^ sym_cur[0]};
  assign phase_prev = {sym_prev[1], sym_prev[1] ^ sym_prev[0]};
  assign pair_go    = (state_r == F_RUN) && (rsp_r > WCNT_W'(pair_r[PAIR_W-1:4]))
                    && ((pair_r < PAIR_W'(FIRST_M)) || !search_busy_r);

  always_comb begin
    o_rd       = '0;
    o_rd.valid = (state_r == F_RUN) && (issue_r < WCNT_W'(N_WORDS));
    o_rd.addr  = {rd_page, issue_r[0]};
  end

  always_comb begin
    state_nxt       = state_r;
    front_nxt       = front_r;
    issue_nxt       = issue_r;
    rsp_nxt         = rsp_r;
    pair_nxt        = pair_r;
    search_busy_nxt = search_busy_r;

    if (q_pop) begin
      state_nxt           = F_RUN;
      front_nxt.job       = q_req.job;
      front_nxt.carrier   = q_req.carrier;
      front_nxt.uw_bits   = i_uw_table[q_req.uw];
      front_nxt.threshold = i_uw_threshold;
      front_nxt.page      = q_req.page;
      front_nxt.sbe       = 1'b0;
      front_nxt.dbe       = q_dbe;
      issue_nxt           = '0;
      rsp_nxt             = '0;
      pair_nxt            = '0;
    end

    if (o_rd.valid && i_rd_ready) issue_nxt = issue_r + 1'b1;
    if (i_rd.valid && (state_r == F_RUN)) begin
      rsp_nxt       = rsp_r + 1'b1;
      front_nxt.sbe = front_r.sbe || i_rd.sbe;
      front_nxt.dbe = front_r.dbe || i_rd.dbe;
    end

    if (pair_go) begin
      pair_nxt = pair_r + 1'b1;
      if (pair_r == PAIR_W'(N_PAIRS - 1)) begin
        state_nxt       = F_IDLE;
        search_busy_nxt = 1'b1;
      end
    end
    if (srch_run_r && (srch_idx_r == D_W'(N_OFFSETS - 1))) search_busy_nxt = 1'b0;
  end

  tnd_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(F_IDLE)
  ) u_state_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (state_nxt),
      .o_q    (state_q),
      .o_err  (tmr_err[0])
  );

  assign state_r = front_state_e'(state_q);

  tnd_tmr_reg #(
      .WIDTH($bits(front_t))
  ) u_front_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (front_nxt),
      .o_q    (front_r),
      .o_err  (tmr_err[1])
  );

  tnd_tmr_reg #(
      .WIDTH(WCNT_W)
  ) u_issue_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (issue_nxt),
      .o_q    (issue_r),
      .o_err  (tmr_err[2])
  );

  tnd_tmr_reg #(
      .WIDTH(WCNT_W)
  ) u_rsp_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (rsp_nxt),
      .o_q    (rsp_r),
      .o_err  (tmr_err[3])
  );

  tnd_tmr_reg #(
      .WIDTH(PAIR_W)
  ) u_pair_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (pair_nxt),
      .o_q    (pair_r),
      .o_err  (tmr_err[4])
  );

  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_search_busy_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (search_busy_nxt),
      .o_q    (search_busy_r),
      .o_err  (tmr_err[5])
  );

  // response words
  always_ff @(posedge i_clk) begin
    if (i_rd.valid) slot[rsp_r[2:0]] <= i_rd.data;
  end

  // pair selection
  always_comb begin
    pa_nxt            = '0;
    pa_nxt.valid      = pair_go;
    pa_nxt.first      = (pair_r == '0);
    pa_nxt.last       = (pair_r == PAIR_W'(N_PAIRS - 1));
    pa_nxt.corr       = (pair_r >= PAIR_W'(FIRST_M));
    pa_nxt.corr_first = (pair_r == PAIR_W'(FIRST_M));
    pa_nxt.rot        = phase_cur - phase_prev;
    pa_nxt.x0         = pair_bits[15:0];
    pa_nxt.x1         = pair_bits[31:16];
  end

  // differential products and energy
  function automatic logic signed [Y_W-1:0] mul8(input logic signed [ENTRY_W-1:0] a,
                                                 input logic signed [ENTRY_W-1:0] b);
    return Y_W'(a * b);
  endfunction

  always_comb begin
    pb_nxt = '0;
    pb_nxt.valid = pa_r.valid;
    pb_nxt.first = pa_r.first;
    pb_nxt.last = pa_r.last;
    pb_nxt.corr = pa_r.corr;
    pb_nxt.corr_first = pa_r.corr_first;
    pb_nxt.rot = pa_r.rot;
    pb_nxt.y0_re = mul8(pa_r.x0.i, prev0_r.i) + mul8(pa_r.x0.q, prev0_r.q);
    pb_nxt.y0_im = mul8(pa_r.x0.q, prev0_r.i) - mul8(pa_r.x0.i, prev0_r.q);
    pb_nxt.y1_re = mul8(pa_r.x1.i, prev1_r.i) + mul8(pa_r.x1.q, prev1_r.q);
    pb_nxt.y1_im = mul8(pa_r.x1.q, prev1_r.i) - mul8(pa_r.x1.i, prev1_r.q);
    pb_nxt.energy = 17'(mul8(pa_r.x0.i, pa_r.x0.i)) + 17'(mul8(pa_r.x0.q, pa_r.x0.q)) +
        17'(mul8(pa_r.x1.i, pa_r.x1.i)) + 17'(mul8(pa_r.x1.q, pa_r.x1.q));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pa_r.valid <= 1'b0;
      pb_r.valid <= 1'b0;
      pc_r.valid <= 1'b0;
    end else begin
      pa_r.valid <= pa_nxt.valid;
      pb_r.valid <= pb_nxt.valid;
      pc_r.valid <= pb_r.valid;
    end
    pa_r.first      <= pa_nxt.first;
    pa_r.last       <= pa_nxt.last;
    pa_r.corr       <= pa_nxt.corr;
    pa_r.corr_first <= pa_nxt.corr_first;
    pa_r.rot        <= pa_nxt.rot;
    pa_r.x0         <= pa_nxt.x0;
    pa_r.x1         <= pa_nxt.x1;
    if (pa_r.valid) begin
      prev0_r <= pa_r.x0;
      prev1_r <= pa_r.x1;
    end
    pb_r.first      <= pb_nxt.first;
    pb_r.last       <= pb_nxt.last;
    pb_r.corr       <= pb_nxt.corr;
    pb_r.corr_first <= pb_nxt.corr_first;
    pb_r.rot        <= pb_nxt.rot;
    pb_r.y0_re      <= pb_nxt.y0_re;
    pb_r.y0_im      <= pb_nxt.y0_im;
    pb_r.y1_re      <= pb_nxt.y1_re;
    pb_r.y1_im      <= pb_nxt.y1_im;
    pb_r.energy     <= pb_nxt.energy;
    pc_r.last       <= pb_r.last;
    pc_r.corr       <= pb_r.corr;
    pc_r.corr_first <= pb_r.corr_first;
    pc_r.rot        <= pb_r.rot;
  end

  // window of the last 34 products, two in a cycle
  always_ff @(posedge i_clk) begin
    if (pb_r.valid) begin
      for (int j = 0; j < N_WIN - 2; j++) begin
        win_re[j] <= win_re[j+2];
        win_im[j] <= win_im[j+2];
      end
      win_re[N_WIN-2] <= pb_r.y0_re;
      win_im[N_WIN-2] <= pb_r.y0_im;
      win_re[N_WIN-1] <= pb_r.y1_re;
      win_im[N_WIN-1] <= pb_r.y1_im;
    end
  end

  assign energy_nxt = !pb_r.valid ? energy_r
                    : pb_r.first ? ENERGY_W'(pb_r.energy) : energy_r + ENERGY_W'(pb_r.energy);

  tnd_tmr_reg #(
      .WIDTH(ENERGY_W)
  ) u_energy_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (energy_nxt),
      .o_q    (energy_r),
      .o_err  (tmr_err[6])
  );

  // 33 accumulators, one UW symbol a cycle
  assign acc_we = pc_r.valid && pc_r.corr;

  for (genvar d = 0; d < N_OFFSETS; d++) begin : g_acc
    logic signed [ACC_W-1:0] y_re;
    logic signed [ACC_W-1:0] y_im;
    logic signed [ACC_W-1:0] t_re;
    logic signed [ACC_W-1:0] t_im;

    assign y_re = ACC_W'(win_re[d]);
    assign y_im = ACC_W'(win_im[d]);

    always_comb begin
      case (pc_r.rot)
        2'd0: begin
          t_re = y_re;
          t_im = y_im;
        end
        2'd1: begin
          t_re = y_im;
          t_im = -y_re;
        end
        2'd2: begin
          t_re = -y_re;
          t_im = -y_im;
        end
        default: begin
          t_re = -y_im;
          t_im = y_re;
        end
      endcase
      acc_re_nxt[d] = pc_r.corr_first ? t_re : acc_re[d] + t_re;
      acc_im_nxt[d] = pc_r.corr_first ? t_im : acc_im[d] + t_im;
    end

    tnd_tmr_reg #(
        .WIDTH(2 * ACC_W)
    ) u_acc_r (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (acc_we),
        .i_d    ({acc_re_nxt[d], acc_im_nxt[d]}),
        .o_q    ({acc_re[d], acc_im[d]}),
        .o_err  (acc_err[d])
    );
  end

  assign tmr_err[7] = |acc_err;

  // peak search over the accumulators, one candidate a cycle
  always_comb begin
    srch_run_nxt = srch_run_r;
    srch_idx_nxt = srch_idx_r;
    meta_nxt     = meta_r;
    // the front may take the next request before the last pair is summed
    if (pair_go && (pair_r == PAIR_W'(N_PAIRS - 1))) begin
      meta_nxt.job       = front_r.job;
      meta_nxt.carrier   = front_r.carrier;
      meta_nxt.sbe       = front_nxt.sbe;
      meta_nxt.dbe       = front_nxt.dbe;
      meta_nxt.threshold = front_r.threshold;
    end
    if (pc_r.valid && pc_r.last) begin
      srch_run_nxt    = 1'b1;
      srch_idx_nxt    = '0;
      meta_nxt.energy = energy_r;
    end else if (srch_run_r) begin
      srch_idx_nxt = srch_idx_r + 1'b1;
      if (srch_idx_r == D_W'(N_OFFSETS - 1)) srch_run_nxt = 1'b0;
    end
  end

  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_srch_run_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (srch_run_nxt),
      .o_q    (srch_run_r),
      .o_err  (tmr_err[8])
  );

  tnd_tmr_reg #(
      .WIDTH(D_W)
  ) u_srch_idx_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (srch_idx_nxt),
      .o_q    (srch_idx_r),
      .o_err  (tmr_err[9])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(meta_t))
  ) u_meta_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (meta_nxt),
      .o_q    (meta_r),
      .o_err  (tmr_err[10])
  );

  always_comb begin
    s0_nxt       = '0;
    s0_nxt.valid = srch_run_r;
    s0_nxt.last  = (srch_idx_r == D_W'(N_OFFSETS - 1));
    s0_nxt.d     = srch_idx_r;
    s0_nxt.re    = acc_re[srch_idx_r];
    s0_nxt.im    = acc_im[srch_idx_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_r.valid <= 1'b0;
      s1_r.valid <= 1'b0;
      s2_r.valid <= 1'b0;
      s3_r.valid <= 1'b0;
    end else begin
      s0_r.valid <= s0_nxt.valid;
      s1_r.valid <= s0_r.valid;
      s2_r.valid <= s1_r.valid;
      s3_r.valid <= s2_r.valid;
    end
    s0_r.last   <= s0_nxt.last;
    s0_r.d      <= s0_nxt.d;
    s0_r.re     <= s0_nxt.re;
    s0_r.im     <= s0_nxt.im;

    s1_r.last   <= s0_r.last;
    s1_r.d      <= s0_r.d;
    s1_r.re     <= s0_r.re;
    s1_r.im     <= s0_r.im;
    s1_r.abs_re <= s0_r.re[ACC_W-1] ? ACC_W'(-s0_r.re) : ACC_W'(s0_r.re);
    s1_r.abs_im <= s0_r.im[ACC_W-1] ? ACC_W'(-s0_r.im) : ACC_W'(s0_r.im);

    s2_r.last   <= s1_r.last;
    s2_r.d      <= s1_r.d;
    s2_r.re     <= s1_r.re;
    s2_r.im     <= s1_r.im;
    s2_r.hi     <= (s1_r.abs_re >= s1_r.abs_im) ? s1_r.abs_re : s1_r.abs_im;
    s2_r.lo     <= (s1_r.abs_re >= s1_r.abs_im) ? s1_r.abs_im : s1_r.abs_re;

    s3_r.last   <= s2_r.last;
    s3_r.d      <= s2_r.d;
    s3_r.re     <= s2_r.re;
    s3_r.im     <= s2_r.im;
    s3_r.mag    <= MAG_W'(s2_r.hi) + MAG_W'(s2_r.lo >> 2) + MAG_W'(s2_r.lo >> 3);
  end

  // strictly larger replaces, so the smallest offset wins a tie
  always_comb begin
    best_nxt = best_r;
    if (s3_r.valid && ((s3_r.d == '0) || (s3_r.mag > best_r.mag))) begin
      best_nxt.mag = s3_r.mag;
      best_nxt.re  = s3_r.re;
      best_nxt.im  = s3_r.im;
      best_nxt.d   = s3_r.d;
    end
  end

  tnd_tmr_reg #(
      .WIDTH($bits(best_t))
  ) u_best_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (best_nxt),
      .o_q    (best_r),
      .o_err  (tmr_err[11])
  );

  // the best candidate is final one cycle after the last one
  logic back_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      back_start_r <= 1'b0;
    end else begin
      back_start_r <= s3_r.valid && s3_r.last;
    end
  end

  assign back_start = back_start_r;

  tnd_uw_cordic u_cordic (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (back_start),
      .i_uw_threshold (meta_r.threshold),
      .i_job          (meta_r.job),
      .i_carrier      (meta_r.carrier),
      .i_sbe          (meta_r.sbe),
      .i_dbe          (meta_r.dbe),
      .i_energy       (meta_r.energy),
      .i_mag          (best_r.mag),
      .i_re           (best_r.re),
      .i_im           (best_r.im),
      .i_d            (best_r.d),
      .i_spill_valid  (!spill_empty),
      .i_spill_job    (spill_out[CARRIER_W+:JOB_W]),
      .i_spill_carrier(spill_out[CARRIER_W-1:0]),
      .i_spill_dbe    (spill_dbe),
      .o_spill_taken  (spill_taken),
      .o_det          (o_det),
      .o_tmr_err      (tmr_err[12])
  );

  assign tmr_err[13] = q_tmr_err || spill_tmr_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_sbe_r <= 1'b0;
      queue_dbe_r <= 1'b0;
    end else begin
      queue_sbe_r <= (q_pop && q_sbe) || (spill_taken && spill_sbe);
      queue_dbe_r <= (q_pop && q_dbe) || (spill_taken && spill_dbe);
    end
  end

  assign o_prot.tmr_err = |tmr_err;
  assign o_prot.sbe     = queue_sbe_r;
  assign o_prot.dbe     = queue_dbe_r;
  assign o_prot.fatal   = queue_dbe_r;

`ifndef SYNTHESIS
  a_spill_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req.valid |-> !(q_full && spill_full));
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                    i_rd.valid |-> ((state_r == F_RUN) && (rsp_r < issue_r)));
  a_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                    (o_rd.valid && !i_rd_ready) |=> (o_rd.valid && $stable(
      o_rd.addr
  )));
  a_no_rd_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd.valid |-> !o_rd.link);
  a_search_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                    (pc_r.valid && pc_r.last) |-> !srch_run_r);
  a_acc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_we |-> !srch_run_r);
`endif

endmodule
