module tnd_job_watchdog
  import tnd_pkg::*;
  import tnd_buffer_pkg::*;
#(
    parameter int TR_BOUND       = 16384,
    parameter int CR_BOUND       = 65536,
    parameter int EG_BOUND       = 65536,
    parameter int EG_EVENT_BOUND = 16384
) (
    input logic i_clk,
    input logic i_rst_n,

    // cursors and queue head
    input logic              i_q_empty,
    input logic [NODE_W-1:0] i_q_head,
    input logic              i_tr_valid,
    input logic [NODE_W-1:0] i_tr_node,
    input logic              i_cr_valid,
    input logic [NODE_W-1:0] i_cr_node,

    // job state
    input logic [N_JOBS-1:0] i_f_closed,
    input logic [N_JOBS-1:0] i_f_det,
    input logic [N_JOBS-1:0] i_f_skip,
    input logic [N_JOBS-1:0] i_f_tr,
    input logic [N_JOBS-1:0] i_f_cr,
    input logic [N_JOBS-1:0] i_f_crd,
    input logic [N_JOBS-1:0] i_f_det_wait,

    input logic i_eg_idle,
    input logic i_tr_page_refused,

    output logic                           o_stall,
    output logic [  JOB_W-1:0]             o_stall_job,
    output logic [N_WDOGS-1:0][WDOG_W-1:0] o_count,
    output logic                           o_tmr_err
);

  localparam logic [N_WDOGS-1:0][WDOG_W-1:0] LAST = {
    WDOG_W'(EG_BOUND - 1), WDOG_W'(CR_BOUND - 1), WDOG_W'(TR_BOUND - 1)
  };

  logic [N_WDOGS-1:0][WDOG_W-1:0] count_r;
  logic [N_WDOGS-1:0][WDOG_W-1:0] count_nxt;
  logic [N_WDOGS-1:0]             wait_own;
  logic [N_WDOGS-1:0]             hold;
  logic [N_WDOGS-1:0]             fire;
  logic [N_WDOGS-1:0][ JOB_W-1:0] job;
  logic [N_WDOGS-1:0][WDOG_W-1:0] last;
  logic [N_WDOGS-1:0]             on_job;
  logic                           tr_here;
  logic                           cr_here;
  logic                           eg_event;
  logic                           eg_result;

  assign job[WD_TR] = i_tr_node[JOB_W-1:0];
  assign job[WD_CR] = i_cr_node[JOB_W-1:0];
  assign job[WD_EG] = i_q_head[JOB_W-1:0];

  // run nodes sit above the jobs
  assign on_job[WD_TR] = i_tr_valid && !i_tr_node[NODE_W-1];
  assign on_job[WD_CR] = i_cr_valid && !i_cr_node[NODE_W-1];
  assign on_job[WD_EG] = !i_q_empty && !i_q_head[NODE_W-1];

  // timing cursor on a job that still lacks its close or its detection result
  assign wait_own[WD_TR] = on_job[WD_TR] && !i_f_skip[job[WD_TR]]
                           && !(i_f_closed[job[WD_TR]] && i_f_det[job[WD_TR]]);

  // carrier cursor on a job that timing recovery has and has not answered
  assign wait_own[WD_CR] = on_job[WD_CR] && !i_f_skip[job[WD_CR]] && !i_f_tr[job[WD_CR]]
                           && !(i_tr_valid && (i_tr_node == i_cr_node));

  // egress idle at a head job that both cursors have passed and that lacks an event; a close
  // or detection result takes the timing bound, a carrier result the longer one
  assign tr_here = i_tr_valid && (i_tr_node == i_q_head);
  assign cr_here = i_cr_valid && (i_cr_node == i_q_head);
  assign eg_event = !i_f_closed[job[WD_EG]] || i_f_det_wait[job[WD_EG]];
  assign eg_result = i_f_crd[job[WD_EG]] && !i_f_cr[job[WD_EG]];
  assign wait_own[WD_EG] = on_job[WD_EG] && i_eg_idle && !tr_here && !cr_here
                           && (eg_event || eg_result);

  assign last[WD_TR] = LAST[WD_TR];
  assign last[WD_CR] = LAST[WD_CR];
  assign last[WD_EG] = eg_event ? WDOG_W'(EG_EVENT_BOUND - 1) : LAST[WD_EG];

  // a refused page stalls every timing lane, and pages come back only through egress
  assign hold[WD_TR] = 1'b0;
  assign hold[WD_CR] = i_tr_page_refused;
  assign hold[WD_EG] = 1'b0;

  // counts stop at the bound until the ending is taken, one watchdog a cycle
  always_comb begin
    o_stall     = 1'b0;
    o_stall_job = job[WD_TR];
    for (int w = 0; w < N_WDOGS; w++) begin
      fire[w] = wait_own[w] && !hold[w] && (count_r[w] >= last[w]);
      if (fire[w] && !o_stall) begin
        o_stall     = 1'b1;
        o_stall_job = job[w];
      end
      if (!wait_own[w]) begin
        count_nxt[w] = '0;
      end else if (hold[w] || (count_r[w] >= last[w])) begin
        count_nxt[w] = count_r[w];
      end else begin
        count_nxt[w] = count_r[w] + 1'b1;
      end
    end
  end

  tnd_tmr_reg #(
      .WIDTH(N_WDOGS * WDOG_W)
  ) u_count_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (count_nxt),
      .o_q    (count_r),
      .o_err  (o_tmr_err)
  );

  assign o_count = count_r;

`ifndef SYNTHESIS
  // progress: a job that a cursor waits on leaves that wait within the bound
  for (genvar w = 0; w < N_WDOGS; w++) begin : g_progress
    a_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (count_r[w] >= last[w]) && wait_own[w] && !hold[w] && (fire == (N_WDOGS)'(1 << w))
        |=> !wait_own[w] || (job[w] != $past(
        job[w]
    )));
  end

  a_one_wait_per_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wait_own[WD_EG] |-> !(wait_own[WD_TR] && (job[WD_TR] == job[WD_EG]))
      && !(wait_own[WD_CR] && (job[WD_CR] == job[WD_EG])));
  a_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[WD_TR] <= LAST[WD_TR]);
`endif

endmodule
