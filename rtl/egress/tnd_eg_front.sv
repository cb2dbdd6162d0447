module tnd_eg_front
  import tnd_pkg::*;
  import tnd_eg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,

    input  eg_job_t   i_job,
    output logic      o_job_ready,
    output logic      o_idle,
    input  dec_done_t i_done,
    output logic      o_done_ready,

    // hard decisions
    output logic                   o_hd_rd_en,
    output logic [TILE_ADDR_W-1:0] o_hd_rd_addr,
    input  logic [  TILE_LLRS-1:0] i_hd_rd_data,
    input  logic                   i_hd_rd_sbe,
    input  logic                   i_hd_rd_dbe,
    output logic                   o_hd_release,

    // payload fifo
    output logic             o_wr_valid,
    output logic [AXO_W-1:0] o_wr_data,
    output logic             o_commit,
    output logic             o_rewind,
    input  logic [BEATS_W:0] i_free,

    // finished record
    output eg_rec_t o_rec,
    output logic    o_rec_valid,
    input  logic    i_rec_ready,

    output logic o_tmr_err
);

  localparam int COL_W = 6;
  localparam int ROW4_W = 4;
  localparam int PACK_W = 5;

  typedef enum logic [2:0] {
    F_IDLE,
    F_DONE,
    F_SPACE,
    F_READ,
    F_TAIL,
    F_CHECK,
    F_RECORD
  } front_state_e;

  // code geometry of the job
  typedef struct packed {
    logic [COL_W-1:0]   k;
    logic [COL_W-1:0]   short_rows;
    logic [COL_W-1:0]   short_cols;
    logic [BITS_W-1:0]  payload_bits;
    logic [BYTES_W-1:0] payload_bytes;
    logic [BEATS_W-1:0] beats;
  } geom_t;

  logic [7:0] tmr_err;

  front_state_e state_nxt, state_q;
  logic [2:0] state_raw;
  geom_t geom_nxt, geom_q;
  eg_steer_t steer_nxt, steer_q;
  burst_status_e job_status_nxt, job_status_q;
  logic done_sbe_nxt, done_sbe_q;
  logic done_dbe_nxt, done_dbe_q;
  logic done_ctrl_nxt, done_ctrl_q;
  logic [ITER_W-1:0] iter_nxt, iter_q;

  // reader
  logic rd_active_nxt, rd_active_q;
  logic rd_in_row_nxt, rd_in_row_q;
  logic [ROW4_W-1:0] rd_tr_nxt, rd_tr_q;
  logic [ROW4_W-1:0] rd_tc_nxt, rd_tc_q;
  logic rd_buf_nxt, rd_buf_q;
  logic [1:0] busy_nxt, busy_q;
  logic [1:0] full_nxt, full_q;
  logic [1:0][ROW4_W-1:0] buf_tr_nxt, buf_tr_q;

  // extractor and packer
  logic ex_buf_nxt, ex_buf_q;
  logic [1:0] ex_rr_nxt, ex_rr_q;
  logic [COL_W-1:0] ex_col_nxt, ex_col_q;
  logic ex_end_nxt, ex_end_q;
  logic [PACK_W-1:0] pk_cnt_nxt, pk_cnt_q;
  logic [BITS_W-1:0] word_pos_nxt, word_pos_q;
  logic [1:0] beat_words_nxt, beat_words_q;
  logic [CRC_W-1:0] crc_nxt, crc_q;
  logic hd_sbe_nxt, hd_sbe_q;
  logic hd_dbe_nxt, hd_dbe_q;

  // data path
  logic [2*TILE_LLRS-1:0] pk_data_nxt, pk_data_q;
  logic [AXO_W-1:0] beat_nxt, beat_q;
  logic    [            1:0][TILE_DIM-1:0][MAX_CW_DIM-1:0] line_q;
  logic    [            1:0]                               land_valid_q;
  logic    [            1:0]                               land_buf_q;
  logic    [            1:0][  ROW4_W-1:0]                 land_tc_q;
  logic    [            1:0]                               land_row_end_q;
  logic    [            1:0]                               land_last_q;

  eg_rec_t                                                 rec_data_q;
  eg_id_t                                                  id_q;
  logic                                                    unused_rec_data;

  geom_t                                                   job_geom;
  geom_t                                                   job_sized;
  logic    [     ROW4_W-1:0]                               tr_first;
  logic    [     ROW4_W-1:0]                               tr_last;
  logic    [     ROW4_W-1:0]                               tc_first;
  logic    [     ROW4_W-1:0]                               tc_last;

  logic                                                    take_job;
  logic                                                    take_done;
  logic                                                    rd_issue;
  logic                                                    rd_row_end;
  logic                                                    ex_go;
  logic                                                    ex_row_ok;
  logic                                                    ex_row_end;
  logic                                                    ex_buf_end;
  logic    [  TILE_LLRS-1:0]                               chunk;
  logic    [     PACK_W-1:0]                               chunk_n;
  logic                                                    chunk_valid;
  logic    [2*TILE_LLRS-1:0]                               merged;
  logic    [       PACK_W:0]                               merged_cnt;
  logic                                                    word_pop;
  logic                                                    chunk_v_q;
  logic    [  TILE_LLRS-1:0]                               chunk_q;
  logic    [     PACK_W-1:0]                               chunk_n_q;
  logic                                                    word_v_q;
  logic    [  TILE_LLRS-1:0]                               word_q;
  logic    [      CRC_W-1:0]                               crc_word;
  logic    [      CRC_W-1:0]                               crc_bit;
  logic                                                    crc_ok;
  logic                                                    job_drop;
  logic                                                    keep;

  // job geometry: info rows and columns short..K-1

  always_comb begin
    code_entry_t entry;
    entry               = i_job.code_entry;
    job_geom            = '0;
    job_geom.k          = entry.long_code ? COL_W'(57) : COL_W'(26);
    job_geom.short_rows = entry.short_rows;
    job_geom.short_cols = entry.short_cols;
  end

  // sizes follow one cycle later, while the decoder result is awaited
  always_comb begin
    logic [ COL_W-1:0] rows;
    logic [ COL_W-1:0] cols;
    logic [BITS_W-1:0] bits;
    rows = geom_q.k - geom_q.short_rows;
    cols = geom_q.k - geom_q.short_cols;
    bits = '0;
    for (int b = 0; b < COL_W; b++) begin
      if (cols[b]) bits = bits + (BITS_W'(rows) << b);
    end
    job_sized               = geom_q;
    job_sized.payload_bits  = bits - BITS_W'(CRC_W);
    job_sized.payload_bytes = BYTES_W'((job_sized.payload_bits + BITS_W'(7)) >> 3);
    job_sized.beats         = BEATS_W'((job_sized.payload_bits + BITS_W'(63)) >> 6);
  end

  assign tr_first     = ROW4_W'(geom_q.short_rows >> 2);
  assign tc_first     = ROW4_W'(geom_q.short_cols >> 2);
  assign tr_last      = ROW4_W'((geom_q.k - COL_W'(1)) >> 2);
  assign tc_last      = tr_last;

  // job, decoder result and record

  assign take_job     = i_run && (state_q == F_IDLE) && i_job.valid;
  assign take_done    = i_run && (state_q == F_DONE) && i_done.valid;

  assign o_job_ready  = take_job;
  assign o_idle       = i_run && (state_q == F_IDLE);
  assign o_done_ready = take_done;

  assign crc_ok       = (crc_q == CRC_RESIDUE);

  // a burst dropped after it was handed to decoding, or decoded with the fixed
  // settings after a broken settings row, is read out and rewound
  assign job_drop     = (job_status_q == ST_DROPPED) || done_ctrl_q;
  assign keep         = crc_ok && !job_drop;

  always_comb begin
    state_nxt     = state_q;
    geom_nxt      = geom_q;
    done_sbe_nxt  = done_sbe_q;
    done_dbe_nxt  = done_dbe_q;
    done_ctrl_nxt = done_ctrl_q;
    iter_nxt      = iter_q;
    o_commit      = 1'b0;
    o_rewind      = 1'b0;

    case (state_q)
      F_IDLE: begin
        if (take_job) begin
          geom_nxt      = job_geom;
          done_sbe_nxt  = 1'b0;
          done_dbe_nxt  = 1'b0;
          done_ctrl_nxt = 1'b0;
          iter_nxt      = '0;
          state_nxt     = i_job.payload ? F_DONE : F_RECORD;
        end
      end
      F_DONE: begin
        geom_nxt = job_sized;
        if (take_done) begin
          done_sbe_nxt  = i_done.sbe;
          done_dbe_nxt  = i_done.dbe;
          done_ctrl_nxt = i_done.ctrl;
          iter_nxt      = i_done.iterations;
          state_nxt     = F_SPACE;
        end
      end
      F_SPACE: begin
        if (i_free >= {1'b0, geom_q.beats}) state_nxt = F_READ;
      end
      F_READ: begin
        if (ex_end_q && !chunk_v_q && !word_v_q) state_nxt = F_TAIL;
      end
      F_TAIL: begin
        if (pk_cnt_q == '0) state_nxt = F_CHECK;
      end
      F_CHECK: begin
        o_commit  = keep;
        o_rewind  = !keep;
        state_nxt = F_RECORD;
      end
      F_RECORD: begin
        if (i_rec_ready) state_nxt = F_IDLE;
      end
      default: state_nxt = F_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (take_job) begin
      rec_data_q     <= '0;
      rec_data_q.job <= i_job;
      rec_data_q.dbe <= i_job.dbe;
    end
    if (state_q == F_CHECK) begin
      rec_data_q.crc_ok     <= keep;
      rec_data_q.iterations <= job_drop ? '0 : iter_q;
      rec_data_q.job.sbe    <= rec_data_q.job.sbe || done_sbe_q || hd_sbe_q;
      rec_data_q.dbe        <= rec_data_q.job.dbe || done_dbe_q || hd_dbe_q;
      if (done_ctrl_q && (job_status_q != ST_DROPPED)) begin
        rec_data_q.job.timing_offset <= '0;
        rec_data_q.job.freq_offset   <= '0;
        rec_data_q.job.esn0          <= '0;
      end
    end
  end

  // The record waits for the decoder and then for the back half, so the fields
  // that steer the payload or name the burst are triplicated. The rest is
  // header data.
  always_comb begin
    steer_nxt      = steer_q;
    job_status_nxt = job_status_q;
    if (take_job) begin
      steer_nxt.status        = i_job.status;
      steer_nxt.cause         = i_job.cause;
      steer_nxt.payload_bytes = '0;
      steer_nxt.beats         = '0;
      job_status_nxt          = i_job.status;
    end
    if (state_q == F_CHECK) begin
      steer_nxt.status        = job_drop ? ST_DROPPED : crc_ok ? ST_DECODED : ST_CRC_FAIL;
      steer_nxt.payload_bytes = keep ? geom_q.payload_bytes : '0;
      steer_nxt.beats         = keep ? geom_q.beats : '0;
      if (done_ctrl_q && (job_status_q != ST_DROPPED)) steer_nxt.cause = CAUSE_CTRL_MEM;
    end
  end

  tnd_tmr_reg #(
      .WIDTH($bits(eg_steer_t) + $bits(burst_status_e))
  ) u_rec_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({steer_nxt, job_status_nxt}),
      .o_q    ({steer_q, job_status_q}),
      .o_err  (tmr_err[6])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(eg_id_t))
  ) u_id_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (take_job),
      .i_d    (job_id(i_job)),
      .o_q    (id_q),
      .o_err  (tmr_err[7])
  );

  always_comb begin
    o_rec            = rec_with_steer(rec_data_q, steer_q);
    o_rec.job        = job_with_id(o_rec.job, id_q);
    o_rec.job.status = job_status_q;
  end

  assign unused_rec_data = ^{rec_steer(rec_data_q), rec_data_q.job.status, job_id(rec_data_q.job)};
  assign o_rec_valid = (state_q == F_RECORD);

  // reader: one tile row into a free line buffer, tiles back to back

  assign rd_issue    = rd_active_q && (rd_in_row_q || !busy_q[rd_buf_q]);
  assign rd_row_end  = rd_issue && (rd_tc_q == tc_last);

  always_comb begin
    rd_active_nxt = rd_active_q;
    rd_in_row_nxt = rd_in_row_q;
    rd_tr_nxt     = rd_tr_q;
    rd_tc_nxt     = rd_tc_q;
    rd_buf_nxt    = rd_buf_q;
    busy_nxt      = busy_q;
    full_nxt      = full_q;
    buf_tr_nxt    = buf_tr_q;

    if ((state_q == F_SPACE) && (i_free >= {1'b0, geom_q.beats})) begin
      rd_active_nxt = 1'b1;
      rd_in_row_nxt = 1'b0;
      rd_tr_nxt     = tr_first;
      rd_tc_nxt     = tc_first;
      rd_buf_nxt    = 1'b0;
    end

    if (rd_issue) begin
      if (!rd_in_row_q) begin
        busy_nxt[rd_buf_q]   = 1'b1;
        buf_tr_nxt[rd_buf_q] = rd_tr_q;
      end
      rd_in_row_nxt = !rd_row_end;
      rd_tc_nxt     = rd_row_end ? tc_first : rd_tc_q + ROW4_W'(1);
      if (rd_row_end) begin
        rd_buf_nxt = !rd_buf_q;
        rd_tr_nxt  = rd_tr_q + ROW4_W'(1);
        if (rd_tr_q == tr_last) rd_active_nxt = 1'b0;
      end
    end

    if (land_valid_q[1] && land_row_end_q[1]) full_nxt[land_buf_q[1]] = 1'b1;

    if (ex_buf_end) begin
      busy_nxt[ex_buf_q] = 1'b0;
      full_nxt[ex_buf_q] = 1'b0;
    end
  end

  assign o_hd_rd_en   = rd_issue;
  assign o_hd_rd_addr = {rd_tr_q, rd_tc_q};

  // landing, two cycles after the read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      land_valid_q <= '0;
    end else begin
      land_valid_q <= {land_valid_q[0], rd_issue};
    end
    land_buf_q     <= {land_buf_q[0], rd_buf_q};
    land_tc_q      <= {land_tc_q[0], rd_tc_q};
    land_row_end_q <= {land_row_end_q[0], rd_row_end};
    land_last_q    <= {land_last_q[0], rd_row_end && (rd_tr_q == tr_last)};

    if (land_valid_q[1]) begin
      for (int r = 0; r < TILE_DIM; r++) begin
        for (int c = 0; c < TILE_DIM; c++) begin
          line_q[land_buf_q[1]][r][{land_tc_q[1], 2'(c)}] <= i_hd_rd_data[r*TILE_DIM+c];
        end
      end
    end
  end

  assign o_hd_release = land_valid_q[1] && land_last_q[1];

  // extractor: info bits of each row in chunks of up to 16

  always_comb begin
    logic [      COL_W:0] row;
    logic [TILE_LLRS-1:0] bits;
    logic [      COL_W:0] left;

    ex_go       = (state_q == F_READ) && full_q[ex_buf_q] && !ex_end_q;
    row         = {1'b0, buf_tr_q[ex_buf_q], ex_rr_q};
    ex_row_ok   = (row >= {1'b0, geom_q.short_rows}) && (row < {1'b0, geom_q.k});
    left        = {1'b0, geom_q.k} - {1'b0, ex_col_q};
    bits        = TILE_LLRS'(line_q[ex_buf_q][ex_rr_q] >> ex_col_q);

    chunk_valid = ex_go && ex_row_ok;
    chunk_n     = (left > (COL_W + 1)'(TILE_LLRS)) ? PACK_W'(TILE_LLRS) : PACK_W'(left);
    chunk       = bits & TILE_LLRS'((32'h1 << chunk_n) - 32'h1);

    ex_row_end  = ex_go && (!ex_row_ok || (left <= (COL_W + 1)'(TILE_LLRS)));
    ex_buf_end  = ex_row_end && (ex_rr_q == 2'd3);

    ex_buf_nxt  = ex_buf_q;
    ex_rr_nxt   = ex_rr_q;
    ex_col_nxt  = ex_col_q;
    ex_end_nxt  = ex_end_q;

    if ((state_q == F_SPACE) && (i_free >= {1'b0, geom_q.beats})) begin
      ex_buf_nxt = 1'b0;
      ex_rr_nxt  = '0;
      ex_col_nxt = geom_q.short_cols;
      ex_end_nxt = 1'b0;
    end else if (ex_go) begin
      if (ex_row_end) begin
        ex_rr_nxt  = ex_rr_q + 2'd1;
        ex_col_nxt = geom_q.short_cols;
        if (ex_buf_end) begin
          ex_buf_nxt = !ex_buf_q;
          if (buf_tr_q[ex_buf_q] == tr_last) ex_end_nxt = 1'b1;
        end
      end else begin
        ex_col_nxt = ex_col_q + COL_W'(TILE_LLRS);
      end
    end
  end

  // chunk, packer and word stages are registered apart to keep the crc off the extractor path
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chunk_v_q <= 1'b0;
      word_v_q  <= 1'b0;
    end else begin
      chunk_v_q <= chunk_valid;
      word_v_q  <= word_pop;
    end
    chunk_q   <= chunk;
    chunk_n_q <= chunk_n;
    word_q    <= merged[TILE_LLRS-1:0];
  end

  // packer
  assign merged     = pk_data_q | ((2 * TILE_LLRS)'(chunk_v_q ? chunk_q : '0) << pk_cnt_q);
  assign merged_cnt = {1'b0, pk_cnt_q} + (chunk_v_q ? {1'b0, chunk_n_q} : '0);
  assign word_pop   = (state_q == F_READ) && (merged_cnt >= (PACK_W + 1)'(TILE_LLRS));

  always_comb begin
    pk_data_nxt = pk_data_q;
    pk_cnt_nxt  = pk_cnt_q;
    if ((state_q == F_SPACE) && (i_free >= {1'b0, geom_q.beats})) begin
      pk_data_nxt = '0;
      pk_cnt_nxt  = '0;
    end else if (state_q == F_READ) begin
      if (word_pop) begin
        pk_data_nxt = merged >> TILE_LLRS;
        pk_cnt_nxt  = PACK_W'(merged_cnt - (PACK_W + 1)'(TILE_LLRS));
      end else begin
        pk_data_nxt = merged;
        pk_cnt_nxt  = PACK_W'(merged_cnt);
      end
    end else if ((state_q == F_TAIL) && (pk_cnt_q != '0)) begin
      pk_data_nxt = pk_data_q >> 1;
      pk_cnt_nxt  = pk_cnt_q - PACK_W'(1);
    end
  end

  // crc and payload beats
  tnd_crc32 #(
      .DATA_W(TILE_LLRS)
  ) u_crc_word (
      .i_crc (crc_q),
      .i_data(word_q),
      .o_crc (crc_word)
  );

  tnd_crc32 #(
      .DATA_W(1)
  ) u_crc_bit (
      .i_crc (crc_q),
      .i_data(pk_data_q[0]),
      .o_crc (crc_bit)
  );

  always_comb begin
    logic [TILE_LLRS-1:0] kept;
    logic [     BITS_W:0] word_end;

    word_pos_nxt   = word_pos_q;
    beat_words_nxt = beat_words_q;
    beat_nxt       = beat_q;
    crc_nxt        = crc_q;
    o_wr_valid     = 1'b0;
    o_wr_data      = beat_q;

    kept           = word_q;
    for (int b = 0; b < TILE_LLRS; b++) begin
      if ((word_pos_q + BITS_W'(b)) >= geom_q.payload_bits) kept[b] = 1'b0;
    end
    word_end = {1'b0, word_pos_q} + (BITS_W + 1)'(TILE_LLRS);

    if ((state_q == F_SPACE) && (i_free >= {1'b0, geom_q.beats})) begin
      word_pos_nxt   = '0;
      beat_words_nxt = '0;
      beat_nxt       = '0;
      crc_nxt        = '1;
    end else if ((state_q == F_READ) && word_v_q) begin
      crc_nxt      = crc_word;
      word_pos_nxt = word_pos_q + BITS_W'(TILE_LLRS);
      if (word_pos_q < geom_q.payload_bits) begin
        beat_nxt[beat_words_q*TILE_LLRS+:TILE_LLRS] = kept;
        beat_words_nxt = beat_words_q + 2'd1;
        if ((beat_words_q == 2'd3) || (word_end >= {1'b0, geom_q.payload_bits})) begin
          o_wr_valid     = 1'b1;
          o_wr_data      = beat_nxt;
          beat_nxt       = '0;
          beat_words_nxt = '0;
        end
      end
    end else if ((state_q == F_TAIL) && (pk_cnt_q != '0)) begin
      crc_nxt = crc_bit;
    end
  end

  always_ff @(posedge i_clk) begin
    pk_data_q <= pk_data_nxt;
    beat_q    <= beat_nxt;
  end

  always_comb begin
    hd_sbe_nxt = hd_sbe_q;
    hd_dbe_nxt = hd_dbe_q;
    if ((state_q == F_SPACE) && (i_free >= {1'b0, geom_q.beats})) begin
      hd_sbe_nxt = 1'b0;
      hd_dbe_nxt = 1'b0;
    end else if (land_valid_q[1]) begin
      hd_sbe_nxt = hd_sbe_q || i_hd_rd_sbe;
      hd_dbe_nxt = hd_dbe_q || i_hd_rd_dbe;
    end
  end

  // state

  tnd_tmr_reg #(
      .WIDTH(3)
  ) u_state_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (state_nxt),
      .o_q    (state_raw),
      .o_err  (tmr_err[0])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(geom_t) + 3 + ITER_W)
  ) u_job_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({geom_nxt, done_sbe_nxt, done_dbe_nxt, done_ctrl_nxt, iter_nxt}),
      .o_q    ({geom_q, done_sbe_q, done_dbe_q, done_ctrl_q, iter_q}),
      .o_err  (tmr_err[1])
  );

  tnd_tmr_reg #(
      .WIDTH(3 + 2 * ROW4_W + 4 + 2 * ROW4_W)
  ) u_reader_q (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_we(1'b1),
      .i_d({
        rd_active_nxt,
        rd_in_row_nxt,
        rd_buf_nxt,
        rd_tr_nxt,
        rd_tc_nxt,
        busy_nxt,
        full_nxt,
        buf_tr_nxt
      }),
      .o_q({rd_active_q, rd_in_row_q, rd_buf_q, rd_tr_q, rd_tc_q, busy_q, full_q, buf_tr_q}),
      .o_err(tmr_err[2])
  );

  tnd_tmr_reg #(
      .WIDTH(1 + 2 + COL_W + 1)
  ) u_extract_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({ex_buf_nxt, ex_rr_nxt, ex_col_nxt, ex_end_nxt}),
      .o_q    ({ex_buf_q, ex_rr_q, ex_col_q, ex_end_q}),
      .o_err  (tmr_err[3])
  );

  tnd_tmr_reg #(
      .WIDTH(PACK_W + BITS_W + 2)
  ) u_pack_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({pk_cnt_nxt, word_pos_nxt, beat_words_nxt}),
      .o_q    ({pk_cnt_q, word_pos_q, beat_words_q}),
      .o_err  (tmr_err[4])
  );

  tnd_tmr_reg #(
      .WIDTH(CRC_W + 2)
  ) u_crc_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({crc_nxt, hd_sbe_nxt, hd_dbe_nxt}),
      .o_q    ({crc_q, hd_sbe_q, hd_dbe_q}),
      .o_err  (tmr_err[5])
  );

  assign state_q = front_state_e'(state_raw);


  logic unused_done;
  assign unused_done = ^i_done.job;
  assign o_tmr_err   = |tmr_err;

`ifndef SYNTHESIS
  // decisions are read only between the decoder's done and the release
  a_read_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hd_rd_en |-> state_q == F_READ);
  // a tile row is read on consecutive cycles once started
  a_row_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hd_rd_en && (rd_tc_q != tc_last) |=> o_hd_rd_en);
  a_pack_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) merged_cnt < 6'd32);
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid |-> i_free != '0);
  a_buffer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    land_valid_q[1] |-> busy_q[land_buf_q[1]] && !full_q[land_buf_q[1]]);
`endif

endmodule
