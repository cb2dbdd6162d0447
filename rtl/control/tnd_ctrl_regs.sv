module tnd_ctrl_regs
  import tnd_pkg::*;
#(
    parameter int N_PROT = 10
) (
    input logic i_clk,
    input logic i_rst_n,

    // register requests, answered in the same cycle
    input  logic                    i_req,
    input  logic                    i_req_write,
    input  logic [  APB_ADDR_W-1:0] i_req_addr,
    input  logic [  APB_DATA_W-1:0] i_req_wdata,
    input  logic [APB_DATA_W/8-1:0] i_req_strb,
    output logic [  APB_DATA_W-1:0] o_rdata,
    output logic                    o_err,

    input  logic              i_sf_tick,
    input  logic [SLOT_W-1:0] i_slot_count,
    output logic              o_tick,
    output logic              o_commit,
    output logic              o_commit_pending,
    output logic [SLOT_W-1:0] o_slot,
    output logic              o_bank,
    output cfg_t              o_cfg,

    input  logic                                i_init_done,
    input  prot_evt_t [ N_PROT-1:0]             i_prot,
    input  logic                                i_ctrl_tmr_err,
    input  logic      [        1:0]             i_ctrl_sbe,
    input  logic      [        1:0]             i_ctrl_dbe,
    input  logic                                i_scrub_pass,
    input  fe_evt_t                             i_fe_evt,
    input  logic                                i_lost_header,
    input  hdr_evt_t                            i_hdr_evt,
    input  logic                                i_stale,
    input  logic      [N_WDOGS-1:0][WDOG_W-1:0] i_wdog_count,
    output logic                                o_irq
);

  localparam logic [31:0] ID_VALUE = 32'h544E_4401;

  // register word offsets
  localparam int A_ID = 'h000;
  localparam int A_STATUS = 'h004;
  localparam int A_COMMIT = 'h008;
  localparam int A_SHADOW = 'h010;
  localparam int A_IRQ_STATUS = 'h040;
  localparam int A_IRQ_ENABLE = 'h044;
  localparam int A_COUNTER = 'h080;
  localparam int A_CNT_CLEAR = 'h0FC;
  localparam int A_ACTIVE = 'h110;

  localparam int N_SHADOW = 8;
  localparam int N_CNT = 25;
  localparam int N_IRQ = 10;

  // writable bits of each shadowed register
  localparam logic [31:0] SHADOW_MASK[N_SHADOW] = '{
      32'h00FF_0173,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'h0FFF_FFFF,
      32'h3FFF_FFFF,
      32'h0003_FFFF,
      32'h3FFF_FFFF,
      32'h0003_FFFF
  };

  localparam logic [31:0] SHADOW_RESET[N_SHADOW] = '{
      32'h0000_0040,
      32'h0000_0000,
      32'h0000_0000,
      32'h0D3D_6D37,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000
  };

  // counter indices
  localparam int C_DECODED = 0;
  localparam int C_CRC_FAIL = 1;
  localparam int C_NOT_DETECTED = 2;
  localparam int C_DROPPED = 3;
  localparam int C_CAUSE = 4;
  localparam int C_SBE = 12;
  localparam int C_DBE = 13;
  localparam int C_TMR = 14;
  localparam int C_FATAL = 15;
  localparam int C_SPACING = 16;
  localparam int C_DISABLED = 17;
  localparam int C_LOST = 18;
  localparam int C_SCRUB_PASS = 19;
  localparam int C_STALLED = 20;
  localparam int C_STALE = 21;
  localparam int C_WDOG_PEAK = 22;

  // read sources, one select bit each
  localparam int R_ID = 0;
  localparam int R_STATUS = 1;
  localparam int R_COMMIT = 2;
  localparam int R_IRQ_STATUS = 3;
  localparam int R_IRQ_ENABLE = 4;
  localparam int R_SHADOW = 5;
  localparam int R_ACTIVE = R_SHADOW + N_SHADOW;
  localparam int R_COUNTER = R_ACTIVE + N_SHADOW;
  localparam int N_READ = R_COUNTER + N_CNT;

  logic [        11:0] offset;
  logic                in_page;
  logic                wr;
  logic [        31:0] byte_mask;
  logic [N_SHADOW-1:0] shadow_hit;
  logic [N_SHADOW-1:0] active_hit;
  logic [   N_CNT-1:0] counter_hit;
  logic [  N_READ-1:0] read_hit;
  logic [        31:0] read_word     [  N_READ];
  logic                read_bad;
  logic                read_only;
  logic [        31:0] shadow_r      [N_SHADOW];
  logic [        31:0] shadow_nxt    [N_SHADOW];
  logic [        31:0] active_r      [N_SHADOW];
  logic [        31:0] counter_r     [   N_CNT];
  logic [        31:0] counter_nxt   [   N_CNT];
  logic [         5:0] counter_inc   [   N_CNT];
  logic [   N_CNT-1:0] counter_clear;
  logic                tick_r;
  logic                commit;
  logic pending_nxt, pending_r;
  logic bank_nxt, bank_r;
  logic [SLOT_W-1:0] slot_r;
  logic [N_IRQ-1:0] irq_status_nxt, irq_status_r;
  logic [N_IRQ-1:0] irq_enable_nxt, irq_enable_r;
  logic [N_IRQ-1:0] irq_event;
  logic irq_nxt, irq_r;
  logic [                   3:0] sbe_count;
  logic [                   3:0] dbe_count;
  logic [                   3:0] tmr_count;
  logic [                   3:0] fatal_count;
  logic [2*N_SHADOW+N_CNT+8-1:0] tmr_err;

  // registers sit below 0x1000
  assign offset  = i_req_addr[11:0];
  assign in_page = (i_req_addr[APB_ADDR_W-1:12] == '0);
  assign wr      = i_req && i_req_write && in_page;

  for (genvar b = 0; b < 4; b++) begin : g_byte_mask
    assign byte_mask[8*b+:8] = {8{i_req_strb[b]}};
  end

  for (genvar r = 0; r < N_SHADOW; r++) begin : g_hit
    assign shadow_hit[r] = (offset == 12'(A_SHADOW + 4 * r));
    assign active_hit[r] = (offset == 12'(A_ACTIVE + 4 * r));
  end

  for (genvar c = 0; c < N_CNT; c++) begin : g_counter_hit
    assign counter_hit[c] = (offset == 12'(A_COUNTER + 4 * c));
  end

  // read select and errors
  always_comb begin
    read_hit               = '0;
    read_hit[R_ID]         = (offset == 12'(A_ID));
    read_hit[R_STATUS]     = (offset == 12'(A_STATUS));
    read_hit[R_COMMIT]     = (offset == 12'(A_COMMIT));
    read_hit[R_IRQ_STATUS] = (offset == 12'(A_IRQ_STATUS));
    read_hit[R_IRQ_ENABLE] = (offset == 12'(A_IRQ_ENABLE));
    for (int r = 0; r < N_SHADOW; r++) begin
      read_hit[R_SHADOW+r] = shadow_hit[r];
      read_hit[R_ACTIVE+r] = active_hit[r];
    end
    for (int c = 0; c < N_CNT; c++) begin
      read_hit[R_COUNTER+c] = counter_hit[c];
    end
    if (!in_page) read_hit = '0;
  end

  assign read_only = read_hit[R_ID] || read_hit[R_STATUS] || (|active_hit) || (|counter_hit);
  assign read_bad = !(|read_hit) && !(in_page && (offset == 12'(A_CNT_CLEAR)));

  // read data of the access cycle
  assign read_word[R_ID] = ID_VALUE;
  assign read_word[R_STATUS] = {29'd0, bank_r, pending_r, i_init_done};
  assign read_word[R_COMMIT] = {31'd0, pending_r};
  assign read_word[R_IRQ_STATUS] = 32'(irq_status_r);
  assign read_word[R_IRQ_ENABLE] = 32'(irq_enable_r);
  for (genvar r = 0; r < N_SHADOW; r++) begin : g_read_shadow
    assign read_word[R_SHADOW+r] = shadow_r[r];
    assign read_word[R_ACTIVE+r] = active_r[r];
  end
  for (genvar c = 0; c < N_CNT; c++) begin : g_read_counter
    assign read_word[R_COUNTER+c] = counter_r[c];
  end

  always_comb begin
    o_rdata = '0;
    for (int s = 0; s < N_READ; s++) begin
      o_rdata |= read_word[s] & {32{read_hit[s]}};
    end
  end

  assign o_err = read_bad || (i_req_write && read_only);

  // tick, commit and bank
  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_tick_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (i_sf_tick),
      .o_q    (tick_r),
      .o_err  (tmr_err[0])
  );

  assign commit = tick_r && pending_r;

  always_comb begin
    pending_nxt = pending_r;
    if (commit) begin
      pending_nxt = 1'b0;
    end else if (wr && (offset == 12'(A_COMMIT)) && i_req_strb[0] && i_req_wdata[0]) begin
      pending_nxt = 1'b1;
    end
    bank_nxt = commit ? !bank_r : bank_r;
  end

  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_pending_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (pending_nxt),
      .o_q    (pending_r),
      .o_err  (tmr_err[1])
  );

  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_bank_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (bank_nxt),
      .o_q    (bank_r),
      .o_err  (tmr_err[2])
  );

  // slot count of the superframe that began at the last tick
  tnd_tmr_reg #(
      .WIDTH(SLOT_W)
  ) u_slot_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_sf_tick),
      .i_d    (i_slot_count),
      .o_q    (slot_r),
      .o_err  (tmr_err[3])
  );

  // shadow and active configuration
  for (genvar r = 0; r < N_SHADOW; r++) begin : g_shadow
    assign shadow_nxt[r] = (wr && shadow_hit[r])
                         ? (shadow_r[r] & ~(byte_mask & SHADOW_MASK[r]))
                           | (i_req_wdata & byte_mask & SHADOW_MASK[r])
                         : shadow_r[r];

    tnd_tmr_reg #(
        .WIDTH      (32),
        .RESET_VALUE(SHADOW_RESET[r])
    ) u_shadow_r (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (1'b1),
        .i_d    (shadow_nxt[r]),
        .o_q    (shadow_r[r]),
        .o_err  (tmr_err[4+r])
    );

    tnd_tmr_reg #(
        .WIDTH      (32),
        .RESET_VALUE(SHADOW_RESET[r])
    ) u_active_r (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (commit),
        .i_d    (shadow_r[r]),
        .o_q    (active_r[r]),
        .o_err  (tmr_err[4+N_SHADOW+r])
    );
  end

  // interrupt status, write one to clear
  always_comb begin
    irq_event[0] = i_hdr_evt.valid && (i_hdr_evt.status == ST_DROPPED);
    irq_event[1] = i_hdr_evt.valid && (i_hdr_evt.status == ST_NOT_DETECTED);
    irq_event[2] = i_hdr_evt.valid && (i_hdr_evt.status == ST_CRC_FAIL);
    irq_event[3] = sbe_count != '0;
    irq_event[4] = dbe_count != '0;
    irq_event[5] = tmr_count != '0;
    irq_event[6] = fatal_count != '0;
    irq_event[7] = i_fe_evt.spacing;
    irq_event[8] = i_fe_evt.disabled;
    irq_event[9] = i_lost_header;
  end

  always_comb begin
    irq_status_nxt = irq_status_r;
    if (wr && (offset == 12'(A_IRQ_STATUS)) && i_req_strb[0])
      irq_status_nxt[7:0] &= ~i_req_wdata[7:0];
    if (wr && (offset == 12'(A_IRQ_STATUS)) && i_req_strb[1])
      irq_status_nxt[9:8] &= ~i_req_wdata[9:8];
    irq_status_nxt |= irq_event;
    irq_enable_nxt = irq_enable_r;
    if (wr && (offset == 12'(A_IRQ_ENABLE)) && i_req_strb[0])
      irq_enable_nxt[7:0] = i_req_wdata[7:0];
    if (wr && (offset == 12'(A_IRQ_ENABLE)) && i_req_strb[1])
      irq_enable_nxt[9:8] = i_req_wdata[9:8];
    irq_nxt = |(irq_status_r & irq_enable_r);
  end

  tnd_tmr_reg #(
      .WIDTH(N_IRQ)
  ) u_irq_status_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (irq_status_nxt),
      .o_q    (irq_status_r),
      .o_err  (tmr_err[4+2*N_SHADOW])
  );

  tnd_tmr_reg #(
      .WIDTH(N_IRQ)
  ) u_irq_enable_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (irq_enable_nxt),
      .o_q    (irq_enable_r),
      .o_err  (tmr_err[5+2*N_SHADOW])
  );

  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_irq_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (irq_nxt),
      .o_q    (irq_r),
      .o_err  (tmr_err[6+2*N_SHADOW])
  );

  // protection events of all units in one cycle
  always_comb begin
    sbe_count   = 4'(i_ctrl_sbe);
    dbe_count   = 4'(i_ctrl_dbe);
    tmr_count   = 4'(i_ctrl_tmr_err) + 4'(|tmr_err);
    fatal_count = 4'(i_ctrl_dbe);
    for (int u = 0; u < N_PROT; u++) begin
      sbe_count   = sbe_count + 4'(i_prot[u].sbe);
      dbe_count   = dbe_count + 4'(i_prot[u].dbe);
      tmr_count   = tmr_count + 4'(i_prot[u].tmr_err);
      fatal_count = fatal_count + 4'(i_prot[u].fatal);
    end
  end

  // counters, saturating
  always_comb begin
    for (int c = 0; c < N_CNT; c++) counter_inc[c] = '0;
    counter_inc[C_DECODED]      = 6'(i_hdr_evt.valid && (i_hdr_evt.status == ST_DECODED));
    counter_inc[C_CRC_FAIL]     = 6'(i_hdr_evt.valid && (i_hdr_evt.status == ST_CRC_FAIL));
    counter_inc[C_NOT_DETECTED] = 6'(i_hdr_evt.valid && (i_hdr_evt.status == ST_NOT_DETECTED));
    counter_inc[C_DROPPED]      = 6'(i_hdr_evt.valid && (i_hdr_evt.status == ST_DROPPED));
    for (int k = 1; k < N_CAUSES; k++) begin
      counter_inc[C_CAUSE+k-1] = 6'(i_hdr_evt.valid && (int'(i_hdr_evt.cause) == k));
    end
    counter_inc[C_SBE]        = 6'(sbe_count);
    counter_inc[C_DBE]        = 6'(dbe_count);
    counter_inc[C_TMR]        = 6'(tmr_count);
    counter_inc[C_FATAL]      = 6'(fatal_count);
    counter_inc[C_SPACING]    = 6'(i_fe_evt.spacing);
    counter_inc[C_DISABLED]   = 6'(i_fe_evt.disabled);
    counter_inc[C_LOST]       = 6'(i_lost_header);
    counter_inc[C_SCRUB_PASS] = 6'(i_scrub_pass);
    counter_inc[C_STALLED]    = 6'(i_hdr_evt.valid && (i_hdr_evt.cause == CAUSE_STALLED));
    counter_inc[C_STALE]      = 6'(i_stale);
  end

  for (genvar c = 0; c < N_CNT; c++) begin : g_counter
    logic [31:0] step;

    assign counter_clear[c] = wr && (offset == 12'(A_CNT_CLEAR))
                            && i_req_strb[c / 8] && i_req_wdata[c];

    // the watchdog registers keep the largest count seen
    if (c >= C_WDOG_PEAK) begin : g_peak
      logic [31:0] seen;
      assign seen = 32'(i_wdog_count[c-C_WDOG_PEAK]);
      assign step = (seen > counter_r[c]) ? seen : counter_r[c];
    end else begin : g_sum
      logic [32:0] sum;
      assign sum  = {1'b0, counter_r[c]} + 33'(counter_inc[c]);
      assign step = sum[32] ? '1 : sum[31:0];
    end

    assign counter_nxt[c] = counter_clear[c] ? '0 : step;

    tnd_tmr_reg #(
        .WIDTH(32)
    ) u_counter_r (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (1'b1),
        .i_d    (counter_nxt[c]),
        .o_q    (counter_r[c]),
        .o_err  (tmr_err[7+2*N_SHADOW+c])
    );
  end

  assign tmr_err[2*N_SHADOW+N_CNT+7] = 1'b0;

  // active configuration fields
  always_comb begin
    o_cfg                    = '0;
    o_cfg.run                = active_r[0][0];
    o_cfg.early_stop         = active_r[0][1];
    o_cfg.max_iter           = active_r[0][6:4];
    o_cfg.scrub_enable       = active_r[0][8];
    o_cfg.scrub_interval     = active_r[0][23:16];
    o_cfg.uw_threshold       = active_r[1][7:0];
    o_cfg.ring_ratio         = active_r[1][15:8];
    o_cfg.notch_conv_engage  = active_r[2][7:0];
    o_cfg.notch_conv_release = active_r[2][15:8];
    o_cfg.notch_pwr_engage   = active_r[2][19:16];
    o_cfg.notch_pwr_release  = active_r[2][23:20];
    o_cfg.notch_hold         = active_r[2][31:24];
    o_cfg.agc_shift          = active_r[3][3:0];
    o_cfg.tr_kp_shift        = active_r[3][7:4];
    o_cfg.tr_ki_shift        = active_r[3][11:8];
    o_cfg.cr_kp_shift        = active_r[3][15:12];
    o_cfg.cr_ki_shift        = active_r[3][19:16];
    o_cfg.tr_kp2_shift       = active_r[3][23:20];
    o_cfg.tr_ki2_shift       = active_r[3][27:24];
    o_cfg.alpha              = {active_r[5][17:0], active_r[4][29:0]};
    o_cfg.beta               = {active_r[7][17:0], active_r[6][29:0]};
  end

  assign o_tick           = tick_r;
  assign o_commit         = commit;
  assign o_commit_pending = pending_r;
  assign o_slot           = slot_r;
  assign o_bank           = bank_r;
  assign o_irq            = irq_r;

`ifndef SYNTHESIS
  logic [31:0] shadow_ctrl;
  logic [31:0] active_ctrl;
  assign shadow_ctrl = shadow_r[0];
  assign active_ctrl = active_r[0];

  a_commit_at_tick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      bank_r
  ) |-> $past(
      tick_r && pending_r
  ));
  a_active_at_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      commit
  ) |-> active_ctrl == $past(
      shadow_ctrl
  ));
`endif

endmodule
