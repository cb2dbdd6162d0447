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
    output logic       [4:0] o_sbe,
    output logic       [4:0] o_dbe,
    output logic             o_tmr_err
);

  localparam int SNAP_W = $bits(job_snap_t);
  localparam int CLOSE_W = $bits(job_close_t);
  localparam int DET_W = $bits(det_rsp_t);
  localparam int TR_W = $bits(tr_rsp_t);
  localparam int CR_W = $bits(cr_rsp_t);

  logic [4:0] tmr_err;
  logic [4:0] raw_empty;

  tnd_ecc_fifo #(
      .WIDTH(SNAP_W),
      .DEPTH(FE_DEPTH)
  ) u_snap_q (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (i_job_snap.valid && i_ready),
      .i_data   (i_job_snap),
      .i_pop    (i_pop[0] || o_dbe[0]),
      .o_data   (o_snap),
      .o_empty  (raw_empty[0]),
      .o_full   (o_full[0]),
      .o_sbe    (o_sbe[0]),
      .o_dbe    (o_dbe[0]),
      .o_tmr_err(tmr_err[0])
  );

  tnd_ecc_fifo #(
      .WIDTH(CLOSE_W),
      .DEPTH(FE_DEPTH)
  ) u_close_q (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (i_job_close.valid && i_ready),
      .i_data   (i_job_close),
      .i_pop    (i_pop[1] || o_dbe[1]),
      .o_data   (o_close),
      .o_empty  (raw_empty[1]),
      .o_full   (o_full[1]),
      .o_sbe    (o_sbe[1]),
      .o_dbe    (o_dbe[1]),
      .o_tmr_err(tmr_err[1])
  );

  tnd_ecc_fifo #(
      .WIDTH(DET_W),
      .DEPTH(BE_DEPTH)
  ) u_det_q (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (i_det.valid && i_ready),
      .i_data   (i_det),
      .i_pop    (i_pop[2] || o_dbe[2]),
      .o_data   (o_det),
      .o_empty  (raw_empty[2]),
      .o_full   (o_full[2]),
      .o_sbe    (o_sbe[2]),
      .o_dbe    (o_dbe[2]),
      .o_tmr_err(tmr_err[2])
  );

  tnd_ecc_fifo #(
      .WIDTH(TR_W),
      .DEPTH(BE_DEPTH)
  ) u_tr_q (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (i_tr.valid && i_ready),
      .i_data   (i_tr),
      .i_pop    (i_pop[3] || o_dbe[3]),
      .o_data   (o_tr),
      .o_empty  (raw_empty[3]),
      .o_full   (o_full[3]),
      .o_sbe    (o_sbe[3]),
      .o_dbe    (o_dbe[3]),
      .o_tmr_err(tmr_err[3])
  );

  tnd_ecc_fifo #(
      .WIDTH(CR_W),
      .DEPTH(BE_DEPTH)
  ) u_cr_q (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (i_cr.valid && i_ready),
      .i_data   (i_cr),
      .i_pop    (i_pop[4] || o_dbe[4]),
      .o_data   (o_cr),
      .o_empty  (raw_empty[4]),
      .o_full   (o_full[4]),
      .o_sbe    (o_sbe[4]),
      .o_dbe    (o_dbe[4]),
      .o_tmr_err(tmr_err[4])
  );

  assign o_empty   = raw_empty | o_dbe;
  assign o_tmr_err = |tmr_err;

endmodule
