module tnd_ctrl_tables
  import tnd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // table window requests
    input  logic                    i_req,
    input  logic                    i_req_write,
    input  logic [  APB_ADDR_W-1:0] i_req_addr,
    input  logic [  APB_DATA_W-1:0] i_req_wdata,
    input  logic [APB_DATA_W/8-1:0] i_req_strb,
    output logic                    o_done,
    output logic [  APB_DATA_W-1:0] o_rdata,
    output logic                    o_err,

    input  logic i_units_ready,
    input  logic i_commit_pending,
    input  logic i_commit,
    input  logic i_bank,
    output logic o_init_done,

    // tables held here
    output code_entry_t  [   N_CODES-1:0]               o_code_table,
    output logic         [     N_UWS-1:0][2*UW_LEN-1:0] o_uw_table,
    input  logic                                        i_ccfg_re,
    input  logic         [ CARRIER_W-1:0]               i_ccfg_raddr,
    output carrier_cfg_t                                o_ccfg_rdata,
    output logic                                        o_ccfg_dbe,
    output logic         [N_CARRIERS-1:0]               o_ccfg_enable,
    output logic         [N_CARRIERS-1:0]               o_ccfg_lost,

    // tables held by the units
    output tbus_req_t o_tbus,
    input  tbus_rsp_t i_det_tbus,
    input  tbus_rsp_t i_tr_tbus,

    // scrub visit of a carrier configuration word, bank in address bit 5
    input  scrub_req_t i_scrub,
    output logic       o_scrub_done,
    output logic       o_scrub_sbe,
    output logic       o_scrub_dbe,

    output logic o_tmr_err,
    output logic [1:0] o_sbe,
    output logic [1:0] o_dbe
);

  localparam int TIMEOUT = 32;
  localparam int CCFG_CW = secded_check_w(CCFG_W);
  localparam int CCFG_ROW = CCFG_W + CCFG_CW;
  localparam logic [CCFG_CW-1:0] CCFG_MARK = CCFG_CW'(secded_mark(CCFG_W));
  localparam int UW_HALF_W = UW_LEN;
  localparam int CODE_W_E = $bits(code_entry_t);
  localparam int BIAS_ENTRIES = 1 << (KSEL_W + NOTCH_BIN_W - 1);

  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,
    ST_BUS   = 3'd1,
    ST_CCFG  = 3'd2,
    ST_CCFG2 = 3'd3,
    ST_DONE  = 3'd4
  } state_e;

  state_e state_nxt, state_r;
  logic [2:0] state_q;

  assign state_r = state_e'(state_q);
  logic [           2:0] table_sel;
  logic [           7:0] entry;
  logic                  hi_word;
  logic                  shadow_table;
  logic                  unit_table;
  logic                  in_range;
  logic [TBL_DATA_W-1:0] wdata64;
  logic [31:0] hold_wr_nxt, hold_wr_r;
  logic [31:0] hold_rd_nxt, hold_rd_r;
  logic [5:0] timer_nxt, timer_r;
  logic rsp_err_nxt, rsp_err_r;
  logic [31:0] rsp_data_nxt, rsp_data_r;
  tbus_req_t tbus_nxt, tbus_r;
  tbus_rsp_t bus_rsp;
  logic [5:0] init_count_nxt, init_count_r;
  logic        init_done;
  logic [14:0] tmr_err;

  assign table_sel = i_req_addr[13:11];
  assign entry     = i_req_addr[10:3];
  assign hi_word   = i_req_addr[2];
  assign wdata64   = {hold_wr_r, i_req_wdata};
  assign init_done = init_count_r[5];

  always_comb begin
    shadow_table = 1'b0;
    unit_table   = 1'b0;
    in_range     = 1'b0;
    case (table_sel)
      3'(TBL_PLAN): begin
        shadow_table = 1'b1;
        unit_table   = 1'b1;
        in_range     = 1'b1;
      end
      3'(TBL_PLAN_INDEX): begin
        shadow_table = 1'b1;
        unit_table   = 1'b1;
        in_range     = entry < 8'(N_CARRIERS);
      end
      3'(TBL_CODE): begin
        shadow_table = 1'b1;
        in_range     = entry < 8'(N_CODES);
      end
      3'(TBL_UW): begin
        shadow_table = 1'b1;
        in_range     = entry < 8'(2 * N_UWS);
      end
      3'(TBL_BIAS): begin
        unit_table = 1'b1;
        in_range   = entry < 8'(BIAS_ENTRIES);
      end
      3'(TBL_CCFG): begin
        shadow_table = 1'b1;
        in_range     = entry < 8'(N_CARRIERS);
      end
      default: in_range = 1'b0;
    endcase
  end

  assign bus_rsp = (tbus_r.table_id == TBL_BIAS) ? i_tr_tbus : i_det_tbus;

  // the window decode uses address bits 13:2 only, bits 15:14 are decoded above
  logic unused_addr;
  assign unused_addr = ^{i_req_addr[APB_ADDR_W-1:14], i_req_addr[1:0]};

  // local shadow and active tables
  code_entry_t [N_CODES-1:0] code_shadow_r, code_shadow_nxt;
  code_entry_t [N_CODES-1:0] code_active_r;
  logic [2*N_UWS-1:0][UW_HALF_W-1:0] uw_shadow_r, uw_shadow_nxt;
  logic [2*N_UWS-1:0][UW_HALF_W-1:0] uw_active_r;
  logic                              local_write;

  assign local_write = i_req && i_req_write && !hi_word && (i_req_strb == 4'hF) && in_range
                     && i_units_ready && init_done && !i_commit_pending;

  always_comb begin
    code_shadow_nxt = code_shadow_r;
    uw_shadow_nxt   = uw_shadow_r;
    if (local_write && (table_sel == 3'(TBL_CODE)))
      code_shadow_nxt[entry[2:0]] = wdata64[CODE_W_E-1:0];
    if (local_write && (table_sel == 3'(TBL_UW))) uw_shadow_nxt[entry[2:0]] = wdata64;
  end

  tnd_tmr_reg #(
      .WIDTH(N_CODES * CODE_W_E)
  ) u_code_shadow_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (code_shadow_nxt),
      .o_q    (code_shadow_r),
      .o_err  (tmr_err[0])
  );

  tnd_tmr_reg #(
      .WIDTH(N_CODES * CODE_W_E)
  ) u_code_active_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_commit),
      .i_d    (code_shadow_r),
      .o_q    (code_active_r),
      .o_err  (tmr_err[1])
  );

  tnd_tmr_reg #(
      .WIDTH(2 * N_UWS * UW_HALF_W)
  ) u_uw_shadow_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (uw_shadow_nxt),
      .o_q    (uw_shadow_r),
      .o_err  (tmr_err[2])
  );

  tnd_tmr_reg #(
      .WIDTH(2 * N_UWS * UW_HALF_W)
  ) u_uw_active_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_commit),
      .i_d    (uw_shadow_r),
      .o_q    (uw_active_r),
      .o_err  (tmr_err[3])
  );

  assign o_code_table = code_active_r;
  assign o_uw_table   = uw_active_r;

  // carrier configuration, one macro per bank
  logic [          1:0]                ccfg_re;
  logic [          1:0][CARRIER_W-1:0] ccfg_raddr;
  logic [          1:0][ CCFG_ROW-1:0] ccfg_rdata;
  logic [          1:0]                ccfg_we;
  logic [CARRIER_W-1:0]                ccfg_waddr;
  logic [ CCFG_ROW-1:0]                ccfg_wdata;
  logic [  CCFG_CW-1:0]                ccfg_wcheck;
  logic                                ccfg_apb_re;
  logic                                read_bank_r;
  logic [ CCFG_ROW-1:0]                ccfg_fe_row;
  logic [ CCFG_ROW-1:0]                ccfg_apb_row_r;
  logic [   CCFG_W-1:0]                ccfg_fe_data;
  logic [   CCFG_W-1:0]                ccfg_apb_data;
  logic fe_sbe, fe_dbe, fe_read_r;
  logic [CARRIER_W-1:0] fe_addr_r;
  logic                 fe_new_sbe;
  logic                 fe_new_dbe;
  logic                 fix_match;
  logic                 fix_take;
  logic fix_zero_nxt, fix_zero_r;
  logic [ CCFG_W-1:0] fix_data_r;
  logic [CCFG_CW-1:0] fix_check;
  logic               fix_write;
  logic               fix_replaced;
  logic fix_pending_nxt, fix_pending_r;
  logic fix_wrote_nxt, fix_wrote_r;
  logic fix_bank_nxt, fix_bank_r;
  logic [CARRIER_W-1:0] fix_entry_nxt, fix_entry_r;
  logic apb_sbe, apb_dbe;
  logic unused_apb_sbe;
  logic fe_marked, apb_marked, scrub_marked;
  logic fe_bad_sbe, fe_bad_dbe, apb_bad_dbe;
  logic ccfg_write;

  // scrub visit: read, check, write back
  typedef enum logic [1:0] {
    SC_IDLE  = 2'd0,
    SC_CHECK = 2'd1,
    SC_FIX   = 2'd2
  } scrub_state_e;

  scrub_state_e scrub_state_nxt, scrub_state_r;
  logic [1:0] scrub_state_q;
  logic scrub_cancel_nxt, scrub_cancel_r;
  logic scrub_shared_nxt, scrub_shared_r;
  logic [          1:0] scrub_share;
  logic                 scrub_bank;
  logic [CARRIER_W-1:0] scrub_entry;
  logic [          1:0] scrub_re;
  logic                 scrub_free;
  logic [ CCFG_ROW-1:0] scrub_row;
  logic [   CCFG_W-1:0] scrub_data;
  logic scrub_sbe, scrub_dbe;
  logic [CCFG_ROW-1:0] scrub_fix_row_r;
  logic                scrub_fix_r;
  logic                scrub_mark_r;
  logic [ CCFG_CW-1:0] scrub_fix_check;
  logic                scrub_write;

  assign scrub_state_r = scrub_state_e'(scrub_state_q);

  assign ccfg_write = local_write && (table_sel == 3'(TBL_CCFG));
  assign ccfg_apb_re = (state_r == ST_CCFG);

  tnd_secded_enc #(
      .DATA_W(CCFG_W)
  ) u_ccfg_enc (
      .i_data (wdata64[CCFG_W-1:0]),
      .o_check(ccfg_wcheck)
  );

  // both banks are cleared to valid zero words after reset
  assign ccfg_waddr = !init_done ? init_count_r[CARRIER_W-1:0]
                    : scrub_write ? scrub_entry
                    : fix_write ? fix_entry_r : entry[CARRIER_W-1:0];
  assign ccfg_wdata = !init_done ? '0
                    : scrub_write ? scrub_fix_row_r
                    : fix_write ? (fix_zero_r ? '0 : {fix_check, fix_data_r})
                    : {ccfg_wcheck, wdata64[CCFG_W-1:0]};

  for (genvar b = 0; b < 2; b++) begin : g_ccfg
    logic unit_re;
    assign unit_re = (i_bank == 1'(b)) ? i_ccfg_re : ccfg_apb_re;
    assign scrub_re[b]   = (scrub_state_r == SC_IDLE) && i_scrub.valid && init_done
                         && (scrub_bank == 1'(b)) && !unit_re;
    assign scrub_share[b] = (scrub_state_r == SC_IDLE) && i_scrub.valid && init_done
                          && (scrub_bank == 1'(b)) && (i_bank == 1'(b)) && i_ccfg_re
                          && (i_ccfg_raddr == scrub_entry);
    assign ccfg_re[b] = unit_re || scrub_re[b];
    assign ccfg_raddr[b] = !unit_re ? scrub_entry
                         : (i_bank == 1'(b)) ? i_ccfg_raddr : entry[CARRIER_W-1:0];
    assign ccfg_we[b]    = !init_done || (ccfg_write && (i_bank != 1'(b)))
                         || (scrub_write && (scrub_bank == 1'(b)))
                         || (fix_write && (fix_bank_r == 1'(b)));

    tnd_rf2p #(
        .DEPTH(N_CARRIERS),
        .WIDTH(CCFG_ROW),
        .MACRO("fakeregfile_32x46")
    ) u_ccfg_ram (
        .i_clk  (i_clk),
        .i_re   (ccfg_re[b]),
        .i_raddr(ccfg_raddr[b]),
        .o_rdata(ccfg_rdata[b]),
        .i_we   (ccfg_we[b]),
        .i_waddr(ccfg_waddr),
        .i_wdata(ccfg_wdata)
    );
  end

  // enable bit of every word as written, per bank; side visits read the active bank's bits
  // because the read port belongs to the beat in their cycle. A word is lost from a front-end
  // read that finds it broken, or from its scrub mark, until it is written again.
  logic [1:0][N_CARRIERS-1:0] enable_nxt;
  logic [1:0][N_CARRIERS-1:0] enable_r;
  logic [1:0][N_CARRIERS-1:0] lost_nxt;
  logic [1:0][N_CARRIERS-1:0] lost_r;
  logic                       mark_write;

  assign mark_write = scrub_write && scrub_mark_r;

  always_comb begin
    enable_nxt = enable_r;
    lost_nxt   = lost_r;
    if (fe_read_r && fe_bad_dbe) lost_nxt[read_bank_r][fe_addr_r] = 1'b1;
    for (int b = 0; b < 2; b++) begin
      if (ccfg_we[b]) begin
        enable_nxt[b][ccfg_waddr] = init_done && ccfg_wdata[0] && !mark_write;
        lost_nxt[b][ccfg_waddr]   = init_done && mark_write;
      end
    end
  end

  tnd_tmr_reg #(
      .WIDTH(4 * N_CARRIERS)
  ) u_enable_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({enable_nxt, lost_nxt}),
      .o_q    ({enable_r, lost_r}),
      .o_err  (tmr_err[14])
  );

  assign o_ccfg_enable = enable_r[i_bank];
  assign o_ccfg_lost   = lost_r[i_bank];

  always_ff @(posedge i_clk) begin
    read_bank_r <= i_bank;
    fe_read_r   <= i_ccfg_re && init_done;
    fe_addr_r   <= i_ccfg_raddr;
    if (state_r == ST_CCFG2) ccfg_apb_row_r <= ccfg_rdata[!read_bank_r];
  end

  assign ccfg_fe_row = ccfg_rdata[read_bank_r];

  tnd_secded_dec #(
      .DATA_W(CCFG_W)
  ) u_ccfg_fe_dec (
      .i_data (ccfg_fe_row[CCFG_W-1:0]),
      .i_check(ccfg_fe_row[CCFG_ROW-1:CCFG_W]),
      .o_data (ccfg_fe_data),
      .o_sbe  (fe_sbe),
      .o_dbe  (fe_dbe)
  );

  tnd_secded_mark #(
      .DATA_W(CCFG_W)
  ) u_ccfg_fe_mark (
      .i_data  (ccfg_fe_row[CCFG_W-1:0]),
      .i_check (ccfg_fe_row[CCFG_ROW-1:CCFG_W]),
      .o_marked(fe_marked)
  );

  tnd_secded_dec #(
      .DATA_W(CCFG_W)
  ) u_ccfg_apb_dec (
      .i_data (ccfg_apb_row_r[CCFG_W-1:0]),
      .i_check(ccfg_apb_row_r[CCFG_ROW-1:CCFG_W]),
      .o_data (ccfg_apb_data),
      .o_sbe  (apb_sbe),
      .o_dbe  (apb_dbe)
  );

  tnd_secded_mark #(
      .DATA_W(CCFG_W)
  ) u_ccfg_apb_mark (
      .i_data  (ccfg_apb_row_r[CCFG_W-1:0]),
      .i_check (ccfg_apb_row_r[CCFG_ROW-1:CCFG_W]),
      .o_marked(apb_marked)
  );

  // a table bus read reports a double error on its response and counts nothing
  assign apb_bad_dbe = apb_dbe || apb_marked;
  assign unused_apb_sbe = apb_sbe;

  assign o_ccfg_rdata = carrier_cfg_t'(ccfg_fe_data);
  // a word the scrubber marked is broken as after a double error, which the visit counted
  assign fe_bad_sbe = fe_sbe && !fe_marked;
  assign fe_bad_dbe = fe_dbe || fe_marked;
  assign o_ccfg_dbe = fe_read_r && fe_bad_dbe;

  // an active word read with an error is written back, corrected or, after a double-bit
  // error, as a zero word that disables the carrier, so the error is counted once; reads
  // of the word before the write-back has landed are not counted again
  assign fix_match  = (fix_pending_r || fix_wrote_r) && (fix_bank_r == read_bank_r) && (fix_entry_r == fe_addr_r);
  assign fe_new_sbe = fe_read_r && fe_bad_sbe && !fix_match;
  assign fe_new_dbe = fe_read_r && fe_bad_dbe && !fix_match;
  assign fix_take = (fe_new_sbe || fe_new_dbe) && !fix_pending_r;
  assign fix_write = fix_pending_r && init_done && !ccfg_write && !scrub_write;

  // the rewrite names its own bank, so a bank switch neither delays nor cancels it; a
  // software write of the same word replaces the broken word and cancels it
  assign fix_replaced = ccfg_write && (fix_bank_r != i_bank) && (fix_entry_r == entry[CARRIER_W-1:0]);

  always_comb begin
    fix_pending_nxt = fix_pending_r && !fix_write && !fix_replaced;
    fix_wrote_nxt   = fix_write;
    fix_bank_nxt    = fix_bank_r;
    fix_entry_nxt   = fix_entry_r;
    fix_zero_nxt    = fix_zero_r;
    if (fix_take) begin
      fix_pending_nxt = 1'b1;
      fix_bank_nxt    = read_bank_r;
      fix_entry_nxt   = fe_addr_r;
      fix_zero_nxt    = fe_bad_dbe;
    end
  end

  tnd_tmr_reg #(
      .WIDTH(4 + CARRIER_W)
  ) u_fix_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({fix_pending_nxt, fix_wrote_nxt, fix_zero_nxt, fix_bank_nxt, fix_entry_nxt}),
      .o_q    ({fix_pending_r, fix_wrote_r, fix_zero_r, fix_bank_r, fix_entry_r}),
      .o_err  (tmr_err[12])
  );

  // corrected word of a single-bit error, encoded again as it is written
  always_ff @(posedge i_clk) begin
    if (fix_take) fix_data_r <= ccfg_fe_data;
  end

  tnd_secded_enc #(
      .DATA_W(CCFG_W)
  ) u_ccfg_fix_enc (
      .i_data (fix_data_r),
      .o_check(fix_check)
  );

  // scrub check of the word read in the cycle before
  assign scrub_bank  = i_scrub.addr[CARRIER_W];
  assign scrub_entry = i_scrub.addr[CARRIER_W-1:0];
  assign scrub_row   = ccfg_rdata[scrub_bank];
  // the active bank is read by the front end in most cycles, so a visit
  // also takes the result of a front-end read of its word, which that read
  // has already counted
  assign scrub_free  = |scrub_re || |scrub_share;

  tnd_secded_dec #(
      .DATA_W(CCFG_W)
  ) u_ccfg_scrub_dec (
      .i_data (scrub_row[CCFG_W-1:0]),
      .i_check(scrub_row[CCFG_ROW-1:CCFG_W]),
      .o_data (scrub_data),
      .o_sbe  (scrub_sbe),
      .o_dbe  (scrub_dbe)
  );

  tnd_secded_mark #(
      .DATA_W(CCFG_W)
  ) u_ccfg_scrub_mark (
      .i_data  (scrub_row[CCFG_W-1:0]),
      .i_check (scrub_row[CCFG_ROW-1:CCFG_W]),
      .o_marked(scrub_marked)
  );

  tnd_secded_enc #(
      .DATA_W(CCFG_W)
  ) u_ccfg_scrub_enc (
      .i_data (scrub_data),
      .o_check(scrub_fix_check)
  );

  always_ff @(posedge i_clk) begin
    if (scrub_state_r == SC_CHECK) begin
      scrub_fix_row_r <= {scrub_fix_check ^ (scrub_dbe ? CCFG_MARK : '0), scrub_data};
      scrub_fix_r     <= (scrub_sbe || scrub_dbe) && !scrub_marked && !scrub_shared_r;
      scrub_mark_r    <= scrub_dbe;
    end
  end

  // any table write or bank switch after the scrub read cancels the
  // write-back, because the word read may no longer be the one stored
  assign scrub_shared_nxt = (scrub_state_r == SC_IDLE) ? !(|scrub_re) : scrub_shared_r;

  always_comb begin
    scrub_state_nxt  = scrub_state_r;
    scrub_cancel_nxt = scrub_cancel_r;
    case (scrub_state_r)
      SC_IDLE: begin
        scrub_cancel_nxt = 1'b0;
        if (scrub_free) scrub_state_nxt = SC_CHECK;
      end
      SC_CHECK: begin
        scrub_cancel_nxt = ccfg_write || i_commit || fix_write;
        scrub_state_nxt  = SC_FIX;
      end
      default: scrub_state_nxt = SC_IDLE;
    endcase
  end

  assign scrub_write  = (scrub_state_r == SC_FIX) && scrub_fix_r && !scrub_cancel_r
                      && !ccfg_write && !i_commit;
  assign o_scrub_done = (scrub_state_r == SC_FIX);

  tnd_tmr_reg #(
      .WIDTH(4)
  ) u_scrub_state_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({scrub_shared_nxt, scrub_cancel_nxt, scrub_state_nxt}),
      .o_q    ({scrub_shared_r, scrub_cancel_r, scrub_state_q}),
      .o_err  (tmr_err[13])
  );

  // a word found while another write-back is held counts at the later read that takes it
  assign o_sbe = 2'(fe_new_sbe && !fix_pending_r);
  assign o_dbe = 2'(fe_new_dbe && !fe_marked && !fix_pending_r);
  // a visit counts what it writes back, so a cancelled write-back leaves the error to the
  // next read
  assign o_scrub_sbe = scrub_write && !scrub_mark_r;
  assign o_scrub_dbe = scrub_write && scrub_mark_r;

  // request sequencing
  always_comb begin
    state_nxt      = state_r;
    hold_wr_nxt    = hold_wr_r;
    hold_rd_nxt    = hold_rd_r;
    timer_nxt      = timer_r;
    rsp_err_nxt    = rsp_err_r;
    rsp_data_nxt   = rsp_data_r;
    tbus_nxt       = tbus_r;
    tbus_nxt.valid = 1'b0;
    o_done         = 1'b0;
    o_err          = 1'b0;
    o_rdata        = '0;

    case (state_r)
      ST_IDLE: begin
        if (i_req) begin
          if (!i_units_ready || !init_done || !in_range) begin
            o_done = 1'b1;
            o_err  = 1'b1;
          end else if (hi_word) begin
            o_done = 1'b1;
            if (i_req_write) begin
              if (i_req_strb == 4'hF) hold_wr_nxt = i_req_wdata;
              else o_err = 1'b1;
            end else begin
              o_rdata = hold_rd_r;
            end
          end else if (i_req_write && ((i_req_strb != 4'hF) || (shadow_table && i_commit_pending))) begin
            o_done = 1'b1;
            o_err  = 1'b1;
          end else if (unit_table) begin
            tbus_nxt.valid    = 1'b1;
            tbus_nxt.write    = i_req_write;
            tbus_nxt.table_id = table_e'({1'b0, table_sel});
            tbus_nxt.addr     = TBL_ADDR_W'(entry);
            tbus_nxt.wdata    = wdata64;
            timer_nxt         = '0;
            state_nxt         = ST_BUS;
          end else if (table_sel == 3'(TBL_CCFG) && !i_req_write) begin
            state_nxt = ST_CCFG;
          end else begin
            o_done = 1'b1;
            if (i_req_write) begin
              hold_wr_nxt = '0;
            end else if (table_sel == 3'(TBL_CODE)) begin
              o_rdata     = 32'(code_shadow_r[entry[2:0]]);
              hold_rd_nxt = '0;
            end else begin
              o_rdata     = uw_shadow_r[entry[2:0]][31:0];
              hold_rd_nxt = uw_shadow_r[entry[2:0]][63:32];
            end
          end
        end
      end
      ST_BUS: begin
        timer_nxt = timer_r + 1'b1;
        if (bus_rsp.ack) begin
          rsp_err_nxt  = bus_rsp.err;
          rsp_data_nxt = bus_rsp.rdata[31:0];
          // a refused write keeps the held word for its retry
          if (tbus_r.write && !bus_rsp.err) hold_wr_nxt = '0;
          if (!tbus_r.write) hold_rd_nxt = bus_rsp.err ? '0 : bus_rsp.rdata[63:32];
          state_nxt = ST_DONE;
        end else if (int'(timer_r) == TIMEOUT - 1) begin
          rsp_err_nxt  = 1'b1;
          rsp_data_nxt = '0;
          state_nxt    = ST_DONE;
        end
      end
      ST_CCFG: state_nxt = ST_CCFG2;
      ST_CCFG2: begin
        rsp_err_nxt = 1'b0;
        state_nxt   = ST_DONE;
      end
      ST_DONE: begin
        o_done = 1'b1;
        if (table_sel == 3'(TBL_CCFG)) begin
          o_err       = apb_bad_dbe;
          o_rdata     = apb_bad_dbe ? '0 : ccfg_apb_data[31:0];
          hold_rd_nxt = apb_bad_dbe ? '0 : 32'(ccfg_apb_data[CCFG_W-1:32]);
        end else begin
          o_err   = rsp_err_r;
          o_rdata = rsp_err_r ? '0 : rsp_data_r;
        end
        state_nxt = ST_IDLE;
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  tnd_tmr_reg #(
      .WIDTH(3),
      .RESET_VALUE(ST_IDLE)
  ) u_state_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (state_nxt),
      .o_q    (state_q),
      .o_err  (tmr_err[4])
  );

  tnd_tmr_reg #(
      .WIDTH(32)
  ) u_hold_wr_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (hold_wr_nxt),
      .o_q    (hold_wr_r),
      .o_err  (tmr_err[5])
  );

  tnd_tmr_reg #(
      .WIDTH(32)
  ) u_hold_rd_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (hold_rd_nxt),
      .o_q    (hold_rd_r),
      .o_err  (tmr_err[6])
  );

  tnd_tmr_reg #(
      .WIDTH(6)
  ) u_timer_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (timer_nxt),
      .o_q    (timer_r),
      .o_err  (tmr_err[7])
  );

  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_rsp_err_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (rsp_err_nxt),
      .o_q    (rsp_err_r),
      .o_err  (tmr_err[8])
  );

  tnd_tmr_reg #(
      .WIDTH(32)
  ) u_rsp_data_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (rsp_data_nxt),
      .o_q    (rsp_data_r),
      .o_err  (tmr_err[9])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(tbus_req_t))
  ) u_tbus_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (tbus_nxt),
      .o_q    (tbus_r),
      .o_err  (tmr_err[10])
  );

  // ram clear after reset
  assign init_count_nxt = init_done ? init_count_r : init_count_r + 1'b1;

  tnd_tmr_reg #(
      .WIDTH(6)
  ) u_init_count_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (init_count_nxt),
      .o_q    (init_count_r),
      .o_err  (tmr_err[11])
  );

  assign o_tbus      = tbus_r;
  assign o_init_done = init_done;
  assign o_tmr_err   = |tmr_err;

`ifndef SYNTHESIS
  a_one_bus_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tbus_r.valid |=> !tbus_r.valid);
  a_no_shadow_write_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) local_write |-> !i_commit_pending);
  a_scrub_write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       !(scrub_write && (ccfg_write || !init_done)));
  a_bus_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       (state_r == ST_BUS) |-> int'(timer_r) < TIMEOUT);
`endif

endmodule
