module tnd_egress
  import tnd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // header descriptors in job order
    input  eg_job_t i_job,
    output logic    o_job_ready,
    output logic    o_idle,

    // decoded codewords
    input  dec_done_t                   i_done,
    output logic                        o_done_ready,
    output logic                        o_hd_rd_en,
    output logic      [TILE_ADDR_W-1:0] o_hd_rd_addr,
    input  logic      [  TILE_LLRS-1:0] i_hd_rd_data,
    input  logic                        i_hd_rd_sbe,
    input  logic                        i_hd_rd_dbe,
    output logic                        o_hd_release,

    // switch stream
    output logic               o_axis_tvalid,
    input  logic               i_axis_tready,
    output logic [  AXO_W-1:0] o_axis_tdata,
    output logic [AXO_W/8-1:0] o_axis_tkeep,
    output logic               o_axis_tlast,
    output logic [        1:0] o_axis_tuser,

    output hdr_evt_t o_hdr_evt,

    // scrub visits of the payload fifo
    input  scrub_req_t i_scrub,
    output logic       o_scrub_done,
    output prot_evt_t  o_scrub_evt,

    output prot_evt_t o_prot,
    output logic      o_init_done
);

  import tnd_eg_pkg::*;

  localparam int FIFO_DEPTH = 128;

  logic    [      3:0] tmr_err;

  eg_rec_t             rec;
  logic                rec_valid;
  logic                rec_ready;
  logic                wr_valid;
  logic    [AXO_W-1:0] wr_data;
  logic                commit;
  logic                rewind;
  logic    [BEATS_W:0] free;
  logic                rd_valid;
  logic    [AXO_W-1:0] rd_data;
  logic                rd_dbe;
  logic                rd_pop;
  logic                fifo_sbe;
  logic                fifo_dbe;

  tnd_eg_front u_front (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_run       (o_init_done),
      .i_job       (i_job),
      .o_job_ready (o_job_ready),
      .o_idle      (o_idle),
      .i_done      (i_done),
      .o_done_ready(o_done_ready),
      .o_hd_rd_en  (o_hd_rd_en),
      .o_hd_rd_addr(o_hd_rd_addr),
      .i_hd_rd_data(i_hd_rd_data),
      .i_hd_rd_sbe (i_hd_rd_sbe),
      .i_hd_rd_dbe (i_hd_rd_dbe),
      .o_hd_release(o_hd_release),
      .o_wr_valid  (wr_valid),
      .o_wr_data   (wr_data),
      .o_commit    (commit),
      .o_rewind    (rewind),
      .i_free      (free),
      .o_rec       (rec),
      .o_rec_valid (rec_valid),
      .i_rec_ready (rec_ready),
      .o_tmr_err   (tmr_err[0])
  );

  tnd_payload_fifo #(
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr_valid  (wr_valid),
      .i_wr_data   (wr_data),
      .i_commit    (commit),
      .i_rewind    (rewind),
      .o_free      (free),
      .o_rd_valid  (rd_valid),
      .o_rd_data   (rd_data),
      .o_rd_dbe    (rd_dbe),
      .i_rd_pop    (rd_pop),
      .i_scrub     (i_scrub),
      .o_scrub_done(o_scrub_done),
      .o_scrub_evt (o_scrub_evt),
      .o_sbe       (fifo_sbe),
      .o_dbe       (fifo_dbe),
      .o_tmr_err   (tmr_err[1])
  );

  tnd_eg_back u_back (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rec        (rec),
      .i_rec_valid  (rec_valid),
      .o_rec_ready  (rec_ready),
      .i_rd_valid   (rd_valid),
      .i_rd_data    (rd_data),
      .i_rd_dbe     (rd_dbe),
      .o_rd_pop     (rd_pop),
      .o_axis_tvalid(o_axis_tvalid),
      .i_axis_tready(i_axis_tready),
      .o_axis_tdata (o_axis_tdata),
      .o_axis_tkeep (o_axis_tkeep),
      .o_axis_tlast (o_axis_tlast),
      .o_axis_tuser (o_axis_tuser),
      .o_hdr_evt    (o_hdr_evt),
      .o_tmr_err    (tmr_err[2])
  );

  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_init_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (1'b1),
      .o_q    (o_init_done),
      .o_err  (tmr_err[3])
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_prot <= '0;
    end else begin
      o_prot.tmr_err <= |tmr_err;
      o_prot.sbe     <= fifo_sbe;
      o_prot.dbe     <= fifo_dbe;
      o_prot.fatal   <= 1'b0;
    end
  end

  logic unused_cfg;
  assign unused_cfg = ^i_cfg;

`ifndef SYNTHESIS
  a_job_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job.valid && !o_job_ready |=> i_job.valid && $stable(
      i_job
  ));
  a_done_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_ready |-> i_done.valid);
`endif

endmodule
