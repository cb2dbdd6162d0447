module tnd_cw_assembly
  import tnd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    input  llr_beat_t i_llr,
    output logic      o_llr_ready,

    // ping-pong hand-over and release
    output cw_desc_t o_cw,
    input  logic     i_cw_ready,
    input  logic     i_release,
    input  logic     i_release_half,

    // decoder settings of each job, written at its window open
    input dec_wr_t i_dec_wr,

    // tile reads by the decoder, data two cycles after the request
    input  logic                   i_rd_en,
    input  logic                   i_rd_half,
    input  logic [TILE_ADDR_W-1:0] i_rd_addr,
    output logic [     TILE_W-1:0] o_rd_data,
    output logic                   o_rd_sbe,
    output logic                   o_rd_dbe,

    // scrub visit of one tile word, half in the top address bit
    input  scrub_req_t i_scrub,
    output logic       o_scrub_done,
    output prot_evt_t  o_scrub_evt,

    output prot_evt_t o_prot,
    output logic      o_init_done
);

  localparam int LLRS_W = 4 * LLR_W;
  localparam int FRAME_W = $bits(llr_beat_t) - 1 - LLRS_W;
  localparam int DEC_W = $bits(dec_cfg_t);
  localparam int DEC_CHECK_W = secded_check_w(DEC_W);
  localparam int RANK_W = 5;
  localparam int STEP_W = 8;
  localparam logic [LLR_W-1:0] LLR_ZERO_BIT = LLR_W'(LLR_MAX);

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_FILL  = 2'd1,
    ST_DRAIN = 2'd2,
    ST_OFFER = 2'd3
  } state_e;

  typedef struct packed {
    state_e            state;
    logic              init_done;
    logic              fill_half;
    logic [1:0]        busy;
    logic [STEP_W-1:0] step;
    logic [RANK_W-1:0] taken;
    logic [2:0]        beat_off;
    logic              erase;
    logic              last_done;
    logic              head_read;
    logic              set_dbe;
    logic [JOB_W-1:0]  job;
    logic [CODE_W-1:0] code;
    logic              long_code;
    logic [5:0]        short_rows;
    logic [5:0]        short_cols;
  } ctrl_t;

  typedef struct packed {
    logic [15:0]             mask;
    logic [15:0][RANK_W-1:0] prefix;
    logic [RANK_W-1:0]       total;
  } slots_t;

  slots_t                            slots_first;
  slots_t                            slots_next;
  slots_t                            slots_nxt;
  slots_t                            slots_r;
  logic                              slots_we;
  logic                              slots_err;

  logic      [      DEC_CHECK_W-1:0] dec_wcheck;
  logic      [DEC_W+DEC_CHECK_W-1:0] dec_row;
  dec_cfg_t                          dec_rd;
  logic                              dec_sbe;
  logic                              dec_dbe;
  logic                              set_broken;

  ctrl_t                             ctrl_nxt;
  ctrl_t                             ctrl_r;
  logic                              ctrl_err;

  // input queue
  llr_beat_t                         head;
  logic      [           LLRS_W-1:0] head_llrs;
  logic      [          FRAME_W-1:0] head_frame;
  logic                              queue_empty;
  logic                              queue_full;
  logic                              queue_pop;
  logic      [                  1:0] queue_count;
  logic                              queue_err;
  logic                              frame_empty;
  logic                              frame_full;
  logic      [                  1:0] frame_count;
  logic                              frame_err;

  // current tile
  logic      [           TILE_W-1:0] tile_r;
  logic      [           TILE_W-1:0] tile_nxt;
  logic      [           STEP_W-1:0] tile_index;
  logic      [                  3:0] tile_row;
  logic      [                  3:0] tile_col;
  logic      [                 15:0] slot_mask;
  logic      [           RANK_W-1:0] slot_prefix [16];
  logic      [           RANK_W-1:0] slot_total;
  logic      [                  2:0] avail;
  logic      [           RANK_W-1:0] room;
  logic      [           RANK_W-1:0] take;
  logic                              beat_done;
  logic                              tile_done;
  logic                              matrix_done;

  // memory
  logic                              wr_en;
  logic                              wr_half;
  logic                              rd_valid;
  logic                              clear_done;
  logic                              clear_err;

  function automatic logic [STEP_W-1:0] reverse_step(input logic [STEP_W-1:0] step,
                                                     input logic long_code);
    logic [STEP_W-1:0] reversed;
    reversed = '0;
    if (long_code) begin
      for (int b = 0; b < 8; b++) reversed[b] = step[7-b];
    end else begin
      for (int b = 0; b < 6; b++) reversed[b] = step[5-b];
    end
    return reversed;
  endfunction

  // input queue
  assign o_llr_ready = !queue_full && i_rst_n;

  // LLRs as data, framing, job and code in three copies
  tnd_fifo #(
      .WIDTH(LLRS_W),
      .DEPTH(2)
  ) u_queue (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (i_llr.valid && o_llr_ready),
      .i_data   (i_llr.llr),
      .i_pop    (queue_pop),
      .o_data   (head_llrs),
      .o_empty  (queue_empty),
      .o_full   (queue_full),
      .o_count  (queue_count),
      .o_tmr_err(queue_err)
  );

  tnd_tmr_fifo #(
      .WIDTH(FRAME_W),
      .DEPTH(2)
  ) u_frames (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (1'b0),
      .i_push   (i_llr.valid && o_llr_ready),
      .i_data   (i_llr[LLRS_W+:FRAME_W]),
      .i_pop    (queue_pop),
      .o_data   (head_frame),
      .o_empty  (frame_empty),
      .o_full   (frame_full),
      .o_count  (frame_count),
      .o_tmr_err(frame_err)
  );

  assign head = {1'b1, head_frame, head_llrs};

  // tile position in the interleaver order
  assign tile_index = reverse_step(ctrl_r.step, ctrl_r.long_code);
  assign tile_row = ctrl_r.long_code ? tile_index[7:4] : {1'b0, tile_index[5:3]};
  assign tile_col = ctrl_r.long_code ? tile_index[3:0] : {1'b0, tile_index[2:0]};

  // transmitted slots of a tile in diagonal order, one tile ahead
  function automatic slots_t slot_info(input logic [STEP_W-1:0] step, input logic long_code,
                                       input logic [5:0] short_rows, input logic [5:0] short_cols);
    slots_t              info;
    logic   [STEP_W-1:0] index;
    logic   [       3:0] row_base;
    logic   [       3:0] col_base;
    logic   [       1:0] row;
    logic   [       1:0] col;
    logic   [RANK_W-1:0] count;
    index    = reverse_step(step, long_code);
    row_base = long_code ? index[7:4] : {1'b0, index[5:3]};
    col_base = long_code ? index[3:0] : {1'b0, index[2:0]};
    count    = '0;
    for (int slot = 0; slot < 16; slot++) begin
      row               = 2'(slot);
      col               = 2'((slot >> 2) + slot);
      info.mask[slot]   = ({row_base, row} >= short_rows) && ({col_base, col} >= short_cols);
      info.prefix[slot] = count;
      count             = count + RANK_W'(info.mask[slot]);
    end
    info.total = count;
    return info;
  endfunction

  always_comb begin
    code_entry_t first_entry;
    first_entry = dec_rd.code_entry;
    slots_first =
        slot_info('0, first_entry.long_code, first_entry.short_rows, first_entry.short_cols);
    slots_next =
        slot_info(ctrl_r.step + 1'b1, ctrl_r.long_code, ctrl_r.short_rows, ctrl_r.short_cols);
  end

  assign slots_we  = ((ctrl_r.state == ST_IDLE) && (ctrl_nxt.state == ST_FILL)) || tile_done;
  assign slots_nxt = (ctrl_r.state == ST_IDLE) ? slots_first : slots_next;

  tnd_tmr_reg #(
      .WIDTH($bits(slots_t))
  ) u_slots_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (slots_we),
      .i_d    (slots_nxt),
      .o_q    (slots_r),
      .o_err  (slots_err)
  );

  assign slot_mask  = slots_r.mask;
  assign slot_total = slots_r.total;
  for (genvar slot = 0; slot < 16; slot++) begin : g_prefix
    assign slot_prefix[slot] = slots_r.prefix[slot];
  end

  // how many llrs enter the tile this cycle
  always_comb begin
    avail = '0;
    if (ctrl_r.erase) begin
      avail = 3'd4;
    end else if (!queue_empty) begin
      avail = head.n_bits - ctrl_r.beat_off;
    end
    room = slot_total - ctrl_r.taken;
    take = (RANK_W'(avail) < room) ? RANK_W'(avail) : room;
  end

  assign tile_done = (ctrl_r.state == ST_FILL) && (ctrl_r.taken + take == slot_total);
  assign beat_done   = (ctrl_r.state == ST_FILL) && !ctrl_r.erase && !queue_empty
                    && (RANK_W'(ctrl_r.beat_off) + take == RANK_W'(head.n_bits));
  assign matrix_done = tile_done && (ctrl_r.step == (ctrl_r.long_code ? 8'd255 : 8'd63));

  // merge llrs into the tile
  always_comb begin
    logic [RANK_W-1:0] rank;
    logic [       1:0] lane;
    logic [       1:0] row;
    logic [       1:0] col;
    tile_nxt = tile_r;
    for (int slot = 0; slot < 16; slot++) begin
      row  = 2'(slot);
      col  = 2'((slot >> 2) + slot);
      rank = slot_prefix[slot] - ctrl_r.taken;
      lane = 2'(rank) + ctrl_r.beat_off[1:0];
      if (slot_mask[slot] && (slot_prefix[slot] >= ctrl_r.taken) && (rank < take)) begin
        tile_nxt[LLR_W*{row, col}+:LLR_W] = ctrl_r.erase ? '0 : head.llr[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctrl_r.state == ST_IDLE || tile_done) begin
      tile_r <= {TILE_LLRS{LLR_ZERO_BIT}};
    end else if (ctrl_r.state == ST_FILL) begin
      tile_r <= tile_nxt;
    end
  end

  // control
  always_comb begin
    code_entry_t entry;
    ctrl_nxt           = ctrl_r;
    ctrl_nxt.init_done = clear_done;
    queue_pop          = 1'b0;
    entry              = dec_rd.code_entry;

    // the settings of the head's job are read in the first idle cycle and used in the next
    ctrl_nxt.head_read = (ctrl_r.state == ST_IDLE) && !queue_empty;

    case (ctrl_r.state)
      ST_IDLE: begin
        if (ctrl_r.init_done && !queue_empty && ctrl_r.head_read && !ctrl_r.busy[ctrl_r.fill_half]) begin
          ctrl_nxt.state      = dec_dbe ? ST_DRAIN : ST_FILL;
          ctrl_nxt.set_dbe    = dec_dbe;
          ctrl_nxt.step       = '0;
          ctrl_nxt.taken      = '0;
          ctrl_nxt.beat_off   = '0;
          ctrl_nxt.erase      = 1'b0;
          ctrl_nxt.last_done  = 1'b0;
          ctrl_nxt.job        = head.job;
          ctrl_nxt.code       = head.code;
          ctrl_nxt.long_code  = entry.long_code;
          ctrl_nxt.short_rows = entry.short_rows;
          ctrl_nxt.short_cols = entry.short_cols;
        end
      end

      ST_FILL: begin
        if (beat_done) begin
          queue_pop         = 1'b1;
          ctrl_nxt.beat_off = '0;
          if (head.last) begin
            ctrl_nxt.last_done = 1'b1;
            ctrl_nxt.erase     = !matrix_done;
          end
        end else if (!ctrl_r.erase) begin
          ctrl_nxt.beat_off = ctrl_r.beat_off + 3'(take);
        end
        if (tile_done) begin
          ctrl_nxt.taken = '0;
          ctrl_nxt.step  = ctrl_r.step + 1'b1;
        end else begin
          ctrl_nxt.taken = ctrl_r.taken + take;
        end
        if (matrix_done) begin
          ctrl_nxt.erase = 1'b0;
          ctrl_nxt.state = (ctrl_r.last_done || (beat_done && head.last)) ? ST_OFFER : ST_DRAIN;
        end
      end

      ST_DRAIN: begin
        if (!queue_empty) begin
          queue_pop         = 1'b1;
          ctrl_nxt.beat_off = '0;
          if (head.last) ctrl_nxt.state = ST_OFFER;
        end
      end

      default: begin
        if (i_cw_ready && !wr_en) begin
          ctrl_nxt.busy[ctrl_r.fill_half] = 1'b1;
          ctrl_nxt.fill_half              = !ctrl_r.fill_half;
          ctrl_nxt.state                  = ST_IDLE;
        end
      end
    endcase

    if (i_release) ctrl_nxt.busy[i_release_half] = 1'b0;
  end

  tnd_tmr_reg #(
      .WIDTH($bits(ctrl_t))
  ) u_ctrl_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (ctrl_nxt),
      .o_q    (ctrl_r),
      .o_err  (ctrl_err)
  );

  // settings memory, read at the head's job while idle and at the job being filled after

  tnd_secded_enc #(
      .DATA_W(DEC_W)
  ) u_dec_enc (
      .i_data (i_dec_wr.dec),
      .o_check(dec_wcheck)
  );

  tnd_rf2p #(
      .DEPTH(N_JOBS),
      .WIDTH(DEC_W + DEC_CHECK_W),
      .MACRO("fakeregfile_128x64")
  ) u_dec_cfg (
      .i_clk  (i_clk),
      .i_re   ((ctrl_r.state != ST_IDLE) || !queue_empty),
      .i_raddr((ctrl_r.state == ST_IDLE) ? head.job : ctrl_r.job),
      .o_rdata(dec_row),
      .i_we   (i_dec_wr.valid),
      .i_waddr(i_dec_wr.job),
      .i_wdata({dec_wcheck, i_dec_wr.dec})
  );

  tnd_secded_dec #(
      .DATA_W(DEC_W)
  ) u_dec_dec (
      .i_data (dec_row[DEC_W-1:0]),
      .i_check(dec_row[DEC_W+DEC_CHECK_W-1:DEC_W]),
      .o_data (dec_rd),
      .o_sbe  (dec_sbe),
      .o_dbe  (dec_dbe)
  );

  // a broken row hands over fixed settings, one iteration of the short code
  assign set_broken = dec_dbe || ctrl_r.set_dbe;

  always_comb begin
    o_cw       = '0;
    o_cw.valid = (ctrl_r.state == ST_OFFER) && !wr_en;
    o_cw.half  = ctrl_r.fill_half;
    o_cw.job   = ctrl_r.job;
    o_cw.code  = ctrl_r.code;
    o_cw.dbe   = set_broken;
    o_cw.dec   = dec_rd;
    if (set_broken) begin
      o_cw.dec          = '0;
      o_cw.dec.max_iter = ITER_W'(1);
    end
  end

  assign o_init_done = ctrl_r.init_done;

  // ping-pong memory
  tnd_cw_llr_mem u_llr_mem (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tile_done (tile_done),
      .i_tile_half (ctrl_r.fill_half),
      .i_tile_addr ({tile_row, tile_col}),
      .i_tile      (tile_nxt),
      .o_wr_en     (wr_en),
      .o_wr_half   (wr_half),
      .i_rd_en     (i_rd_en),
      .i_rd_half   (i_rd_half),
      .i_rd_addr   (i_rd_addr),
      .o_rd_data   (o_rd_data),
      .o_rd_sbe    (o_rd_sbe),
      .o_rd_dbe    (o_rd_dbe),
      .o_rd_valid  (rd_valid),
      .i_scrub     (i_scrub),
      .o_scrub_done(o_scrub_done),
      .o_scrub_evt (o_scrub_evt),
      .o_clear_done(clear_done),
      .o_tmr_err   (clear_err)
  );

  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, queue_count, head.valid, rd_valid, frame_empty, frame_full, frame_count};

  assign o_prot = '{
          tmr_err: ctrl_err || queue_err || frame_err || slots_err || clear_err,
          sbe: o_cw.valid && i_cw_ready && dec_sbe && !set_broken,
          dbe: o_cw.valid && i_cw_ready && set_broken,
          fatal: o_cw.valid && i_cw_ready && set_broken
      };

`ifndef SYNTHESIS
  a_cw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cw.valid && !i_cw_ready |=> o_cw.valid && $stable(
      o_cw
  ));
  a_no_write_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_en |-> !ctrl_r.busy[wr_half]);
  a_release_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release |-> ctrl_r.busy[i_release_half]);
  a_take_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ctrl_r.state == ST_FILL |-> ctrl_r.taken <= slot_total);
  a_first_opens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ctrl_r.state == ST_IDLE && !queue_empty && !ctrl_r.busy[ctrl_r.fill_half] |-> head.first);
  a_frames_follow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_empty == queue_empty);
`endif

endmodule
