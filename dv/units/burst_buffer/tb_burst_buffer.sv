module tb_burst_buffer;
  import tnd_pkg::*;

  localparam int MAXB = 8192;
  localparam int N_RANDOM = 1500;
  localparam int TICK_PERIOD = 6000;
  localparam int WATCHDOG = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // dut ports
  cfg_t                     cfg;
  logic                     tick;
  buf_wr_t                  fe_wr;
  logic                     fe_page_req;
  logic                     fe_page_gnt;
  logic        [PAGE_W-1:0] fe_page;
  link_wr_t                 fe_link_wr;
  chain_free_t              fe_chain_free;
  job_req_t                 job_req;
  job_rsp_t                 job_rsp;
  job_snap_t                job_snap;
  job_close_t               job_close;
  buf_rd_req_t              det_rd;
  logic                     det_rd_ready;
  buf_rd_rsp_t              det_rd_rsp;
  det_rsp_t                 det;
  tr_job_t                  tr_job;
  logic                     tr_job_ready;
  buf_rd_req_t              tr_rd;
  logic                     tr_rd_ready;
  buf_rd_rsp_t              tr_rd_rsp;
  buf_wr_t                  tr_wr;
  logic                     tr_wr_ready;
  logic                     tr_page_req;
  logic                     tr_page_gnt;
  logic        [PAGE_W-1:0] tr_page;
  link_wr_t                 tr_link_wr;
  chain_free_t              tr_page_free;
  tr_rsp_t                  tr_rsp;
  cr_job_t                  cr_job;
  logic                     cr_job_ready;
  buf_rd_req_t              cr_rd;
  logic                     cr_rd_ready;
  buf_rd_rsp_t              cr_rd_rsp;
  chain_free_t              cr_page_free;
  cr_rsp_t                  cr_rsp;
  eg_job_t                  eg_job;
  logic                     eg_job_ready;
  logic                     lost_header;
  logic                     plan_rd_req;
  logic                     plan_rd_bank;
  logic    [PLAN_IDX_W-1:0] plan_rd_addr;
  logic                     plan_rd_gnt;
  logic                     plan_rd_valid;
  plan_entry_t              plan_rd_entry;
  logic               [1:0] drop_hold;
  logic                     idx_bank;
  logic     [CARRIER_W-1:0] idx_carrier;
  plan_index_t              idx;
  prot_evt_t                prot;
  logic                     init_done;

  tnd_burst_buffer dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_fe_wr        (fe_wr),
      .i_fe_page_req  (fe_page_req),
      .o_fe_page_gnt  (fe_page_gnt),
      .o_fe_page      (fe_page),
      .i_fe_link_wr   (fe_link_wr),
      .i_fe_chain_free(fe_chain_free),
      .i_job_req      (job_req),
      .o_job_rsp      (job_rsp),
      .i_job_snap     (job_snap),
      .i_job_close    (job_close),
      .i_det_rd       (det_rd),
      .o_det_rd_ready (det_rd_ready),
      .o_det_rd       (det_rd_rsp),
      .i_det          (det),
      .o_tr_job       (tr_job),
      .i_tr_job_ready (tr_job_ready),
      .i_tr_rd        (tr_rd),
      .o_tr_rd_ready  (tr_rd_ready),
      .o_tr_rd        (tr_rd_rsp),
      .i_tr_wr        (tr_wr),
      .o_tr_wr_ready  (tr_wr_ready),
      .i_tr_page_req  (tr_page_req),
      .o_tr_page_gnt  (tr_page_gnt),
      .o_tr_page      (tr_page),
      .i_tr_link_wr   (tr_link_wr),
      .i_tr_page_free (tr_page_free),
      .i_tr           (tr_rsp),
      .o_cr_job       (cr_job),
      .i_cr_job_ready (cr_job_ready),
      .i_cr_rd        (cr_rd),
      .o_cr_rd_ready  (cr_rd_ready),
      .o_cr_rd        (cr_rd_rsp),
      .i_cr_page_free (cr_page_free),
      .i_cr           (cr_rsp),
      .o_eg_job       (eg_job),
      .i_eg_job_ready (eg_job_ready),
      .o_lost_header  (lost_header),
      .o_plan_rd_req  (plan_rd_req),
      .o_plan_rd_bank (plan_rd_bank),
      .o_plan_rd_addr (plan_rd_addr),
      .i_plan_rd_gnt  (plan_rd_gnt),
      .i_plan_rd_valid(plan_rd_valid),
      .i_plan_rd_entry(plan_rd_entry),
      .i_plan_rd_dbe  (1'b0),
      .o_drop_hold    (drop_hold),
      .i_tick         (tick),
      .i_slot         (SLOT_W'(slot_count)),
      .i_plan_bank    (1'(plan_bank)),
      .o_idx_bank     (idx_bank),
      .o_idx_carrier  (idx_carrier),
      .i_idx          (idx),
      .i_scrub_word   ('0),
      .o_scrub_word_done(),
      .i_scrub_link   ('0),
      .o_scrub_link_done(),
      .i_scrub_job    ('0),
      .o_scrub_job_done(),
      .o_scrub_evt    (),
      .o_prot         (prot),
      .o_init_done    (init_done)
  );

  // model state
  typedef struct {
    int carrier;
    int bank;
    int plan_idx;
    int slot;
    int modulation;
    int code;
    int uw;
    int n_sym;
    int n_data;
    int job;
    int status;
    int cause;
    bit payload;
    bit closed;
    bit aborted;
    bit det_sent;
    int offset;
    int coarse;
    int toff;
    int foff;
    int esn0;
    int snap;
    int step_offset;
    bit ctrl;
    bit no_payload;
    bit free_at_close;
  } burst_t;

  burst_t bursts   [      MAXB];
  int     n_bursts;
  int     exp_q    [N_CARRIERS] [$];
  // nodes of the order queue and their trailers as the specification describes them
  localparam int MAXN = 16384;
  int                burst_node  [      MAXB];
  int                c_newest    [N_CARRIERS];
  int                c_recs      [N_CARRIERS] [$];
  int                node_bank   [      MAXN];
  int                node_slot   [      MAXN];
  int                node_plan   [      MAXN];
  int                node_count_a[      MAXN];
  int                node_count_b[      MAXN];
  int                node_first  [      MAXN];
  int                node_last   [      MAXN];
  int                node_bank_b [      MAXN];
  int                node_first_b[      MAXN];
  bit                node_open   [      MAXN];
  bit                node_record [      MAXN];
  bit                node_lost   [      MAXN];
  int                node_left   [      MAXN];
  int                n_nodes;
  int                live_recs;
  int                recs_freeing;
  bit                drop_pending;
  int                drop_b;
  int                drop_c;

  // plan entries as the plan banks hold them, and the dropped headers that still read them
  int                plan_mod    [2][256];
  int                plan_code   [2][256];
  int                plan_uw     [2][256];
  int                plan_wait   [2][256];

  // plan index of each carrier in each bank, which egress reads for a run's whole superframes
  int                index_first [2][N_CARRIERS];
  int                index_count [2][N_CARRIERS];
  int                n_whole;
  int                bank_wait   [2];
  int                bank_wait_r [2];

  int                job_burst   [    N_JOBS];
  int                job_pages   [    N_JOBS] [$];
  int                job_sym     [    N_JOBS] [$];
  int                jobs_in_use;
  int                n_walks = 0;
  int                page_own    [   N_PAGES];
  int                link_model  [   N_PAGES];
  logic [WORD_W-1:0] mem_model   [int];

  int                errors;
  int                headers;
  int                cycle;
  int                slot_count;
  int                plan_bank;
  int                tick_timer;
  int                n_lost;
  int                n_nojob;
  int                n_notdet;
  int                n_bufull;
  int                n_decoded;
  int                n_planerr;

  task automatic fail(input string msg);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, msg);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  function automatic logic [WORD_W-1:0] rand_word();
    logic [WORD_W-1:0] w;
    for (int k = 0; k < WORD_W / 32; k++) w[k*32+:32] = $urandom();
    return w;
  endfunction

  // stimulus knobs
  int eg_ready_pct;
  int tr_ready_pct;
  int cr_ready_pct;
  bit traffic_on;
  bit tr_hold;
  bit tick_auto;
  int burst_budget;
  int directed_carrier;
  int force_mod = -1;
  int force_code = -1;
  int force_uw = -1;

  // capture side
  typedef enum int {
    CS_IDLE,
    CS_REQ,
    CS_REQ_WAIT,
    CS_PAGE,
    CS_PAGE_WAIT,
    CS_WR0,
    CS_WR1,
    CS_SNAP,
    CS_CLOSE,
    CS_ABORT
  } cs_e;

  cs_e c_st[N_CARRIERS];
  int c_wait[N_CARRIERS];
  int c_burst[N_CARRIERS];
  int c_pages_left[N_CARRIERS];
  int c_page[N_CARRIERS];
  int c_prev[N_CARRIERS];
  bit c_snap_done[N_CARRIERS];
  bit c_abort[N_CARRIERS];
  int c_abort_cause[N_CARRIERS];
  int c_plan[N_CARRIERS];
  bit c_is_ovl[N_CARRIERS];
  int c_ovl[N_CARRIERS];
  int c_max_pages;
  int c_next_reqs[N_CARRIERS];
  int next_codes[$];

  // detector side
  int det_q[$];
  int det_state;
  int det_delay;
  int det_exp[$];

  // timing side
  int lane_job[N_TR_LANES];
  int lane_idx[N_TR_LANES];
  int lane_phase[N_TR_LANES];
  int lane_out[N_TR_LANES];
  int tr_exp_lane[$];
  int tr_exp_val[$];
  bit tr_exp_link[$];
  int tr_turn;

  // carrier side
  int cr_cur;
  int cr_idx;
  int cr_phase;
  int cr_out;
  int cr_exp_val[$];
  bit cr_exp_link[$];

  // page bookkeeping
  task automatic own_page(input int page, input int job);
    if (page < 0 || page >= N_PAGES) begin
      fail($sformatf("granted page %0d out of range", page));
    end else if (page_own[page] != -1) begin
      fail($sformatf("page %0d granted while owned by job %0d", page, page_own[page]));
    end else begin
      page_own[page] = job;
    end
  endtask

  task automatic free_model(input int page);
    page_own[page] = -1;
  endtask

  // random traffic walks every carrier through the entries of every superframe in plan order, PLAN_K
  // of them from c * 5 in both banks, and requests the entries of a superframe that a tick has ended
  // at once, as the sweep does, so a run's whole superframes hold exactly the dropped entries
  localparam int PLAN_K = 3;
  bit walk_on = 1'b0;
  int c_sf[N_CARRIERS];

  task automatic walk_start();
    walk_on = 1'b1;
    for (int c = 0; c < N_CARRIERS; c++) begin
      c_sf[c]   = slot_count;
      c_plan[c] = c * 5;
      for (int k = 0; k < 2; k++) begin
        index_first[k][c] = c * 5;
        index_count[k][c] = PLAN_K;
      end
    end
  endtask

  // passes a carrier whose superframe is done on to the next one; whether it has an entry to request
  function automatic bit walk_ready(input int c);
    if (!walk_on) return 1'b1;
    while (c_plan[c] >= c * 5 + PLAN_K && c_sf[c] < slot_count) begin
      c_sf[c]++;
      c_plan[c] = c * 5;
    end
    return c_plan[c] < c * 5 + PLAN_K;
  endfunction

  function automatic int new_burst(input int c, input bit drop);
    int b;
    int bank;
    int slot;
    slot = walk_on ? c_sf[c] : slot_count;
    bank = plan_bank ^ ((slot_count - slot) & 1);
    b                    = n_bursts++;
    bursts[b]            = '{default: 0};
    bursts[b].carrier    = c;
    bursts[b].bank       = bank;
    bursts[b].plan_idx   = c_plan[c] & 8'hff;
    bursts[b].slot       = slot;
    // an entry is rewritten only while no dropped header reads it
    if (plan_wait[bank][bursts[b].plan_idx] == 0) begin
      int m;
      int k;
      int u;
      m = ($urandom_range(0, 99) < 90) ? (c % 3) : $urandom_range(0, 2);
      k = ($urandom_range(0, 99) < 90) ? (c % 8) : $urandom_range(0, 7);
      u = ($urandom_range(0, 99) < 90) ? (c % 4) : $urandom_range(0, 3);
      if (force_mod >= 0) m = force_mod;
      if (force_code >= 0) k = force_code;
      if (force_uw >= 0) u = force_uw;
      plan_mod[bank][bursts[b].plan_idx]  = m;
      plan_code[bank][bursts[b].plan_idx] = k;
      plan_uw[bank][bursts[b].plan_idx]   = u;
    end
    bursts[b].modulation = plan_mod[bank][bursts[b].plan_idx];
    bursts[b].code       = plan_code[bank][bursts[b].plan_idx];
    bursts[b].uw         = plan_uw[bank][bursts[b].plan_idx];
    bursts[b].n_sym       = $urandom_range(100, 2560);
    bursts[b].n_data      = $urandom_range(64, 2000);
    bursts[b].job         = -1;
    bursts[b].status      = drop ? int'(ST_DROPPED) : int'(ST_DECODED);
    bursts[b].cause       = drop ? int'(CAUSE_PLAN_OVERLAP) : int'(CAUSE_NONE);
    bursts[b].offset      = $urandom_range(0, 63);
    bursts[b].coarse      = $urandom_range(0, 65535);
    bursts[b].toff        = $urandom_range(0, 65535);
    bursts[b].foff        = $urandom_range(0, 65535);
    bursts[b].esn0        = $urandom_range(0, 255);
    bursts[b].snap        = $urandom_range(0, (1 << 26) - 1);
    bursts[b].step_offset = $urandom_range(0, 8191);
    c_plan[c]++;
    return b;
  endfunction

  function automatic int make_request(input int c, input bit drop);
    job_req_t r;
    int b;
    b = new_burst(c, drop);
    burst_budget--;
    exp_q[c].push_back(b);
    r                  = '0;
    r.valid            = 1'b1;
    r.carrier          = CARRIER_W'(c);
    r.bank             = 1'(bursts[b].bank);
    r.plan_idx         = PLAN_IDX_W'(bursts[b].plan_idx);
    r.slot             = SLOT_W'(bursts[b].slot);
    r.entry.modulation = MOD_W'(bursts[b].modulation);
    r.entry.code       = CODE_W'(bursts[b].code);
    r.entry.uw         = UW_IDX_W'(bursts[b].uw);
    r.entry.carrier    = CARRIER_W'(c);
    r.n_symbols        = LEN_W'(bursts[b].n_sym);
    r.n_data           = LEN_W'(bursts[b].n_data);
    r.drop             = drop;
    r.cause            = drop ? CAUSE_PLAN_OVERLAP : CAUSE_NONE;
    job_req <= r;
    return b;
  endfunction

  // main loop
  int fe_start;
  bit fe_token;

  initial begin
    cfg              = '0;
    tick             = 1'b0;
    fe_wr            = '0;
    fe_page_req      = 1'b0;
    fe_link_wr       = '0;
    fe_chain_free    = '0;
    job_req          = '0;
    job_snap         = '0;
    job_close        = '0;
    det_rd           = '0;
    det              = '0;
    tr_job_ready     = 1'b0;
    tr_rd            = '0;
    tr_wr            = '0;
    tr_page_req      = 1'b0;
    tr_link_wr       = '0;
    tr_page_free     = '0;
    tr_rsp           = '0;
    cr_job_ready     = 1'b0;
    cr_rd            = '0;
    cr_page_free     = '0;
    cr_rsp           = '0;
    eg_job_ready     = 1'b0;
    traffic_on       = 1'b0;
    tr_hold          = 1'b0;
    tick_auto        = 1'b0;
    eg_ready_pct     = 80;
    tr_ready_pct     = 70;
    cr_ready_pct     = 70;
    c_max_pages      = 6;
    directed_carrier = -1;
    n_bursts         = 0;
    errors           = 0;
    headers          = 0;
    jobs_in_use      = 0;
    slot_count       = 100;
    plan_bank        = 0;
    tick_timer       = 0;
    burst_budget     = 0;
    det_state        = 0;
    cr_cur           = -1;
    cr_phase         = 0;
    cr_out           = 0;
    tr_turn          = 0;
    for (int j = 0; j < N_JOBS; j++) job_burst[j] = -1;
    for (int p = 0; p < N_PAGES; p++) begin
      page_own[p]   = -1;
      link_model[p] = -1;
    end
    n_whole          = 0;
    for (int c = 0; c < N_CARRIERS; c++) begin
      index_first[0][c] = c * 5;
      index_first[1][c] = c * 5;
      index_count[0][c] = 0;
      index_count[1][c] = 0;
      c_st[c]     = CS_IDLE;
      c_wait[c]   = $urandom_range(0, 200);
      c_plan[c]   = c * 5;
      c_is_ovl[c] = 1'b0;
    end
    for (int l = 0; l < N_TR_LANES; l++) lane_job[l] = -1;
  end

  // cycle counter and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "FAIL watchdog expired");
  end

  bit lost_due [3];
  int lost_plan[3];

  // a job's node, or a record whose identity is one entry ahead of its first burst
  task automatic new_node(input int b, input bit record);
    int n;
    int c;
    n = n_nodes++;
    c = bursts[b].carrier;
    node_bank[n]    = bursts[b].bank;
    node_slot[n]    = bursts[b].slot;
    node_plan[n]    = record ? (bursts[b].plan_idx + 255) % 256 : bursts[b].plan_idx;
    node_count_a[n] = record ? 1 : 0;
    node_count_b[n] = 0;
    node_first[n]   = 0;
    node_last[n]    = 0;
    node_bank_b[n]  = 0;
    node_first_b[n] = 0;
    node_open[n]    = 1'b1;
    node_record[n]  = record;
    node_lost[n]    = 1'b0;
    node_left[n]    = 1;
    burst_node[b]   = n;
    c_newest[c]     = n;
    if (record) begin
      c_recs[c].push_back(n);
      live_recs++;
    end
  endtask

  // a run's last superframe becomes a whole one when a later superframe joins, so egress sends the
  // carrier's entries of it by the plan index of its bank; the stimulus must have dropped exactly those,
  // and no entry of the carrier may lie in a superframe of the run that it skipped
  task automatic whole_superframes(input int n, input int c, input int d);
    int bank;
    for (int k = node_last[n]; k < d; k++) begin
      bank = (node_bank[n] + k) % 2;
      if (k == node_last[n]) begin
        n_whole++;
        if (node_bank_b[n] != bank || node_first_b[n] != index_first[bank][c]
            || node_count_b[n] != index_count[bank][c])
          fail($sformatf("stimulus: carrier %0d dropped %0d entries from %0d of bank %0d in a whole superframe, index %0d from %0d",
                         c, node_count_b[n], node_first_b[n], node_bank_b[n], index_count[bank][c],
                         index_first[bank][c]));
      end else if (k > 0 && index_count[bank][c] != 0) begin
        fail($sformatf("stimulus: carrier %0d skipped superframe %0d of a run with %0d entries in bank %0d", c,
                       node_slot[n] + k, index_count[bank][c], bank));
      end
    end
  endtask

  task automatic resolve_drop(input int b, input int c);
    int n;
    int d;
    n = c_newest[c];
    if (n >= 0 && node_open[n]) begin
      d = bursts[b].slot - node_slot[n];
      if (d == 0 && node_last[n] == 0 && node_bank[n] == bursts[b].bank
          && (node_plan[n] + 1 + node_count_a[n]) % 256 == bursts[b].plan_idx) begin
        node_count_a[n]++;
        node_left[n]++;
        burst_node[b] = n;
        return;
      end
      if (node_last[n] > 0 && d == node_last[n] && node_bank_b[n] == bursts[b].bank
          && (node_first_b[n] + node_count_b[n]) % 256 == bursts[b].plan_idx) begin
        node_count_b[n]++;
        node_left[n]++;
        burst_node[b] = n;
        return;
      end
      if (d > 0 && d <= 255 && !node_lost[n] && (node_last[n] == 0 || d > node_last[n])) begin
        if (node_last[n] == 0) node_first[n] = d;
        else whole_superframes(n, c, d);
        node_last[n]    = d;
        node_count_b[n] = 1;
        node_bank_b[n]  = bursts[b].bank;
        node_first_b[n] = bursts[b].plan_idx;
        node_left[n]++;
        burst_node[b] = n;
        return;
      end
    end
    if (live_recs < tnd_buffer_pkg::N_RUNS) begin
      new_node(b, 1'b1);
      return;
    end
    // no record: the burst has no header, and the carrier's open node says so
    if (n >= 0 && node_open[n]) node_lost[n] = 1'b1;
    plan_wait[bursts[b].bank][bursts[b].plan_idx]--;
    bank_wait[bursts[b].bank]--;
    lost_due[1]  = 1'b1;
    lost_plan[1] = bursts[b].plan_idx;
    for (int k = exp_q[c].size() - 1; k >= 0; k--) begin
      if (exp_q[c][k] == b) begin
        exp_q[c].delete(k);
        break;
      end
    end
    n_lost++;
  endtask

  // capture-side carriers: one action a cycle, like the sequencer
  task automatic fe_step();
    begin
      // the lost flag comes three cycles after the request
      if (lost_header !== lost_due[2]) begin
        fail($sformatf("plan %0d: lost %0d, expected %0d (%0d records live)",
                       lost_plan[2], lost_header, lost_due[2], live_recs));
      end
      lost_due[2]  = lost_due[1];
      lost_plan[2] = lost_plan[1];
      lost_due[1]  = lost_due[0];
      lost_plan[1] = lost_plan[0];
      lost_due[0]  = 1'b0;

      // a request without a job meets the node state of the cycle after its response
      if (drop_pending) begin
        drop_pending = 1'b0;
        resolve_drop(drop_b, drop_c);
      end

      // responses to last cycle's requests
      for (int c = 0; c < N_CARRIERS; c++) begin
        if (c_st[c] == CS_REQ_WAIT) begin
          int b;
          b = c_is_ovl[c] ? c_ovl[c] : c_burst[c];
          if (job_rsp.gnt !== (jobs_in_use < N_JOBS)) begin
            fail($sformatf("job grant %0d with %0d jobs in use", job_rsp.gnt, jobs_in_use));
          end
          if (job_rsp.gnt) begin
            int j;
            j = int'(job_rsp.job);
            if (job_burst[j] != -1) fail($sformatf("job %0d granted twice", j));
            job_burst[j] = b;
            job_pages[j].delete();
            job_sym[j].delete();
            jobs_in_use++;
            bursts[b].job = j;
            new_node(b, 1'b0);
            if (bursts[b].status == int'(ST_DROPPED)) begin
              n_planerr++;
              c_st[c]   = CS_IDLE;
              c_wait[c] = $urandom_range(300, 3000);
            end else begin
              c_st[c]         = CS_PAGE;
              c_pages_left[c] = $urandom_range(1, c_max_pages);
              c_prev[c]       = -1;
              c_snap_done[c]  = 1'b0;
              c_abort[c]      = 1'b0;
              det_q.push_back(b);
            end
          end else begin
            bursts[b].status = int'(ST_DROPPED);
            bursts[b].cause  = int'(CAUSE_NO_JOB);
            n_nojob++;
            plan_wait[bursts[b].bank][bursts[b].plan_idx]++;
            bank_wait[bursts[b].bank]++;
            drop_pending = 1'b1;
            drop_b       = b;
            drop_c       = c;
            c_st[c]   = CS_IDLE;
            c_wait[c] = $urandom_range(300, 3000);
          end
          // a plan overlap inside an open capture returns to it
          if (c_is_ovl[c]) begin
            c_is_ovl[c] = 1'b0;
            c_st[c]     = CS_PAGE;
          end
          // the next request of a directed burst follows in the next cycle
          if (c_st[c] == CS_IDLE && c_next_reqs[c] > 0) begin
            c_next_reqs[c]--;
            c_st[c]   = CS_REQ;
            c_wait[c] = 0;
          end
        end else if (c_st[c] == CS_PAGE_WAIT) begin
          int b;
          int j;
          b = c_burst[c];
          j = bursts[b].job;
          if (fe_page_gnt) begin
            own_page(int'(fe_page), j);
            c_page[c] = int'(fe_page);
            job_pages[j].push_back(int'(fe_page));
            c_st[c] = CS_WR0;
          end else begin
            c_abort[c]       = 1'b1;
            c_abort_cause[c] = int'(CAUSE_BUF_FULL);
            c_st[c]          = CS_ABORT;
          end
        end
      end

      // new actions
      job_req       <= '0;
      fe_page_req   <= 1'b0;
      fe_wr         <= '0;
      fe_link_wr    <= '0;
      fe_chain_free <= '0;
      job_snap      <= '0;
      job_close     <= '0;
      for (int c = 0; c < N_CARRIERS; c++) begin
        if (c_st[c] == CS_IDLE && c_wait[c] > 0) c_wait[c]--;
      end
      fe_token = 1'b1;
      fe_start = $urandom_range(0, N_CARRIERS - 1);
      for (int k = 0; k < N_CARRIERS && fe_token; k++) begin
        int c;
        c = (fe_start + k) % N_CARRIERS;
        if (directed_carrier >= 0) c = (k == 0) ? directed_carrier : -1;
        if (c < 0) continue;
        unique case (c_st[c])
          CS_IDLE: begin
            if (traffic_on && burst_budget > 0 && directed_carrier < 0 && walk_ready(c)
                && (c_wait[c] == 0 || (walk_on && c_sf[c] < slot_count))) begin
              c_st[c] = CS_REQ;
            end
          end
          CS_REQ: begin
            bit drop;
            drop       = (directed_carrier < 0) && ($urandom_range(0, 99) < 4);
            if (next_codes.size() > 0) force_code = next_codes.pop_front();
            c_burst[c] = make_request(c, drop);
            c_st[c]    = CS_REQ_WAIT;
            fe_token   = 1'b0;
          end
          CS_PAGE: begin
            if (c_abort[c]) begin
              c_st[c] = CS_ABORT;
            end else if (traffic_on && walk_ready(c) && $urandom_range(0, 99) < 3) begin
              // a plan overlap: the next entry's window opens inside this capture
              c_ovl[c]    = make_request(c, 1'b1);
              c_is_ovl[c] = 1'b1;
              c_st[c]     = CS_REQ_WAIT;
              fe_token    = 1'b0;
            end else begin
              fe_page_req <= 1'b1;
              c_st[c]  = CS_PAGE_WAIT;
              fe_token = 1'b0;
            end
          end
          CS_WR0, CS_WR1: begin
            int b;
            int j;
            int addr;
            buf_wr_t w;
            b = c_burst[c];
            j = bursts[b].job;
            addr = c_page[c] * 2 + ((c_st[c] == CS_WR1) ? 1 : 0);
            w.valid = 1'b1;
            w.addr = WORD_ADDR_W'(addr);
            w.data = rand_word();
            mem_model[addr] = w.data;
            fe_wr <= w;
            if (c_st[c] == CS_WR0) begin
              if (c_prev[c] >= 0) begin
                link_wr_t lw;
                lw.valid = 1'b1;
                lw.page = PAGE_W'(c_prev[c]);
                lw.next = PAGE_W'(c_page[c]);
                link_model[c_prev[c]] = c_page[c];
                fe_link_wr <= lw;
              end
              c_st[c] = CS_WR1;
            end else begin
              c_prev[c] = c_page[c];
              c_pages_left[c]--;
              if (!c_snap_done[c]) c_st[c] = CS_SNAP;
              else if (c_abort[c]) c_st[c] = CS_ABORT;
              else if (c_pages_left[c] == 0) c_st[c] = CS_CLOSE;
              else c_st[c] = CS_PAGE;
            end
            fe_token = 1'b0;
          end
          CS_SNAP: begin
            job_snap_t s;
            int b;
            b = c_burst[c];
            s.valid = 1'b1;
            s.job = JOB_W'(bursts[b].job);
            s.snap = fe_snap_t'(bursts[b].snap);
            job_snap <= s;
            c_snap_done[c] = 1'b1;
            if (c_abort[c]) c_st[c] = CS_ABORT;
            else if (c_pages_left[c] == 0) c_st[c] = CS_CLOSE;
            else c_st[c] = CS_PAGE;
            fe_token = 1'b0;
          end
          CS_CLOSE: begin
            job_close_t cl;
            int b;
            int j;
            b = c_burst[c];
            j = bursts[b].job;
            if (c_abort[c]) begin
              c_st[c] = CS_ABORT;
            end else begin
              cl             = '0;
              cl.valid       = 1'b1;
              cl.job         = JOB_W'(j);
              cl.head        = PAGE_W'(job_pages[j][0]);
              cl.tail        = PAGE_W'(job_pages[j][job_pages[j].size()-1]);
              cl.step        = bursts[b].step_offset[0];
              cl.step_offset = (LEN_W + 1)'(bursts[b].step_offset);
              cl.spacing     = bursts[b].step_offset[1];
              job_close <= cl;
              bursts[b].closed = 1'b1;
              // the buffer frees the chain of a job skipped after a lost event
              if (bursts[b].free_at_close) begin
                foreach (job_pages[j][i]) free_model(job_pages[j][i]);
                job_pages[j].delete();
              end
              c_st[c] = CS_IDLE;
              c_wait[c] = $urandom_range(300, 3000);
              fe_token = 1'b0;
            end
          end
          CS_ABORT: begin
            job_close_t cl;
            int b;
            int j;
            b = c_burst[c];
            j = bursts[b].job;
            if (job_pages[j].size() > 0) begin
              chain_free_t f;
              f.valid = 1'b1;
              f.head  = PAGE_W'(job_pages[j][0]);
              f.tail  = PAGE_W'(job_pages[j][job_pages[j].size()-1]);
              fe_chain_free <= f;
              foreach (job_pages[j][i]) free_model(job_pages[j][i]);
              job_pages[j].delete();
            end
            cl         = '0;
            cl.valid   = 1'b1;
            cl.job     = JOB_W'(j);
            cl.aborted = 1'b1;
            cl.cause   = drop_cause_e'(c_abort_cause[c]);
            job_close <= cl;
            bursts[b].closed  = 1'b1;
            bursts[b].aborted = 1'b1;
            if (c_abort_cause[c] == int'(CAUSE_BUF_FULL)) begin
              bursts[b].status = int'(ST_DROPPED);
              bursts[b].cause  = int'(CAUSE_BUF_FULL);
              n_bufull++;
            end
            c_st[c]   = CS_IDLE;
            c_wait[c] = $urandom_range(300, 3000);
            fe_token  = 1'b0;
          end
          default: begin
          end
        endcase
      end
    end
  endtask

  // superframe tick
  task automatic tick_step();
    begin
      tick <= 1'b0;
      if (tick_auto) begin
        tick_timer++;
        if (tick_timer >= TICK_PERIOD) begin
          tick_timer = 0;
          tick <= 1'b1;
          slot_count++;
          plan_bank ^= 1;
        end
      end
    end
  endtask

  // detector: reads the first word of the capture, then reports
  task automatic det_step();
    begin
      det <= '0;
      if (det_rd.valid && det_rd_ready) det_rd <= '0;
      if (det_rd_rsp.valid) begin
        int b;
        int addr;
        b = det_exp.pop_front();
        addr = det_exp.pop_front();
        if (page_own[addr/2] == bursts[b].job && mem_model.exists(
                addr
            ) && det_rd_rsp.data !== mem_model[addr]) begin
          fail($sformatf("detector read word %0d mismatch", addr));
        end
        det_state = 3;
        det_delay = $urandom_range(0, 40);
      end
      unique case (det_state)
        0: begin
          if (det_q.size() > 0) begin
            int b;
            int j;
            b = det_q[0];
            j = bursts[b].job;
            if (bursts[b].aborted) begin
              void'(det_q.pop_front());
            end else if (bursts[b].closed && job_pages[j].size() == 0) begin
              // a chain lost or freed after a lost event leaves nothing to read
              det_state = 3;
              det_delay = $urandom_range(0, 40);
            end else if (job_pages[j].size() > 1 || (bursts[b].closed && job_pages[j].size() > 0)) begin
              buf_rd_req_t r;
              r.valid = 1'b1;
              r.link  = 1'b0;
              r.addr  = WORD_ADDR_W'(job_pages[j][0] * 2);
              det_rd <= r;
              det_exp.push_back(b);
              det_exp.push_back(job_pages[j][0] * 2);
              det_state = 1;
            end
          end
        end
        3: begin
          if (det_delay > 0) begin
            det_delay--;
          end else begin
            int b;
            int j;
            det_rsp_t d;
            b = det_q.pop_front();
            j = bursts[b].job;
            det_state = 0;
            if (!bursts[b].aborted) begin
              d             = '0;
              d.valid       = 1'b1;
              d.job         = JOB_W'(j);
              d.carrier     = CARRIER_W'(bursts[b].carrier);
              d.detected    = ($urandom_range(0, 99) < 88);
              d.offset      = OFFSET_W'(bursts[b].offset);
              d.coarse_freq = FREQ_W'(bursts[b].coarse);
              det <= d;
              bursts[b].det_sent = 1'b1;
              if (!d.detected) begin
                n_notdet++;
                bursts[b].status = int'(ST_NOT_DETECTED);
                if (bursts[b].closed) begin
                  foreach (job_pages[j][i]) free_model(job_pages[j][i]);
                  job_pages[j].delete();
                end else begin
                  c_abort[bursts[b].carrier]       = 1'b1;
                  c_abort_cause[bursts[b].carrier] = int'(CAUSE_NONE);
                end
              end
            end
          end
        end
        default: begin
        end
      endcase
    end
  endtask

  // timing recovery: four lanes, one action a cycle
  task automatic tr_step();
    begin
      tr_page_req  <= 1'b0;
      tr_link_wr   <= '0;
      tr_page_free <= '0;
      tr_rsp       <= '0;
      if (tr_rd.valid && tr_rd_ready) tr_rd <= '0;
      if (tr_wr.valid && tr_wr_ready) tr_wr <= '0;

      // accepted job
      if (tr_job.valid && tr_job_ready) begin
        int j;
        int b;
        int l;
        j = int'(tr_job.job);
        b = job_burst[j];
        l = -1;
        for (int k = N_TR_LANES - 1; k >= 0; k--) if (lane_job[k] == -1) l = k;
        if (l < 0) fail("timing job without a free lane");
        if (b < 0 || bursts[b].status != int'(ST_DECODED))
          fail($sformatf("timing job %0d not expected", j));
        else begin
          if (int'(tr_job.carrier) != bursts[b].carrier || int'(tr_job.modulation) != bursts[b].modulation
              || int'(tr_job.code) != bursts[b].code || int'(tr_job.n_symbols) != bursts[b].n_sym
              || int'(tr_job.head) != job_pages[j][0]
              || int'(tr_job.tail) != job_pages[j][job_pages[j].size()-1] || int'(tr_job.offset) != (bursts[b].offset - ((bursts[b].offset >= 32) ? 64 : 0))
              || int'(tr_job.coarse_freq) != (bursts[b].coarse - ((bursts[b].coarse >= 32768) ? 65536 : 0))
              || int'(tr_job.snap) != bursts[b].snap) begin
            fail($sformatf("timing job %0d fields differ", j));
          end
          lane_job[l]   = j;
          lane_idx[l]   = 0;
          lane_phase[l] = 0;
          lane_out[l]   = 0;
        end
      end

      if (tr_rd_rsp.valid) begin
        int l;
        int v;
        bit lk;
        l  = tr_exp_lane.pop_front();
        v  = tr_exp_val.pop_front();
        lk = tr_exp_link.pop_front();
        lane_out[l]--;
        if (lk && int'(tr_rd_rsp.next) != v)
          fail($sformatf("timing link read %0d != %0d", tr_rd_rsp.next, v));
        begin
          int inj;
          inj = (inj_rsp != 0 && inj_cycle == cycle - 1) ? inj_rsp : 0;
          if (!lk && inj != 2 && tr_rd_rsp.data !== mem_model[v])
            fail($sformatf("timing data read word %0d mismatch", v));
          if (tr_rd_rsp.sbe !== (inj == 1) || tr_rd_rsp.dbe !== (inj == 2))
            fail($sformatf(
                 "timing read error flags %0d%0d, injected %0d", tr_rd_rsp.sbe, tr_rd_rsp.dbe, inj
                 ));
          if (inj == 1) n_inj_sbe_seen++;
          if (inj == 2) n_inj_dbe_seen++;
          if (inj != 0) inj_rsp = 0;
        end
      end

      if (tr_page_req && tr_page_gnt) begin
        int l;
        int j;
        l = tr_turn;
        j = lane_job[l];
        own_page(int'(tr_page), j);
        if (job_sym[j].size() > 0) begin
          link_wr_t lw;
          lw.valid = 1'b1;
          lw.page = PAGE_W'(job_sym[j][job_sym[j].size()-1]);
          lw.next = PAGE_W'(tr_page);
          link_model[job_sym[j][job_sym[j].size()-1]] = int'(tr_page);
          tr_link_wr <= lw;
        end
        job_sym[j].push_back(int'(tr_page));
        lane_phase[l] = 5;
      end else if (tr_page_req) begin
        lane_phase[tr_turn] = 4;
      end

      begin
        bit lane_free;
        lane_free = 1'b0;
        for (int k = 0; k < N_TR_LANES; k++) lane_free |= (lane_job[k] == -1);
        tr_job_ready <= !tr_hold && lane_free && ($urandom_range(0, 99) < tr_ready_pct);
      end

      // one lane acts
      if (!tr_page_req && !(tr_rd.valid && !tr_rd_ready) && !(tr_wr.valid && !tr_wr_ready)) begin
        for (int k = 0; k < N_TR_LANES; k++) begin
          int l;
          int j;
          int n;
          l = (tr_turn + 1 + k) % N_TR_LANES;
          j = lane_job[l];
          if (j < 0) continue;
          n = job_pages[j].size();
          tr_turn = l;
          unique case (lane_phase[l])
            0: begin
              buf_rd_req_t r;
              int p;
              p = job_pages[j][lane_idx[l]];
              r.valid = 1'b1;
              if (lane_idx[l] < n - 1) begin
                r.link = 1'b1;
                r.addr = WORD_ADDR_W'(p);
                tr_exp_val.push_back(job_pages[j][lane_idx[l]+1]);
                tr_exp_link.push_back(1'b1);
                if (link_model[p] != job_pages[j][lane_idx[l]+1]) fail("model link broken");
              end else begin
                r.link = 1'b0;
                r.addr = WORD_ADDR_W'(p * 2 + 1);
                tr_exp_val.push_back(p * 2 + 1);
                tr_exp_link.push_back(1'b0);
              end
              tr_exp_lane.push_back(l);
              lane_out[l]++;
              tr_rd <= r;
              lane_phase[l] = 1;
            end
            1: begin
              buf_rd_req_t r;
              int p;
              p = job_pages[j][lane_idx[l]];
              r.valid = 1'b1;
              r.link = 1'b0;
              r.addr = WORD_ADDR_W'(p * 2);
              tr_exp_val.push_back(p * 2);
              tr_exp_link.push_back(1'b0);
              tr_exp_lane.push_back(l);
              lane_out[l]++;
              tr_rd <= r;
              lane_phase[l] = 2;
            end
            2: begin
              if (lane_out[l] == 0) begin
                chain_free_t f;
                int p;
                p = job_pages[j][lane_idx[l]];
                f.valid = 1'b1;
                f.head = PAGE_W'(p);
                f.tail = PAGE_W'(p);
                tr_page_free <= f;
                free_model(p);
                lane_phase[l] = ((lane_idx[l] % 2) == 0) ? 3 : 7;
              end else begin
                continue;
              end
            end
            3, 4: begin
              tr_page_req <= 1'b1;
            end
            5, 6: begin
              buf_wr_t w;
              int addr;
              addr = job_sym[j][job_sym[j].size()-1] * 2 + lane_phase[l] - 5;
              w.valid = 1'b1;
              w.addr = WORD_ADDR_W'(addr);
              w.data = rand_word();
              mem_model[addr] = w.data;
              tr_wr <= w;
              lane_phase[l] = (lane_phase[l] == 5) ? 6 : 7;
            end
            7: begin
              lane_idx[l]++;
              if (lane_idx[l] < n) begin
                lane_phase[l] = 0;
              end else begin
                tr_rsp_t t;
                int b;
                b = job_burst[j];
                job_pages[j].delete();
                t               = '0;
                t.valid         = 1'b1;
                t.job           = JOB_W'(j);
                t.head          = PAGE_W'(job_sym[j][0]);
                t.tail          = PAGE_W'(job_sym[j][job_sym[j].size()-1]);
                t.timing_offset = TOFF_W'(bursts[b].toff);
                if (inject_on && n_inj_link < 4 && $urandom_range(0, 19) == 0) begin
                  // a broken sample link seen by the lane: the burst is dropped with cause 6
                  // and the buffer gives its symbol chain back
                  t.ctrl           = 1'b1;
                  bursts[b].ctrl   = 1'b1;
                  bursts[b].status = int'(ST_DROPPED);
                  foreach (job_sym[j][k]) free_model(job_sym[j][k]);
                  job_sym[j].delete();
                  n_inj_link++;
                end
                tr_rsp <= t;
                lane_job[l] = -1;
              end
            end
            default: begin
            end
          endcase
          break;
        end
      end
    end
  endtask

  // carrier recovery: one job at a time
  task automatic cr_step();
    begin
      cr_page_free <= '0;
      cr_rsp       <= '0;
      if (cr_rd.valid && cr_rd_ready) cr_rd <= '0;
      if (cr_job.valid && cr_job_ready) begin
        int j;
        int b;
        j = int'(cr_job.job);
        b = job_burst[j];
        if (cr_cur >= 0) fail("carrier job while busy");
        if (b < 0 || bursts[b].status != int'(ST_DECODED))
          fail($sformatf("carrier job %0d not expected", j));
        else if (int'(cr_job.modulation) != bursts[b].modulation || int'(cr_job.code) != bursts[b].code
                 || int'(cr_job.uw) != bursts[b].uw || int'(cr_job.n_data) != bursts[b].n_data
                 || int'(cr_job.head) != job_sym[j][0]
                 || int'(cr_job.coarse_freq) != (bursts[b].coarse - ((bursts[b].coarse >= 32768) ? 65536 : 0))
                 || int'(cr_job.step) != bursts[b].step_offset[0]
                 || int'(cr_job.step_offset) != bursts[b].step_offset) begin
          fail($sformatf("carrier job %0d fields differ", j));
        end
        cr_cur   = j;
        cr_idx   = 0;
        cr_phase = 0;
      end
      if (cr_rd_rsp.valid) begin
        int v;
        bit lk;
        v  = cr_exp_val.pop_front();
        lk = cr_exp_link.pop_front();
        cr_out--;
        if (lk && int'(cr_rd_rsp.next) != v)
          fail($sformatf("carrier link read %0d != %0d", cr_rd_rsp.next, v));
        if (!lk && cr_rd_rsp.data !== mem_model[v])
          fail($sformatf("carrier data read word %0d mismatch", v));
      end
      cr_job_ready <= (cr_cur < 0) && ($urandom_range(0, 99) < cr_ready_pct);
      if (cr_cur >= 0 && !(cr_rd.valid && !cr_rd_ready)) begin
        int j;
        int n;
        int p;
        buf_rd_req_t r;
        j = cr_cur;
        n = job_sym[j].size();
        p = job_sym[j][cr_idx];
        unique case (cr_phase)
          0: begin
            r.valid = 1'b1;
            r.link  = (cr_idx < n - 1);
            r.addr  = r.link ? WORD_ADDR_W'(p) : WORD_ADDR_W'(p * 2);
            cr_exp_val.push_back(r.link ? job_sym[j][cr_idx+1] : p * 2);
            cr_exp_link.push_back(r.link);
            cr_out++;
            cr_rd <= r;
            cr_phase = 1;
          end
          1: begin
            r.valid = 1'b1;
            r.link  = 1'b0;
            r.addr  = WORD_ADDR_W'(p * 2 + 1);
            cr_exp_val.push_back(p * 2 + 1);
            cr_exp_link.push_back(1'b0);
            cr_out++;
            cr_rd <= r;
            cr_phase = 2;
          end
          2: begin
            if (cr_out == 0) begin
              chain_free_t f;
              f.valid = 1'b1;
              f.head  = PAGE_W'(p);
              f.tail  = PAGE_W'(p);
              cr_page_free <= f;
              free_model(p);
              cr_idx++;
              cr_phase = 0;
              if (cr_idx == n) begin
                cr_rsp_t r2;
                int b;
                b = job_burst[j];
                job_sym[j].delete();
                r2             = '0;
                r2.valid       = 1'b1;
                r2.job         = JOB_W'(j);
                r2.esn0        = ESN0_W'(bursts[b].esn0);
                r2.freq_offset = FREQ_W'(bursts[b].foff);
                cr_rsp <= r2;
                cr_cur = -1;
              end
            end
          end
          default: begin
          end
        endcase
      end
    end
  endtask

  // egress: headers checked against the requests of each carrier
  task automatic eg_step();
    begin
      if (eg_job.valid && eg_job_ready) begin
        int c;
        int b;
        bit with_payload;
        c = int'(eg_job.carrier);
        headers++;
        if (exp_q[c].size() == 0) begin
          fail($sformatf("header for carrier %0d not expected", c));
        end else begin
          b = exp_q[c].pop_front();
          with_payload = (bursts[b].status == int'(ST_DECODED)) && !bursts[b].no_payload;
          if (bursts[b].ctrl) begin
            // a double error in the row drops the burst; one already handed to decoding
            // keeps its payload flag, so egress takes the codeword and discards it
            if (eg_job.cause != CAUSE_CTRL_MEM || !eg_job.dbe)
              fail("control memory error not in the header");
            bursts[b].cause  = int'(CAUSE_CTRL_MEM);
            bursts[b].status = int'(ST_DROPPED);
            n_ctrl_hdr++;
          end
          if (int'(eg_job.bank) != bursts[b].bank || int'(eg_job.plan_idx) != bursts[b].plan_idx
              || int'(eg_job.slot) != bursts[b].slot || int'(eg_job.modulation) != bursts[b].modulation
              || int'(eg_job.code) != bursts[b].code || int'(eg_job.uw) != bursts[b].uw
              || int'(eg_job.status) != bursts[b].status
              || int'(eg_job.cause) != bursts[b].cause
              || eg_job.payload != with_payload) begin
            fail($sformatf(
                 "header carrier %0d plan %0d/%0d: got plan %0d bank %0d slot %0d status %0d cause %0d payload %0d, expected plan %0d bank %0d slot %0d status %0d cause %0d",
                 c,
                 bursts[b].bank,
                 bursts[b].plan_idx,
                 eg_job.plan_idx,
                 eg_job.bank,
                 eg_job.slot,
                 eg_job.status,
                 eg_job.cause,
                 eg_job.payload,
                 bursts[b].plan_idx,
                 bursts[b].bank,
                 bursts[b].slot,
                 bursts[b].status,
                 bursts[b].cause
                 ));
          end
          if (bursts[b].status == int'(ST_DECODED)
              && (int'(eg_job.timing_offset) != (bursts[b].toff - ((bursts[b].toff >= 32768) ? 65536 : 0))
                  || int'(eg_job.freq_offset) != (bursts[b].foff - ((bursts[b].foff >= 32768) ? 65536 : 0))
                  || int'(eg_job.esn0) != bursts[b].esn0 || int'(eg_job.snap) != bursts[b].snap)) begin
            fail($sformatf("header carrier %0d plan %0d results differ", c, bursts[b].plan_idx));
          end
          begin
            int n;
            n = burst_node[b];
            node_left[n]--;
            if (eg_job.lost !== (node_lost[n] && node_left[n] == 0)) begin
              fail($sformatf(
                   "carrier %0d plan %0d: lost flag %0d", c, bursts[b].plan_idx, eg_job.lost));
            end
            if (bursts[b].job < 0) begin
              plan_wait[bursts[b].bank][bursts[b].plan_idx]--;
              bank_wait[bursts[b].bank]--;
            end
          end
          if (bursts[b].job >= 0) begin
            if (int'(eg_job.job) != bursts[b].job) fail("header job number differs");
            if (job_pages[bursts[b].job].size() != 0 || job_sym[bursts[b].job].size() != 0) begin
              fail($sformatf("job %0d released with pages", bursts[b].job));
            end
            job_burst[bursts[b].job] = -1;
            jobs_in_use--;
          end
          if (bursts[b].status == int'(ST_DECODED)) n_decoded++;
        end
      end
      eg_job_ready <= ($urandom_range(0, 99) < eg_ready_pct);
    end
  endtask

  // free list walk
  // link ram contents, recorded from the writes at its port
  int link_ram[N_PAGES];

  always @(posedge clk) begin
    if (dut.u_page_alloc.ram_en && dut.u_page_alloc.ram_we) begin
      link_ram[int'(dut.u_page_alloc.ram_addr)] <= int'(dut.u_page_alloc.ram_wnext);
    end
  end

  function automatic int link_word(input int p);
    return link_ram[p];
  endfunction

  // a fatal error asks for a reclaim walk, which runs once the unit is idle
  task automatic wait_reclaim();
    int t;
    t = 0;
    while ((dut.u_page_alloc.reclaim_req_r || dut.u_page_alloc.walk_r) && t < 4000) begin
      @(posedge clk);
      t++;
    end
    if (t >= 4000) fail("reclaim walk not done within 4,000 cycles");
    else if (t > 0) n_walks++;
  endtask

  task automatic check_free_pages();
    bit seen[N_PAGES];
    int n;
    int p;
    int cnt;
    int rd;
    wait_reclaim();
    for (int k = 0; k < N_PAGES; k++) seen[k] = 1'b0;
    n   = 0;
    cnt = int'(dut.u_page_alloc.pf_count);
    rd  = int'(dut.u_page_alloc.u_prefetch.rd_ptr_r);
    for (int k = 0; k < cnt; k++) begin
      p = int'(dut.u_page_alloc.u_prefetch.mem[(rd+k)%PREFETCH_DEPTH][PAGE_W-1:0]);
      if (seen[p]) fail($sformatf("page %0d twice in the prefetch", p));
      seen[p] = 1'b1;
      n++;
    end
    if (!dut.u_page_alloc.fl_empty_r) begin
      p = int'(dut.u_page_alloc.fl_head_r);
      for (int k = 0; k < N_PAGES; k++) begin
        if (seen[p]) begin
          fail($sformatf("page %0d twice among free pages", p));
          break;
        end
        seen[p] = 1'b1;
        n++;
        if (p == int'(dut.u_page_alloc.fl_tail_r)) break;
        p = link_word(p);
      end
    end
    $display("free pages: %0d (prefetch %0d)", n, cnt);
    if (n != N_PAGES) fail($sformatf("free page count %0d, expected %0d", n, N_PAGES));
    for (int k = 0; k < N_PAGES; k++) begin
      if (page_own[k] != -1)
        fail($sformatf("model still has page %0d owned by %0d", k, page_own[k]));
    end
  endtask

  // drain wait
  task automatic wait_idle(input int limit);
    int t;
    t = 0;
    while (t < limit) begin
      bit busy;
      busy = (jobs_in_use != 0) || (cr_cur >= 0);
      for (int c = 0; c < N_CARRIERS; c++) busy |= (exp_q[c].size() != 0) || (c_st[c] != CS_IDLE);
      for (int l = 0; l < N_TR_LANES; l++) busy |= (lane_job[l] >= 0);
      if (!busy) break;
      @(posedge clk);
      t++;
    end
    if (t >= limit) begin
      fail($sformatf("not idle after %0d cycles: %0d jobs in use", limit, jobs_in_use));
      begin
        int h;
        h = int'(dut.u_order_queue.q_head_r);
        $display("  queue head node %0d empty %0d, egress state %0d, timing cursor %0d/%0d state %0d, carrier cursor %0d/%0d state %0d",
                 h, dut.u_order_queue.q_empty_r, dut.u_order_queue.u_dispatch.eg_st_r,
                 dut.u_order_queue.tr_node_r, dut.u_order_queue.tr_valid_r,
                 dut.u_order_queue.u_dispatch.tr_st_r, dut.u_order_queue.cr_node_r,
                 dut.u_order_queue.cr_valid_r, dut.u_order_queue.u_dispatch.cr_st_r);
        if (h < N_JOBS) begin
          $display("  head job flags %b, burst %0d", {dut.u_job_manager.flags_r[8][h], dut.u_job_manager.flags_r[7][h],
                   dut.u_job_manager.flags_r[6][h], dut.u_job_manager.flags_r[5][h], dut.u_job_manager.flags_r[4][h],
                   dut.u_job_manager.flags_r[3][h], dut.u_job_manager.flags_r[2][h], dut.u_job_manager.flags_r[1][h],
                   dut.u_job_manager.flags_r[0][h]}, job_burst[h]);
          if (job_burst[h] >= 0)
            $display("  head burst status %0d closed %0d aborted %0d det_sent %0d ctrl %0d carrier %0d",
                     bursts[job_burst[h]].status, bursts[job_burst[h]].closed, bursts[job_burst[h]].aborted,
                     bursts[job_burst[h]].det_sent, bursts[job_burst[h]].ctrl, bursts[job_burst[h]].carrier);
        end
      end
      for (int c = 0; c < N_CARRIERS; c++) begin
        if (exp_q[c].size() != 0)
          $display("  carrier %0d: %0d headers pending, state %0d", c, exp_q[c].size(), c_st[c]);
      end
    end
    repeat (400) @(posedge clk);
  endtask

  // directed: 32 aligned page requests
  task automatic aligned_pages();
    int fe_pages[$];
    int tr_pages[$];
    directed_pages = 1'b1;
    @(posedge clk);
    for (int k = 0; k < 33; k++) begin
      if (k > 0) begin
        if (!fe_page_gnt || !tr_page_gnt) fail($sformatf("aligned request %0d not granted", k));
        else begin
          own_page(int'(fe_page), 1000);
          own_page(int'(tr_page), 1001);
          fe_pages.push_back(int'(fe_page));
          tr_pages.push_back(int'(tr_page));
        end
      end
      fe_page_req <= (k < 32);
      tr_page_req <= (k < 32);
      @(posedge clk);
    end
    $display("aligned requests: %0d capture and %0d timing pages granted on consecutive cycles",
             fe_pages.size(), tr_pages.size());
    foreach (fe_pages[i]) begin
      chain_free_t f;
      f.valid = 1'b1;
      f.head  = PAGE_W'(fe_pages[i]);
      f.tail  = PAGE_W'(fe_pages[i]);
      fe_chain_free <= f;
      free_model(fe_pages[i]);
      @(posedge clk);
      fe_chain_free <= '0;
      @(posedge clk);
    end
    foreach (tr_pages[i]) begin
      chain_free_t f;
      f.valid = 1'b1;
      f.head  = PAGE_W'(tr_pages[i]);
      f.tail  = PAGE_W'(tr_pages[i]);
      cr_page_free <= f;
      free_model(tr_pages[i]);
      @(posedge clk);
      cr_page_free <= '0;
      @(posedge clk);
    end
    repeat (200) @(posedge clk);
    check_free_pages();
    directed_pages = 1'b0;
  endtask


  // a double error in a queued link write leaves the page readable in its key
  // copies, so the link is written as broken, with one dbe and one fatal pulse
  int poison_writes = 0;
  int poison_page = -1;

  always @(posedge clk) begin
    if (rst_n && dut.u_page_alloc.ram_en && dut.u_page_alloc.ram_we && dut.u_page_alloc.ram_poison) begin
      poison_writes <= poison_writes + 1;
      poison_page   <= int'(dut.u_page_alloc.ram_addr);
    end
  end

  // a link read through the detector's port, returning the response's error flags
  task automatic det_read_link(input int page, output bit sbe, output bit dbe);
    buf_rd_req_t r;
    bit          taken;
    r       = '0;
    r.valid = 1'b1;
    r.link  = 1'b1;
    r.addr  = WORD_ADDR_W'(page);
    @(negedge clk);
    det_rd <= r;
    taken = 1'b0;
    while (!taken) begin
      #0;
      taken = det_rd_ready;
      @(negedge clk);
    end
    det_rd <= '0;
    while (!det_rd_rsp.valid) @(negedge clk);
    sbe = det_rd_rsp.sbe;
    dbe = det_rd_rsp.dbe;
    @(negedge clk);
  endtask

  task automatic link_queue_error();
    int       page;
    int       dbe0;
    int       fatal0;
    int       poison0;
    link_wr_t l;
    directed_pages = 1'b1;
    @(negedge clk);
    fe_page_req <= 1'b1;
    @(posedge clk);
    if (!fe_page_gnt) fail("link queue case: page not granted");
    page = int'(fe_page);
    own_page(page, 1002);
    @(negedge clk);
    fe_page_req <= 1'b0;
    repeat (4) @(posedge clk);
    dbe0    = n_prot_dbe;
    fatal0  = n_prot_fatal;
    poison0 = poison_writes;
    @(negedge clk);
    l.valid = 1'b1;
    l.page  = PAGE_W'(page);
    l.next  = PAGE_W'(page);
    fe_link_wr <= l;
    @(negedge clk);
    fe_link_wr <= '0;
    // two bits of every entry, so the one just pushed is hit wherever it sits
    foreach (dut.u_page_alloc.u_link_queues.u_lwr_fe.u_fifo.mem[k]) begin
      dut.u_page_alloc.u_link_queues.u_lwr_fe.u_fifo.mem[k][0] = !dut.u_page_alloc.u_link_queues.u_lwr_fe.u_fifo.mem[k][0];
      dut.u_page_alloc.u_link_queues.u_lwr_fe.u_fifo.mem[k][1] = !dut.u_page_alloc.u_link_queues.u_lwr_fe.u_fifo.mem[k][1];
    end
    repeat (4) @(posedge clk);
    if (n_prot_dbe - dbe0 != 1 || n_prot_fatal - fatal0 != 1)
      fail($sformatf("link queue double error gave %0d dbe and %0d fatal pulses, expected 1 and 1",
                     n_prot_dbe - dbe0, n_prot_fatal - fatal0));
    if (poison_writes - poison0 != 1 || poison_page != page)
      fail($sformatf("link queue double error gave %0d broken link writes (page %0d), expected 1 (page %0d)",
                     poison_writes - poison0, poison_page, page));
    // the reader of the broken link sees a double error that was already counted
    begin
      bit sbe;
      bit dbe;
      det_read_link(page, sbe, dbe);
      repeat (4) @(posedge clk);
      if (!dbe || sbe) fail($sformatf("broken link read with sbe %0d dbe %0d", sbe, dbe));
      if (n_prot_dbe - dbe0 != 1 || n_prot_fatal - fatal0 != 1)
        fail($sformatf("reading the broken link counted again: %0d dbe and %0d fatal pulses",
                       n_prot_dbe - dbe0, n_prot_fatal - fatal0));
    end
    n_prot_dbe   = dbe0;
    n_prot_fatal = fatal0;
    begin
      chain_free_t f;
      f.valid = 1'b1;
      f.head  = PAGE_W'(page);
      f.tail  = PAGE_W'(page);
      @(negedge clk);
      fe_chain_free <= f;
      free_model(page);
      @(negedge clk);
      fe_chain_free <= '0;
    end
    repeat (200) @(posedge clk);
    check_free_pages();
    directed_pages = 1'b0;
    $display("link queue: a double error wrote the link as broken with one dbe and fatal pulse, and its read counted nothing more");
  endtask

  // a double error in data bits 1 and 2 of a stored link gives the same
  // syndrome as two inverted low check bits, so it must not pass for a link
  // written broken: the read counts once and starts the reclaim walk
  bit flip_client_read = 1'b0;

  always @(negedge clk) begin
    if (rst_n && flip_client_read && dut.u_page_alloc.lrd_pend_r) begin
      logic [tnd_buffer_pkg::LINK_W-1:0] word;
      word             = dut.u_page_alloc.ram_rdata;
      word[1]          = ~word[1];
      word[2]          = ~word[2];
      flip_client_read = 1'b0;
      force dut.u_page_alloc.ram_rdata = word;
      @(negedge clk);
      release dut.u_page_alloc.ram_rdata;
    end
  end

  task automatic link_read_error();
    int       page;
    int       dbe0;
    int       fatal0;
    int       poison0;
    bit       sbe;
    bit       dbe;
    link_wr_t l;
    directed_pages = 1'b1;
    @(negedge clk);
    fe_page_req <= 1'b1;
    @(posedge clk);
    if (!fe_page_gnt) fail("link read case: page not granted");
    page = int'(fe_page);
    own_page(page, 1003);
    @(negedge clk);
    fe_page_req <= 1'b0;
    l.valid = 1'b1;
    l.page  = PAGE_W'(page);
    l.next  = PAGE_W'(page);
    fe_link_wr <= l;
    @(negedge clk);
    fe_link_wr <= '0;
    repeat (8) @(posedge clk);
    dbe0    = n_prot_dbe;
    fatal0  = n_prot_fatal;
    poison0 = poison_writes;
    flip_client_read = 1'b1;
    det_read_link(page, sbe, dbe);
    repeat (4) @(posedge clk);
    if (!dbe || sbe) fail($sformatf("link read with bits 1 and 2 flipped gave sbe %0d dbe %0d", sbe, dbe));
    if (n_prot_dbe - dbe0 != 1 || n_prot_fatal - fatal0 != 1)
      fail($sformatf("link read double error gave %0d dbe and %0d fatal pulses, expected 1 and 1",
                     n_prot_dbe - dbe0, n_prot_fatal - fatal0));
    if (poison_writes != poison0) fail("link read case wrote a broken link");
    n_prot_dbe   = dbe0;
    n_prot_fatal = fatal0;
    begin
      chain_free_t f;
      f.valid = 1'b1;
      f.head  = PAGE_W'(page);
      f.tail  = PAGE_W'(page);
      @(negedge clk);
      fe_chain_free <= f;
      free_model(page);
      @(negedge clk);
      fe_chain_free <= '0;
    end
    repeat (200) @(posedge clk);
    check_free_pages();
    directed_pages = 1'b0;
    $display("link read: a data double error in a stored link was flagged and counted once");
  endtask

  // a double error in a link of the free list loses the rest of the list at
  // the refill, and the reclaim walk returns it once the unit is idle
  // the refill read of the page returns two flipped bits
  int flip_page = -1;

  always @(negedge clk) begin
    if (rst_n && flip_page >= 0 && dut.u_page_alloc.refill_busy_r
        && int'(dut.u_page_alloc.fl_head_r) == flip_page) begin
      logic [tnd_buffer_pkg::LINK_W-1:0] word;
      word      = dut.u_page_alloc.ram_rdata;
      word[0]   = ~word[0];
      word[1]   = ~word[1];
      flip_page = -1;
      force dut.u_page_alloc.ram_rdata = word;
      @(negedge clk);
      release dut.u_page_alloc.ram_rdata;
    end
  end

  task automatic free_list_break();
    int pages[$];
    int p;
    int dbe0;
    int fatal0;
    int walks0;
    directed_pages = 1'b1;
    wait_reclaim();
    p = int'(dut.u_page_alloc.fl_head_r);
    repeat (4) p = link_word(p);
    flip_page = p;
    dbe0   = n_prot_dbe;
    fatal0 = n_prot_fatal;
    walks0 = n_walks;
    // take pages so the refill reaches the broken link
    for (int k = 0; k < 12; k++) begin
      @(negedge clk);
      fe_page_req <= 1'b1;
      @(posedge clk);
      if (!fe_page_gnt) fail("free list case: page not granted");
      else begin
        own_page(int'(fe_page), 1003);
        pages.push_back(int'(fe_page));
      end
      @(negedge clk);
      fe_page_req <= 1'b0;
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (flip_page >= 0) fail("free list case: the refill did not read the broken link");
    flip_page = -1;
    if (n_prot_dbe - dbe0 != 1 || n_prot_fatal - fatal0 != 1)
      fail($sformatf("broken free list gave %0d dbe and %0d fatal pulses, expected 1 and 1",
                     n_prot_dbe - dbe0, n_prot_fatal - fatal0));
    if (!dut.u_page_alloc.reclaim_req_r && !dut.u_page_alloc.walk_r)
      fail("broken free list did not ask for a reclaim walk");
    foreach (pages[i]) begin
      chain_free_t f;
      f.valid = 1'b1;
      f.head  = PAGE_W'(pages[i]);
      f.tail  = PAGE_W'(pages[i]);
      @(negedge clk);
      fe_chain_free <= f;
      free_model(pages[i]);
      @(negedge clk);
      fe_chain_free <= '0;
    end
    check_free_pages();
    if (n_walks == walks0) fail("free list case: no reclaim walk ran");
    n_prot_dbe   = dbe0;
    n_prot_fatal = fatal0;
    directed_pages = 1'b0;
    $display("free list: a broken link lost the list, and the reclaim walk returned all pages");
  endtask

  // scrubber slot: a capture write between the scrub read and its write-back
  // cancels the write-back, without one the write-back lands
  task automatic det_read_word(input int addr, output logic [WORD_W-1:0] data);
    buf_rd_req_t r;
    bit          taken;
    r       = '0;
    r.valid = 1'b1;
    r.addr  = WORD_ADDR_W'(addr);
    @(negedge clk);
    det_rd <= r;
    taken = 1'b0;
    while (!taken) begin
      #0;
      taken = det_rd_ready;
      @(negedge clk);
    end
    det_rd <= '0;
    while (!det_rd_rsp.valid) @(negedge clk);
    data = det_rd_rsp.data;
    @(negedge clk);
  endtask

  task automatic scrub_case(input int addr, input bit functional_write);
    logic        [WORD_W-1:0] d1;
    logic        [WORD_W-1:0] d2;
    logic        [WORD_W-1:0] got;
    buf_rd_req_t              sr;
    buf_wr_t                  wb;
    buf_wr_t                  w;
    d1 = rand_word();
    d2 = rand_word();
    w.valid = 1'b1;
    w.addr = WORD_ADDR_W'(addr);
    w.data = d1;
    fe_wr <= w;
    @(posedge clk);
    fe_wr <= '0;
    @(negedge clk);
    sr       = '0;
    sr.valid = 1'b1;
    sr.addr  = WORD_ADDR_W'(addr);
    force dut.scrub_rd = sr;
    while (1) begin
      bit taken;
      #0;
      taken = dut.u_port.o_scrub_rd_ready;
      @(negedge clk);
      if (taken) break;
    end
    release dut.scrub_rd;
    if (functional_write) begin
      w.data = d2;
      fe_wr <= w;
      @(negedge clk);
      fe_wr <= '0;
    end
    wb.valid = 1'b1;
    wb.addr  = WORD_ADDR_W'(addr);
    wb.data  = ~d1;
    force dut.scrub_wb = wb;
    while (1) begin
      bit taken;
      #0;
      taken = dut.u_port.o_scrub_wb_ready;
      @(negedge clk);
      if (taken) break;
    end
    release dut.scrub_wb;
    repeat (4) @(posedge clk);
    det_read_word(addr, got);
    if (functional_write && got !== d2)
      fail("scrub write-back was not cancelled by the capture write");
    if (!functional_write && got !== ~d1) fail("scrub write-back did not land");
  endtask

  // symbol write queue: a double error in the address entry or the data writes
  // the word marked, which its reader sees as dbe and which counts once, at the
  // queue; both address words lost drop the write as fatal. a real double error
  // in check bits 0 and 1, the pattern of the former mark, counts at the read,
  // which has the word written back marked, so a second read flags it uncounted
  bit flip_check_read = 1'b0;

  always @(negedge clk) begin
    if (rst_n && flip_check_read && dut.u_port.s2_valid_r && int'(dut.u_port.s2_client_r) == tnd_buffer_pkg::CL_DET) begin
      logic [tnd_buffer_pkg::WORD_CHECK_W-1:0] check;
      check           = dut.u_port.ram_rcheck;
      check[1:0]      = ~check[1:0];
      flip_check_read = 1'b0;
      force dut.u_port.ram_rcheck = check;
      @(negedge clk);
      release dut.u_port.ram_rcheck;
    end
  end

  task automatic det_read_flags(input int addr, output logic [WORD_W-1:0] data, output bit sbe,
                                output bit dbe);
    buf_rd_req_t r;
    bit          taken;
    r       = '0;
    r.valid = 1'b1;
    r.addr  = WORD_ADDR_W'(addr);
    @(negedge clk);
    det_rd <= r;
    taken = 1'b0;
    while (!taken) begin
      #0;
      taken = det_rd_ready;
      @(negedge clk);
    end
    det_rd <= '0;
    while (!det_rd_rsp.valid) @(negedge clk);
    data = det_rd_rsp.data;
    sbe  = det_rd_rsp.sbe;
    dbe  = det_rd_rsp.dbe;
    @(negedge clk);
  endtask

  task automatic symbol_write_error(input int addr, input string mode);
    logic [WORD_W-1:0] old_data;
    logic [WORD_W-1:0] new_data;
    logic [WORD_W-1:0] want;
    logic [WORD_W-1:0] got;
    buf_wr_t           w;
    bit                sbe;
    bit                dbe;
    bit                want_dbe;
    int                dbe0;
    int                fatal0;
    int                want_count;
    old_data = rand_word();
    new_data = rand_word();
    w.valid  = 1'b1;
    w.addr   = WORD_ADDR_W'(addr);
    w.data   = old_data;
    @(negedge clk);
    fe_wr <= w;
    @(negedge clk);
    fe_wr <= '0;
    repeat (8) @(posedge clk);
    dbe0   = n_prot_dbe;
    fatal0 = n_prot_fatal;

    w.data = new_data;
    @(negedge clk);
    tr_wr <= w;
    while (1) begin
      bit taken;
      #0;
      taken = tr_wr_ready;
      @(negedge clk);
      if (taken) break;
    end
    tr_wr <= '0;

    // two bits of every entry, so the one just pushed is hit wherever it sits
    foreach (dut.u_port.u_wq_addr.u_fifo.mem[k]) begin
      if (mode == "address" || mode == "both") begin
        dut.u_port.u_wq_addr.u_fifo.mem[k][0] = !dut.u_port.u_wq_addr.u_fifo.mem[k][0];
        dut.u_port.u_wq_addr.u_fifo.mem[k][1] = !dut.u_port.u_wq_addr.u_fifo.mem[k][1];
      end
      if (mode == "both") begin
        dut.u_port.u_wq_key.u_fifo.mem[k][0] = !dut.u_port.u_wq_key.u_fifo.mem[k][0];
        dut.u_port.u_wq_key.u_fifo.mem[k][1] = !dut.u_port.u_wq_key.u_fifo.mem[k][1];
      end
      if (mode == "data") begin
        dut.u_port.u_wq.u_fifo.mem[k][0] = !dut.u_port.u_wq.u_fifo.mem[k][0];
        dut.u_port.u_wq.u_fifo.mem[k][1] = !dut.u_port.u_wq.u_fifo.mem[k][1];
      end
    end
    repeat (8) @(posedge clk);
    flip_check_read = mode == "pattern";

    case (mode)
      "address": begin
        want       = new_data;
        want_dbe   = 1'b1;
        want_count = 1;
      end
      "data": begin
        want       = new_data ^ WORD_W'(3);
        want_dbe   = 1'b1;
        want_count = 1;
      end
      "both": begin
        want       = old_data;
        want_dbe   = 1'b0;
        want_count = 2;
      end
      default: begin
        want       = new_data;
        want_dbe   = 1'b1;
        want_count = 1;
      end
    endcase

    det_read_flags(addr, got, sbe, dbe);
    repeat (8) @(posedge clk);
    if (got !== want || sbe || dbe !== want_dbe)
      fail($sformatf("symbol write %s: word read with sbe %0d dbe %0d and %s data", mode, sbe, dbe,
                     (got === want) ? "the expected" : "other"));
    if (n_prot_dbe - dbe0 != want_count || n_prot_fatal - fatal0 != int'(mode == "both"))
      fail($sformatf("symbol write %s: %0d dbe and %0d fatal pulses, expected %0d and %0d", mode,
                     n_prot_dbe - dbe0, n_prot_fatal - fatal0, want_count, int'(mode == "both")));

    // the mark is not counted again
    det_read_flags(addr, got, sbe, dbe);
    repeat (8) @(posedge clk);
    if (n_prot_dbe - dbe0 != want_count || dbe !== (mode != "both"))
      fail($sformatf("symbol write %s: a second read gave dbe %0d and %0d dbe pulses in all", mode, dbe,
                     n_prot_dbe - dbe0));
    n_prot_dbe   = dbe0;
    n_prot_fatal = fatal0;
  endtask

  // a client read that finds an error has the word written back, corrected after a single
  // error and marked after a double one, so a second read counts nothing. The error is put on
  // the detector read's ram output, so the word written back shows which one the port took
  logic [WORD_W-1:0] client_flip = '0;

  always @(negedge clk) begin
    if (rst_n && client_flip != '0 && dut.u_port.s2_valid_r && int'(dut.u_port.s2_client_r) == tnd_buffer_pkg::CL_DET) begin
      logic [WORD_W-1:0] word;
      word        = dut.u_port.ram_rdata ^ client_flip;
      client_flip = '0;
      force dut.u_port.ram_rdata = word;
      @(negedge clk);
      release dut.u_port.ram_rdata;
    end
  end

  task automatic client_read_error(input int addr);
    logic [WORD_W-1:0] data;
    logic [WORD_W-1:0] got;
    buf_wr_t           w;
    bit                sbe;
    bit                dbe;
    int                sbe0;
    int                dbe0;
    data    = rand_word();
    w.valid = 1'b1;
    w.addr  = WORD_ADDR_W'(addr);
    w.data  = data;
    @(negedge clk);
    fe_wr <= w;
    @(negedge clk);
    fe_wr <= '0;
    repeat (8) @(posedge clk);
    sbe0 = n_prot_sbe;
    dbe0 = n_prot_dbe;

    // single error: corrected and counted, and the word written back is clean
    client_flip = WORD_W'(1) << 5;
    det_read_flags(addr, got, sbe, dbe);
    repeat (8) @(posedge clk);
    if (got !== data || !sbe || dbe || n_prot_sbe - sbe0 != 1)
      fail($sformatf("client read: single error read with sbe %0d dbe %0d and %0d sbe pulses", sbe, dbe,
                     n_prot_sbe - sbe0));
    det_read_flags(addr, got, sbe, dbe);
    repeat (8) @(posedge clk);
    if (got !== data || sbe || dbe || n_prot_sbe - sbe0 != 1)
      fail($sformatf("client read: the word read again with sbe %0d dbe %0d, %0d sbe pulses in all", sbe, dbe,
                     n_prot_sbe - sbe0));

    // double error: flagged with the data as read and counted once; the word written back is
    // marked, so the next read flags the same data without a count
    client_flip = (WORD_W'(1) << 7) | (WORD_W'(1) << 9);
    data        = data ^ client_flip;
    det_read_flags(addr, got, sbe, dbe);
    repeat (8) @(posedge clk);
    if (got !== data || sbe || !dbe || n_prot_dbe - dbe0 != 1)
      fail($sformatf("client read: double error read with sbe %0d dbe %0d and %0d dbe pulses", sbe, dbe,
                     n_prot_dbe - dbe0));
    det_read_flags(addr, got, sbe, dbe);
    repeat (8) @(posedge clk);
    if (got !== data || sbe || !dbe || n_prot_dbe - dbe0 != 1)
      fail($sformatf("client read: the marked word read with sbe %0d dbe %0d, %0d dbe pulses in all", sbe, dbe,
                     n_prot_dbe - dbe0));
    n_prot_sbe = sbe0;
    n_prot_dbe = dbe0;
  endtask

  // directed: drop runs across a tick
  task automatic issue_request(input int c);
    directed_carrier = c;
    c_st[c] = CS_REQ;
    while (c_st[c] == CS_REQ || c_st[c] == CS_REQ_WAIT) @(posedge clk);
    directed_carrier = -1;
  endtask

  // fill every job with short captures, leaving one carrier out, or none with -1
  task automatic fill_jobs(input int skip);
    while (jobs_in_use < N_JOBS) begin
      for (int c = 0; c < N_CARRIERS && jobs_in_use < N_JOBS; c++) begin
        if (c == skip) continue;
        if (c_st[c] != CS_IDLE) continue;
        issue_request(c);
        while (c_st[c] != CS_IDLE) @(posedge clk);
        repeat (24) @(posedge clk);
      end
    end
  endtask

  // driven at the falling edge, so the slot count and bank change away from the edges the unit samples
  task automatic model_tick();
    @(negedge clk);
    tick = 1'b1;
    slot_count++;
    plan_bank ^= 1;
    @(negedge clk);
    tick = 1'b0;
    @(posedge clk);
  endtask

  task automatic check_records(input string what, input int dut_before, input int model_before,
                               input int expected);
    int dut_new;
    repeat (4) @(posedge clk);
    dut_new = $countones(dut.u_order_queue.u_drop_runs.busy_r) - dut_before;
    if (expected >= 0 && live_recs - model_before != expected)
      fail($sformatf("%s: model took %0d records, expected %0d", what, live_recs - model_before, expected));
    if (dut_new != live_recs - model_before)
      fail($sformatf("%s: %0d records taken, expected %0d", what, dut_new, live_recs - model_before));
  endtask

  // directed: the example of the unit page, a job's run over two ticks, then a burst 256 superframes
  // after the job
  task automatic drop_runs();
    int c3;
    int bank0;
    int job_n;
    int busy_before;
    int live_before;
    eg_ready_pct = 0;
    tr_hold      = 1'b1;
    c_max_pages  = 1;
    traffic_on   = 1'b0;
    repeat (50) @(posedge clk);
    // carrier 3's newest job J holds entry 39, every other job goes to other carriers
    c3         = 3;
    bank0      = plan_bank;
    index_first[1 - bank0][c3] = 40;
    index_count[1 - bank0][c3] = 4;
    c_plan[c3] = 39;
    issue_request(c3);
    while (c_st[c3] != CS_IDLE) @(posedge clk);
    job_n = c_newest[c3];
    fill_jobs(c3);
    busy_before = $countones(dut.u_order_queue.u_drop_runs.busy_r);
    live_before = live_recs;
    // entries 40 and 41 of the bank go to J's segment a
    force_mod  = 2;
    force_code = 5;
    force_uw   = 1;
    c_plan[c3] = 40;
    issue_request(c3);
    issue_request(c3);
    // after the tick, entries 40 to 43 of the other bank start J's run
    model_tick();
    force_uw   = 3;
    c_plan[c3] = 40;
    repeat (4) issue_request(c3);
    // after the next, entries 39 to 41 of the first bank move the run's last superframe
    model_tick();
    force_uw   = 0;
    c_plan[c3] = 39;
    repeat (3) issue_request(c3);
    check_records("run over two ticks", busy_before, live_before, node_open[job_n] ? 0 : -1);
    if (node_open[job_n] && (node_count_a[job_n] != 2 || node_first[job_n] != 1 || node_last[job_n] != 2
                             || node_count_b[job_n] != 3 || node_first_b[job_n] != 39))
      fail($sformatf("model: count a %0d, run %0d to %0d, count b %0d from %0d", node_count_a[job_n],
                     node_first[job_n], node_last[job_n], node_count_b[job_n], node_first_b[job_n]));
    if (drop_hold != 2'b11) fail($sformatf("both banks must be held, hold %b", drop_hold));
    // a burst 256 superframes after J takes a record
    repeat (254) model_tick();
    busy_before = $countones(dut.u_order_queue.u_drop_runs.busy_r);
    live_before = live_recs;
    c_plan[c3]  = 40;
    issue_request(c3);
    check_records("256 ticks after the job", busy_before, live_before, 1);
    force_mod  = -1;
    force_code = -1;
    force_uw   = -1;
    $display("drop runs: carrier 3 headers pending %0d, bank %0d first", exp_q[3].size(), bank0);
    repeat (100) @(posedge clk);
    eg_ready_pct = 80;
    tr_hold      = 1'b0;
    c_max_pages  = 6;
    wait_idle(200000);
    repeat (10) @(posedge clk);
    if (drop_hold != 2'b00) fail($sformatf("banks still held after the headers, hold %b", drop_hold));
    index_count[1 - bank0][c3] = 0;
  endtask

  // directed: requests of one carrier in consecutive cycles, each finding no job
  task automatic back_to_back_runs();
    int c9;
    int busy_before;
    int live_before;
    eg_ready_pct = 0;
    tr_hold      = 1'b1;
    c_max_pages  = 1;
    repeat (50) @(posedge clk);
    fill_jobs(9);
    force_mod  = 1;
    force_uw   = 2;
    c9         = 9;
    c_plan[c9] = 100;

    // egress has sent carrier 9's last header, so three requests make one record
    busy_before = $countones(dut.u_order_queue.u_drop_runs.busy_r);
    live_before = live_recs;
    next_codes  = '{3, 3, 3};
    c_next_reqs[c9] = 2;
    issue_request(c9);
    while (c_next_reqs[c9] > 0 || c_st[c9] != CS_IDLE) @(posedge clk);
    check_records("three back-to-back requests", busy_before, live_before, 1);

    // changes of code no longer start a record
    busy_before = $countones(dut.u_order_queue.u_drop_runs.busy_r);
    live_before = live_recs;
    next_codes  = '{4, 5, 5, 4};
    c_next_reqs[c9] = 3;
    issue_request(c9);
    while (c_next_reqs[c9] > 0 || c_st[c9] != CS_IDLE) @(posedge clk);
    check_records("back-to-back requests with code changes", busy_before, live_before, 0);
    force_mod  = -1;
    force_code = -1;
    force_uw   = -1;
    $display("back-to-back requests: carrier 9 headers pending %0d", exp_q[9].size());
    repeat (20) @(posedge clk);
    eg_ready_pct = 80;
    tr_hold      = 1'b0;
    c_max_pages  = 6;
    wait_idle(200000);
  endtask

  // directed: a request without a job in each cycle around the start of its carrier's record
  // by egress, from two cycles before to one after. each gives one header or one lost count.
  task automatic seal_meets_join(input int offset);
    int c6;
    int rec;
    int rec_model;
    int last_job;
    int req_cycle;
    int seal_cycle;
    int headers_before;
    int lost_before;
    int bursts_before;
    headers_before = headers;
    lost_before    = n_lost;
    bursts_before  = n_bursts;
    eg_ready_pct   = 0;
    tr_hold        = 1'b1;
    c_max_pages    = 1;
    repeat (50) @(posedge clk);
    fill_jobs(-1);

    // carrier 6 takes a record 256 superframes after its job, at entry 0, so the record's
    // identity names entry 255
    c6 = 6;
    repeat (256) model_tick();
    c_plan[c6] = 0;
    issue_request(c6);
    repeat (4) @(posedge clk);
    rec       = int'(dut.u_order_queue.cs_r[c6].newest);
    rec_model = c_newest[c6];
    if (rec < N_JOBS) fail($sformatf("carrier %0d took node %0d, expected a record", c6, rec));

    // egress sends every job ahead of the record, the last one is held at its offer
    tr_hold      = 1'b0;
    eg_ready_pct = 100;
    last_job     = -1;
    while (last_job < 0) begin
      @(negedge clk);
      if (!dut.u_order_queue.q_empty_r && int'(dut.u_order_queue.q_head_r) < N_JOBS
          && int'(dut.u_order_queue.nr_data[2]) == rec && dut.u_order_queue.u_dispatch.eg_st_r == 3'd0) begin
        last_job     = int'(dut.u_order_queue.q_head_r);
        eg_ready_pct = 0;
      end
    end
    while (dut.u_order_queue.u_dispatch.eg_st_r != 3'd2) @(negedge clk);
    repeat (4) @(negedge clk);

    // the freed jobs go to other carriers, so the next request of carrier 6 finds none
    fill_jobs(c6);
    @(negedge clk);
    if (eg_job_ready || int'(dut.u_order_queue.q_head_r) != last_job)
      fail("egress did not wait at the job ahead of the record");

    // the request meets the record two cycles after the port, egress starts the record
    // in the cycle after its ready
    fork
      issue_request(c6);
      begin
        while (!(job_req.valid && int'(job_req.carrier) == c6)) @(negedge clk);
        req_cycle = cycle;
        repeat (1 - offset) @(negedge clk);
        eg_job_ready = 1'b1;
      end
    join
    seal_cycle = -1;
    for (int k = 0; k < 8 && seal_cycle < 0; k++) begin
      if (dut.u_order_queue.eg_seal && int'(dut.u_order_queue.q_head_r) == rec) seal_cycle = cycle;
      @(negedge clk);
    end
    if (seal_cycle < 0) fail("egress did not start the record");
    else if (req_cycle + 2 - seal_cycle != offset)
      fail($sformatf("request met the record %0d cycles from its start, expected %0d",
                     req_cycle + 2 - seal_cycle, offset));

    eg_ready_pct = 80;
    c_max_pages  = 6;
    wait_idle(200000);
    if (headers - headers_before + n_lost - lost_before != n_bursts - bursts_before)
      fail($sformatf("offset %0d: %0d headers and %0d lost for %0d bursts", offset,
                     headers - headers_before, n_lost - lost_before, n_bursts - bursts_before));
    $display("request %0d cycles from the start of its record: %0s, %0d headers, %0d lost", offset,
             (node_count_a[rec_model] == 2) ? "joined" : "new record", headers - headers_before,
             n_lost - lost_before);
  endtask

  // directed: records exhausted, each carrier taking one 256 superframes after its job and two
  // carriers a second one 256 superframes later
  task automatic lost_headers();
    int lost_before;
    eg_ready_pct = 0;
    tr_hold      = 1'b1;
    c_max_pages  = 1;
    repeat (50) @(posedge clk);
    fill_jobs(-1);
    repeat (256) model_tick();
    for (int c = 0; c < N_CARRIERS; c++) issue_request(c);
    repeat (4) @(posedge clk);
    if ($countones(dut.u_order_queue.u_drop_runs.busy_r) != N_CARRIERS || live_recs != N_CARRIERS)
      fail($sformatf("%0d records in use, model %0d, expected one for each carrier",
                     $countones(dut.u_order_queue.u_drop_runs.busy_r), live_recs));
    // the 33rd goes to carrier 5, and carrier 6 finds none twice
    repeat (256) model_tick();
    lost_before = n_lost;
    issue_request(5);
    issue_request(6);
    issue_request(6);
    repeat (4) @(posedge clk);
    if (live_recs != tnd_buffer_pkg::N_RUNS || n_lost != lost_before + 2)
      fail($sformatf("%0d records in use and %0d lost headers, expected %0d and 2", live_recs,
                     n_lost - lost_before, tnd_buffer_pkg::N_RUNS));
    repeat (20) @(posedge clk);
    eg_ready_pct = 80;
    tr_hold      = 1'b0;
    c_max_pages  = 6;
    wait_idle(200000);
  endtask

  // all models step in one process, in a fixed order
  bit directed_pages;

  // egress starts a node at its seal, which the ports do not show before its first header,
  // so it is taken from the dispatch; a record is freed in the cycle after
  task automatic seal_step();
    live_recs -= recs_freeing;
    recs_freeing = 0;
    if (dut.u_order_queue.eg_seal) begin
      int node;
      int n;
      node = int'(dut.u_order_queue.q_head_r);
      if (node < N_JOBS) begin
        n = (job_burst[node] >= 0) ? burst_node[job_burst[node]] : -1;
      end else begin
        int c;
        c = int'(dut.u_order_queue.head_id.carrier);
        n = (c_recs[c].size() > 0) ? c_recs[c].pop_front() : -1;
        recs_freeing++;
      end
      if (n < 0 || !node_open[n]) fail($sformatf("egress started node %0d, not open in the model", node));
      else node_open[n] = 1'b0;
    end
  endtask

  assign idx = '{count: PLAN_CNT_W'(index_count[idx_bank][idx_carrier]),
                 first: PLAN_IDX_W'(index_first[idx_bank][idx_carrier])};

  // plan store: egress reads granted three times in four and answered in the next cycle
  bit plan_free;
  assign plan_rd_gnt = plan_rd_req && plan_free;

  always @(posedge clk) begin
    plan_rd_valid <= 1'b0;
    plan_free     <= ($urandom_range(0, 3) != 0);
    if (rst_n && plan_rd_req && plan_rd_gnt) begin
      if (plan_wait[plan_rd_bank][plan_rd_addr] <= 0)
        fail($sformatf("plan read of bank %0d entry %0d, which no dropped header waits for",
                       plan_rd_bank, plan_rd_addr));
      plan_rd_valid            <= 1'b1;
      plan_rd_entry            <= '0;
      plan_rd_entry.modulation <= MOD_W'(plan_mod[plan_rd_bank][plan_rd_addr]);
      plan_rd_entry.code       <= CODE_W'(plan_code[plan_rd_bank][plan_rd_addr]);
      plan_rd_entry.uw         <= UW_IDX_W'(plan_uw[plan_rd_bank][plan_rd_addr]);
    end
    // both banks are held from the cycle after a request finds no job until the last header
    if (rst_n) begin
      if (bank_wait_r[0] + bank_wait_r[1] > 0 && drop_hold != 2'b11)
        fail($sformatf("hold %b with %0d dropped headers waiting", drop_hold, bank_wait_r[0] + bank_wait_r[1]));
      for (int k = 0; k < 2; k++) bank_wait_r[k] = bank_wait[k];
    end
  end

  always @(posedge clk) begin
    if (rst_n && !directed_pages) begin
      seal_step();
      fe_step();
      det_step();
      tr_step();
      cr_step();
      eg_step();
      tick_step();
    end
  end

  // highest fill of the queues, reported for their depths
  int max_fill[10];

  always @(posedge clk) begin
    if (rst_n) begin
      int fill[10];
      fill[0] = int'(dut.u_job_manager.u_events.u_snap_q.u_fifo.count_r);
      fill[1] = int'(dut.u_job_manager.u_events.u_close_q.u_fifo.count_r);
      fill[2] = int'(dut.u_job_manager.u_events.u_det_q.u_fifo.count_r);
      fill[3] = int'(dut.u_job_manager.u_events.u_tr_q.u_fifo.count_r);
      fill[4] = int'(dut.u_job_manager.u_events.u_cr_q.u_fifo.count_r);
      fill[5] = int'(dut.u_page_alloc.u_link_queues.g_free[0].u_free.u_fifo.count_r);
      fill[6] = int'(dut.u_page_alloc.u_link_queues.g_free[1].u_free.u_fifo.count_r);
      fill[7] = int'(dut.u_page_alloc.u_link_queues.g_free[2].u_free.u_fifo.count_r);
      fill[8] = int'(dut.u_page_alloc.u_link_queues.u_lwr_fe.u_fifo.count_r);
      fill[9] = int'(dut.u_page_alloc.u_link_queues.u_lwr_tr.u_fifo.count_r);
      for (int k = 0; k < 10; k++) if (fill[k] > max_fill[k]) max_fill[k] = fill[k];
    end
  end

  // lost headers and the flag on the run before them
  int lost_flags;
  always @(posedge clk) begin
    if (rst_n && eg_job.valid && eg_job_ready && eg_job.lost) lost_flags++;
  end

  // memory error injection under traffic: bits of the job table and buffer
  // outputs are flipped in the cycle they are read
  bit inject_on;
  int inj_rsp;
  int inj_cycle;
  int n_inj_sbe_seen;
  int n_inj_dbe_seen;
  int n_inj_row_sbe;
  int n_inj_row_dbe;
  int n_inj_link;
  int n_inj_row_mid;
  int n_inj_ev;
  int n_inj_key;
  int n_inj_kind[8];
  int n_ctrl_hdr;

  function automatic bit kind_on(input int kind);
    int only;
    if (!$value$plusargs("evkind=%d", only)) return 1'b1;
    return kind == only;
  endfunction

  // row reads that may carry an injected double error in the middle of a burst:
  // the merge of a detector result after the close (sample chain held), and the
  // dispatch reads of timing (sample chain) and carrier recovery (symbol chain)
  function automatic bit row_victim(input int op, input int reader, input int j);
    int b;
    int kind;
    b = job_burst[j];
    if (b < 0 || bursts[b].ctrl || $urandom_range(0, 99) >= 30) return 1'b0;
    if (op == 2 && dut.u_job_manager.flags_r[tnd_buffer_pkg::FL_CHAIN][j]
        && !dut.u_job_manager.flags_r[tnd_buffer_pkg::FL_DET][j]) kind = 5;
    else if (op == 5 && reader == 0) kind = 6;
    else if (op == 5 && reader == 1) kind = 7;
    else return 1'b0;
    if (n_inj_kind[kind] >= 3 || !kind_on(kind)) return 1'b0;
    if ($test$plusargs("showinj")) $display("%0d inject row kind %0d job %0d", cycle, kind, j);
    n_inj_kind[kind]++;
    return 1'b1;
  endfunction

  // double errors in queued events: two bits of the entry (the key word keeps the
  // job) or two bits of the key word alone
  function automatic int ev_head_job(input int q);
    int rd;
    unique case (q)
      0: begin
        rd = int'(dut.u_job_manager.u_events.g_key[0].u_key.u_fifo.rd_ptr_r);
        return int'(dut.u_job_manager.u_events.g_key[0].u_key.u_fifo.mem[rd][JOB_W-1:0]);
      end
      1: begin
        rd = int'(dut.u_job_manager.u_events.g_key[1].u_key.u_fifo.rd_ptr_r);
        return int'(dut.u_job_manager.u_events.g_key[1].u_key.u_fifo.mem[rd][JOB_W-1:0]);
      end
      2: begin
        rd = int'(dut.u_job_manager.u_events.g_key[2].u_key.u_fifo.rd_ptr_r);
        return int'(dut.u_job_manager.u_events.g_key[2].u_key.u_fifo.mem[rd][CARRIER_W+:JOB_W]);
      end
      3: begin
        rd = int'(dut.u_job_manager.u_events.g_key[3].u_key.u_fifo.rd_ptr_r);
        return int'(dut.u_job_manager.u_events.g_key[3].u_key.u_fifo.mem[rd][JOB_W-1:0]);
      end
      default: begin
        rd = int'(dut.u_job_manager.u_events.g_key[4].u_key.u_fifo.rd_ptr_r);
        return int'(dut.u_job_manager.u_events.g_key[4].u_key.u_fifo.mem[rd][JOB_W-1:0]);
      end
    endcase
  endfunction

`define EV_FLIP(FIFO) \
    begin \
      int rd; \
      rd = int'(FIFO.rd_ptr_r); \
      FIFO.mem[rd][0] = !FIFO.mem[rd][0]; \
      FIFO.mem[rd][1] = !FIFO.mem[rd][1]; \
    end

  task automatic ev_flip(input int q, input bit key_only);
    if (key_only) begin
      unique case (q)
        0: `EV_FLIP(dut.u_job_manager.u_events.g_key[0].u_key.u_fifo)
        1: `EV_FLIP(dut.u_job_manager.u_events.g_key[1].u_key.u_fifo)
        2: `EV_FLIP(dut.u_job_manager.u_events.g_key[2].u_key.u_fifo)
        3: `EV_FLIP(dut.u_job_manager.u_events.g_key[3].u_key.u_fifo)
        default: `EV_FLIP(dut.u_job_manager.u_events.g_key[4].u_key.u_fifo)
      endcase
    end else begin
      unique case (q)
        0: `EV_FLIP(dut.u_job_manager.u_events.u_snap_q.u_fifo)
        1: `EV_FLIP(dut.u_job_manager.u_events.u_close_q.u_fifo)
        2: `EV_FLIP(dut.u_job_manager.u_events.u_det_q.u_fifo)
        3: `EV_FLIP(dut.u_job_manager.u_events.u_tr_q.u_fifo)
        default: `EV_FLIP(dut.u_job_manager.u_events.u_cr_q.u_fifo)
      endcase
    end
  endtask

  function automatic int ev_rd_ptr(input int q);
    unique case (q)
      0: return int'(dut.u_job_manager.u_events.u_snap_q.u_fifo.rd_ptr_r);
      1: return int'(dut.u_job_manager.u_events.u_close_q.u_fifo.rd_ptr_r);
      2: return int'(dut.u_job_manager.u_events.u_det_q.u_fifo.rd_ptr_r);
      3: return int'(dut.u_job_manager.u_events.u_tr_q.u_fifo.rd_ptr_r);
      default: return int'(dut.u_job_manager.u_events.u_cr_q.u_fifo.rd_ptr_r);
    endcase
  endfunction

  function automatic int ev_count(input int q);
    unique case (q)
      0: return int'(dut.u_job_manager.u_events.u_snap_q.u_fifo.count_r);
      1: return int'(dut.u_job_manager.u_events.u_close_q.u_fifo.count_r);
      2: return int'(dut.u_job_manager.u_events.u_det_q.u_fifo.count_r);
      3: return int'(dut.u_job_manager.u_events.u_tr_q.u_fifo.count_r);
      default: return int'(dut.u_job_manager.u_events.u_cr_q.u_fifo.count_r);
    endcase
  endfunction

  int ev_last_job[5];
  int ev_last_ptr[5] = '{default: -1};

  always @(negedge clk) begin
    if (inject_on && rst_n && $urandom_range(0, 99) < 30) begin
      int q;
      int j;
      int b;
      bit key_only;
      q = $urandom_range(0, 4);
      key_only = ($urandom_range(0, 3) == 0);
      // an entry is hit once: the next injection of the queue waits until it has left
      for (int k = 0; k < 5; k++) if (ev_rd_ptr(k) != ev_last_ptr[k]) ev_last_ptr[k] = -1;
      if (ev_count(q) > 0 && n_inj_kind[q] < 3 && kind_on(q) && ev_last_ptr[q] < 0) begin
        j = ev_head_job(q);
        b = job_burst[j];
        if (b >= 0 && !bursts[b].ctrl && ev_last_job[q] != j) begin
          ev_last_job[q] = j;
          ev_last_ptr[q] = ev_rd_ptr(q);
          ev_flip(q, key_only);
          if ($test$plusargs("showinj"))
            $display("%0d inject queue %0d job %0d key only %0d", cycle, q, j, key_only);
          if (key_only) begin
            n_inj_key++;
          end else begin
            // the model follows the buffer: who frees the chain, and no payload unless
            // carrier recovery already has the burst
            bursts[b].ctrl = 1'b1;
            bursts[b].no_payload = (q != 4);
            unique case (q)
              0, 2: begin
                if (bursts[b].closed) begin
                  foreach (job_pages[j][i]) free_model(job_pages[j][i]);
                  job_pages[j].delete();
                end else begin
                  bursts[b].free_at_close = 1'b1;
                end
              end
              1: begin
                foreach (job_pages[j][i]) free_model(job_pages[j][i]);
                job_pages[j].delete();
              end
              3: begin
                foreach (job_sym[j][i]) free_model(job_sym[j][i]);
                job_sym[j].delete();
              end
              default: begin
              end
            endcase
            n_inj_kind[q]++;
            n_inj_ev++;
          end
        end
      end
    end
  end
  int n_prot_sbe;
  int n_prot_dbe;
  int n_prot_fatal;
  int n_prot_tmr;
  int n_unit_dbe[4];

  always @(posedge clk) begin
    if (rst_n) begin
      n_prot_sbe += int'(prot.sbe);
      n_prot_dbe += int'(prot.dbe);
      n_prot_fatal += int'(prot.fatal);
      n_prot_tmr += int'(prot.tmr_err);
      for (int u = 0; u < 4; u++) n_unit_dbe[u] += int'(dut.count_r[u].dbe);
      if ($test$plusargs("showinj") && dut.u_job_manager.o_prot.dbe != 0)
        $display("%0d job manager dbe %0d", cycle, dut.u_job_manager.o_prot.dbe);
      if (prot.fatal && $test$plusargs("showfatal"))
        $display(
            "%0d fatal: alloc %0d job %0d queue %0d",
            cycle,
            dut.alloc_prot.fatal,
            dut.job_prot.fatal,
            dut.queue_prot.fatal
        );
    end
  end

  // lowest bits of the row fields where the injected double errors go: status and cause,
  // or carrier and plan index, which the header must then take from elsewhere
  function automatic int row_bit(input int field);
    tnd_buffer_pkg::job_row_t r;
    r = '0;
    unique case (field)
      0: r.status = burst_status_e'(1);
      1: r.cause = drop_cause_e'(1);
      2: r.carrier = 1;
      default: r.plan_idx = 1;
    endcase
    for (int k = 0; k < $bits(r); k++) if (r[k]) return k;
    return 0;
  endfunction

  int status_bit = row_bit(0);
  int cause_bit = row_bit(1);
  int carrier_bit = row_bit(2);
  int plan_bit = row_bit(3);

  initial begin
    logic [WORD_W-1:0] word;
    logic [tnd_buffer_pkg::JOB_ROW_W-1:0] row;
    forever begin
      @(negedge clk);
      if (inject_on && rst_n && dut.u_job_manager.state_r == 1 && dut.u_job_manager.op_r == 5
          && dut.u_job_manager.reader_r == 2 && $urandom_range(
              0, 99
          ) < 20) begin
        int j;
        int b;
        j   = int'(dut.u_job_manager.job_r);
        b   = job_burst[j];
        row = dut.u_job_manager.ram_rdata;
        if (b >= 0 && !bursts[b].ctrl && $urandom_range(0, 9) == 0 && n_inj_row_dbe < 4) begin
          // a status and a cause bit, replaced in the header by the control error, or a
          // carrier and a plan index bit, which the header must not show
          if (n_inj_row_dbe % 2 == 0) begin
            row[status_bit] = ~row[status_bit];
            row[cause_bit]  = ~row[cause_bit];
          end else begin
            row[carrier_bit] = ~row[carrier_bit];
            row[plan_bit]    = ~row[plan_bit];
          end
          bursts[b].ctrl = 1'b1;
          n_inj_row_dbe++;
        end else begin
          // one bit of the slot field: corrected
          row[130] = ~row[130];
          n_inj_row_sbe++;
        end
        force dut.u_job_manager.ram_rdata = row;
        @(negedge clk);
        release dut.u_job_manager.ram_rdata;
      end else if (inject_on && rst_n && dut.u_job_manager.state_r == 1
                   && row_victim(int'(dut.u_job_manager.op_r), int'(dut.u_job_manager.reader_r),
                                 int'(dut.u_job_manager.job_r))) begin
        // a double error read between the close and the timing result, or by the
        // carrier dispatch: the chain the row holds is left to the reclaim walk
        int j;
        int b;
        j   = int'(dut.u_job_manager.job_r);
        b   = job_burst[j];
        row = dut.u_job_manager.ram_rdata;
        if (n_inj_row_mid % 2 == 0) begin
          row[status_bit] = ~row[status_bit];
          row[cause_bit]  = ~row[cause_bit];
        end else begin
          row[carrier_bit] = ~row[carrier_bit];
          row[plan_bit]    = ~row[plan_bit];
        end
        bursts[b].ctrl       = 1'b1;
        bursts[b].no_payload = 1'b1;
        foreach (job_pages[j][i]) free_model(job_pages[j][i]);
        job_pages[j].delete();
        foreach (job_sym[j][i]) free_model(job_sym[j][i]);
        job_sym[j].delete();
        n_inj_row_mid++;
        force dut.u_job_manager.ram_rdata = row;
        @(negedge clk);
        release dut.u_job_manager.ram_rdata;
      end else if (inject_on && rst_n && dut.u_port.s2_valid_r && dut.u_port.s2_client_r == 1
                   && inj_rsp == 0 && $urandom_range(
              0, 99
          ) < 10) begin
        inj_cycle = cycle;
        word = dut.u_port.ram_rdata;
        word[$urandom_range(0, WORD_W-1)] ^= 1'b1;
        inj_rsp = 1;
        if ($urandom_range(0, 3) == 0) begin
          word[0] ^= 1'b1;
          word[WORD_W-1] ^= 1'b1;
          word[WORD_W-2] ^= 1'b1;
          inj_rsp = 2;
        end
        force dut.u_port.ram_rdata = word;
        @(negedge clk);
        release dut.u_port.ram_rdata;
      end
    end
  end

  // reset in mid-traffic
  task automatic reset_models();
    fe_wr         <= '0;
    fe_page_req   <= 1'b0;
    fe_link_wr    <= '0;
    fe_chain_free <= '0;
    job_req       <= '0;
    job_snap      <= '0;
    job_close     <= '0;
    det_rd        <= '0;
    det           <= '0;
    tr_job_ready  <= 1'b0;
    tr_rd         <= '0;
    tr_wr         <= '0;
    tr_page_req   <= 1'b0;
    tr_link_wr    <= '0;
    tr_page_free  <= '0;
    tr_rsp        <= '0;
    cr_job_ready  <= 1'b0;
    cr_rd         <= '0;
    cr_page_free  <= '0;
    cr_rsp        <= '0;
    tick          <= 1'b0;
    for (int j = 0; j < N_JOBS; j++) begin
      job_burst[j] = -1;
      job_pages[j].delete();
      job_sym[j].delete();
    end
    for (int p = 0; p < N_PAGES; p++) begin
      page_own[p]   = -1;
      link_model[p] = -1;
    end
    for (int c = 0; c < N_CARRIERS; c++) begin
      c_st[c]     = CS_IDLE;
      c_wait[c]   = $urandom_range(0, 200);
      c_is_ovl[c] = 1'b0;
      c_newest[c] = -1;
      c_recs[c].delete();
      exp_q[c].delete();
    end
    for (int l = 0; l < N_TR_LANES; l++) lane_job[l] = -1;
    tr_exp_lane.delete();
    tr_exp_val.delete();
    tr_exp_link.delete();
    cr_exp_val.delete();
    cr_exp_link.delete();
    det_q.delete();
    det_exp.delete();
    det_state   = 0;
    cr_cur      = -1;
    cr_out      = 0;
    jobs_in_use = 0;
    clear_nodes();
  endtask

  task automatic clear_nodes();
    live_recs    = 0;
    recs_freeing = 0;
    drop_pending = 1'b0;
    for (int k = 0; k < 2; k++) begin
      bank_wait[k]   = 0;
      bank_wait_r[k] = 0;
      for (int e = 0; e < 256; e++) plan_wait[k][e] = 0;
    end
    for (int c = 0; c < N_CARRIERS; c++) begin
      c_newest[c] = -1;
      c_recs[c].delete();
    end
  endtask

  task automatic reset_in_traffic();
    int t;
    tick_auto    = 1'b1;
    walk_start();
    traffic_on   = 1'b1;
    burst_budget = 100000;
    eg_ready_pct = 60;
    repeat (4000) @(posedge clk);
    directed_pages = 1'b1;
    rst_n <= 1'b0;
    @(posedge clk);
    for (int c = 0; c < N_CARRIERS; c++) n_reset_lost += exp_q[c].size();
    reset_models();
    repeat (4) @(posedge clk);
    traffic_on   = 1'b0;
    burst_budget = 0;
    // an access in the first cycle after the reset
    rst_n <= 1'b1;
    begin
      job_req_t r;
      r         = '0;
      r.valid   = 1'b1;
      r.carrier = 5'd1;
      job_req <= r;
    end
    fe_page_req <= 1'b1;
    tr_page_req <= 1'b1;

    @(posedge clk);
    if (job_rsp.gnt || fe_page_gnt || tr_page_gnt || det_rd_ready || tr_wr_ready) begin
      fail("a request was accepted in the first cycle after reset");
    end
    job_req     <= '0;
    fe_page_req <= 1'b0;
    tr_page_req <= 1'b0;
    t = 0;
    while (!init_done) begin
      @(posedge clk);
      t++;
      if (t > 2048) begin
        fail("init not done within 2,048 cycles after a reset in traffic");
        break;
      end
    end
    $display("reset in traffic: init done after %0d cycles", t);
    directed_pages = 1'b0;
    repeat (50) @(posedge clk);
    if (eg_job.valid) fail("a header left after the reset");
    traffic_on   = 1'b1;
    burst_budget = 300;
    while (burst_budget > 0) @(posedge clk);
    traffic_on   = 1'b0;
    eg_ready_pct = 80;
    wait_idle(400000);
    tick_auto = 1'b0;
    walk_on   = 1'b0;
    check_free_pages();
  endtask

  // coverage of the deferred entries
  int n_defer;
  int n_reset_lost;
  always @(posedge clk) begin
    if (rst_n && dut.u_order_queue.req_defer) n_defer++;
  end

  // sequence
  initial begin
    int seed;
    int t;
    if (!$value$plusargs("seed=%d", seed) && !$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle          = 0;
    directed_pages = 1'b0;
    n_lost         = 0;
    lost_flags     = 0;
    n_nodes        = 0;
    clear_nodes();
    // flop arrays start with words that are not codewords
    for (int k = 0; k < tnd_buffer_pkg::N_NODES; k++) begin
      dut.u_order_queue.next_mem[k] = 13'($urandom());
    end
    for (int k = 0; k < tnd_buffer_pkg::N_NODES; k++) begin
      dut.u_order_queue.u_drop_runs.id_mem[k]    = 53'({$urandom(), $urandom()});
      dut.u_order_queue.u_drop_runs.trail_mem[k] = 32'($urandom());
    end
    for (int k = 0; k < PREFETCH_DEPTH; k++) begin
      dut.u_page_alloc.u_prefetch.mem[k] = 16'($urandom());
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    t = 0;
    while (!init_done) begin
      @(posedge clk);
      t++;
      if (t > 2048) begin
        fail("init not done within 2,048 cycles");
        break;
      end
    end
    $display("init done after %0d cycles", t);

    // idle: no error may be reported without an error
    repeat (4000) @(posedge clk);
    if (n_prot_sbe != 0 || n_prot_dbe != 0 || n_prot_fatal != 0 || n_prot_tmr != 0)
      fail($sformatf(
           "o_prot pulses while idle: sbe %0d dbe %0d fatal %0d tmr %0d",
           n_prot_sbe,
           n_prot_dbe,
           n_prot_fatal,
           n_prot_tmr
           ));

    aligned_pages();
    link_queue_error();
    link_read_error();
    free_list_break();
    // every page must be grantable after the walk
    aligned_pages();

    directed_pages = 1'b1;
    scrub_case(100, 1'b1);
    scrub_case(102, 1'b0);
    directed_pages = 1'b0;
    $display("scrubber slot: write-back cancelled after a capture write, kept without one");

    directed_pages = 1'b1;
    symbol_write_error(104, "address");
    symbol_write_error(106, "data");
    symbol_write_error(108, "pattern");
    symbol_write_error(110, "both");
    client_read_error(112);
    wait_reclaim();
    directed_pages = 1'b0;
    check_free_pages();
    $display("symbol writes: marked words flagged and counted once, a lost write counted as fatal");
    $display("client reads: a single error written back corrected, a double one marked, each counted once");

    drop_runs();
    check_free_pages();
    back_to_back_runs();
    check_free_pages();
    for (int k = -2; k <= 1; k++) begin
      seal_meets_join(k);
      check_free_pages();
    end

    // random traffic with egress stalls, ticks and memory errors
    inject_on    = 1'b1;
    tick_auto    = 1'b1;
    walk_start();
    traffic_on   = 1'b1;
    burst_budget = N_RANDOM;
    while (burst_budget > 0) begin
      eg_ready_pct = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(30, 100);
      tr_ready_pct = $urandom_range(20, 100);
      cr_ready_pct = $urandom_range(20, 100);
      repeat ($urandom_range(200, 1500)) @(posedge clk);
    end
    eg_ready_pct = 80;
    traffic_on   = 1'b0;
    inject_on    = 1'b0;
    wait_idle(400000);
    tick_auto = 1'b0;
    walk_on   = 1'b0;
    check_free_pages();
    $display("random traffic: %0d bursts without a header", n_lost);
    $display("injected: %0d single and %0d double errors in job rows, %0d and %0d in timing reads",
             n_inj_row_sbe, n_inj_row_dbe, n_inj_sbe_seen, n_inj_dbe_seen);
    $display("injected: %0d timing results with a broken page link", n_inj_link);
    $display("o_prot pulses: sbe %0d dbe %0d fatal %0d, control memory headers %0d", n_prot_sbe,
             n_prot_dbe, n_prot_fatal, n_ctrl_hdr);
    if (n_inj_row_sbe == 0 || n_inj_row_dbe == 0 || n_inj_sbe_seen == 0 || n_inj_dbe_seen == 0
        || n_inj_link == 0)
      fail("error injection did not cover every kind");
    $display("injected: %0d lost events (snapshot %0d, close %0d, detector %0d, timing %0d, carrier %0d), %0d key words",
             n_inj_ev, n_inj_kind[0], n_inj_kind[1], n_inj_kind[2], n_inj_kind[3], n_inj_kind[4], n_inj_key);
    $display("injected: %0d row errors in mid-burst (detector merge %0d, timing read %0d, carrier read %0d)",
             n_inj_row_mid, n_inj_kind[5], n_inj_kind[6], n_inj_kind[7]);
    for (int k = 0; k < 8; k++)
      if (n_inj_kind[k] == 0) fail($sformatf("no double error of kind %0d was injected", k));
    if (n_inj_key == 0) fail("no key word error was injected");
    if (n_ctrl_hdr != n_inj_row_dbe + n_inj_link + n_inj_ev + n_inj_row_mid)
      fail("control memory headers differ from the injected errors");
    // every injected error counts exactly once, also where several meet in one cycle
    if (n_prot_sbe != n_inj_row_sbe + n_inj_sbe_seen)
      fail($sformatf("%0d single errors reported for %0d injected", n_prot_sbe,
                     n_inj_row_sbe + n_inj_sbe_seen));
    if (n_prot_dbe != n_inj_row_dbe + n_inj_dbe_seen + n_inj_ev + n_inj_key + n_inj_row_mid)
      fail($sformatf("double errors not all reported: port %0d alloc %0d job %0d queue %0d, pending %0d",
                     n_unit_dbe[0], n_unit_dbe[1], n_unit_dbe[2], n_unit_dbe[3], dut.dbe_pend_r));
    if (n_prot_fatal != n_inj_row_dbe + n_inj_ev + n_inj_row_mid)
      fail($sformatf("%0d fatal pulses for %0d control memory errors", n_prot_fatal,
                     n_inj_row_dbe + n_inj_ev + n_inj_row_mid));

    // long captures until pages run out
    n_lost       = 0;
    c_max_pages  = 60;
    tick_auto    = 1'b1;
    walk_start();
    traffic_on   = 1'b1;
    burst_budget = N_RANDOM / 3;
    while (burst_budget > 0) begin
      eg_ready_pct = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(30, 100);
      tr_ready_pct = $urandom_range(20, 100);
      cr_ready_pct = $urandom_range(20, 100);
      repeat ($urandom_range(200, 1500)) @(posedge clk);
    end
    eg_ready_pct = 80;
    traffic_on   = 1'b0;
    wait_idle(400000);
    tick_auto   = 1'b0;
    walk_on     = 1'b0;
    c_max_pages = 6;
    check_free_pages();
    if (n_bufull == 0) fail("no capture ran out of pages");
    $display("long captures: %0d bursts without a header", n_lost);

    lost_headers();
    check_free_pages();
    if (lost_flags == 0) fail("no header carried the lost flag");

    // reset in mid-traffic; headers of bursts before it are not counted
    begin
      reset_in_traffic();
      $display("deferred entries behind an open job: %0d", n_defer);
      if (n_defer == 0) fail("no entry was deferred behind an open job");
    end

    $display(
        "bursts %0d headers %0d: decoded %0d, not detected %0d, buffer full %0d, no job %0d, plan error %0d, lost %0d",
        n_bursts, headers, n_decoded, n_notdet, n_bufull, n_nojob, n_planerr, n_lost);
    $display("bursts in flight at the reset: %0d", n_reset_lost);
    $display("whole superframes of drop runs: %0d", n_whole);
    if (n_whole == 0) fail("no drop run took a whole superframe");
    $display("highest fill: snapshots %0d, closes %0d, detector %0d, timing %0d, carrier %0d results",
             max_fill[0], max_fill[1], max_fill[2], max_fill[3], max_fill[4]);
    $display("highest fill: capture, timing and carrier frees %0d %0d %0d, link writes %0d %0d",
             max_fill[5], max_fill[6], max_fill[7], max_fill[8], max_fill[9]);
    if (headers + n_lost + n_reset_lost != n_bursts)
      fail($sformatf("%0d headers and %0d lost for %0d bursts", headers, n_lost, n_bursts));
    if (errors == 0) begin
      $display("PASS tb_burst_buffer seed %0d", seed);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_burst_buffer: %0d errors", errors);
    end
  end

endmodule
