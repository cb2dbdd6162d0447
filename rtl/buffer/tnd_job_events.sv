module tnd_job_events
  import tnd_pkg::*;
#(
    parameter int FE_DEPTH = 32,
    parameter int BE_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ready,

    input job_snap_t  i_job_snap,
    input job_close_t i_job_close,
    input det_rsp_t   i_det,
    input tr_rsp_t    i_tr,
    input cr_rsp_t    i_cr,

    input  logic       [4:0] i_pop,
    output job_snap_t        o_snap,
    output job_close_t       o_close,
    output det_rsp_t         o_det,
    output tr_rsp_t          o_tr,
    output cr_rsp_t          o_cr,
    output logic       [4:0] o_empty,
    output logic       [4:0] o_full,
    output logic       [4:0] o_lost,
    output logic       [4:0] o_sbe,
    output logic       [4:0] o_dbe,
    output logic       [4:0] o_drop,
    output logic       [4:0] o_fatal,
    output logic             o_tmr_err
);

  localparam int N_QUEUES = 5;
  localparam int Q_SNAP = 0;
  localparam int Q_CLOSE = 1;
  localparam int Q_DET = 2;
  localparam int Q_TR = 3;
  localparam int Q_CR = 4;
  localparam int KEY_W = 1 + JOB_W + CARRIER_W;

  // generation, normal close, job and carrier; each queue stores only its own fields
  typedef struct packed {
    logic                 gen;
    logic                 normal;
    logic [JOB_W-1:0]     job;
    logic [CARRIER_W-1:0] carrier;
  } key_t;

  function automatic int key_width(input int q);
    if (q == Q_DET) return 1 + JOB_W + CARRIER_W;
    if (q == Q_CLOSE) return 2 + JOB_W;
    return 1 + JOB_W;
  endfunction

  function automatic logic [KEY_W-1:0] key_pack(input int q, input key_t key);
    if (q == Q_DET) return KEY_W'({key.gen, key.job, key.carrier});
    if (q == Q_CLOSE) return KEY_W'({key.gen, key.normal, key.job});
    return KEY_W'({key.gen, key.job});
  endfunction

  function automatic key_t key_unpack(input int q, input logic [KEY_W-1:0] word);
    key_t key;
    key = '0;
    if (q == Q_DET) begin
      {key.gen, key.job, key.carrier} = word[1+JOB_W+CARRIER_W-1:0];
    end else if (q == Q_CLOSE) begin
      {key.gen, key.normal, key.job} = word[2+JOB_W-1:0];
    end else begin
      {key.gen, key.job} = word[1+JOB_W-1:0];
    end
    return key;
  endfunction

  logic       [2*N_QUEUES-1:0] tmr_err;
  logic       [  N_QUEUES-1:0] push;
  logic       [  N_QUEUES-1:0] pop;
  logic       [  N_QUEUES-1:0] raw_empty;
  logic       [  N_QUEUES-1:0] entry_sbe;
  logic       [  N_QUEUES-1:0] entry_dbe;
  logic       [  N_QUEUES-1:0] key_sbe;
  logic       [  N_QUEUES-1:0] key_dbe;
  logic       [  N_QUEUES-1:0] key_empty;
  logic       [  N_QUEUES-1:0] key_full;
  logic       [  N_QUEUES-1:0] drop;
  key_t       [  N_QUEUES-1:0] key_in;
  key_t       [  N_QUEUES-1:0] key_out;
  key_t       [  N_QUEUES-1:0] entry_key;
  key_t       [  N_QUEUES-1:0] key;

  job_snap_t                   snap_q;
  job_close_t                  close_q;
  det_rsp_t                    det_q;
  tr_rsp_t                     tr_q;
  cr_rsp_t                     cr_q;

  assign push[Q_SNAP] = i_job_snap.valid && i_ready;
  assign push[Q_CLOSE] = i_job_close.valid && i_ready;
  assign push[Q_DET] = i_det.valid && i_ready;
  assign push[Q_TR] = i_tr.valid && i_ready;
  assign push[Q_CR] = i_cr.valid && i_ready;

  assign key_in[Q_SNAP] = '{
          gen: i_job_snap.gen,
          normal: 1'b0,
          job: i_job_snap.job,
          carrier: '0
      };
  assign key_in[Q_CLOSE] = '{
          gen: i_job_close.gen,
          normal: !i_job_close.aborted && (i_job_close.cause == CAUSE_NONE),
          job: i_job_close.job,
          carrier: '0
      };
  assign key_in[Q_DET] = '{
          gen: i_det.gen,
          normal: 1'b0,
          job: i_det.job,
          carrier: i_det.carrier
      };
  assign key_in[Q_TR] = '{gen: i_tr.gen, normal: 1'b0, job: i_tr.job, carrier: '0};
  assign key_in[Q_CR] = '{gen: i_cr.gen, normal: 1'b0, job: i_cr.job, carrier: '0};

  assign entry_key[Q_SNAP] = '{gen: snap_q.gen, normal: 1'b0, job: snap_q.job, carrier: '0};
  assign entry_key[Q_CLOSE] = '{
          gen: close_q.gen,
          normal: !close_q.aborted && (close_q.cause == CAUSE_NONE),
          job: close_q.job,
          carrier: '0
      };
  assign entry_key[Q_DET] = '{
          gen: det_q.gen,
          normal: 1'b0,
          job: det_q.job,
          carrier: det_q.carrier
      };
  assign entry_key[Q_TR] = '{gen: tr_q.gen, normal: 1'b0, job: tr_q.job, carrier: '0};
  assign entry_key[Q_CR] = '{gen: cr_q.gen, normal: 1'b0, job: cr_q.job, carrier: '0};

  // event entries
  tnd_ecc_fifo #(
      .WIDTH($bits(job_snap_t)),
      .DEPTH(FE_DEPTH)
  ) u_snap_q (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (push[Q_SNAP]),
      .i_data   (i_job_snap),
      .i_pop    (pop[Q_SNAP]),
      .o_data   (snap_q),
      .o_empty  (raw_empty[Q_SNAP]),
      .o_full   (o_full[Q_SNAP]),
      .o_sbe    (entry_sbe[Q_SNAP]),
      .o_dbe    (entry_dbe[Q_SNAP]),
      .o_tmr_err(tmr_err[Q_SNAP])
  );

  tnd_ecc_fifo #(
      .WIDTH($bits(job_close_t)),
      .DEPTH(FE_DEPTH)
  ) u_close_q (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (push[Q_CLOSE]),
      .i_data   (i_job_close),
      .i_pop    (pop[Q_CLOSE]),
      .o_data   (close_q),
      .o_empty  (raw_empty[Q_CLOSE]),
      .o_full   (o_full[Q_CLOSE]),
      .o_sbe    (entry_sbe[Q_CLOSE]),
      .o_dbe    (entry_dbe[Q_CLOSE]),
      .o_tmr_err(tmr_err[Q_CLOSE])
  );

  tnd_ecc_fifo #(
      .WIDTH($bits(det_rsp_t)),
      .DEPTH(BE_DEPTH)
  ) u_det_q (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (push[Q_DET]),
      .i_data   (i_det),
      .i_pop    (pop[Q_DET]),
      .o_data   (det_q),
      .o_empty  (raw_empty[Q_DET]),
      .o_full   (o_full[Q_DET]),
      .o_sbe    (entry_sbe[Q_DET]),
      .o_dbe    (entry_dbe[Q_DET]),
      .o_tmr_err(tmr_err[Q_DET])
  );

  tnd_ecc_fifo #(
      .WIDTH($bits(tr_rsp_t)),
      .DEPTH(BE_DEPTH)
  ) u_tr_q (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (push[Q_TR]),
      .i_data   (i_tr),
      .i_pop    (pop[Q_TR]),
      .o_data   (tr_q),
      .o_empty  (raw_empty[Q_TR]),
      .o_full   (o_full[Q_TR]),
      .o_sbe    (entry_sbe[Q_TR]),
      .o_dbe    (entry_dbe[Q_TR]),
      .o_tmr_err(tmr_err[Q_TR])
  );

  tnd_ecc_fifo #(
      .WIDTH($bits(cr_rsp_t)),
      .DEPTH(BE_DEPTH)
  ) u_cr_q (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (push[Q_CR]),
      .i_data   (i_cr),
      .i_pop    (pop[Q_CR]),
      .o_data   (cr_q),
      .o_empty  (raw_empty[Q_CR]),
      .o_full   (o_full[Q_CR]),
      .o_sbe    (entry_sbe[Q_CR]),
      .o_dbe    (entry_dbe[Q_CR]),
      .o_tmr_err(tmr_err[Q_CR])
  );

  // key words, the job and its generation (and carrier of a detector result) under a code
  // of their own
  for (genvar q = 0; q < N_QUEUES; q++) begin : g_key
    localparam int WIDTH = key_width(q);
    logic [WIDTH-1:0] word;
    logic [WIDTH-1:0] packed_key;

    assign packed_key = WIDTH'(key_pack(q, key_in[q]));

    tnd_ecc_fifo #(
        .WIDTH(WIDTH),
        .DEPTH((q <= Q_CLOSE) ? FE_DEPTH : BE_DEPTH)
    ) u_key (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_push   (push[q]),
        .i_data   (packed_key),
        .i_pop    (pop[q]),
        .o_data   (word),
        .o_empty  (key_empty[q]),
        .o_full   (key_full[q]),
        .o_sbe    (key_sbe[q]),
        .o_dbe    (key_dbe[q]),
        .o_tmr_err(tmr_err[N_QUEUES+q])
    );

    assign key_out[q] = key_unpack(q, KEY_W'(word));
    assign key[q]     = entry_dbe[q] ? key_out[q] : entry_key[q];
  end

  // an entry without a readable key is dropped at the head
  assign drop = entry_dbe & key_dbe;
  assign pop  = i_pop | drop;

  // the key replaces the entry's own job and carrier
  always_comb begin
    o_snap      = snap_q;
    o_snap.job  = key[Q_SNAP].job;
    o_snap.gen  = key[Q_SNAP].gen;
    o_close     = close_q;
    o_close.job = key[Q_CLOSE].job;
    o_close.gen = key[Q_CLOSE].gen;
    // a lost close keeps only whether it was normal
    if (entry_dbe[Q_CLOSE]) begin
      o_close.aborted = !key[Q_CLOSE].normal;
      o_close.cause   = CAUSE_NONE;
    end
    o_det         = det_q;
    o_det.job     = key[Q_DET].job;
    o_det.gen     = key[Q_DET].gen;
    o_det.carrier = key[Q_DET].carrier;
    o_tr          = tr_q;
    o_tr.job      = key[Q_TR].job;
    o_tr.gen      = key[Q_TR].gen;
    o_cr          = cr_q;
    o_cr.job      = key[Q_CR].job;
    o_cr.gen      = key[Q_CR].gen;
  end

  // errors count when the entry leaves, and a dropped entry counts its key word as well
  assign o_empty   = raw_empty | drop;
  assign o_lost    = entry_dbe & ~key_dbe;
  assign o_sbe     = i_pop & (entry_sbe | key_sbe);
  assign o_dbe     = (i_pop & (entry_dbe | key_dbe)) | drop;
  assign o_drop    = drop;
  assign o_fatal   = (i_pop & entry_dbe) | drop;
  assign o_tmr_err = |tmr_err;

`ifndef SYNTHESIS
  a_key_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (key_empty == raw_empty) && (key_full == o_full));
  a_pop_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_pop & drop) == '0);
`endif

endmodule
