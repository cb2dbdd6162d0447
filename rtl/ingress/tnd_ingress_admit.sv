module tnd_ingress_admit
  import tnd_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_enable,
    input logic       i_tick,
    input logic       i_init_done,
    input logic       i_scrub_enable,
    input logic [7:0] i_scrub_interval,

    input logic                 i_axis_tvalid,
    input logic [         31:0] i_axis_tdata,
    input logic [CARRIER_W-1:0] i_axis_tuser,

    output logic                         o_ccfg_re,
    output logic         [CARRIER_W-1:0] o_ccfg_raddr,
    input  carrier_cfg_t                 i_ccfg_rdata,
    input  logic                         i_ccfg_dbe,

    // entries of every stage, sample of stage 0
    output logic         [FE_ST_WRITE:1] o_valid,
    output fe_entry_t    [FE_ST_WRITE:1] o_entry,
    output logic signed  [     IN_W-1:0] o_s0_i,
    output logic signed  [     IN_W-1:0] o_s0_q,
    output carrier_cfg_t                 o_s1_ccfg,
    output logic                         o_s1_ccfg_dbe,

    output carrier_evt_t o_spacing,
    output fe_evt_t      o_fe_evt,
    output logic         o_tmr_err
);

  localparam int IDLE_W = 8;
  localparam int ST_LAST = FE_ST_WRITE;
  localparam int HISTORY = MIN_SPACING - 1;

  // the channelizer packs 12-bit i and q into 16-bit halves
  logic unused_tdata;
  assign unused_tdata = ^{i_axis_tdata[31:28], i_axis_tdata[15:12]};

  logic        [          4:0] tmr_err;

  // beats and scrub tokens

  logic                        beat_take;
  logic                        launch;
  logic        [CARRIER_W-1:0] scrub_ptr;
  logic        [   IDLE_W-1:0] idle_count;
  logic        [   IDLE_W-1:0] idle_count_nxt;
  logic                        sweep_go;
  logic                        sweep_busy;
  logic        [CARRIER_W-1:0] sweep_ptr;
  logic        [  CARRIER_W:0] sweep_left;

  // every carrier gets one token after each tick, so a carrier disabled by the switch
  // closes its capture without waiting for the scrub walk
  logic                        s0_valid_r;
  logic                        s0_token_r;
  logic        [CARRIER_W-1:0] s0_carrier_r;
  logic signed [     IN_W-1:0] s0_i_r;
  logic signed [     IN_W-1:0] s0_q_r;
  logic                        s0_enter;
  logic        [    ST_LAST:1] valid_r;
  fe_entry_t   [    ST_LAST:1] entry_r;

  always_comb begin
    sweep_busy = s0_enter && (s0_carrier_r == sweep_ptr);
    for (int s = 1; s < HISTORY; s++) begin
      if (valid_r[s] && (entry_r[s].carrier == sweep_ptr)) sweep_busy = 1'b1;
    end
  end

  assign beat_take = i_axis_tvalid && i_enable && i_init_done;
  assign sweep_go = !beat_take && i_enable && i_init_done && (sweep_left != '0) && !sweep_busy;
  assign launch    = !beat_take && !sweep_go && i_enable && i_init_done && i_scrub_enable
                  && (idle_count >= i_scrub_interval);

  tnd_tmr_reg #(
      .WIDTH(CARRIER_W)
  ) u_sweep_ptr_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_tick || sweep_go),
      .i_d    (i_tick ? '0 : sweep_ptr + CARRIER_W'(1)),
      .o_q    (sweep_ptr),
      .o_err  (tmr_err[0])
  );

  tnd_tmr_reg #(
      .WIDTH(CARRIER_W + 1)
  ) u_sweep_left_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_tick || sweep_go),
      .i_d    (i_tick ? (CARRIER_W + 1)'(N_CARRIERS) : sweep_left - 1'b1),
      .o_q    (sweep_left),
      .o_err  (tmr_err[1])
  );

  always_comb begin
    idle_count_nxt = idle_count;
    if (!i_enable || !i_scrub_enable || launch) begin
      idle_count_nxt = '0;
    end else if (!beat_take && idle_count != '1) begin
      idle_count_nxt = idle_count + IDLE_W'(1);
    end
  end

  tnd_tmr_reg #(
      .WIDTH(CARRIER_W)
  ) u_scrub_ptr_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (launch),
      .i_d    (scrub_ptr + CARRIER_W'(1)),
      .o_q    (scrub_ptr),
      .o_err  (tmr_err[2])
  );

  tnd_tmr_reg #(
      .WIDTH(IDLE_W)
  ) u_idle_count_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (idle_count_nxt),
      .o_q    (idle_count),
      .o_err  (tmr_err[3])
  );

  assign o_ccfg_re    = beat_take || sweep_go || launch;
  assign o_ccfg_raddr = beat_take ? i_axis_tuser : (sweep_go ? sweep_ptr : scrub_ptr);

  // stage 0: candidate meets its configuration and the history

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
    end else begin
      s0_valid_r <= beat_take || sweep_go || launch;
    end
  end

  always_ff @(posedge i_clk) begin
    s0_token_r   <= !beat_take;
    s0_carrier_r <= o_ccfg_raddr;
    s0_i_r       <= beat_take ? $signed(i_axis_tdata[IN_W-1:0]) : '0;
    s0_q_r       <= beat_take ? $signed(i_axis_tdata[16+IN_W-1:16]) : '0;
  end

  carrier_cfg_t                  s1_ccfg_r;
  logic                          s1_ccfg_dbe_r;

  logic                          busy_sample;
  logic                          busy_any;
  logic                          s0_sample;
  logic                          s0_lost;
  logic         [N_CARRIERS-1:0] lost_nxt;
  logic         [N_CARRIERS-1:0] lost_r;

  always_comb begin
    busy_sample = 1'b0;
    busy_any    = 1'b0;
    for (int s = 1; s <= HISTORY; s++) begin
      if (valid_r[s] && entry_r[s].carrier == s0_carrier_r) begin
        busy_any = 1'b1;
        if (!entry_r[s].token) busy_sample = 1'b1;
      end
    end
  end

  // a configuration read with a double-bit error turns the entry into a token with a
  // zero configuration, which closes the carrier's capture; a carrier whose token
  // cannot enter yet keeps the error for its next entry
  assign s0_lost   = s0_valid_r && (i_ccfg_dbe || lost_r[s0_carrier_r]);
  assign s0_sample = s0_valid_r && !s0_token_r && !s0_lost;
  assign s0_enter  = s0_sample ? (i_ccfg_rdata.enable && !busy_sample) : (s0_valid_r && !busy_any);

  always_comb begin
    lost_nxt = lost_r;
    if (s0_lost) lost_nxt[s0_carrier_r] = !s0_enter;
  end

  tnd_tmr_reg #(
      .WIDTH(N_CARRIERS)
  ) u_lost_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (lost_nxt),
      .o_q    (lost_r),
      .o_err  (tmr_err[4])
  );

  // entry delay line

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[ST_LAST-1:1], s0_enter};
    end
  end

  always_ff @(posedge i_clk) begin
    entry_r[1].valid   <= s0_enter;
    entry_r[1].token   <= s0_token_r || s0_lost;
    entry_r[1].carrier <= s0_carrier_r;
    entry_r[1].i       <= s0_i_r;
    entry_r[1].q       <= s0_q_r;
    s1_ccfg_r          <= s0_lost ? '0 : i_ccfg_rdata;
    s1_ccfg_dbe_r      <= s0_lost;
    for (int s = 2; s <= ST_LAST; s++) entry_r[s] <= entry_r[s-1];
  end

  assign o_valid       = valid_r;
  assign o_entry       = entry_r;
  assign o_s0_i        = s0_i_r;
  assign o_s0_q        = s0_q_r;
  assign o_s1_ccfg     = s1_ccfg_r;
  assign o_s1_ccfg_dbe = s1_ccfg_dbe_r;
  assign o_tmr_err     = |tmr_err;

  // events

  carrier_evt_t spacing_r;
  fe_evt_t      evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spacing_r <= '0;
      evt_r     <= '0;
    end else begin
      spacing_r.valid   <= s0_sample && i_ccfg_rdata.enable && busy_sample;
      spacing_r.carrier <= s0_carrier_r;
      evt_r.spacing     <= s0_sample && i_ccfg_rdata.enable && busy_sample;
      evt_r.disabled    <= s0_sample && !i_ccfg_rdata.enable;
    end
  end

  assign o_spacing = spacing_r;
  assign o_fe_evt  = evt_r;

`ifndef SYNTHESIS
  // nothing enters before initialization
  a_no_entry_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |-> i_init_done);

  for (genvar s = 2; s <= ST_LAST; s++) begin : g_history
    // two samples of a carrier are at least eight entries apart
    a_spacing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (valid_r[1] && !entry_r[1].token && valid_r[s] && !entry_r[s].token)
        |-> (entry_r[s].carrier != entry_r[1].carrier));

    // a token never follows any entry of its carrier within seven cycles
    a_token_gap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (valid_r[1] && entry_r[1].token && valid_r[s] && (s <= HISTORY + 1))
        |-> (entry_r[s].carrier != entry_r[1].carrier));

    a_valid_align :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[s] == $past(valid_r[s-1]));
  end

  // disabled carriers never enter as samples
  a_enabled_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (valid_r[1] && !entry_r[1].token) |-> s1_ccfg_r.enable);

  a_event_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(evt_r.spacing && evt_r.disabled));
`endif

endmodule
