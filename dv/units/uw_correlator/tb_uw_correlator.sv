module tb_uw_correlator;
  import tnd_pkg::*;

  localparam int N_REQ = 40;
  localparam int WATCHDOG = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic        [      7:0]               threshold;
  logic        [N_UWS-1:0][2*UW_LEN-1:0] uw_table;
  det_req_t                              req;
  buf_rd_req_t                           rd;
  logic                                  rd_ready;
  buf_rd_rsp_t                           rd_rsp;
  det_rsp_t                              det;
  prot_evt_t                             prot;

  tnd_uw_correlator dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_uw_threshold(threshold),
      .i_uw_table    (uw_table),
      .i_req         (req),
      .o_rd          (rd),
      .i_rd_ready    (rd_ready),
      .i_rd          (rd_rsp),
      .o_det         (det),
      .o_prot        (prot)
  );

  int errors;
  int cycle;

  task automatic fail(input string msg);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, msg);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "FAIL watchdog expired");
  end

  // buffer: every read is taken at once and answered two cycles later
  buf_rd_rsp_t rsp_pipe[2];

  always @(posedge clk) begin
    buf_rd_rsp_t r;
    r = '0;
    if (rd.valid && rd_ready) begin
      r.valid = 1'b1;
      for (int k = 0; k < WORD_W / 32; k++) r.data[k*32+:32] = $urandom();
    end
    rd_rsp      <= rsp_pipe[1];
    rsp_pipe[1] <= rsp_pipe[0];
    rsp_pipe[0] <= r;
  end

  // results, and the protection pulses
  int       n_results;
  int       got_count  [int];
  det_rsp_t got        [int];
  int       got_cycle  [int];
  int       order      [$];
  int       n_sbe;
  int       n_dbe;
  int       n_fatal;

  always @(posedge clk) begin
    if (rst_n) begin
      n_sbe   += int'(prot.sbe);
      n_dbe   += int'(prot.dbe);
      n_fatal += int'(prot.fatal);
      if (det.valid) begin
        int id;
        id = int'(det.job);
        n_results++;
        if (got_count.exists(id)) got_count[id]++;
        else got_count[id] = 1;
        got[id]       = det;
        got_cycle[id] = cycle;
        order.push_back(id);
      end
    end
  end

  // request k goes to job k and carrier k mod 32
  task automatic send(input int k);
    det_req_t r;
    r         = '0;
    r.valid   = 1'b1;
    r.job     = JOB_W'(k);
    r.carrier = CARRIER_W'(k % N_CARRIERS);
    r.uw      = UW_IDX_W'(k % N_UWS);
    r.page[0] = PAGE_W'(3 * k);
    r.page[1] = PAGE_W'(3 * k + 1);
    r.page[2] = PAGE_W'(3 * k + 2);
    req <= r;
    @(posedge clk);
    req <= '0;
  endtask

  // two bits of the word at a queue pointer, or one
`define FLIP(FIFO, PTR, TWO) \
    begin \
      FIFO.mem[PTR][3] = !FIFO.mem[PTR][3]; \
      if (TWO) FIFO.mem[PTR][5] = !FIFO.mem[PTR][5]; \
    end

  function automatic int last_ptr(input int wr_ptr, input int depth);
    return (wr_ptr + depth - 1) % depth;
  endfunction

  task automatic check_one(input int id, input bit detected_ok, input bit dbe, input bit lost);
    if (!got_count.exists(id)) begin
      fail($sformatf("request %0d got no result", id));
    end else begin
      if (got_count[id] != 1) fail($sformatf("request %0d got %0d results", id, got_count[id]));
      if (int'(got[id].carrier) != id % N_CARRIERS)
        fail($sformatf("request %0d answered for carrier %0d", id, got[id].carrier));
      if (!detected_ok && got[id].detected) fail($sformatf("request %0d detected", id));
      if (got[id].dbe !== dbe) fail($sformatf("request %0d dbe %0d, expected %0d", id, got[id].dbe, dbe));
      if (got[id].lost !== lost)
        fail($sformatf("request %0d lost %0d, expected %0d", id, got[id].lost, lost));
    end
  endtask

  initial begin
    int seed;
    int t;
    int p;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));
    errors    = 0;
    cycle     = 0;
    n_results = 0;
    threshold = 8'd40;
    rd_ready  = 1'b1;
    req       = '0;
    rsp_pipe[0] = '0;
    rsp_pipe[1] = '0;
    for (int u = 0; u < N_UWS; u++)
      for (int k = 0; k < 2 * UW_LEN / 32; k++) uw_table[u][k*32+:32] = $urandom();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // request 0 is taken at once, requests 1 to 32 wait in the queue, and every later one
    // finds 32 waiting and is spilled. errors are planted right after each push:
    //   request 1: single errors in its request word and in its tag word (two counts)
    //   request 2: double error in its request word (lost, dbe, fatal)
    //   request 3: double error in its tag word (served, one dbe)
    //   request 33: double error in spill copy 0 (answered from copy 1 with dbe)
    //   request 34: double errors in both spill copies (no answer, fatal)
    for (int k = 0; k < N_REQ; k++) begin
      send(k);
      @(negedge clk);
      if (k >= 1 && k <= 32 && dut.q_full !== (k == 32))
        fail($sformatf("request queue full %0d after %0d waiting requests", dut.q_full, k));
      if (k == 1 || k == 2) begin
        p = last_ptr(int'(dut.u_queue.u_fifo.wr_ptr_r), N_CARRIERS);
        `FLIP(dut.u_queue.u_fifo, p, k == 2)
        if (k == 1) `FLIP(dut.u_tag.u_fifo, p, 1'b0)
      end
      if (k == 3) begin
        p = last_ptr(int'(dut.u_tag.u_fifo.wr_ptr_r), N_CARRIERS);
        `FLIP(dut.u_tag.u_fifo, p, 1'b1)
      end
      if (k == 33 || k == 34) begin
        if (dut.spill_empty[0]) fail($sformatf("request %0d was not spilled", k));
        p = last_ptr(int'(dut.g_spill[0].u_spill.u_fifo.wr_ptr_r), 4);
        `FLIP(dut.g_spill[0].u_spill.u_fifo, p, 1'b1)
        if (k == 34) `FLIP(dut.g_spill[1].u_spill.u_fifo, p, 1'b1)
      end
    end

    // every queued request gets its result
    t = 0;
    while (n_results < N_REQ - 1 && t < 50_000) begin
      @(posedge clk);
      t++;
    end
    repeat (200) @(posedge clk);
    $display("%0d results for %0d requests after %0d cycles", n_results, N_REQ, t);

    for (int k = 0; k < N_REQ; k++) begin
      if (k == 34) begin
        if (got_count.exists(k)) fail("request 34 with both spill copies broken was answered");
      end else if (k == 2) begin
        check_one(k, 1'b0, 1'b1, 1'b1);
      end else if (k >= 33) begin
        check_one(k, 1'b0, (k == 33), 1'b0);
        if (got_count.exists(k) && got_cycle[k] > got_cycle[1])
          fail($sformatf("spilled request %0d answered after queued request 1", k));
      end else begin
        check_one(k, 1'b1, 1'b0, 1'b0);
      end
    end

    // queued requests answer in order
    begin
      int last;
      last = -1;
      foreach (order[i]) begin
        if (order[i] <= 32) begin
          if (order[i] <= last) fail($sformatf("result %0d after %0d", order[i], last));
          last = order[i];
        end
      end
    end

    if (n_sbe != 2) fail($sformatf("%0d sbe pulses for two single errors in one request", n_sbe));
    if (n_dbe != 5) fail($sformatf("%0d dbe pulses for five double errors", n_dbe));
    if (n_fatal != 2) fail($sformatf("%0d fatal pulses, expected 2", n_fatal));
    $display("protection pulses: sbe %0d dbe %0d fatal %0d", n_sbe, n_dbe, n_fatal);

    if (errors == 0) begin
      $display("PASS tb_uw_correlator seed %0d", seed);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_uw_correlator: %0d errors", errors);
    end
  end

endmodule
