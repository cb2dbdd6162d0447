module tnd_plan_store
  import tnd_pkg::*;
#(
    parameter int CARRIERS = N_CARRIERS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_plan_bank,

    // pipeline read, corrected entry one cycle later
    input  logic                         i_rd_en,
    input  logic                         i_rd_bank,
    input  logic        [PLAN_IDX_W-1:0] i_rd_addr,
    output plan_entry_t                  o_rd_entry,
    output logic                         o_rd_sbe,
    output logic                         o_rd_dbe,
    output logic                         o_rd_marked,

    // per-carrier index, combinational
    input  logic                        i_idx_bank,
    input  logic        [CARRIER_W-1:0] i_idx_carrier,
    output plan_index_t                 o_idx,
    input  logic                        i_sweep_idx_bank,
    input  logic        [CARRIER_W-1:0] i_sweep_idx_carrier,
    output plan_index_t                 o_sweep_idx,
    input  logic                        i_eg_idx_bank,
    input  logic        [CARRIER_W-1:0] i_eg_idx_carrier,
    output plan_index_t                 o_eg_idx,

    // writes refused to a bank the sweep reads, and to a bank held for dropped headers
    input logic       i_hold,
    input logic       i_hold_bank,
    input logic [1:0] i_drop_hold,

    // egress read for a dropped header, held until the grant. The grant comes a cycle after
    // the read and the corrected entry a cycle after the grant
    input  logic                         i_eg_rd_req,
    input  logic                         i_eg_rd_bank,
    input  logic        [PLAN_IDX_W-1:0] i_eg_rd_addr,
    output logic                         o_eg_rd_gnt,
    output logic                         o_eg_rd_valid,
    output plan_entry_t                  o_eg_rd_entry,
    output logic                         o_eg_rd_dbe,

    // table bus
    input  tbus_req_t i_tbus,
    output tbus_rsp_t o_tbus_rsp,

    // scrub visit of one entry, bank 0 then bank 1
    input  scrub_req_t i_scrub,
    output logic       o_scrub_done,
    output prot_evt_t  o_scrub_evt,

    output prot_evt_t o_prot,
    output logic      o_init_done
);

  localparam int CHECK_W = secded_check_w(PLAN_ENTRY_W);
  localparam int ROW_W = PLAN_ENTRY_W + CHECK_W;
  localparam int INDEX_W = $bits(plan_index_t);
  localparam logic [CHECK_W-1:0] MARK = CHECK_W'(secded_mark(PLAN_ENTRY_W));
  localparam int N_INDEX = 2 * CARRIERS;
  // the pipeline reads the active bank on most sample visits, so a scrub visit gives up
  // rather than hold the scrubber's walk
  localparam int SCRUB_WAIT = 64;

  typedef enum logic [2:0] {
    TB_IDLE,
    TB_ACCESS,
    TB_READ,
    TB_RESP
  } tb_state_e;

  typedef struct packed {
    logic                    write;
    logic                    plan;
    logic                    bank;
    logic                    err;
    logic [PLAN_IDX_W-1:0]   addr;
    logic [PLAN_ENTRY_W-1:0] wdata;
  } tb_req_t;

  tb_state_e state_nxt, state_r;
  plan_index_t idx_q[2][CARRIERS];
  logic [1:0][CARRIERS-1:0] idx_we;
  logic [2:0] state_q;
  tb_req_t req_nxt, req_r;
  tbus_rsp_t rsp_nxt, rsp_r;
  logic        [             7:0] tmr_err;
  logic        [     N_INDEX-1:0] idx_err;
  plan_index_t                    idx_wdata;

  logic        [             1:0] ram_en;
  logic        [             1:0] ram_we;
  logic        [  PLAN_IDX_W-1:0] ram_addr        [2];
  logic        [       ROW_W-1:0] ram_rdata       [2];
  logic        [       ROW_W-1:0] wr_row;
  logic        [     CHECK_W-1:0] wr_check;
  logic                           rd_bank_r;
  logic                           scrub_rd_bank_r;
  logic                           rd_en_r;
  logic        [       ROW_W-1:0] pipe_row;
  logic        [       ROW_W-1:0] tb_row;
  logic        [PLAN_ENTRY_W-1:0] tb_entry;
  logic                           tb_sbe;
  logic                           tb_dbe;
  logic                           tb_marked;
  logic        [PLAN_ENTRY_W-1:0] pipe_entry;
  logic                           pipe_sbe;
  logic                           pipe_dbe;
  logic                           pipe_marked;
  logic                           tb_access;
  logic                           tb_hit;
  logic                           drop_held;
  logic        [             1:0] eg_sel;
  logic                           eg_rd;
  logic                           eg_rd_r;
  logic                           eg_rd_bank_r;
  logic                           eg_valid_r;
  logic        [       ROW_W-1:0] eg_row_r;
  logic                           eg_sbe;
  logic                           eg_dbe;
  logic                           eg_marked;
  logic                           tb_plan;

  logic        [  PLAN_IDX_W-1:0] clear_addr_r;
  logic                           clear_done_r;
  logic        [PLAN_ENTRY_W-1:0] enc_data;

  logic        [    PLAN_IDX_W:0] scrub_word;
  logic                           scrub_bank;
  logic        [             1:0] scrub_free;
  logic                           scrub_rd;
  logic                           scrub_wb;
  logic                           scrub_hit;
  logic        [PLAN_ENTRY_W-1:0] scrub_data;
  logic        [PLAN_ENTRY_W-1:0] scrub_fix;
  logic                           scrub_sbe;
  logic                           scrub_dbe;
  logic                           scrub_marked;
  logic                           scrub_mark;
  logic        [       ROW_W-1:0] scrub_row;

  // table bus request
  assign tb_plan = (i_tbus.table_id == TBL_PLAN);
  assign tb_hit = i_tbus.valid && (tb_plan || (i_tbus.table_id == TBL_PLAN_INDEX));

  // a hold raised after the request was taken still refuses the write
  assign drop_held = req_r.write && i_drop_hold[req_r.bank];

  // the pipeline owns a bank while it reads it
  assign tb_access = (state_r == TB_ACCESS) && clear_done_r && !(i_rd_en && (i_rd_bank == req_r.bank));

  always_comb begin
    state_nxt = state_r;
    req_nxt   = req_r;
    rsp_nxt   = '0;
    idx_we    = '0;
    idx_wdata = plan_index_t'(req_r.wdata[INDEX_W-1:0]);

    case (state_r)
      TB_IDLE: begin
        if (tb_hit) begin
          req_nxt.write = i_tbus.write;
          req_nxt.plan = tb_plan;
          req_nxt.bank = !i_plan_bank;
          req_nxt.addr = i_tbus.addr[PLAN_IDX_W-1:0];
          req_nxt.wdata = i_tbus.wdata[PLAN_ENTRY_W-1:0];
          req_nxt.err   = (tb_plan ? (i_tbus.addr >= TBL_ADDR_W'(PLAN_DEPTH))
                                   : (i_tbus.addr >= TBL_ADDR_W'(CARRIERS)))
                        || (i_tbus.write && i_hold && (i_hold_bank == !i_plan_bank))
                        || (i_tbus.write && i_drop_hold[!i_plan_bank]);
          state_nxt = tb_plan ? TB_ACCESS : TB_RESP;
        end
      end
      TB_ACCESS: begin
        if (req_r.err) begin
          state_nxt = TB_RESP;
        end else if (drop_held) begin
          req_nxt.err = 1'b1;
          state_nxt   = TB_RESP;
        end else if (tb_access) begin
          state_nxt = req_r.write ? TB_RESP : TB_READ;
        end
      end
      TB_READ: begin
        req_nxt.wdata = tb_entry;
        req_nxt.err   = tb_dbe || tb_marked;
        state_nxt     = TB_RESP;
      end
      default: begin
        state_nxt   = TB_IDLE;
        rsp_nxt.ack = 1'b1;
        rsp_nxt.err = req_r.err || (drop_held && !req_r.plan);
        if (!req_r.err && !req_r.write) begin
          if (req_r.plan) begin
            rsp_nxt.rdata = TBL_DATA_W'(req_r.wdata);
          end else begin
            rsp_nxt.rdata = TBL_DATA_W'(idx_q[req_r.bank][req_r.addr[CARRIER_W-1:0]]);
          end
        end
        if (!req_r.err && !drop_held && req_r.write && !req_r.plan) begin
          idx_we[req_r.bank][req_r.addr[CARRIER_W-1:0]] = 1'b1;
        end
      end
    endcase
  end

  tnd_tmr_reg #(
      .WIDTH      ($bits(tb_state_e)),
      .RESET_VALUE(TB_IDLE)
  ) u_state_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (state_nxt),
      .o_q    (state_q),
      .o_err  (tmr_err[0])
  );

  assign state_r = tb_state_e'(state_q);

  tnd_tmr_reg #(
      .WIDTH($bits(tb_req_t))
  ) u_req_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (req_nxt),
      .o_q    (req_r),
      .o_err  (tmr_err[1])
  );

  tnd_tmr_reg #(
      .WIDTH($bits(tbus_rsp_t))
  ) u_rsp_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (rsp_nxt),
      .o_q    (rsp_r),
      .o_err  (tmr_err[2])
  );

  assign o_tbus_rsp = rsp_r;

  // plan index, bank-major
  for (genvar n = 0; n < N_INDEX; n++) begin : g_index
    tnd_tmr_reg #(
        .WIDTH(INDEX_W)
    ) u_index_r (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (idx_we[n/CARRIERS][n%CARRIERS]),
        .i_d    (idx_wdata),
        .o_q    (idx_q[n/CARRIERS][n%CARRIERS]),
        .o_err  (idx_err[n])
    );
  end

  assign o_idx       = idx_q[i_idx_bank][i_idx_carrier];
  assign o_sweep_idx = idx_q[i_sweep_idx_bank][i_sweep_idx_carrier];
  assign o_eg_idx    = idx_q[i_eg_idx_bank][i_eg_idx_carrier];
  assign tmr_err[3]  = |idx_err;

  // both banks are written with zero codewords after reset
  tnd_clear_walk #(
      .DEPTH(PLAN_DEPTH)
  ) u_clear (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_addr (clear_addr_r),
      .o_done (clear_done_r),
      .o_err  (tmr_err[4])
  );

  assign o_init_done = clear_done_r;

  // plan banks
  assign enc_data = scrub_wb ? scrub_data : req_r.wdata;

  tnd_secded_enc #(
      .DATA_W(PLAN_ENTRY_W)
  ) u_enc (
      .i_data (enc_data),
      .o_check(wr_check)
  );

  assign wr_row = !clear_done_r ? '0 : {wr_check ^ ((scrub_wb && scrub_mark) ? MARK : '0), enc_data};

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic pipe_sel;
    logic tb_sel;
    logic scrub_sel;
    assign pipe_sel = i_rd_en && (i_rd_bank == 1'(b));
    assign tb_sel = tb_access && !req_r.err && !drop_held && (req_r.bank == 1'(b));
    assign eg_sel[b] = clear_done_r && i_eg_rd_req && !eg_rd_r && (i_eg_rd_bank == 1'(b))
                       && !pipe_sel && !tb_sel;
    assign scrub_free[b] = clear_done_r && !pipe_sel && !tb_sel && !eg_sel[b];
    assign scrub_sel = (scrub_rd || scrub_wb) && (scrub_bank == 1'(b));
    assign ram_en[b] = pipe_sel || tb_sel || eg_sel[b] || scrub_sel || !clear_done_r;
    assign ram_we[b] = (tb_sel && req_r.write) || (scrub_sel && scrub_wb) || !clear_done_r;
    assign ram_addr[b]   = !clear_done_r ? clear_addr_r
                         : pipe_sel      ? i_rd_addr
                         : tb_sel        ? req_r.addr
                         : eg_sel[b]     ? i_eg_rd_addr
                         :                 scrub_word[PLAN_IDX_W-1:0];

    tnd_spram #(
        .DEPTH(PLAN_DEPTH),
        .WIDTH(ROW_W),
        .MACRO("fakeram_256x64")
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en[b]),
        .i_we   (ram_we[b]),
        .i_addr (ram_addr[b]),
        .i_wdata(wr_row),
        .o_rdata(ram_rdata[b])
    );
  end

  // the read strobe selects the entry the sequencer's stage records load, so it is voted
  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_rd_en_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (i_rd_en),
      .o_q    (rd_en_r),
      .o_err  (tmr_err[5])
  );

  always_ff @(posedge i_clk) begin
    if (i_rd_en) rd_bank_r <= i_rd_bank;
    if (scrub_rd) scrub_rd_bank_r <= scrub_bank;
  end

  // pipeline read correction
  assign pipe_row = ram_rdata[rd_bank_r];

  tnd_secded_dec #(
      .DATA_W(PLAN_ENTRY_W)
  ) u_pipe_dec (
      .i_data (pipe_row[PLAN_ENTRY_W-1:0]),
      .i_check(pipe_row[ROW_W-1:PLAN_ENTRY_W]),
      .o_data (pipe_entry),
      .o_sbe  (pipe_sbe),
      .o_dbe  (pipe_dbe)
  );

  // a cycle without a read gives the cleared entry, because the macro output and the bank
  // select are unknown until the first read
  assign o_rd_entry = rd_en_r ? pipe_entry : '0;

  tnd_secded_mark #(
      .DATA_W(PLAN_ENTRY_W)
  ) u_pipe_mark (
      .i_data  (pipe_row[PLAN_ENTRY_W-1:0]),
      .i_check (pipe_row[ROW_W-1:PLAN_ENTRY_W]),
      .o_marked(pipe_marked)
  );

  // a marked entry is broken like one with a double error, and it has been counted
  assign o_rd_sbe    = rd_en_r && pipe_sbe && !pipe_marked;
  assign o_rd_dbe    = rd_en_r && (pipe_dbe || pipe_marked);
  assign o_rd_marked = rd_en_r && pipe_marked;

  // egress read. The pipeline read decides it late in the cycle, so the grant and the
  // entry leave from registers
  assign eg_rd = |eg_sel;

  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_eg_rd_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (eg_rd),
      .o_q    (eg_rd_r),
      .o_err  (tmr_err[6])
  );

  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_eg_valid_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (eg_rd_r),
      .o_q    (eg_valid_r),
      .o_err  (tmr_err[7])
  );

  always_ff @(posedge i_clk) begin
    if (eg_rd) eg_rd_bank_r <= i_eg_rd_bank;
    if (eg_rd_r) eg_row_r <= ram_rdata[eg_rd_bank_r];
  end

  assign o_eg_rd_gnt = eg_rd_r;

  tnd_secded_dec #(
      .DATA_W(PLAN_ENTRY_W)
  ) u_eg_dec (
      .i_data (eg_row_r[PLAN_ENTRY_W-1:0]),
      .i_check(eg_row_r[ROW_W-1:PLAN_ENTRY_W]),
      .o_data (o_eg_rd_entry),
      .o_sbe  (eg_sbe),
      .o_dbe  (eg_dbe)
  );

  tnd_secded_mark #(
      .DATA_W(PLAN_ENTRY_W)
  ) u_eg_mark (
      .i_data  (eg_row_r[PLAN_ENTRY_W-1:0]),
      .i_check (eg_row_r[ROW_W-1:PLAN_ENTRY_W]),
      .o_marked(eg_marked)
  );

  // the entry's errors are counted by the sequencer's fetch and the scrubber
  assign o_eg_rd_valid = eg_valid_r;
  assign o_eg_rd_dbe = eg_dbe || eg_marked;

  // table bus read correction
  assign tb_row = ram_rdata[req_r.bank];

  tnd_secded_dec #(
      .DATA_W(PLAN_ENTRY_W)
  ) u_tb_dec (
      .i_data (tb_row[PLAN_ENTRY_W-1:0]),
      .i_check(tb_row[ROW_W-1:PLAN_ENTRY_W]),
      .o_data (tb_entry),
      .o_sbe  (tb_sbe),
      .o_dbe  (tb_dbe)
  );

  tnd_secded_mark #(
      .DATA_W(PLAN_ENTRY_W)
  ) u_tb_mark (
      .i_data  (tb_row[PLAN_ENTRY_W-1:0]),
      .i_check (tb_row[ROW_W-1:PLAN_ENTRY_W]),
      .o_marked(tb_marked)
  );

  // scrub visit; a table write to the entry after the scrub read cancels the write-back
  assign scrub_bank = scrub_word[PLAN_IDX_W];
  // the check takes the bank of its read from a register, so no path runs from i_scrub to
  // o_scrub_evt; the scrubber holds the address over the visit, so the value is the same
  assign scrub_row = ram_rdata[scrub_rd_bank_r];
  assign scrub_hit  = tb_access && !req_r.err && !drop_held && req_r.write && req_r.plan
                      && ({req_r.bank, req_r.addr} == scrub_word);

  tnd_secded_dec #(
      .DATA_W(PLAN_ENTRY_W)
  ) u_scrub_dec (
      .i_data (scrub_row[PLAN_ENTRY_W-1:0]),
      .i_check(scrub_row[ROW_W-1:PLAN_ENTRY_W]),
      .o_data (scrub_fix),
      .o_sbe  (scrub_sbe),
      .o_dbe  (scrub_dbe)
  );

  tnd_secded_mark #(
      .DATA_W(PLAN_ENTRY_W)
  ) u_scrub_mark (
      .i_data  (scrub_row[PLAN_ENTRY_W-1:0]),
      .i_check (scrub_row[ROW_W-1:PLAN_ENTRY_W]),
      .o_marked(scrub_marked)
  );

  tnd_scrub_visit_reg #(
      .DATA_W    (PLAN_ENTRY_W),
      .ADDR_W    (PLAN_IDX_W + 1),
      .CONTROL   (1'b1),
      .WAIT_LIMIT(SCRUB_WAIT)
  ) u_scrub (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_enable (clear_done_r),
      .i_req    (i_scrub),
      .i_skip   (1'b0),
      .o_done   (o_scrub_done),
      .o_addr   (scrub_word),
      .i_rd_free(scrub_free[scrub_bank]),
      .o_rd     (scrub_rd),
      .i_sbe    (scrub_sbe),
      .i_dbe    (scrub_dbe),
      .i_marked (scrub_marked),
      .i_fix    (scrub_fix),
      .i_wb_free(scrub_free[scrub_bank] && !tb_access),
      .o_wb     (scrub_wb),
      .o_wb_mark(scrub_mark),
      .o_wb_data(scrub_data),
      .i_hit    (scrub_hit),
      .o_evt    (o_scrub_evt)
  );

  assign o_prot.tmr_err = |tmr_err;
  // pipeline read errors are counted by the sequencer, which knows whether the entry is used,
  // and a table bus read reports a double error on its response only
  logic unused_tb_sbe;
  assign unused_tb_sbe = ^{tb_sbe, eg_sbe};
  assign o_prot.sbe    = 1'b0;
  assign o_prot.dbe    = 1'b0;
  assign o_prot.fatal  = 1'b0;

`ifndef SYNTHESIS
  a_ack_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_r.ack |=> !rsp_r.ack);
  a_tb_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                 (state_r == TB_ACCESS) |-> ##[0:15] (state_r != TB_ACCESS));
  a_no_read_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !clear_done_r |-> !i_rd_en);
  a_bank_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                 !(ram_en[0] && ram_we[0] && i_rd_en && !i_rd_bank));
`endif

endmodule
