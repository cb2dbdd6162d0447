module tb_tpc_decoder;
  import tnd_pkg::*;

  localparam int N_VECTORS = 40;
  localparam int VECTOR_WORDS = 65;
  localparam int N_TIMING = 4;
  localparam int N_RANDOM = 64;
  localparam int WATCHDOG_CYCLES = 1_000_000;
  localparam int CYCLE_LIMIT = 2200;
  localparam int CLEAR_CYCLES = 256;

  import "DPI-C" function void tnd_tpc_dpi_set_llr(input int row, input int col, input int value);
  import "DPI-C" function int tnd_tpc_dpi_decode(input int long_code, input int max_iter, input int early_stop,
                                                  input longint alpha, input longint beta);
  import "DPI-C" function int tnd_tpc_dpi_hd(input int row, input int col);
  import "DPI-C" function int tnd_tpc_dpi_half_iterations();

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  cfg_t                      cfg;
  code_entry_t [N_CODES-1:0] code_table;
  cw_desc_t                  cw;
  logic                      cw_ready;
  logic                      release_pulse;
  logic                      release_half;
  logic                      llr_rd_en;
  logic                      llr_rd_half;
  logic [TILE_ADDR_W-1:0]    llr_rd_addr;
  logic [TILE_W-1:0]         llr_rd_data;
  logic                      llr_rd_sbe;
  logic                      llr_rd_dbe;
  dec_done_t                 done;
  logic                      done_ready;
  logic                      hd_rd_en;
  logic [TILE_ADDR_W-1:0]    hd_rd_addr;
  logic [TILE_LLRS-1:0]      hd_rd_data;
  logic                      hd_rd_dbe;
  logic                      hd_release;
  prot_evt_t                 prot;
  logic                      init_done;
  scrub_req_t                scrub = '0;
  logic                      scrub_done;
  prot_evt_t                 scrub_evt;

  tnd_tpc_decoder u_dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_cfg         (cfg),
    .i_cw          (cw),
    .o_cw_ready    (cw_ready),
    .o_release     (release_pulse),
    .o_release_half(release_half),
    .o_llr_rd_en   (llr_rd_en),
    .o_llr_rd_half (llr_rd_half),
    .o_llr_rd_addr (llr_rd_addr),
    .i_llr_rd_data (llr_rd_data),
    .i_llr_rd_sbe  (llr_rd_sbe),
    .i_llr_rd_dbe  (llr_rd_dbe),
    .o_done        (done),
    .i_done_ready  (done_ready),
    .i_hd_rd_en    (hd_rd_en),
    .i_hd_rd_addr  (hd_rd_addr),
    .o_hd_rd_data  (hd_rd_data),
    .o_hd_rd_dbe   (hd_rd_dbe),
    .i_hd_release  (hd_release),
    .i_scrub       (scrub),
    .o_scrub_done  (scrub_done),
    .o_scrub_evt   (scrub_evt),
    .o_prot        (prot),
    .o_init_done   (init_done)
  );

  // codeword cases
  typedef struct {
    int          vector;
    int          code;
    int          long_code;
    int          n;
    int          max_iter;
    bit          early_stop;
    logic [47:0] alpha;
    logic [47:0] beta;
    real         mean;
    real         sigma;
    int          gap;
    int          ready_delay;
    int          row_gap;
    int          read_rows;
    int          release_delay;
    bit          cw_dbe;
    int          dbe_read;
  } case_t;

  typedef struct {
    int          job;
    int          n;
    int          half;
    int          iterations;
    int          half_iterations;
    bit          dbe;
    bit          ctrl;
    logic [63:0] hd[64];
  } expect_t;

  logic [63:0] vectors[N_VECTORS * VECTOR_WORDS];
  logic [TILE_W-1:0] llr_mem[2][256];
  case_t cases[$];
  expect_t pending[$];
  expect_t accepted[$];
  expect_t egress_cw;

  int cycle;
  int errors = 0;
  int checks;
  int accept_count;
  int inflight[$];
  int accept_cycle[$];
  int done_cycle[$];
  int release_count;
  int done_count = 0;
  int half_busy[2] = '{0, 0};
  int half_n[2] = '{0, 0};
  int half_dbe_read[2] = '{-1, -1};
  int half_reads[2] = '{0, 0};
  int last_read[2] = '{0, 0};
  int half_tiles[2] = '{0, 0};
  int half_passes[2] = '{0, 0};
  int total_codewords = 0;
  int total_checks = 0;
  logic first_ready;
  logic first_init_done;
  int n_raw_errors;
  int n_corrected;
  int n_early;
  int n_first_half;
  int entry_used[N_HALF_ITER];
  int entry_values[N_HALF_ITER][64];

  int max_errors = 1;

  // one scrub pass over the idle RAM with a single-bit error in word 10 and a double-bit error
  // in word 20: one correction written back and counted, the double error left to its reader
  // without a count
  import "DPI-C" context function int tb_flip_bit(input string path, input int word, input int bit_index);
  import "DPI-C" context function int tb_get_bit(input string path, input int word, input int bit_index);
  import "DPI-C" context function int tb_find_memories(input string name);
  import "DPI-C" context function string tb_memory_path(input int index);

  string xw_path;

  function automatic logic [63:0] xw_word(input int word);
    logic [63:0] w;
    for (int b = 0; b < 64; b++) w[b] = 1'(tb_get_bit(xw_path, word, b));
    return w;
  endfunction

  task automatic xw_flip(input int word, input int bit_index);
    if (tb_flip_bit(xw_path, word, bit_index) != 0) fail($sformatf("cannot flip bit %0d of word %0d", bit_index, word));
  endtask

  task automatic scrub_pass();
    logic [63:0] word10;
    logic [63:0] word20;
    int          n_sbe;
    int          n_dbe;
    int          n_fatal;
    int          n_done;
    xw_path = "";
    for (int k = 0; k < tb_find_memories("mem"); k++) begin
      string p;
      p = tb_memory_path(k);
      for (int c = 0; c + 30 <= p.len(); c++)
        if (p.substr(c, c + 29) == "u_xw_ram.g_row[0].g_col[0].g_m") xw_path = p;
    end
    if (xw_path == "") begin
      fail("no ram model array for the extrinsic RAM");
      return;
    end
    @(negedge clk);
    word10 = xw_word(10);
    word20 = xw_word(20);
    xw_flip(10, 3);
    xw_flip(20, 5);
    xw_flip(20, 6);
    n_sbe   = 0;
    n_dbe   = 0;
    n_fatal = 0;
    n_done  = 0;
    for (int a = 0; a < 256; a++) begin
      int waited;
      scrub.valid = 1'b1;
      scrub.addr  = SCRUB_ADDR_W'(a);
      waited      = 0;
      do begin
        @(posedge clk);
        n_sbe   += int'(scrub_evt.sbe);
        n_dbe   += int'(scrub_evt.dbe);
        n_fatal += int'(scrub_evt.fatal);
        waited++;
      end while (scrub_done !== 1'b1 && waited < 20);
      n_done += int'(scrub_done === 1'b1);
      @(negedge clk);
      scrub = '0;
    end
    if (n_done != 256) fail($sformatf("%0d of 256 scrub visits ended", n_done));
    if (n_sbe != 1 || n_dbe != 0)
      fail($sformatf("scrub pass reported %0d single-bit and %0d double-bit errors, expected 1 and 0", n_sbe,
                     n_dbe));
    if (n_fatal != 0) fail("the extrinsic RAM reported a fatal error");
    if (xw_word(10) !== word10)
      fail("word 10 not repaired by the scrub write-back");
    if (xw_word(20) !== (word20 ^ 64'h60))
      fail("word 20 with a double-bit error was written back");
    $display("scrub pass: %0d single-bit and %0d double-bit errors counted, word 10 repaired", n_sbe, n_dbe);
  endtask

  task automatic fail(input string text);
    $display("FAIL %s (cycle %0d)", text, cycle);
    errors++;
    if (errors >= max_errors) $fatal(1, "mismatch");
  endtask

  function automatic string find_file(input string name);
    string prefix[5] = '{"", "", "../", "../../", "../../../"};
    string root;
    if ($value$plusargs("root=%s", root)) prefix[0] = {root, "/"};
    foreach (prefix[i]) begin
      int fd = $fopen({prefix[i], name}, "r");
      if (fd != 0) begin
        $fclose(fd);
        return {prefix[i], name};
      end
    end
    return "";
  endfunction

  function automatic real gauss();
    real u1 = (real'($urandom_range(1_000_000, 1)) / 1_000_001.0);
    real u2 = (real'($urandom_range(1_000_000, 0)) / 1_000_001.0);
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  always @(posedge clk) cycle <= rst_n === 1'b1 ? cycle + 1 : 0;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog: %0d codewords accepted, %0d done", accept_count, done_count);
      $fatal(1, "watchdog");
    end
  end

  // llr memory of assembly, data two cycles after the read
  logic                   rd1_en;
  logic                   rd1_half;
  logic [TILE_ADDR_W-1:0] rd1_addr;
  logic                   rd1_dbe;
  logic                   rd1_first;

  // llr errors planted on the first pass of a codeword, which the decoder counts, and the
  // pulses it gives; a reset clears both, since a codeword cut short never counts its lines
  int                     exp_sbe = 0;
  int                     exp_dbe = 0;
  int                     got_sbe = 0;
  int                     got_dbe = 0;

  task automatic check_counts(input string where);
    repeat (64) @(negedge clk);
    $display("%s: %0d and %0d llr errors planted on first passes, %0d sbe and %0d dbe pulses", where,
             exp_sbe, exp_dbe, got_sbe, got_dbe);
    if (got_sbe != exp_sbe || got_dbe != exp_dbe)
      fail($sformatf("%s: %0d sbe and %0d dbe pulses for %0d and %0d planted llr errors", where, got_sbe,
                     got_dbe, exp_sbe, exp_dbe));
    exp_sbe = 0;
    exp_dbe = 0;
    got_sbe = 0;
    got_dbe = 0;
  endtask

  always @(posedge clk) begin
    logic sbe_now;
    rd1_en    <= rst_n && llr_rd_en;
    rd1_half  <= llr_rd_half;
    rd1_addr  <= llr_rd_addr;
    rd1_dbe   <= 1'b0;
    rd1_first <= half_reads[llr_rd_half] < half_tiles[llr_rd_half];
    if (rst_n && llr_rd_en) begin
      if (half_busy[llr_rd_half] != 2) fail($sformatf("llr read of half %0d, which holds no codeword", llr_rd_half));
      if (int'(llr_rd_addr[7:4]) >= half_n[llr_rd_half] / 4 || int'(llr_rd_addr[3:0]) >= half_n[llr_rd_half] / 4)
        fail($sformatf("llr read of tile %02x outside the %0d x %0d matrix", llr_rd_addr, half_n[llr_rd_half],
                       half_n[llr_rd_half]));
      rd1_dbe <= half_reads[llr_rd_half] == half_dbe_read[llr_rd_half];
      half_reads[llr_rd_half] <= half_reads[llr_rd_half] + 1;
      last_read[llr_rd_half] <= cycle;
    end
    llr_rd_data <= rd1_en ? llr_mem[rd1_half][rd1_addr] : 'x;
    // a flag on a later pass reads a word the first pass has already counted
    sbe_now = rd1_en && !rd1_dbe && $urandom_range(19) == 0;
    llr_rd_sbe  <= sbe_now;
    llr_rd_dbe  <= rd1_en && rd1_dbe;
    if (rst_n !== 1'b1) begin
      exp_sbe = 0;
      exp_dbe = 0;
    end else begin
      if (sbe_now && rd1_first) exp_sbe++;
      if (rd1_en && rd1_dbe && rd1_first) exp_dbe++;
    end
  end

  // hand-over and release
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      accept_count  <= 0;
      release_count <= 0;
    end
    if (rst_n && cycle == 0) begin
      first_ready <= cw_ready;
      first_init_done <= init_done;
    end
    if (rst_n && cycle == CLEAR_CYCLES && init_done !== 1'b0) fail("o_init_done high before the clear has ended");
    if (rst_n && cycle == CLEAR_CYCLES + 1 && init_done !== 1'b1) fail("o_init_done low after the clear");
    if (rst_n && cw.valid && cw_ready) begin
      accepted.push_back(pending.pop_front());
      inflight.push_back(int'(cw.half));
      accept_cycle.push_back(cycle);
      accept_count <= accept_count + 1;
    end
    if (rst_n && release_pulse) begin
      if (inflight.size() == 0) fail("release with no codeword in flight");
      else if (int'(release_half) != inflight[0])
        fail($sformatf("release of half %0d, expected half %0d", release_half, inflight[0]));
      else void'(inflight.pop_front());
      // a codeword is read once in each half-iteration the model runs, and a stop may leave
      // part of the next one in flight, never all of it
      if (half_reads[release_half] < half_passes[release_half] * half_tiles[release_half]
          || half_reads[release_half] >= (half_passes[release_half] + 1) * half_tiles[release_half])
        fail($sformatf("half %0d read %0d times for %0d half-iterations of %0d tiles", release_half,
                       half_reads[release_half], half_passes[release_half], half_tiles[release_half]));
      if (cycle - last_read[release_half] < 2)
        fail($sformatf("release of half %0d %0d cycles after its last read, before the data returned",
                       release_half, cycle - last_read[release_half]));
      half_busy[release_half] <= 0;
      release_count <= release_count + 1;
    end
    if (rst_n && (prot.tmr_err || prot.fatal))
      fail($sformatf("protection pulse %b without an injected error", prot));
    if (rst_n !== 1'b1) begin
      got_sbe = 0;
      got_dbe = 0;
    end else begin
      if (prot.sbe) got_sbe++;
      if (prot.dbe) got_dbe++;
    end
  end

  // hard-decision reads, data two cycles after the request
  logic                   hd1_en, hd2_en;
  logic [TILE_ADDR_W-1:0] hd1_addr, hd2_addr;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) checks <= 0;
    hd1_en   <= rst_n && hd_rd_en;
    hd1_addr <= hd_rd_addr;
    hd2_en   <= rst_n && hd1_en;
    hd2_addr <= hd1_addr;
    if (rst_n && hd2_en) begin
      logic [TILE_LLRS-1:0] expected;
      for (int r = 0; r < 4; r++)
        for (int c = 0; c < 4; c++)
          expected[r*4+c] = egress_cw.hd[4*hd2_addr[7:4]+r][4*hd2_addr[3:0]+c];
      checks <= checks + 1;
      if (hd_rd_data !== expected || hd_rd_dbe !== 1'b0)
        fail($sformatf("job %0d tile %02x: decisions %04x dbe %b, expected %04x dbe 0", egress_cw.job, hd2_addr,
                       hd_rd_data, hd_rd_dbe, expected));
    end
  end

  task automatic load_codeword(input case_t c, input int index, input int half, output expect_t e);
    int base = c.vector * VECTOR_WORDS + 1;
    int short_rows = int'(vectors[base-1][15:8]);
    int short_cols = int'(vectors[base-1][7:0]);
    for (int r = 0; r < 64; r++)
      for (int col = 0; col < 64; col++) begin
        int llr = 0;
        if (r < c.n && col < c.n) begin
          if (r < short_rows || col < short_cols) llr = LLR_MAX;
          else begin
            real v = (vectors[base+r][col] ? -c.mean : c.mean) + c.sigma * gauss();
            llr = $rtoi($floor(v + 0.5));
            llr = llr > LLR_MAX ? LLR_MAX : (llr < -LLR_MAX - 1 ? -LLR_MAX - 1 : llr);
          end
          tnd_tpc_dpi_set_llr(r, col, llr);
        end
        llr_mem[half][(r/4)*16+col/4][5*((r%4)*4+col%4)+:5] = LLR_W'(llr);
      end
    e.job = index % N_JOBS;
    e.n = c.n;
    e.half = half;
    e.iterations = tnd_tpc_dpi_decode(c.long_code, c.max_iter, int'(c.early_stop), longint'(c.alpha),
                                      longint'(c.beta));
    e.half_iterations = tnd_tpc_dpi_half_iterations();
    e.dbe = c.cw_dbe || c.dbe_read >= 0;
    e.ctrl = c.cw_dbe;
    for (int h = 0; h < tnd_tpc_dpi_half_iterations(); h++) begin
      entry_used[h]++;
      entry_values[h][c.beta[6*h+:6]]++;
    end
    for (int r = 0; r < 64; r++)
      for (int col = 0; col < 64; col++) e.hd[r][col] = r < c.n && col < c.n ? 1'(tnd_tpc_dpi_hd(r, col)) : 1'b0;

    // decoder work the case gives the model
    begin
      bit raw_error = 1'b0;
      bit sent = 1'b1;
      for (int r = 0; r < c.n; r++)
        for (int col = 0; col < c.n; col++)
          if ((llr_mem[half][(r/4)*16+col/4][5*((r%4)*4+col%4)+4]) != vectors[base+r][col]) raw_error = 1'b1;
      n_raw_errors += int'(raw_error);
      for (int r = 0; r < 64; r++) if (e.hd[r] != vectors[base+r]) sent = 1'b0;
      n_corrected += int'(raw_error && sent);
      n_early += int'(c.early_stop && e.iterations < (c.max_iter == 0 ? 1 : (c.max_iter > 4 ? 4 : c.max_iter)));
      n_first_half += int'(e.half_iterations == 1);
    end
  endtask

  task automatic random_cfg();
    cfg.alpha = 48'({$urandom(), $urandom()});
    cfg.beta = 48'({$urandom(), $urandom()});
    cfg.max_iter = 3'($urandom());
    cfg.early_stop = 1'($urandom());
    cw.dec = dec_cfg_t'({$urandom(), $urandom(), $urandom(), $urandom()});
  endtask

  // codeword source, as assembly
  task automatic source();
    foreach (cases[k]) begin
      case_t c = cases[k];
      int half = k % 2;
      expect_t e;
      repeat (c.gap) @(negedge clk);
      while (half_busy[half] != 0) @(negedge clk);
      load_codeword(c, k, half, e);
      half_busy[half] = 1;
      half_n[half] = c.n;
      half_reads[half] = 0;
      half_tiles[half] = (c.n / 4) * (c.n / 4);
      half_passes[half] = e.half_iterations;
      half_dbe_read[half] = c.dbe_read;
      pending.push_back(e);
      cfg.max_iter = 3'(c.max_iter);
      cfg.early_stop = c.early_stop;
      cfg.alpha = c.alpha;
      cfg.beta = c.beta;
      cw.valid = 1'b1;
      cw.half = 1'(half);
      cw.job = JOB_W'(e.job);
      cw.code = CODE_W'(c.code);
      cw.dbe = c.cw_dbe;
      cw.dec.max_iter = 3'(c.max_iter);
      cw.dec.early_stop = c.early_stop;
      cw.dec.alpha = c.alpha;
      cw.dec.beta = c.beta;
      cw.dec.code_entry = code_table[c.code];
      while (accept_count <= k) @(negedge clk);
      half_busy[half] = 2;
      cw.valid = 1'b0;
      cw.dbe = 1'b0;
      random_cfg();
    end
  endtask

  // egress side
  task automatic sink();
    for (int k = 0; k < cases.size(); k++) begin
      int tiles;
      while (!done.valid) @(negedge clk);
      repeat (cases[k].ready_delay) begin
        if (!done.valid) fail("o_done dropped before i_done_ready");
        @(negedge clk);
      end
      egress_cw = accepted.pop_front();
      if (int'(done.job) != egress_cw.job || int'(done.iterations) != egress_cw.iterations
          || done.dbe !== egress_cw.dbe || done.ctrl !== egress_cw.ctrl)
        fail($sformatf("o_done job %0d iterations %0d dbe %b ctrl %b, expected job %0d iterations %0d dbe %b ctrl %b",
                       done.job, done.iterations, done.dbe, done.ctrl, egress_cw.job, egress_cw.iterations,
                       egress_cw.dbe, egress_cw.ctrl));
      done_ready = 1'b1;
      @(negedge clk);
      done_ready = 1'b0;
      done_cycle.push_back(cycle);
      done_count++;
      tiles = egress_cw.n / 4;
      for (int tr = 0; tr < cases[k].read_rows; tr++) begin
        for (int tc = 0; tc < tiles; tc++) begin
          hd_rd_en = 1'b1;
          hd_rd_addr = TILE_ADDR_W'(tr * 16 + tc);
          @(negedge clk);
        end
        hd_rd_en = 1'b0;
        repeat (cases[k].row_gap) @(negedge clk);
      end
      hd_rd_en = 1'b0;
      repeat (2 + cases[k].release_delay) @(negedge clk);
      hd_release = 1'b1;
      @(negedge clk);
      hd_release = 1'b0;
    end
  endtask

  function automatic case_t make_case(input int vector, input int max_iter, input bit early_stop, input real ratio);
    case_t c;
    logic [7:0] shape = vectors[vector*VECTOR_WORDS][23:16];
    c.vector = vector;
    c.long_code = int'(shape != 0);
    c.n = c.long_code != 0 ? 64 : 32;
    c.code = c.long_code != 0 ? 2 * int'($urandom_range(3, 0)) : 2 * int'($urandom_range(3, 0)) + 1;
    c.max_iter = max_iter;
    c.early_stop = early_stop;
    c.alpha = {6'd32, 6'd32, 6'd32, 6'd29, 6'd22, 6'd16, 6'd10, 6'd0};
    c.beta = {6'd24, 6'd24, 6'd24, 6'd20, 6'd16, 6'd12, 6'd8, 6'd4};
    c.mean = 10.0;
    c.sigma = 10.0 / ratio;
    c.gap = 0;
    c.ready_delay = 0;
    c.row_gap = 0;
    c.read_rows = c.n / 4;
    c.release_delay = 0;
    c.cw_dbe = 1'b0;
    c.dbe_read = -1;
    return c;
  endfunction

  initial begin
    string path;
    automatic real ratios[3] = '{1.6, 1.9, 2.6};
    void'($value$plusargs("maxerrors=%d", max_errors));
    n_raw_errors = 0;
    n_corrected = 0;
    n_early = 0;
    n_first_half = 0;
    for (int h = 0; h < N_HALF_ITER; h++) begin
      entry_used[h] = 0;
      for (int v = 0; v < 64; v++) entry_values[h][v] = 0;
    end
    path = find_file("dv/tests/cases/tpc_codewords.hex");
    if (path == "") begin
      $display("FAIL dv/tests/cases/tpc_codewords.hex not found");
      $fatal(1, "no vectors");
    end
    $readmemh(path, vectors);

    // code entries carried with the codeword: even long, odd short, shortening fields the decoder ignores
    for (int i = 0; i < N_CODES; i++) begin
      code_table[i].long_code = 1'(i % 2 == 0);
      code_table[i].short_rows = 6'($urandom());
      code_table[i].short_cols = 6'($urandom());
    end

    // back-to-back (64,57)^2 at four iterations, early stop off, egress at full rate
    // egress reads the tile rows that hold information bits, as egress does
    for (int k = 0; k < N_TIMING; k++) begin
      automatic case_t c = make_case(8 * k, 4, 1'b0, 1.9);
      c.read_rows = c.n / 4 - 1;
      cases.push_back(c);
    end

    // random schedules, noise, shortening, early stop, stalls and dbe flags
    for (int k = 0; k < N_RANDOM; k++) begin
      automatic case_t c = make_case(k % N_VECTORS, int'($urandom_range(7, 0)), 1'($urandom()), ratios[k%3]);
      if (k % 4 != 0) begin
        c.alpha = 48'({$urandom(), $urandom()});
        c.beta = 48'({$urandom(), $urandom()});
      end
      c.gap = $urandom_range(3) == 0 ? int'($urandom_range(400, 0)) : 0;
      c.ready_delay = int'($urandom_range(12, 0));
      c.row_gap = $urandom_range(3) == 0 ? int'($urandom_range(30, 0)) : 0;
      c.read_rows = k % 7 == 3 ? int'($urandom_range(c.n / 4, 1)) : c.n / 4;
      c.release_delay = k % 5 == 2 ? int'($urandom_range(300, 1)) : 0;
      c.cw_dbe = k % 11 == 5;
      c.dbe_read = k % 13 == 7 ? int'($urandom_range((c.n / 4) * (c.n / 4) - 1, 0)) : -1;
      cases.push_back(c);
    end

    cfg = '0;
    cw = '0;
    done_ready = 1'b0;
    hd_rd_en = 1'b0;
    hd_rd_addr = '0;
    hd_release = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    scrub = '0;
    rst_n = 1'b1;
    repeat (CLEAR_CYCLES + 1) @(negedge clk);
    if (!init_done) fail("o_init_done low after the clear");

    fork
      source();
      sink();
    join
    total_checks += checks;

    begin
      automatic int worst = 0;
      automatic int decode = 0;
      automatic int done_to_done = 0;
      for (int k = 1; k < N_TIMING; k++) begin
        if (accept_cycle[k] - accept_cycle[k-1] > worst) worst = accept_cycle[k] - accept_cycle[k-1];
        if (done_cycle[k] - done_cycle[k-1] > done_to_done) done_to_done = done_cycle[k] - done_cycle[k-1];
      end
      decode = done_cycle[0] - accept_cycle[0];
      $display("decoder cycles, (64,57)^2, 4 iterations, back to back: %0d from one accepted codeword to the next",
               worst);
      $display("decoder cycles, (64,57)^2, 4 iterations: %0d from acceptance to the o_done handshake", decode);
      $display("decoder cycles, (64,57)^2, 4 iterations, back to back: %0d from one o_done handshake to the next",
               done_to_done);
      if (worst > CYCLE_LIMIT) fail($sformatf("decoder time %0d cycles above the limit of %0d", worst, CYCLE_LIMIT));
    end
    if (release_count != cases.size()) fail($sformatf("%0d releases for %0d codewords", release_count, cases.size()));
    total_codewords += cases.size();
    check_counts("back to back");

    // reset in the middle of a codeword, then a codeword offered in the first cycle after reset
    cases.delete();
    cases.push_back(make_case(0, 4, 1'b0, 1.9));
    fork
      source();
    join_none
    while (accept_count == 0) @(negedge clk);
    repeat (700) @(negedge clk);
    disable fork;
    rst_n = 1'b0;
    repeat (4) begin
      @(negedge clk);
      if (cw_ready !== 1'b0 || done.valid !== 1'b0 || release_pulse !== 1'b0)
        fail($sformatf("ready %b done %b release %b during reset", cw_ready, done.valid, release_pulse));
    end
    cw = '0;
    accepted.delete();
    pending.delete();
    inflight.delete();
    half_busy = '{0, 0};
    cases.delete();
    for (int k = 0; k < 3; k++) cases.push_back(make_case(k + 1, 3, 1'b1, 1.9));
    rst_n = 1'b1;
    fork
      source();
      sink();
    join
    $display("o_cw_ready %b, o_init_done %b in the first cycle after reset", first_ready, first_init_done);
    // the first edge with reset released counts as cycle 0, and the earliest acceptance follows the clear
    if (first_ready !== 1'b0 || first_init_done !== 1'b0)
      fail("o_cw_ready or o_init_done high before the first clock edge with reset released");
    if (accept_cycle[accept_cycle.size()-3] != CLEAR_CYCLES)
      fail($sformatf("codeword offered at reset release accepted in cycle %0d, not the first after the clear",
                     accept_cycle[accept_cycle.size()-3]));
    scrub_pass();
    if (release_count != cases.size()) fail($sformatf("%0d releases for %0d codewords", release_count, cases.size()));
    total_codewords += cases.size();
    total_checks += checks;
    check_counts("after the reset");
    // back-to-back codewords that mostly stop early, with egress at full rate, so the lines
    // dropped at a stop are in flight while the next codeword starts
    begin
      automatic int early_before = n_early;
      rst_n = 1'b0;
      repeat (4) @(negedge clk);
      cw = '0;
      accepted.delete();
      pending.delete();
      inflight.delete();
      half_busy = '{0, 0};
      cases.delete();
      for (int k = 0; k < 48; k++) begin
        automatic case_t c = make_case((5 * k) % N_VECTORS, 4, 1'b1, k % 4 == 3 ? 1.6 : 3.0);
        if (k % 5 == 4) c.max_iter = 2;
        if (k % 6 == 1) c.max_iter = 1;
        // egress holds o_done, pauses between tile rows or releases late
        if (k >= 16 && k % 3 == 0) c.ready_delay = int'($urandom_range(3000, 300));
        if (k >= 16 && k % 3 == 1) c.row_gap = int'($urandom_range(400, 40));
        if (k >= 16 && k % 3 == 2) c.release_delay = int'($urandom_range(2000, 200));
        cases.push_back(c);
      end
      rst_n = 1'b1;
      fork
        source();
        sink();
      join
      if (release_count != cases.size())
        fail($sformatf("%0d releases for %0d codewords", release_count, cases.size()));
      $display("early stop back to back: %0d of %0d codewords stopped early in the model", n_early - early_before,
               cases.size());
      if (n_early - early_before < cases.size() / 2)
        fail($sformatf("only %0d early stops in the back-to-back case", n_early - early_before));
      total_codewords += cases.size();
      total_checks += checks;
      check_counts("early stop back to back");
    end

    // unshortened (64,57)^2 codewords that stop after the first half-iteration, egress pausing
    // an odd number of cycles after every tile row it reads, so the next codeword's first pass
    // waits on egress and its lines leave the engines with gaps between them
    begin
      automatic int first_half_before = n_first_half;
      rst_n = 1'b0;
      repeat (4) @(negedge clk);
      cw = '0;
      accepted.delete();
      pending.delete();
      inflight.delete();
      half_busy = '{0, 0};
      cases.delete();
      for (int k = 0; k < 12; k++) begin
        automatic case_t c = make_case(8 * (k % 5), 4, 1'b1, 3.0);
        c.row_gap = 2 * int'($urandom_range(100, 20)) + 1;
        cases.push_back(c);
      end
      rst_n = 1'b1;
      fork
        source();
        sink();
      join
      if (release_count != cases.size())
        fail($sformatf("%0d releases for %0d codewords", release_count, cases.size()));
      $display("early stop behind a pausing egress: %0d of %0d codewords stopped after one half-iteration",
               n_first_half - first_half_before, cases.size());
      if (n_first_half - first_half_before < cases.size() / 2)
        fail($sformatf("only %0d stops after one half-iteration behind a pausing egress",
                       n_first_half - first_half_before));
      total_codewords += cases.size();
      total_checks += checks;
      check_counts("behind a pausing egress");
    end

    for (int h = 0; h < N_HALF_ITER; h++) begin
      automatic int distinct = 0;
      for (int v = 0; v < 64; v++) distinct += int'(entry_values[h][v] != 0);
      $display("half-iteration %0d: run in %0d codewords, %0d distinct beta values", h, entry_used[h], distinct);
      if (entry_used[h] < 8) fail($sformatf("alpha and beta entry %0d exercised by only %0d codewords", h,
                                            entry_used[h]));
    end
    $display("model: %0d codewords with channel errors, %0d of them decoded to the sent codeword, %0d early stops",
             n_raw_errors, n_corrected, n_early);
    if (errors != 0) $fatal(1, $sformatf("%0d mismatches", errors));
    $display("PASS tb_tpc_decoder: %0d codewords, %0d tile checks, reset mid-codeword", total_codewords,
             total_checks);
    $finish;
  end

endmodule
