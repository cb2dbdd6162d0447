module tb_notch_bank;
  import tnd_pkg::*;

  localparam int N_USED = 12;
  localparam int N_SAMPLES = 7000;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam real SIGNAL_RMS = 40.0;
  localparam real CW_AMPLITUDE = 1264.9;
  localparam real TWO_PI = 6.283185307179586;

  import "DPI-C" function void tnd_notch_dpi_reset();
  import "DPI-C" function int tnd_notch_dpi_in_power(input int carrier, input int in_i, input int in_q);
  import "DPI-C" function void tnd_notch_dpi_entry(
    input int carrier, input int token, input int in_i, input int in_q, input int notch_enable,
    input int notch_ksel, input int mu_shift, input int conv_engage, input int conv_release, input int pwr_engage,
    input int pwr_release, input int hold, input int in_power_key, input int capture_open, output int out_i,
    output int out_q, output int engaged, output int engage_event, output int state0, output int state1);
  import "DPI-C" function int tnd_notch_dpi_zero(input int carrier, input int notch, output int zc, output int zs);
  import "DPI-C" function int tnd_notch_dpi_field(input int carrier, input int notch, input int field);
  import "DPI-C" function int tnd_notch_check_zero_table(input int ksel_count, output real worst_radius_error,
                                                         output real worst_pole_radius);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  cfg_t                       cfg;
  fe_entry_t                  s1_entry;
  carrier_cfg_t               s1_ccfg;
  logic [15:0]                s3_in_power;
  logic                       s4_capture_open;
  fe_notch_out_t              s5_notch;
  notch_state_t [N_NOTCH-1:0] s7_state;
  prot_evt_t                  prot;
  logic                       init_done;

  tnd_notch_bank u_dut (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_cfg            (cfg),
    .i_s1_entry       (s1_entry),
    .i_s1_ccfg        (s1_ccfg),
    .i_s3_in_power    (s3_in_power),
    .i_s4_capture_open(s4_capture_open),
    .o_s5_notch       (s5_notch),
    .o_s7_state       (s7_state),
    .o_prot           (prot),
    .o_init_done      (init_done)
  );

  // one carrier's stimulus
  typedef struct {
    string name;
    int    enable;
    int    ksel;
    int    ksel_late;
    int    ksel_from;
    int    mu_shift;
    real   freq[2];
    real   amplitude[2];
    int    cw_on;
    int    cw_off;
    int    second_off;
    int    open_from;
    int    open_to;
    bit    qpsk;
    bit    chirp;
    int    enable_late;
    int    enable_from;
    int    enable_to;
    bit    target;
  } scenario_t;

  typedef struct {
    bit           valid;
    bit           token;
    int           carrier;
    int           index;
    int           in_i;
    int           in_q;
    int           key;
    bit           open;
    int           out_i;
    int           out_q;
    int           engaged;
    int           engage_event;
    int           state[2];
    real          sig_i;
    real          sig_q;
    real          tone_i;
    real          tone_q;
  } entry_t;

  scenario_t scenario[N_USED];
  entry_t stage[9];
  int samples[N_USED];
  real phase[N_USED][2];
  real rc_taps[17];
  real qpsk_i[N_USED][17];
  real qpsk_q[N_USED][17];
  logic [31:0] carrier_mask = '1;
  int trace_carrier = -1;
  int trace_every = 100;
  int cycle;
  int checks;
  int tokens;
  int close_after_token;

  // measurements on the design's output
  real corr_i[N_USED][2];
  real corr_q[N_USED][2];
  int corr_n[N_USED];
  real out_power[N_USED];
  real sig_power[N_USED];
  int power_n[N_USED];
  int engaged_samples[N_USED];
  int second_samples[N_USED];
  int first_engaged[N_USED];
  int released_at[N_USED];
  real worst_radius;
  real worst_pole;

  int errors = 0;
  int max_errors = 1;

  task automatic fail(input string text);
    $display("FAIL %s (cycle %0d)", text, cycle);
    errors++;
    if (errors >= max_errors) $fatal(1, "mismatch");
  endtask

  function automatic real gauss();
    real u1 = real'($urandom_range(1_000_000, 1)) / 1_000_001.0;
    real u2 = real'($urandom_range(1_000_000, 0)) / 1_000_001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
  endfunction

  function automatic real raised_cosine(input real t);
    real den = 1.0 - (0.5 * t) * (0.5 * t);
    real s = t == 0.0 ? 1.0 : $sin(3.141592653589793 * t) / (3.141592653589793 * t);
    // the removable singularity at t = 2 lands on a zero of the sinc
    if (den < 1e-9 && den > -1e-9) return 0.0;
    return s * $cos(3.141592653589793 * 0.25 * t) / den;
  endfunction

  function automatic int quantize(input real v);
    int q = $rtoi($floor(v + 0.5));
    return q > 2047 ? 2047 : (q < -2048 ? -2048 : q);
  endfunction

  // wanted signal plus interferers of one carrier, sample n
  task automatic make_sample(input int c, input int n, output int in_i, output int in_q, output real sig_i,
                             output real sig_q, output real tone_i, output real tone_q);
    scenario_t s = scenario[c];
    real v_i, v_q;
    if (s.qpsk) begin
      for (int k = 16; k > 0; k--) begin
        qpsk_i[c][k] = qpsk_i[c][k-1];
        qpsk_q[c][k] = qpsk_q[c][k-1];
      end
      qpsk_i[c][0] = n % 2 == 0 ? ($urandom_range(1) == 1 ? 1.0 : -1.0) : 0.0;
      qpsk_q[c][0] = n % 2 == 0 ? ($urandom_range(1) == 1 ? 1.0 : -1.0) : 0.0;
      sig_i = 0.0;
      sig_q = 0.0;
      for (int k = 0; k < 17; k++) begin
        sig_i += rc_taps[k] * qpsk_i[c][k] * SIGNAL_RMS * 0.5;
        sig_q += rc_taps[k] * qpsk_q[c][k] * SIGNAL_RMS * 0.5;
      end
    end else begin
      sig_i = gauss() * SIGNAL_RMS * 0.7071;
      sig_q = gauss() * SIGNAL_RMS * 0.7071;
    end
    v_i = sig_i;
    v_q = sig_q;
    tone_i = 0.0;
    tone_q = 0.0;
    for (int t = 0; t < 2; t++) begin
      if (n >= s.cw_on && n < (t == 0 ? s.cw_off : s.second_off)) begin
        real f = s.freq[t];
        if (s.chirp) f = -0.4 + 0.8 * real'(n % 1000) / 1000.0;
        if (t == 0) begin
          tone_i = s.amplitude[t] * $cos(phase[c][t]);
          tone_q = s.amplitude[t] * $sin(phase[c][t]);
        end
        v_i += s.amplitude[t] * $cos(phase[c][t]);
        v_q += s.amplitude[t] * $sin(phase[c][t]);
        phase[c][t] += TWO_PI * f;
        if (phase[c][t] > TWO_PI) phase[c][t] -= TWO_PI;
        if (phase[c][t] < 0.0) phase[c][t] += TWO_PI;
      end
    end
    in_i = quantize(v_i);
    in_q = quantize(v_q);
  endtask

  function automatic int notch_enable_of(input int c, input int n);
    scenario_t s = scenario[c];
    return n >= s.enable_from && n < s.enable_to ? s.enable_late : s.enable;
  endfunction

  // pipeline of the entries as the design sees them
  always @(posedge clk) cycle <= rst_n === 1'b1 ? cycle + 1 : 0;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog");
      $fatal(1, "watchdog");
    end
    if (rst_n && init_done && (prot.sbe || prot.dbe || prot.tmr_err || prot.fatal))
      fail($sformatf("protection pulse %b without an injected error", prot));
  end

  function automatic bit recent_sample(input int c);
    for (int k = 2; k <= 8; k++) if (stage[k].valid && !stage[k].token && stage[k].carrier == c) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit recent_entry(input int c);
    for (int k = 2; k <= 8; k++) if (stage[k].valid && stage[k].carrier == c) return 1'b1;
    return 1'b0;
  endfunction

  task automatic check_outputs();
    entry_t e5 = stage[5];
    entry_t e7 = stage[7];
    if (e5.valid && !e5.token) measure(e5, int'(s5_notch.i), int'(s5_notch.q), int'(s5_notch.engaged));
    if (!e5.valid && (s5_notch !== '0))
      fail($sformatf("o_s5_notch %h in a cycle without an entry in stage 5", s5_notch));
    if (!e7.valid && (s7_state !== '0))
      fail($sformatf("o_s7_state %h in a cycle without an entry in stage 7", s7_state));
    if (e5.valid) begin
      checks++;
      if (int'(s5_notch.i) != e5.out_i || int'(s5_notch.q) != e5.out_q || int'(s5_notch.engaged) != e5.engaged
          || int'(s5_notch.engage_event) != e5.engage_event)
        fail($sformatf("%s carrier %0d sample %0d: o_s5_notch %0d %0d engaged %b event %b, expected %0d %0d %b %b",
                       e5.token ? "token" : "sample", e5.carrier, e5.index, int'(s5_notch.i), int'(s5_notch.q),
                       s5_notch.engaged, s5_notch.engage_event, e5.out_i, e5.out_q, 2'(e5.engaged),
                       1'(e5.engage_event)));
    end
    if (e7.valid && !e7.token && e7.carrier == trace_carrier && e7.index % trace_every == 0)
      $display("trace c%0d n%0d in %0d %0d key %04x open %0d: rtl state %03x %03x model %03x %03x", e7.carrier,
               e7.index, e7.in_i, e7.in_q, e7.key, e7.open, s7_state[0], s7_state[1], e7.state[0], e7.state[1]);
    if (e7.valid) begin
      checks++;
      if (int'(s7_state[0]) != e7.state[0] || int'(s7_state[1]) != e7.state[1])
        fail($sformatf("%s carrier %0d sample %0d: o_s7_state %03x %03x, expected %03x %03x",
                       e7.token ? "token" : "sample", e7.carrier, e7.index, s7_state[0], s7_state[1],
                       e7.state[0], e7.state[1]));
    end
  endtask

  task automatic measure(input entry_t e, input int out_i, input int out_q, input int engaged);
    int c = e.carrier;
    int n = e.index;
    scenario_t s = scenario[c];
    real y_i = real'(out_i) / 2.0;
    real y_q = real'(out_q) / 2.0;
    real sig_i = e.sig_i;
    real sig_q = e.sig_q;
    real tone_i = e.tone_i;
    real tone_q = e.tone_q;
    if (engaged >= 2) second_samples[c]++;
    if (engaged != 0) begin
      engaged_samples[c]++;
      if (first_engaged[c] < 0) first_engaged[c] = n;
    end else if (first_engaged[c] >= 0 && released_at[c] < 0) begin
      released_at[c] = n;
    end

    // tone left in the output, 2,000 to 2,500 samples after the interferer starts
    if (n >= s.cw_on + 2000 && n < s.cw_on + 2500 && tone_i * tone_i + tone_q * tone_q > 0.0) begin
      real a2 = tone_i * tone_i + tone_q * tone_q;
      corr_i[c][0] += (y_i * tone_i + y_q * tone_q) / a2;
      corr_q[c][0] += (y_q * tone_i - y_i * tone_q) / a2;
      corr_n[c]++;
    end

    // output power against the wanted signal for the chirp
    if (n >= s.cw_on + 2000 && n < s.cw_off) begin
      out_power[c] += (y_i - sig_i) * (y_i - sig_i) + (y_q - sig_q) * (y_q - sig_q);
      sig_power[c] += s.amplitude[0] * s.amplitude[0];
      power_n[c]++;
    end
  endtask

  // one entry into stage 1, with the model's result
  task automatic launch(input int c, input bit token);
    entry_t e;
    scenario_t s = scenario[c];
    real sig_i, sig_q, tone_i, tone_q;
    int enable_bits;
    int ksel_bits;
    int zc, zs;
    e.valid = 1'b1;
    e.token = token;
    e.carrier = c;
    e.index = samples[c];
    enable_bits = notch_enable_of(c, e.index);
    ksel_bits = e.index >= s.ksel_from ? s.ksel_late : s.ksel;
    if (token) begin
      e.in_i = 0;
      e.in_q = 0;
      e.key = int'($urandom_range(65535));
      e.open = 1'($urandom());
      tokens++;
    end else begin
      make_sample(c, e.index, e.in_i, e.in_q, sig_i, sig_q, tone_i, tone_q);
      e.key = tnd_notch_dpi_in_power(c, e.in_i, e.in_q);
      e.open = e.index >= s.open_from && e.index < s.open_to;
    end
    tnd_notch_dpi_entry(c, int'(token), e.in_i, e.in_q, enable_bits, ksel_bits, s.mu_shift,
                        int'(cfg.notch_conv_engage), int'(cfg.notch_conv_release), int'(cfg.notch_pwr_engage),
                        int'(cfg.notch_pwr_release), int'(cfg.notch_hold), e.key, int'(e.open), e.out_i, e.out_q,
                        e.engaged, e.engage_event, e.state[0], e.state[1]);
    if (!token) begin
      for (int k = 0; k < 2; k++) begin
        real radius;
        void'(tnd_notch_dpi_zero(c, k, zc, zs));
        radius = $sqrt(real'(zc) * real'(zc) + real'(zs) * real'(zs)) / 16384.0;
        if (radius - 2.0 * 8191.0 / 16384.0 > 1e-3 || 2.0 * 8191.0 / 16384.0 - radius > 1e-3 || radius * (1.0 - 1.0 / 32.0) >= 1.0)
          fail($sformatf("carrier %0d notch %0d zero (%0d, %0d) radius %f off the unit circle", c, k, zc, zs, radius));
      end
      e.sig_i = sig_i;
      e.sig_q = sig_q;
      e.tone_i = tone_i;
      e.tone_q = tone_q;
      samples[c]++;
    end
    stage[1] = e;
    s1_entry.valid = 1'b1;
    s1_entry.token = token;
    s1_entry.carrier = CARRIER_W'(c);
    s1_entry.i = IN_W'(e.in_i);
    s1_entry.q = IN_W'(e.in_q);
    s1_ccfg = carrier_cfg_t'($urandom());
    s1_ccfg.enable = 1'b1;
    s1_ccfg.notch_enable = N_NOTCH'(enable_bits);
    s1_ccfg.notch_ksel = 4'(ksel_bits);
    s1_ccfg.mu_shift = 4'(s.mu_shift);
  endtask

  task automatic idle();
    stage[1].valid = 1'b0;
    s1_entry = fe_entry_t'({$urandom(), $urandom()});
    s1_entry.valid = 1'b0;
    s1_ccfg = carrier_cfg_t'({$urandom(), $urandom()});
  endtask

  // one cycle: shift, check stages 5 and 7, drive stages 1, 3 and 4
  task automatic step(input int mode);
    int pick = -1;
    for (int k = 8; k > 1; k--) stage[k] = stage[k-1];
    check_outputs();
    if (mode == 1) begin
      // fewest samples first among carriers without a sample in stages 1 to 7
      int best = 1 << 30;
      int offset = int'($urandom_range(N_USED - 1));
      for (int j = 0; j < N_USED; j++) begin
        int c = (j + offset) % N_USED;
        if (!recent_sample(c) && samples[c] < N_SAMPLES && samples[c] < best && carrier_mask[c]) begin
          best = samples[c];
          pick = c;
        end
      end
    end
    if (pick >= 0 && $urandom_range(99) >= 6) begin
      if (recent_entry(pick)) close_after_token++;
      launch(pick, 1'b0);
    end else begin
      int c = int'($urandom_range(N_USED - 1));
      if (mode == 1 && $urandom_range(1) == 1 && !recent_entry(c)) launch(c, 1'b1);
      else idle();
    end
    s3_in_power = stage[3].valid ? 16'(stage[3].key) : 16'($urandom());
    s4_capture_open = stage[4].valid ? stage[4].open : 1'($urandom());
    @(negedge clk);
  endtask

  function automatic scenario_t cw(input string name, input int enable, input int ksel, input int mu, input real f,
                                   input int on);
    scenario_t s;
    s.name = name;
    s.enable = enable;
    s.ksel = ksel;
    s.ksel_late = ksel;
    s.ksel_from = 1 << 30;
    s.mu_shift = mu;
    s.freq = '{f, 0.0};
    s.amplitude = '{CW_AMPLITUDE, 0.0};
    s.cw_on = on;
    s.cw_off = 1 << 30;
    s.second_off = 1 << 30;
    s.open_from = 0;
    s.open_to = 0;
    s.qpsk = 1'b0;
    s.chirp = 1'b0;
    s.enable_late = enable;
    s.enable_from = 0;
    s.enable_to = 0;
    s.target = 1'b1;
    return s;
  endfunction

  task automatic run_samples();
    while (1) begin
      bit more = 1'b0;
      for (int c = 0; c < N_USED; c++) if (samples[c] < N_SAMPLES && carrier_mask[c]) more = 1'b1;
      if (!more) break;
      step(1);
    end
    repeat (10) step(0);
  endtask

  task automatic clear_state();
    for (int c = 0; c < N_USED; c++) begin
      samples[c] = 0;
      phase[c] = '{0.0, 0.0};
      corr_i[c] = '{0.0, 0.0};
      corr_q[c] = '{0.0, 0.0};
      corr_n[c] = 0;
      out_power[c] = 0.0;
      sig_power[c] = 0.0;
      power_n[c] = 0;
      engaged_samples[c] = 0;
      second_samples[c] = 0;
      first_engaged[c] = -1;
      released_at[c] = -1;
      for (int k = 0; k < 17; k++) begin
        qpsk_i[c][k] = 0.0;
        qpsk_q[c][k] = 0.0;
      end
    end
    for (int k = 0; k < 9; k++) stage[k].valid = 1'b0;
  endtask

  task automatic reset_and_init();
    rst_n = 1'b0;
    s1_entry = '0;
    repeat (4) @(negedge clk);
    if (init_done !== 1'b0) fail("o_init_done high during reset");
    rst_n = 1'b1;
    tnd_notch_dpi_reset();
    for (int k = 0; k < 200 && init_done !== 1'b1; k++) begin
      s1_entry = '0;
      @(negedge clk);
    end
    if (init_done !== 1'b1) fail("o_init_done not raised within 200 cycles of reset");
  endtask

  initial begin
    int ok;
    void'($value$plusargs("maxerrors=%d", max_errors));
    void'($value$plusargs("tracec=%d", trace_carrier));
    void'($value$plusargs("every=%d", trace_every));
    if ($value$plusargs("carriers=%h", carrier_mask)) $display("carriers limited to mask %08x", carrier_mask);
    for (int k = 0; k < 17; k++) rc_taps[k] = raised_cosine(real'(k - 8) / 2.0);

    // the zero table over every phase
    ok = tnd_notch_check_zero_table(4, worst_radius, worst_pole);
    $display("zero radius error at most %e, pole radius at most %f over every theta", worst_radius, worst_pole);
    if (ok == 0) fail("zero table leaves the unit circle or a pole reaches it");

    scenario[0] = cw("cw +0.10 ksel0 mu7 notch 1", 1, 0, 7, 0.10, 0);
    scenario[1] = cw("cw -0.38 ksel1 mu8 notch 1", 1, 1, 8, -0.38, 0);
    scenario[2] = cw("cw at centre ksel0 mu8, off at 5000", 3, 0, 8, 0.0, 0);
    scenario[2].cw_off = 5000;
    scenario[3] = cw("cw +0.39 ksel1 mu7, ksel 2 and 3 from sample 4000", 3, 5, 7, 0.39, 0);
    scenario[3].ksel_late = 14;
    scenario[3].ksel_from = 4000;
    scenario[4] = cw("cw -0.21 from sample 1500 in a capture", 3, 0, 7, -0.21, 1500);
    scenario[4].open_from = 1000;
    scenario[4].open_to = 4000;
    scenario[5] = cw("cw +0.17 and -0.27 at -18 dB, both notches", 3, 4, 7, 0.17, 0);
    scenario[5].freq[1] = -0.27;
    scenario[5].amplitude[1] = CW_AMPLITUDE * 0.12;
    scenario[5].cw_off = 5500;
    scenario[5].second_off = 1 << 30;
    scenario[5].target = 1'b0;
    scenario[6] = cw("clean qpsk ksel3", 3, 15, 7, 0.0, 0);
    scenario[6].amplitude[0] = 0.0;
    scenario[6].qpsk = 1'b1;
    scenario[6].target = 1'b0;
    scenario[7] = cw("clean noise ksel2 mu4", 3, 10, 4, 0.0, 0);
    scenario[7].amplitude[0] = 0.0;
    scenario[7].target = 1'b0;
    scenario[8] = cw("cw stops inside a capture", 1, 0, 7, 0.05, 0);
    scenario[8].cw_off = 3000;
    scenario[8].open_from = 2900;
    scenario[8].open_to = 4500;
    scenario[8].target = 1'b1;
    scenario[9] = cw("cw with notches disabled", 0, 0, 7, 0.3, 0);
    scenario[9].target = 1'b0;
    scenario[10] = cw("chirp once per 1000 samples ksel0 mu3", 1, 0, 3, 0.0, 0);
    scenario[10].chirp = 1'b1;
    scenario[10].target = 1'b0;
    scenario[11] = cw("notch enables change while engaged", 3, 1, 7, -0.12, 0);
    scenario[11].enable_late = 2;
    scenario[11].enable_from = 3000;
    scenario[11].enable_to = 3500;
    scenario[11].target = 1'b0;

    cfg = '0;
    cfg.notch_conv_engage = 8'd200;
    cfg.notch_conv_release = 8'd160;
    cfg.notch_pwr_engage = 4'd3;
    cfg.notch_pwr_release = 4'd1;
    cfg.notch_hold = 8'd16;
    begin
      automatic int value;
      if ($value$plusargs("conv_engage=%d", value)) cfg.notch_conv_engage = 8'(value);
      if ($value$plusargs("pwr_engage=%d", value)) cfg.notch_pwr_engage = 4'(value);
      if ($value$plusargs("hold=%d", value)) cfg.notch_hold = 8'(value);
    end
    s3_in_power = '0;
    s4_capture_open = 1'b0;
    s1_ccfg = '0;
    checks = 0;
    tokens = 0;
    close_after_token = 0;

    clear_state();
    reset_and_init();
    run_samples();

    // results
    for (int c = 0; c < N_USED; c++) begin
      automatic scenario_t s = scenario[c];
      automatic real residual = (corr_i[c][0] * corr_i[c][0] + corr_q[c][0] * corr_q[c][0]) / real'(corr_n[c] * corr_n[c] + 1);
      automatic real suppression = -10.0 * $log10(residual + 1e-12);
      $display("carrier %0d %s: engaged from sample %0d, released at %0d, notch 2 engaged for %0d samples%s", c,
               s.name, first_engaged[c], released_at[c], second_samples[c],
               corr_n[c] == 0 ? "" : $sformatf(", tone %0.1f dB down at 2,000 samples", suppression));
      if (s.target && (corr_n[c] < 400 || suppression < 30.0))
        fail($sformatf("carrier %0d: interferer down %0.1f dB at 2,000 samples, target 30 dB", c, suppression));
    end
    if (engaged_samples[6] != 0 || engaged_samples[7] != 0)
      fail($sformatf("notch engaged on a clean carrier (%0d and %0d samples)", engaged_samples[6],
                     engaged_samples[7]));
    if (engaged_samples[9] != 0) fail("disabled notch engaged");
    if (second_samples[5] == 0) fail("notch 2 never engaged behind notch 1 on the two-tone carrier");
    if (released_at[2] < 5000 || released_at[2] > 5400)
      fail($sformatf("release at sample %0d, the interferer stopped at 5000 outside captures", released_at[2]));
    if (released_at[8] < 4500) fail($sformatf("release at sample %0d inside the capture (open to 4500)",
                                              released_at[8]));
    begin
      automatic real chirp = -10.0 * $log10(out_power[10] / sig_power[10]);
      $display("chirp: interference left %0.1f dB below its input power", chirp);
      if (chirp < 15.0) fail($sformatf("chirp held %0.1f dB down, target 15 dB", chirp));
    end

    // reset in mid-traffic, entries from the first cycle after init
    for (int k = 0; k < 300; k++) step(1);
    clear_state();
    reset_and_init();
    for (int k = 0; k < 3000; k++) step(1);
    repeat (10) step(0);

    // engage threshold just under the convergence measure of a settled zero, so the rounding of
    // the zero average decides whether and when a notch engages
    cfg.notch_conv_engage = 8'd250;
    cfg.notch_conv_release = 8'd160;
    scenario[0] = cw("cw +0.125 near the engage threshold", 1, 1, 7, 0.125, 0);
    scenario[1] = cw("cw -0.125 near the engage threshold", 1, 1, 7, -0.125, 0);
    scenario[2] = cw("cw +0.19 near the engage threshold", 1, 0, 8, 0.19, 0);
    scenario[3] = cw("cw -0.31 near the engage threshold", 1, 2, 7, -0.31, 0);
    scenario[4] = cw("cw +0.06 near the engage threshold", 3, 5, 7, 0.06, 0);
    scenario[5] = cw("cw +0.40 near the engage threshold", 1, 1, 7, 0.40, 0);
    carrier_mask = 32'h3f;
    clear_state();
    reset_and_init();
    for (int c = 0; c < 6; c++) while (samples[c] < 3000) step(1);
    repeat (10) step(0);
    for (int c = 0; c < 6; c++)
      $display("threshold case carrier %0d %s: convergence %0d against %0d, engaged from sample %0d", c,
               scenario[c].name, tnd_notch_dpi_field(c, 0, 6),
               int'(cfg.notch_conv_engage) * int'(cfg.notch_conv_engage), first_engaged[c]);
    if (first_engaged[0] < 0 || first_engaged[1] < 0)
      fail("no notch engaged in the threshold case, so it does not reach the threshold");

    if (errors != 0) $fatal(1, $sformatf("%0d mismatches", errors));
    if (close_after_token == 0) fail("no sample followed a token of its carrier within eight cycles");
    $display("PASS tb_notch_bank: %0d checks, %0d tokens, %0d samples close behind a token", checks, tokens,
             close_after_token);
    $finish;
  end

endmodule
