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

    output logic                          o_ccfg_re,
    output logic         [ CARRIER_W-1:0] o_ccfg_raddr,
    input  carrier_cfg_t                  i_ccfg_rdata,
    input  logic                          i_ccfg_dbe,
    input  logic         [N_CARRIERS-1:0] i_ccfg_enable,
    input  logic         [N_CARRIERS-1:0] i_ccfg_lost,

    // side visits, one in flight at a time
    input  logic        i_side_ready,
    output side_visit_t o_side,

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

  typedef struct packed {
    logic                 valid;
    logic                 token;
    logic [CARRIER_W-1:0] carrier;
  } visit_t;

  // the carrier configuration without its reserved bits
  typedef struct packed {
    logic [GAIN_W-1:0]         agc_init_gain;
    logic [GAIN_W-1:0]         agc_target;
    logic [3:0]                mu_shift;
    logic [N_NOTCH*KSEL_W-1:0] notch_ksel;
    logic [N_NOTCH-1:0]        notch_enable;
    logic                      enable;
    logic                      ccfg_dbe;
  } setting_t;

  // the channelizer packs 12-bit i and q into 16-bit halves
  logic unused_tdata;
  assign unused_tdata = ^{i_axis_tdata[31:28], i_axis_tdata[15:12]};

  logic unused_rsvd;
  assign unused_rsvd = ^i_ccfg_rdata.rsvd;

  logic        [           6:0] tmr_err;

  // beats and scrub tokens

  logic                         beat_take;
  logic                         launch;
  logic        [ CARRIER_W-1:0] scrub_ptr;
  logic        [    IDLE_W-1:0] idle_count;
  logic        [    IDLE_W-1:0] idle_count_nxt;
  logic                         sweep_go;
  logic                         sweep_on;
  logic                         enabled_once;
  logic        [ CARRIER_W-1:0] sweep_carrier;
  logic        [N_CARRIERS-1:0] sweep_busy;
  logic        [N_CARRIERS-1:0] sweep_ready;
  logic        [N_CARRIERS-1:0] visit_due;
  logic        [N_CARRIERS-1:0] visit_due_nxt;
  logic        [N_CARRIERS-1:0] side_ready;
  logic        [ CARRIER_W-1:0] side_carrier;
  logic                         side_go;
  side_visit_t                  side_nxt;
  side_visit_t                  side_r;

  // every carrier is owed one visit after each tick, so a carrier disabled by the switch
  // or left silent closes its capture without waiting for the scrub walk
  logic                         s0_valid_r;
  logic                         s0_run_r;
  logic                         s0_token_r;
  logic                         s0_fresh_r;
  logic        [ CARRIER_W-1:0] s0_carrier_r;
  logic signed [      IN_W-1:0] s0_i_r;
  logic signed [      IN_W-1:0] s0_q_r;
  logic                         s0_enter;
  logic                         s0_convert;
  logic                         s0_token;
  visit_t      [     ST_LAST:1] visit_d;
  visit_t      [     ST_LAST:1] visit;
  logic        [     ST_LAST:1] visit_err;

  // carriers with an entry in stage 0 to 6; the stage-0 candidate counts whether it
  // enters or not, which keeps the configuration read data off the read address path
  always_comb begin
    sweep_busy = '0;
    if (s0_valid_r) sweep_busy[s0_carrier_r] = 1'b1;
    for (int s = 1; s < HISTORY; s++) begin
      if (visit[s].valid) sweep_busy[visit[s].carrier] = 1'b1;
    end
  end

  // lowest carrier owed a visit and free to take it

  assign sweep_ready = visit_due & ~sweep_busy;

  // a side visit skips the carrier of the beat it travels beside
  always_comb begin
    side_ready = sweep_ready;
    side_ready[i_axis_tuser] = 1'b0;
  end

  always_comb begin
    side_carrier = '0;
    for (int c = N_CARRIERS - 1; c >= 0; c--) begin
      if (side_ready[c]) side_carrier = CARRIER_W'(c);
    end
  end

  always_comb begin
    sweep_carrier = '0;
    for (int c = N_CARRIERS - 1; c >= 0; c--) begin
      if (sweep_ready[c]) sweep_carrier = CARRIER_W'(c);
    end
  end

  // visits go on while run is clear, so that a switch that clears it ends open captures;
  // units and tables stay ready once the front end has been enabled
  tnd_tmr_reg #(
      .WIDTH(1)
  ) u_enabled_once_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_enable),
      .i_d    (1'b1),
      .o_q    (enabled_once),
      .o_err  (tmr_err[5])
  );

  assign sweep_on = i_enable || enabled_once;
  assign beat_take = i_axis_tvalid && i_enable && i_init_done;
  assign sweep_go = !beat_take && sweep_on && i_init_done && (sweep_ready != '0);
  assign launch    = !beat_take && !sweep_go && i_enable && i_init_done && i_scrub_enable
                  && (idle_count >= i_scrub_interval);

  assign side_go = beat_take && i_side_ready && !side_r.valid && (side_ready != '0);

  // a debt clears at any entry of its carrier read after the tick cycle, and at a side visit
  always_comb begin
    visit_due_nxt = visit_due;
    if (s0_enter && s0_fresh_r) visit_due_nxt[s0_carrier_r] = 1'b0;
    if (side_go) visit_due_nxt[side_carrier] = 1'b0;
    if (i_tick) visit_due_nxt = '1;
  end

  // side lane, read in the cycle of the beat's configuration read
  always_comb begin
    side_nxt         = '0;
    side_nxt.valid   = side_go;
    side_nxt.carrier = side_carrier;
    side_nxt.enable  = i_ccfg_enable[side_carrier] && !i_ccfg_lost[side_carrier] && i_enable;
    side_nxt.lost    = i_ccfg_lost[side_carrier];
  end

  tnd_tmr_reg #(
      .WIDTH($bits(side_visit_t))
  ) u_side_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (side_nxt),
      .o_q    (side_r),
      .o_err  (tmr_err[6])
  );

  assign o_side = side_r;

  tnd_tmr_reg #(
      .WIDTH(N_CARRIERS)
  ) u_visit_due_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (visit_due_nxt),
      .o_q    (visit_due),
      .o_err  (tmr_err[0])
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
      .o_err  (tmr_err[1])
  );

  tnd_tmr_reg #(
      .WIDTH(IDLE_W)
  ) u_idle_count_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (idle_count_nxt),
      .o_q    (idle_count),
      .o_err  (tmr_err[2])
  );

  assign o_ccfg_re    = beat_take || sweep_go || launch;
  assign o_ccfg_raddr = beat_take ? i_axis_tuser : (sweep_go ? sweep_carrier : scrub_ptr);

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
    s0_run_r     <= i_enable;
    s0_fresh_r   <= !i_tick;
    s0_carrier_r <= o_ccfg_raddr;
    s0_i_r       <= beat_take ? $signed(i_axis_tdata[IN_W-1:0]) : '0;
    s0_q_r       <= beat_take ? $signed(i_axis_tdata[16+IN_W-1:16]) : '0;
  end

  logic                  busy_sample;
  logic                  busy_any;
  logic                  s0_sample;
  logic                  s0_lost;
  logic [N_CARRIERS-1:0] lost_nxt;
  logic [N_CARRIERS-1:0] lost_r;

  always_comb begin
    busy_sample = 1'b0;
    busy_any    = 1'b0;
    for (int s = 1; s <= HISTORY; s++) begin
      if (visit[s].valid && visit[s].carrier == s0_carrier_r) begin
        busy_any = 1'b1;
        if (!visit[s].token) busy_sample = 1'b1;
      end
    end
  end

  // a configuration read with a double-bit error turns the entry into a token with a
  // zero configuration, which closes the carrier's capture; a carrier whose token
  // cannot enter yet keeps the error for its next entry
  assign s0_lost = s0_valid_r && (i_ccfg_dbe || lost_r[s0_carrier_r]);
  assign s0_sample = s0_valid_r && !s0_token_r && !s0_lost;

  // a beat of a disabled carrier owed its visit becomes that visit
  assign s0_convert = s0_sample && !i_ccfg_rdata.enable && visit_due[s0_carrier_r] && s0_fresh_r
                    && !busy_any;

  always_comb begin
    if (s0_sample && i_ccfg_rdata.enable) s0_enter = !busy_sample;
    else if (s0_sample) s0_enter = s0_convert;
    else s0_enter = s0_valid_r && !busy_any;
  end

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
      .o_err  (tmr_err[3])
  );

  // entry delay line; valid, token and carrier steer the context accesses of every unit and
  // the stage-1 settings decide what an entry is, so they are voted, and the sample is data
  setting_t               s0_setting;
  setting_t               s1_setting;
  logic signed [IN_W-1:0] s1_i_r;
  logic signed [IN_W-1:0] s1_q_r;

  assign s0_token   = s0_token_r || s0_lost || s0_convert;
  assign visit_d[1] = '{valid: s0_enter, token: s0_token, carrier: s0_carrier_r};

  for (genvar s = 1; s <= ST_LAST; s++) begin : g_visit
    if (s > 1) begin : g_carry
      assign visit_d[s] = visit[s-1];
    end

    tnd_tmr_reg #(
        .WIDTH($bits(visit_t))
    ) u_visit (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (1'b1),
        .i_d    (visit_d[s]),
        .o_q    (visit[s]),
        .o_err  (visit_err[s])
    );
  end

  always_comb begin
    s0_setting = '0;
    if (!s0_lost) begin
      s0_setting.agc_init_gain = i_ccfg_rdata.agc_init_gain;
      s0_setting.agc_target    = i_ccfg_rdata.agc_target;
      s0_setting.mu_shift      = i_ccfg_rdata.mu_shift;
      s0_setting.notch_ksel    = i_ccfg_rdata.notch_ksel;
      s0_setting.notch_enable  = i_ccfg_rdata.notch_enable;
      s0_setting.enable        = i_ccfg_rdata.enable && s0_run_r;
    end
    s0_setting.ccfg_dbe = s0_lost;
  end

  tnd_tmr_reg #(
      .WIDTH($bits(setting_t))
  ) u_s1_setting (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (s0_setting),
      .o_q    (s1_setting),
      .o_err  (tmr_err[4])
  );

  always_ff @(posedge i_clk) begin
    s1_i_r <= s0_token ? '0 : s0_i_r;
    s1_q_r <= s0_token ? '0 : s0_q_r;
  end

  always_comb begin
    for (int s = 1; s <= ST_LAST; s++) begin
      o_valid[s]         = visit[s].valid;
      o_entry[s]         = '0;
      o_entry[s].valid   = visit[s].valid;
      o_entry[s].token   = visit[s].token;
      o_entry[s].carrier = visit[s].carrier;
    end
    o_entry[1].i = s1_i_r;
    o_entry[1].q = s1_q_r;
  end

  assign o_s0_i = s0_i_r;
  assign o_s0_q = s0_q_r;

  always_comb begin
    o_s1_ccfg               = '0;
    o_s1_ccfg.agc_init_gain = s1_setting.agc_init_gain;
    o_s1_ccfg.agc_target    = s1_setting.agc_target;
    o_s1_ccfg.mu_shift      = s1_setting.mu_shift;
    o_s1_ccfg.notch_ksel    = s1_setting.notch_ksel;
    o_s1_ccfg.notch_enable  = s1_setting.notch_enable;
    o_s1_ccfg.enable        = s1_setting.enable;
  end

  assign o_s1_ccfg_dbe = s1_setting.ccfg_dbe;
  assign o_tmr_err     = |{tmr_err, visit_err};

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) visit[1].valid |-> i_init_done);

  for (genvar s = 2; s <= ST_LAST; s++) begin : g_history
    // two samples of a carrier are at least eight entries apart
    a_spacing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (visit[1].valid && !visit[1].token && visit[s].valid && !visit[s].token)
        |-> (visit[s].carrier != visit[1].carrier));

    // a token never follows any entry of its carrier within seven cycles
    a_token_gap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (visit[1].valid && visit[1].token && visit[s].valid && (s <= HISTORY + 1))
        |-> (visit[s].carrier != visit[1].carrier));

    a_valid_align :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) visit[s].valid == $past(
        visit[s-1].valid
    ));
  end

  // a visit read while run is clear reaches the sequencer as one of a disabled carrier
  a_visit_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s0_valid_r && !s0_run_r) |=> !s1_setting.enable);

  // a side visit names a carrier owed its visit and free of entries, never the beat's own
  a_side_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    side_go |-> (visit_due[side_carrier] && !sweep_busy[side_carrier]
                 && (side_carrier != i_axis_tuser)));

  // a visit read in a cycle without a beat always enters
  a_visit_enters :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(sweep_go) |-> s0_enter);

  // disabled carriers never enter as samples
  a_enabled_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (visit[1].valid && !visit[1].token) |-> s1_setting.enable);

  a_event_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(evt_r.spacing && evt_r.disabled));
`endif

endmodule
