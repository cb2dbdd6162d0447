module tnd_eg_back
  import tnd_pkg::*;
  import tnd_eg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  eg_rec_t i_rec,
    input  logic    i_rec_valid,
    output logic    o_rec_ready,

    // committed payload beats
    input  logic             i_rd_valid,
    input  logic [AXO_W-1:0] i_rd_data,
    input  logic             i_rd_dbe,
    output logic             o_rd_pop,

    output logic               o_axis_tvalid,
    input  logic               i_axis_tready,
    output logic [  AXO_W-1:0] o_axis_tdata,
    output logic [AXO_W/8-1:0] o_axis_tkeep,
    output logic               o_axis_tlast,
    output logic [        1:0] o_axis_tuser,

    output hdr_evt_t o_hdr_evt,
    output logic     o_tmr_err
);

  typedef enum logic [1:0] {
    B_IDLE,
    B_HEADER,
    B_PAYLOAD
  } back_state_e;

  logic [3:0] tmr_err;

  back_state_e state_nxt, state_q;
  logic [1:0] state_raw;
  logic [1:0] hdr_beat_nxt, hdr_beat_q;
  logic [BEATS_W-1:0] pay_beat_nxt, pay_beat_q;
  logic error_nxt, error_q;
  logic out_valid_nxt, out_valid_q;

  eg_rec_t                              rec_q;
  eg_rec_t                              rec_data_q;
  eg_steer_t                            steer_q;
  eg_id_t                               id_q;
  logic                                 unused_rec_data;
  logic      [HDR_BEATS-1:0][AXO_W-1:0] header;

  logic      [    AXO_W-1:0]            out_data_q;
  logic      [  AXO_W/8-1:0]            out_keep_q;
  logic                                 out_last_q;
  logic      [          1:0]            out_user_q;

  logic                                 slot_free;
  logic                                 load;
  logic      [    AXO_W-1:0]            load_data;
  logic      [  AXO_W/8-1:0]            load_keep;
  logic                                 load_last;
  logic      [          1:0]            load_user;
  logic      [          3:0]            tail_bytes;

  // next beat, loaded when the output register is free

  assign slot_free = !out_valid_q || i_axis_tready;
  assign header    = header_beats(rec_q);
  assign tail_bytes = rec_q.payload_bytes[2:0] == '0 ? 4'd8 : {1'b0, rec_q.payload_bytes[2:0]};

  assign o_rec_ready = (state_q == B_IDLE) && i_rec_valid;

  always_comb begin
    state_nxt    = state_q;
    hdr_beat_nxt = hdr_beat_q;
    pay_beat_nxt = pay_beat_q;
    error_nxt    = error_q;
    load         = 1'b0;
    load_data    = header[hdr_beat_q];
    load_keep    = '1;
    load_last    = 1'b0;
    load_user    = 2'b01;
    o_rd_pop     = 1'b0;

    case (state_q)
      B_IDLE: begin
        if (i_rec_valid) begin
          state_nxt    = B_HEADER;
          hdr_beat_nxt = '0;
          pay_beat_nxt = '0;
          error_nxt    = 1'b0;
        end
      end
      B_HEADER: begin
        if (slot_free) begin
          load         = 1'b1;
          load_last    = (hdr_beat_q == 2'd3) && (rec_q.beats == '0);
          hdr_beat_nxt = hdr_beat_q + 2'd1;
          if (hdr_beat_q == 2'd3) state_nxt = (rec_q.beats == '0) ? B_IDLE : B_PAYLOAD;
        end
      end
      B_PAYLOAD: begin
        if (slot_free && i_rd_valid) begin
          load         = 1'b1;
          o_rd_pop     = 1'b1;
          load_data    = i_rd_data;
          load_last    = (pay_beat_q == rec_q.beats - BEATS_W'(1));
          load_keep    = load_last ? 8'((16'h1 << tail_bytes) - 16'h1) : '1;
          error_nxt    = error_q || i_rd_dbe;
          load_user    = {error_nxt, 1'b0};
          pay_beat_nxt = pay_beat_q + BEATS_W'(1);
          if (load_last) state_nxt = B_IDLE;
        end
      end
      default: state_nxt = B_IDLE;
    endcase

    out_valid_nxt = load ? 1'b1 : (i_axis_tready ? 1'b0 : out_valid_q);
  end

  always_ff @(posedge i_clk) begin
    if (o_rec_ready) rec_data_q <= i_rec;
    if (load) begin
      out_data_q <= load_data;
      out_keep_q <= load_keep;
      out_last_q <= load_last;
      out_user_q <= load_user;
    end
  end

  assign o_axis_tvalid = out_valid_q;
  assign o_axis_tdata  = out_data_q;
  assign o_axis_tkeep  = out_keep_q;
  assign o_axis_tlast  = out_last_q;
  assign o_axis_tuser  = out_user_q;

  // one event per header, with its first beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_hdr_evt <= '0;
    end else begin
      o_hdr_evt.valid  <= load && (state_q == B_HEADER) && (hdr_beat_q == '0);
      o_hdr_evt.status <= rec_q.status;
      o_hdr_evt.cause  <= rec_q.job.cause;
    end
  end

  // The record is held until its last beat leaves, however long the stream
  // stalls, so the fields that steer the stream or name the burst are
  // triplicated. The rest is header data.
  tnd_tmr_reg #(
      .WIDTH($bits(eg_steer_t))
  ) u_rec_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (o_rec_ready),
      .i_d    (rec_steer(i_rec)),
      .o_q    (steer_q),
      .o_err  (tmr_err[2])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(eg_id_t))
  ) u_id_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (o_rec_ready),
      .i_d    (job_id(i_rec.job)),
      .o_q    (id_q),
      .o_err  (tmr_err[3])
  );

  always_comb begin
    rec_q     = rec_with_steer(rec_data_q, steer_q);
    rec_q.job = job_with_id(rec_q.job, id_q);
  end

  assign unused_rec_data = ^{rec_steer(rec_data_q), job_id(rec_data_q.job)};

  // state

  tnd_tmr_reg #(
      .WIDTH(2 + 2 + BEATS_W + 1)
  ) u_state_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({state_nxt, hdr_beat_nxt, pay_beat_nxt, error_nxt}),
      .o_q    ({state_raw, hdr_beat_q, pay_beat_q, error_q}),
      .o_err  (tmr_err[0])
  );

  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_valid_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (out_valid_nxt),
      .o_q    (out_valid_q),
      .o_err  (tmr_err[1])
  );

  assign state_q   = back_state_e'(state_raw);

  assign o_tmr_err = |tmr_err;

`ifndef SYNTHESIS
  a_axis_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axis_tvalid && !i_axis_tready |=> o_axis_tvalid && $stable(
      o_axis_tdata
  ) && $stable(
      o_axis_tkeep
  ) && $stable(
      o_axis_tlast
  ) && $stable(
      o_axis_tuser
  ));
  a_keep_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axis_tvalid && !o_axis_tlast |-> o_axis_tkeep == '1);
  a_keep_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axis_tvalid |-> o_axis_tkeep[0]);
  a_header_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axis_tvalid && o_axis_tuser[0] |-> !o_axis_tuser[1]);
`endif

endmodule
