module tnd_chan_bfm
  import tnd_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  output logic                 o_tvalid,
  output logic [31:0]          o_tdata,
  output logic [CARRIER_W-1:0] o_tuser,
  output logic                 o_tick
);

  // per-carrier sample queues, {q, i} as on the port
  logic [23:0] queue[N_CARRIERS][$];

  // random scheduler state
  bit          running;
  bit          playing;
  bit          noise_fill;
  int unsigned load_percent = 90;
  int unsigned weight[N_CARRIERS];
  longint      last_cycle[N_CARRIERS];
  longint      cycle;
  int unsigned seed = 32'h1234_5678;

  // own generator, so the stream depends on the seed alone
  function automatic int unsigned next_random();
    seed = seed * 32'd1664525 + 32'd1013904223;
    return seed ^ (seed >> 16);
  endfunction
  int unsigned noise_amp = 64;

  // counters and checks
  longint      n_beats[N_CARRIERS];
  longint      n_total;
  int unsigned n_spacing_sent;
  bit          allow_violation;
  int          forced_carrier = -1;

  initial begin
    o_tvalid = 1'b0;
    o_tdata  = '0;
    o_tuser  = '0;
    o_tick   = 1'b0;
    running  = 1'b0;
    playing  = 1'b0;
    cycle    = 0;
    n_total  = 0;
    n_spacing_sent = 0;
    allow_violation = 1'b0;
    noise_fill = 1'b0;
    for (int c = 0; c < N_CARRIERS; c++) begin
      weight[c]     = 1;
      last_cycle[c] = -100;
      n_beats[c]    = 0;
    end
  end

  function automatic logic [31:0] pack_sample(input logic [11:0] i, input logic [11:0] q);
    return {4'h0, q, 4'h0, i};
  endfunction

  function automatic int pending(input int c);
    return queue[c].size();
  endfunction

  function automatic int total_pending();
    int n;
    n = 0;
    for (int c = 0; c < N_CARRIERS; c++) n += queue[c].size();
    return n;
  endfunction

  task automatic push(input int c, input logic [11:0] i, input logic [11:0] q);
    queue[c].push_back({q, i});
  endtask

  task automatic flush();
    for (int c = 0; c < N_CARRIERS; c++) queue[c].delete();
  endtask

  // file of one carrier's samples, one "iii qqq" hex pair a line
  task automatic load_carrier_file(input int c, input string name, output int n);
    int fd;
    int code;
    logic [11:0] i;
    logic [11:0] q;
    n = 0;
    fd = $fopen(name, "r");
    if (fd == 0) begin
      $display("ERROR: chan_bfm cannot open %s", name);
      n = -1;
      return;
    end
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%h %h\n", i, q);
      if (code != 2) break;
      queue[c].push_back({q, i});
      n++;
    end
    $fclose(fd);
  endtask

  function automatic logic [11:0] noise();
    int v;
    v = int'(next_random() % (2 * noise_amp + 1)) - int'(noise_amp);
    return 12'(v);
  endfunction

  // draw an eligible carrier by weight; -1 if none may send this cycle
  function automatic int pick();
    int unsigned sum;
    int unsigned r;
    int          cand[$];
    int unsigned w[$];
    sum = 0;
    for (int c = 0; c < N_CARRIERS; c++) begin
      if ((queue[c].size() > 0 || (noise_fill && weight[c] > 0)) && weight[c] > 0 &&
          cycle - last_cycle[c] >= MIN_SPACING) begin
        cand.push_back(c);
        w.push_back(weight[c]);
        sum += weight[c];
      end
    end
    if (sum == 0) return -1;
    r = next_random() % sum;
    foreach (cand[k]) begin
      if (r < w[k]) return cand[k];
      r -= w[k];
    end
    return -1;
  endfunction

  always @(posedge i_clk) begin
    int          c;
    logic [23:0] s;
    cycle <= cycle + 1;
    if (playing) begin
    end else if (!running || !i_rst_n) begin
      o_tvalid <= 1'b0;
    end else if (forced_carrier >= 0) begin
      // deliberate spacing violation: one beat of this carrier now
      c = forced_carrier;
      forced_carrier <= -1;
      s = (queue[c].size() > 0) ? queue[c].pop_front() : {noise(), noise()};
      if (cycle - last_cycle[c] < MIN_SPACING) n_spacing_sent++;
      o_tvalid      <= 1'b1;
      o_tdata       <= pack_sample(s[11:0], s[23:12]);
      o_tuser       <= CARRIER_W'(c);
      last_cycle[c] <= cycle;
      n_beats[c]    <= n_beats[c] + 1;
      n_total       <= n_total + 1;
    end else if ((next_random() % 100) < load_percent && (c = pick()) >= 0) begin
      s = (queue[c].size() > 0) ? queue[c].pop_front() : {noise(), noise()};
      o_tvalid      <= 1'b1;
      o_tdata       <= pack_sample(s[11:0], s[23:12]);
      o_tuser       <= CARRIER_W'(c);
      last_cycle[c] <= cycle;
      n_beats[c]    <= n_beats[c] + 1;
      n_total       <= n_total + 1;
    end else begin
      o_tvalid <= 1'b0;
      o_tdata  <= {next_random()};
      o_tuser  <= CARRIER_W'(next_random());
    end
  end

  task automatic start();
    running = 1'b1;
  endtask

  task automatic stop();
    running = 1'b0;
  endtask

  // wait until every queue has drained
  task automatic drain(input longint limit = 10_000_000);
    longint n;
    n = 0;
    while (total_pending() > 0 && n < limit) begin
      @(posedge i_clk);
      n++;
    end
  endtask

  // direct drive, one call a cycle; the scheduler is silent meanwhile
  localparam realtime DRIVE_DELAY = 0.1ns;

  task automatic direct_begin();
    playing = 1'b1;
    running = 1'b0;
    @(posedge i_clk);
  endtask

  task automatic direct_beat(input int c, input logic [11:0] i, input logic [11:0] q);
    #(DRIVE_DELAY);
    o_tvalid = 1'b1;
    o_tdata  = pack_sample(i, q);
    o_tuser  = CARRIER_W'(c);
    if (cycle - last_cycle[c] < MIN_SPACING) n_spacing_sent++;
    last_cycle[c] = cycle;
    n_beats[c]++;
    n_total++;
    @(posedge i_clk);
  endtask

  task automatic direct_idle(input int n = 1);
    repeat (n) begin
      #(DRIVE_DELAY);
      o_tvalid = 1'b0;
      @(posedge i_clk);
    end
  endtask

  task automatic direct_end();
    #(DRIVE_DELAY);
    o_tvalid = 1'b0;
    playing  = 1'b0;
  endtask

  // replay an interleaved beat file: one line a cycle, "tick valid carrier tdata" in hex
  task automatic play_file(input string name, output longint n_lines);
    int fd;
    int code;
    logic       tick;
    logic       valid;
    logic [4:0] carrier;
    logic [31:0] data;
    n_lines = 0;
    fd = $fopen(name, "r");
    if (fd == 0) begin
      $display("ERROR: chan_bfm cannot open %s", name);
      n_lines = -1;
      return;
    end
    running = 1'b0;
    playing = 1'b1;
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%h %h %h %h\n", tick, valid, carrier, data);
      if (code != 4) break;
      @(posedge i_clk);
      o_tick <= tick;
      if (valid && cycle - last_cycle[carrier] < MIN_SPACING) n_spacing_sent++;
      o_tvalid <= valid;
      o_tdata  <= data;
      o_tuser  <= carrier;
      if (valid) begin
        last_cycle[carrier] <= cycle;
        n_beats[carrier]    <= n_beats[carrier] + 1;
        n_total             <= n_total + 1;
      end
      n_lines++;
    end
    $fclose(fd);
    @(posedge i_clk);
    o_tvalid <= 1'b0;
    o_tick   <= 1'b0;
    playing = 1'b0;
  endtask

endmodule
