module tb_seq_ctx_c;
  import tnd_pkg::*;
  import tnd_seq_pkg::*;

  localparam int C_W = $bits(ctx_c_t);
  localparam int C_CHECK_W = secded_check_w(C_W);
  localparam int OWN_W = $bits(ctx_own_t);
  localparam int ROUNDS = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic                   re;
  logic   [CARRIER_W-1:0] raddr;
  ctx_c_t                 rd_c;
  logic                   lost;
  ctx_c_t                 code_data;
  logic   [ C_CODE_W-1:0] code;
  logic                   we;
  logic   [CARRIER_W-1:0] waddr;
  ctx_c_t                 wdata;
  logic   [ C_CODE_W-1:0] wcode;
  logic                   c_sbe;
  logic                   c_dbe;
  logic                   own_sbe;
  logic                   own_dbe;
  logic                   tmr_err;

  tnd_seq_ctx_c dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_re       (re),
      .i_raddr    (raddr),
      .o_c        (rd_c),
      .o_lost     (lost),
      .i_code_data(code_data),
      .o_code     (code),
      .i_we       (we),
      .i_waddr    (waddr),
      .i_wdata    (wdata),
      .i_wcode    (wcode),
      .o_c_sbe    (c_sbe),
      .o_c_dbe    (c_dbe),
      .o_own_sbe  (own_sbe),
      .o_own_dbe  (own_dbe),
      .o_tmr_err  (tmr_err)
  );

  int errors;
  int n_sbe;
  int n_dbe;
  int n_lost;
  int n_reads;
  int want_sbe;
  int want_dbe;
  int want_lost;

  task automatic fail(input string msg);
    errors++;
    $display("FAIL %s", msg);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      n_sbe  <= n_sbe + int'(c_sbe) + int'(own_sbe);
      n_dbe  <= n_dbe + int'(c_dbe) + int'(own_dbe);
      n_lost <= n_lost + int'(lost);
      if (tmr_err) fail("read strobe copies disagree");
    end
  end

  function automatic ctx_c_t random_row();
    logic [63:0] bits;
    bits = {$urandom(), $urandom()};
    return ctx_c_t'(bits[C_W-1:0]);
  endfunction

  // the row is encoded one cycle and written the next, as stages 8 and 9 do; flip is applied to
  // the written data and code after the encode, like an upset of the stage-9 register
  task automatic write_row(input int carrier, input ctx_c_t row,
                           input logic [C_W+C_CODE_W-1:0] flip);
    logic [C_CODE_W-1:0] row_code;
    @(negedge clk);
    code_data = row;
    @(posedge clk);
    row_code = code;
    @(negedge clk);
    we    = 1'b1;
    waddr = CARRIER_W'(carrier);
    {wcode, wdata} = {row_code, row} ^ flip;
    @(negedge clk);
    we = 1'b0;
  endtask

  task automatic read_row(input int carrier, output ctx_c_t row);
    @(negedge clk);
    re    = 1'b1;
    raddr = CARRIER_W'(carrier);
    @(negedge clk);
    re  = 1'b0;
    row = rd_c;
    n_reads++;
  endtask

  function automatic logic [C_W+C_CODE_W-1:0] flips(input int n, input int lo, input int hi);
    logic [C_W+C_CODE_W-1:0] f;
    f = '0;
    while ($countones(f) < n) f[lo+($urandom()%(hi-lo+1))] = 1'b1;
    return f;
  endfunction

  function automatic ctx_c_t lost_row(input ctx_c_t row);
    ctx_c_t r;
    r          = '0;
    r.job_ok   = row.job_ok;
    r.aborted  = row.aborted;
    r.det_sent = row.det_sent;
    r.live     = row.live;
    return r;
  endfunction

  // row bits: data of c, its check bits, the second code's data, its check bits
  localparam int C_TOP = C_W + C_CHECK_W - 1;
  localparam int OWN_LO = C_W + C_CHECK_W;
  localparam int ROW_TOP = C_W + C_CODE_W - 1;

  initial begin
    ctx_c_t row;
    ctx_c_t got;
    ctx_c_t want;
    int     kind;
    int     carrier;
    re        = 1'b0;
    raddr     = '0;
    we        = 1'b0;
    waddr     = '0;
    wdata     = '0;
    wcode     = '0;
    code_data = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int k = 0; k < ROUNDS; k++) begin
      carrier = $urandom() % N_CARRIERS;
      row     = random_row();
      kind    = k % 7;
      case (kind)
        // clean row
        0: begin
          write_row(carrier, row, '0);
          want = row;
        end
        // one flip of the c part or its code, corrected
        1: begin
          write_row(carrier, row, flips(1, 0, C_TOP));
          want = row;
          want_sbe++;
        end
        // two flips of the c part: the row is lost and keeps its ownership bits
        2: begin
          write_row(carrier, row, flips(2, 0, C_TOP));
          want = lost_row(row);
          want_dbe++;
          want_lost++;
        end
        // one flip of the second code, corrected
        3: begin
          write_row(carrier, row, flips(1, OWN_LO, ROW_TOP));
          want = row;
          want_sbe++;
        end
        // two flips of the second code: counted, row used as read
        4: begin
          write_row(carrier, row, flips(2, OWN_LO, ROW_TOP));
          want = row;
          want_dbe++;
        end
        // one flip in each code, both corrected
        5: begin
          write_row(carrier, row, flips(1, 0, C_TOP) | flips(1, OWN_LO, ROW_TOP));
          want = row;
          want_sbe += 2;
        end
        // both codes lost: the capture is taken to own nothing
        default: begin
          write_row(carrier, row, flips(2, 0, C_TOP) | flips(2, OWN_LO, ROW_TOP));
          want = '0;
          want_dbe += 2;
          want_lost++;
        end
      endcase
      read_row(carrier, got);
      if (got != want)
        fail($sformatf(
             "round %0d kind %0d carrier %0d: read %h, expected %h", k, kind, carrier, got, want));
    end

    // the counts settle one cycle after the last read
    repeat (2) @(negedge clk);
    $display("%0d reads, sbe %0d (expected %0d), dbe %0d (expected %0d), lost %0d (expected %0d)",
             n_reads, n_sbe, want_sbe, n_dbe, want_dbe, n_lost, want_lost);
    if (n_sbe != want_sbe) fail("single-bit error count");
    if (n_dbe != want_dbe) fail("double-bit error count");
    if (n_lost != want_lost) fail("lost row count");
    if (errors == 0) begin
      $display("PASS tb_seq_ctx_c");
      $finish;
    end else begin
      $fatal(1, "FAIL tb_seq_ctx_c: %0d errors", errors);
    end
  end

endmodule
