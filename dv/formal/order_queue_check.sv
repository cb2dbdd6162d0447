module order_queue_check
  import tnd_pkg::*;
  import tnd_buffer_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    input job_req_t   i_job_req,
    input logic       i_req_carrier,
    input logic [2:0] i_req_plan_idx,
    input logic       i_req_slot,
    input logic [1:0] i_req_format,
    input logic       i_gnt,
    input logic [1:0] i_gnt_job,
    input job_close_t i_job_close,
    input logic [1:0] i_close_job,
    input logic       i_tr_done,

    input logic [3:0] i_f_closed,
    input logic [3:0] i_f_go,
    input logic [3:0] i_f_skip,
    input logic [3:0] i_f_tr,
    input logic [3:0] i_f_cr,
    input logic [3:0] i_f_crd,
    input logic [3:0] i_f_ctrl,
    input logic [3:0] i_f_det_wait,
    input logic [3:0] i_f_det,
    input logic       i_eg_idle,
    input logic       i_tr_page_refused,

    input logic     [N_ROW_READERS-1:0] i_row_gnt,
    input job_row_t                     i_row,

    input logic i_tr_job_ready,
    input logic i_cr_job_ready,
    input logic i_eg_job_ready,

    input logic        i_plan_gnt,
    input plan_entry_t i_plan_entry,

    input logic                  i_watch_carrier,
    input logic [2:0]            i_watch_plan_idx,
    input logic                  i_watch_bank,
    input logic                  i_watch_slot
);

  localparam logic [CARRIER_W-1:0] CARRIER_A = CARRIER_W'(0);
  localparam logic [CARRIER_W-1:0] CARRIER_B = CARRIER_W'(N_CARRIERS - 1);
  localparam int N_USED = 4;
  localparam int COUNT_W = 6;
  localparam int ID_W = 1 + 3 + 1;

  logic     [N_ROW_READERS-1:0]            row_req;
  logic     [N_ROW_READERS-1:0][JOB_W-1:0] row_job;
  tr_job_t                                 unused_tr_job;
  cr_job_t                                 unused_cr_job;
  eg_job_t                                 eg_job;
  logic                                    tr_disp;
  logic     [        JOB_W-1:0]            tr_disp_job;
  logic                                    cr_disp;
  logic     [        JOB_W-1:0]            cr_disp_job;
  logic                                    release_job;
  logic     [        JOB_W-1:0]            release_num;
  logic                                    unused_tr_idle;
  logic                                    unused_lost_header;
  prot_cnt_t                               unused_prot;
  chain_free_t                             unused_chain;
  logic     [N_WDOGS-1:0][WDOG_W-1:0]      unused_wdog_count;
  logic                                    stall;
  logic     [        JOB_W-1:0]            stall_job;
  logic                                    plan_req;
  logic                                    unused_plan_bank;
  logic     [   PLAN_IDX_W-1:0]            unused_plan_addr;
  logic                                    plan_valid;
  logic                                    jobs_idle;
  logic     [                1:0]          unused_hold;
  logic                                    unused_idx_bank;
  logic     [    CARRIER_W-1:0]            unused_idx_carrier;

  // two carriers, four job numbers, eight plan entries, two slots and four formats are exercised
  job_req_t                                job_req;
  job_rsp_t                                job_rsp;
  job_close_t                              job_close;
  job_row_t                                row;
  logic     [N_ROW_READERS-1:0]            row_valid;
  logic     [       N_JOBS-1:0]            f_closed;
  logic     [       N_JOBS-1:0]            f_go;
  logic     [       N_JOBS-1:0]            f_skip;
  logic     [       N_JOBS-1:0]            f_tr;
  logic     [       N_JOBS-1:0]            f_cr;
  logic     [       N_JOBS-1:0]            f_crd;
  logic     [       N_JOBS-1:0]            f_ctrl;
  logic     [       N_JOBS-1:0]            f_det_wait;
  logic     [       N_JOBS-1:0]            f_det;
  logic     [       N_JOBS-1:0]            f_stall;
  logic     [       N_JOBS-1:0]            f_gen;

  // short watchdog bounds, so that a watchdog can end a job within the bound
  defparam u_queue.u_watchdog.TR_BOUND = 3;
  defparam u_queue.u_watchdog.CR_BOUND = 2;
  defparam u_queue.u_watchdog.EG_BOUND = 2;
  defparam u_queue.u_watchdog.EG_EVENT_BOUND = 1;

  tnd_order_queue u_queue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_init_done   (i_init_done),
      .i_job_idle    (jobs_idle),
      .i_job_req     (job_req),
      .i_job_rsp     (job_rsp),
      .i_job_close   (job_close),
      .i_tr_done     (i_tr_done),
      .i_f_closed    (f_closed),
      .i_f_go        (f_go),
      .i_f_skip      (f_skip),
      .i_f_tr        (f_tr),
      .i_f_cr        (f_cr),
      .i_f_crd       (f_crd),
      .i_f_ctrl      (f_ctrl),
      .i_f_det_wait  (f_det_wait),
      .i_f_det       (f_det),
      .i_f_stall     (f_stall),
      .i_f_gen       (f_gen),
      .i_eg_idle     (i_eg_idle),
      .i_tr_page_refused(i_tr_page_refused),
      .o_stall       (stall),
      .o_stall_job   (stall_job),
      .o_wdog_count  (unused_wdog_count),
      .o_row_req     (row_req),
      .o_row_job     (row_job),
      .i_row_gnt     (i_row_gnt),
      .i_row_valid   (row_valid),
      .i_row         (row),
      .i_row_dbe     (1'b0),
      .o_tr_job      (unused_tr_job),
      .i_tr_job_ready(i_tr_job_ready),
      .o_cr_job      (unused_cr_job),
      .i_cr_job_ready(i_cr_job_ready),
      .o_eg_job      (eg_job),
      .i_eg_job_ready(i_eg_job_ready),
      .o_tr_disp     (tr_disp),
      .o_tr_disp_job (tr_disp_job),
      .o_cr_disp     (cr_disp),
      .o_cr_disp_job (cr_disp_job),
      .o_release     (release_job),
      .o_release_job (release_num),
      .o_release_chain(unused_chain),
      .o_plan_rd_req  (plan_req),
      .o_plan_rd_bank (unused_plan_bank),
      .o_plan_rd_addr (unused_plan_addr),
      .i_plan_rd_gnt  (plan_req && i_plan_gnt),
      .i_plan_rd_valid(plan_valid),
      .i_plan_rd_entry(i_plan_entry),
      .i_plan_rd_dbe  (1'b0),
      .o_drop_hold    (unused_hold),
      .i_tick         (1'b0),
      .i_slot         ('0),
      .i_plan_bank    (1'b0),
      .o_idx_bank     (unused_idx_bank),
      .o_idx_carrier  (unused_idx_carrier),
      .i_idx          ('0),
      .o_tr_idle     (unused_tr_idle),
      .o_lost_header (unused_lost_header),
      .o_prot        (unused_prot)
  );

  function automatic logic [JOB_W-1:0] job_number(input logic [1:0] index);
    return index[1] ? JOB_W'(N_JOBS - 2 + int'(index[0])) : JOB_W'(index[0]);
  endfunction

  function automatic logic [1:0] job_index(input logic [JOB_W-1:0] job);
    return {job[JOB_W-1], job[0]};
  endfunction

  // job manager and sequencer side
  logic                                 first = 1'b1;
  logic [       N_USED-1:0]             busy;
  logic [       N_USED-1:0]             closed;
  logic [       N_USED-1:0]             tr_sent;
  logic [       N_USED-1:0]             cr_sent;
  logic [       N_USED-1:0][       8:0] held;
  logic [       N_USED-1:0]             stalled;
  logic [       N_USED-1:0]             stalled_old;
  logic [       N_USED-1:0]             dropped;
  logic [       N_USED-1:0]             wait_old;
  logic [       N_USED-1:0]             gen;
  logic [       N_USED-1:0]             row_carrier;
  logic [       N_USED-1:0][  ID_W-1:0] row_id;
  logic [              1:0]             open;
  logic [              1:0][       1:0] open_job;
  logic [              2:0]             tr_out;
  logic                                 read_valid;
  logic [N_ROW_READERS-1:0]             read_reader;
  logic [              1:0]             read_job;

  logic                                 req;
  logic [         ID_W-1:0]             req_id;
  logic                                 close;
  logic                                 close_index;
  logic [       N_USED-1:0][       8:0] flags;

  always_comb begin
    job_req         = i_job_req;
    job_req.carrier = i_req_carrier ? CARRIER_B : CARRIER_A;
    job_req.plan_idx         = PLAN_IDX_W'(i_req_plan_idx);
    job_req.slot             = SLOT_W'(i_req_slot);
    job_req.entry.modulation = mod_e'(i_req_format[0]);
    job_req.entry.code       = CODE_W'(i_req_format[1]);
    job_req.entry.uw         = '0;

    job_rsp.gnt = i_gnt;
    job_rsp.job = job_number(i_gnt_job);

    job_close     = i_job_close;
    job_close.job = job_number(i_close_job);

    f_closed   = '0;
    f_go       = '0;
    f_skip     = '0;
    f_tr       = '0;
    f_cr       = '0;
    f_crd      = '0;
    f_ctrl     = '0;
    f_det_wait = '0;
    f_det      = '0;
    f_stall    = '0;
    f_gen      = '0;
    for (int s = 0; s < N_USED; s++) begin
      f_closed[job_number(2'(s))]   = i_f_closed[s];
      f_go[job_number(2'(s))]       = i_f_go[s];
      f_skip[job_number(2'(s))]     = i_f_skip[s];
      f_tr[job_number(2'(s))]       = i_f_tr[s];
      f_cr[job_number(2'(s))]       = i_f_cr[s];
      f_crd[job_number(2'(s))]      = i_f_crd[s];
      f_ctrl[job_number(2'(s))]     = i_f_ctrl[s];
      f_det_wait[job_number(2'(s))] = i_f_det_wait[s];
      f_det[job_number(2'(s))]      = i_f_det[s];
      f_stall[job_number(2'(s))]    = stalled[s];
      f_gen[job_number(2'(s))]      = gen[s];
      // closed go skip tr cr crd ctrl det det_wait
      flags[s] = {i_f_closed[s], i_f_go[s], i_f_skip[s], i_f_tr[s], i_f_cr[s], i_f_crd[s],
                  i_f_ctrl[s], i_f_det[s], i_f_det_wait[s]};
    end

    // one row read at a time, answered in the next cycle from the job's request
    row          = i_row;
    row.carrier  = row_carrier[read_job] ? CARRIER_B : CARRIER_A;
    row.bank     = row_id[read_job][ID_W-1];
    row.plan_idx = PLAN_IDX_W'(row_id[read_job][3:1]);
    row.slot     = SLOT_W'(row_id[read_job][0]);
    row_valid    = read_valid ? read_reader : '0;
  end

  assign jobs_idle   = (busy == '0);
  assign req         = i_job_req.valid && i_init_done;
  assign req_id      = {i_job_req.bank, i_req_plan_idx, i_req_slot};
  assign close       = i_job_close.valid && i_init_done;
  assign close_index = open[1] && (open_job[1] == i_close_job);

  always_ff @(posedge i_clk) begin
    first <= 1'b0;
    if (!i_rst_n) begin
      busy       <= '0;
      closed     <= '0;
      tr_sent    <= '0;
      cr_sent    <= '0;
      held       <= '0;
      stalled    <= '0;
      stalled_old <= '0;
      dropped    <= '0;
      wait_old   <= '0;
      gen        <= '0;
      open       <= '0;
      tr_out     <= '0;
      read_valid <= 1'b0;
      plan_valid <= 1'b0;
    end else begin
      plan_valid <= plan_req && i_plan_gnt;
      // flags other than det_wait stay set for the life of a job
      for (int s = 0; s < N_USED; s++) held[s] <= held[s] | (flags[s] & 9'h1fe);
      stalled_old <= stalled;
      wait_old    <= i_f_det_wait;

      // a watchdog ending sets the job's stall flag in the next cycle
      if (stall) stalled[job_index(stall_job)] <= 1'b1;

      if (close) begin
        closed[i_close_job] <= 1'b1;
        open[close_index]   <= 1'b0;
      end
      if (req && i_gnt) begin
        busy[i_gnt_job]        <= 1'b1;
        closed[i_gnt_job]      <= i_job_req.drop;
        dropped[i_gnt_job]     <= i_job_req.drop;
        tr_sent[i_gnt_job]     <= 1'b0;
        cr_sent[i_gnt_job]     <= 1'b0;
        held[i_gnt_job]        <= '0;
        stalled[i_gnt_job]     <= 1'b0;
        row_carrier[i_gnt_job] <= i_req_carrier;
        row_id[i_gnt_job]      <= req_id;
        if (!i_job_req.drop) begin
          open[i_req_carrier]     <= 1'b1;
          open_job[i_req_carrier] <= i_gnt_job;
        end
      end
      if (tr_disp) tr_sent[job_index(tr_disp_job)] <= 1'b1;
      if (cr_disp) cr_sent[job_index(cr_disp_job)] <= 1'b1;
      if (release_job) begin
        // a free job shows no flags, so those it held end with it
        busy[job_index(release_num)] <= 1'b0;
        held[job_index(release_num)] <= '0;
        if (stalled[job_index(release_num)]) begin
          gen[job_index(release_num)] <= !gen[job_index(release_num)];
        end
      end
      tr_out <= tr_out + 3'(tr_disp) - 3'(i_tr_done);

      read_valid  <= |i_row_gnt;
      read_reader <= i_row_gnt;
      for (int r = 0; r < N_ROW_READERS; r++) if (i_row_gnt[r]) read_job <= job_index(row_job[r]);
    end
  end

  // client rules
  always_comb begin
    assume (i_rst_n == !first);
    assume (i_init_done);

    if (i_gnt) assume (i_job_req.valid && !busy[i_gnt_job]);

    // a capture closes its carrier's open job, and a window opens only on a carrier
    // whose capture has closed, which may happen in the same cycle
    if (i_job_close.valid) assume ((open[0] && (open_job[0] == i_close_job)) || close_index);
    if (i_job_req.valid && !i_job_req.drop) begin
      assume (!open[i_req_carrier] || (i_job_close.valid && (close_index == i_req_carrier)));
    end

    // flags follow the events of their job
    for (int s = 0; s < N_USED; s++) begin
      assume ((flags[s] & held[s]) == held[s]);
      if (!busy[s]) assume (flags[s] == '0);
      if (flags[s][8] || flags[s][0]) assume (closed[s]);
      if (flags[s][5]) assume (tr_sent[s]);
      if (flags[s][3]) assume (cr_sent[s]);
      if (flags[s][4]) assume (flags[s][3]);
      if (flags[s][7]) assume (flags[s][1]);
      if (flags[s][0]) assume (!flags[s][1] && !dropped[s] && (!held[s][8] || wait_old[s]));
      if (busy[s] && dropped[s]) assume (flags[s][8] && flags[s][6]);
      if (flags[s][6]) assume (flags[s][8] || flags[s][1] || flags[s][2]);
      if (flags[s][6] && held[s][7] && !held[s][6]) begin
        assume (flags[s][2] || stalled[s] || (flags[s][8] && !held[s][8]));
      end
      // a watchdog ending sets closed, det, skip and cr after crd, and stops every merge
      if (stalled[s]) begin
        assume (flags[s][8] && flags[s][6] && flags[s][1] && (flags[s][4] == flags[s][3]));
        if (stalled_old[s]) assume (flags[s][8:1] == held[s][8:1]);
      end
    end
    if (i_tr_done) assume ((tr_out != '0) || tr_disp);
    if (i_tr_page_refused) assume (tr_out != '0);

    // the job table reads one row at a time
    assume (((i_row_gnt & (i_row_gnt - 1'b1)) == '0) && ((i_row_gnt & ~row_req) == '0));
    if (read_valid) assume (i_row_gnt == '0);
  end

  // requests and headers of each carrier
  logic                    watch_carrier;
  logic [      ID_W-1:0]   watch_id;
  logic                    watch_seen;
  logic [   COUNT_W-1:0]   watch_pos;
  logic [1:0][COUNT_W-1:0] n_in;
  logic [1:0][COUNT_W-1:0] n_out;

  logic                    hdr;
  logic                    hdr_index;
  logic [      ID_W-1:0]   hdr_id;
  logic                    watch_req;
  logic                    watch_hdr;

  assign hdr       = eg_job.valid && i_eg_job_ready;
  assign hdr_index = (eg_job.carrier == CARRIER_B);
  assign hdr_id    = {eg_job.bank, eg_job.plan_idx[2:0], eg_job.slot[0]};
  assign watch_req = req && (i_req_carrier == watch_carrier) && (req_id == watch_id);
  assign watch_hdr = hdr && watch_seen && (hdr_index == watch_carrier) && (hdr_id == watch_id)
                     && (n_out[hdr_index] == watch_pos);

  always_ff @(posedge i_clk) begin
    if (first) begin
      watch_carrier <= i_watch_carrier;
      watch_id      <= {i_watch_bank, i_watch_plan_idx, i_watch_slot};
    end
    if (!i_rst_n) begin
      watch_seen <= 1'b0;
      n_in       <= '0;
      n_out      <= '0;
    end else begin
      if (watch_req) begin
        watch_seen <= 1'b1;
        watch_pos  <= n_in[i_req_carrier];
      end
      if (req) n_in[i_req_carrier] <= n_in[i_req_carrier] + 1'b1;
      if (hdr) n_out[hdr_index] <= n_out[hdr_index] + 1'b1;
    end
  end

  // the watched burst is unique on its carrier
  always_comb begin
    if (watch_seen) assume (!watch_req);
  end

  always_comb begin
    if (!first) begin
      if (hdr) begin
        assert ((eg_job.carrier == CARRIER_A) || (eg_job.carrier == CARRIER_B));
        assert ((eg_job.plan_idx[PLAN_IDX_W-1:3] == '0) && (eg_job.slot[SLOT_W-1:1] == '0));
        assert (n_out[hdr_index] < n_in[hdr_index]);
        if (watch_seen && (hdr_index == watch_carrier) && (n_out[hdr_index] == watch_pos))
          assert (hdr_id == watch_id);
        if ((hdr_index == watch_carrier) && (hdr_id == watch_id))
          assert (watch_seen && (n_out[hdr_index] == watch_pos));
      end
      if (release_job) begin
        assert (release_num == job_number(job_index(release_num)));
        assert (busy[job_index(release_num)] && closed[job_index(release_num)]);
      end
      if (stall) begin
        assert (stall_job == job_number(job_index(stall_job)));
        assert (busy[job_index(stall_job)] && closed[job_index(stall_job)]
                && !stalled[job_index(stall_job)]);
      end
    end
  end

  // progress of the queue head
  // the head counts as ready once egress may take it and sends no trailer. from then on,
  // with the switch ready and the job table granting the egress row read when asked, a job
  // leaves in its third cycle and a record once the cursors have passed it and it is copied.
  logic                    head_ready;
  logic                    head_run;
  logic                    head_pop;
  logic                    head_served;
  logic [             4:0] head_wait;
  logic [    NODE_W-1:0]   head_node;

  assign head_run    = u_queue.q_head_r[NODE_W-1];
  assign head_ready  = !u_queue.q_empty_r && (u_queue.u_dispatch.eg_st_r < 3'd4)
                       && (head_run || u_queue.u_dispatch.eg_ready_job
                           || (u_queue.u_dispatch.eg_st_r != 3'd0));
  assign head_pop    = u_queue.pop;
  assign head_served = head_ready && i_eg_job_ready && (!row_req[RR_EG] || i_row_gnt[RR_EG]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_wait <= '0;
    end else begin
      head_node <= u_queue.q_head_r;
      head_wait <= (head_served && !head_pop) ? head_wait + 1'b1 : '0;
    end
  end

  always_comb begin
    if (!first && head_served && (head_wait != '0)) begin
      assert (u_queue.q_head_r == head_node);
      assert (int'(head_wait) <= 2);
    end
  end

  // reach of the bound
  always_comb begin
    if (!first) begin
      cover (watch_hdr && release_job);
      cover (watch_hdr && !release_job && (int'(watch_pos) >= 1));
      cover (head_pop && head_run && (int'(head_wait) >= 1));
      cover (hdr && (eg_job.cause == CAUSE_NO_JOB));
      cover (head_pop && !head_run && (int'(head_wait) == 2));
      cover (u_queue.u_watchdog.fire[WD_TR]);
      cover (u_queue.u_watchdog.fire[WD_CR]);
      cover (u_queue.u_watchdog.fire[WD_EG]);
      cover (watch_hdr && (eg_job.cause == CAUSE_STALLED) && stalled[job_index(eg_job.job)]);
    end
  end

endmodule
