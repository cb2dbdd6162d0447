module tb_top;
  import tnd_pkg::*;
  import tnd_tb_pkg::*;

  logic                    clk;
  logic                    rst_n;
  logic                    chan_tvalid;
  logic [31:0]             chan_tdata;
  logic [CARRIER_W-1:0]    chan_tuser;
  logic                    file_tick;
  logic                    sf_tick;
  logic [SLOT_W-1:0]       slot_count;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [APB_ADDR_W-1:0]   paddr;
  logic [APB_DATA_W-1:0]   pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [2:0]              pprot;
  logic                    pready;
  logic [APB_DATA_W-1:0]   prdata;
  logic                    pslverr;
  logic                    sw_tvalid;
  logic                    sw_tready;
  logic [AXO_W-1:0]        sw_tdata;
  logic [AXO_W/8-1:0]      sw_tkeep;
  logic                    sw_tlast;
  logic [1:0]              sw_tuser;
  logic                    irq;

  // 2 ns clock
  initial clk = 1'b0;
  always #1 clk = ~clk;

  tnd_top u_dut (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_chan_tvalid(chan_tvalid),
    .i_chan_tdata (chan_tdata),
    .i_chan_tuser (chan_tuser),
    .i_sf_tick    (sf_tick),
    .i_slot_count (slot_count),
    .i_psel       (psel),
    .i_penable    (penable),
    .i_pwrite     (pwrite),
    .i_paddr      (paddr),
    .i_pwdata     (pwdata),
    .i_pstrb      (pstrb),
    .i_pprot      (pprot),
    .o_pready     (pready),
    .o_prdata     (prdata),
    .o_pslverr    (pslverr),
    .o_sw_tvalid  (sw_tvalid),
    .i_sw_tready  (sw_tready),
    .o_sw_tdata   (sw_tdata),
    .o_sw_tkeep   (sw_tkeep),
    .o_sw_tlast   (sw_tlast),
    .o_sw_tuser   (sw_tuser),
    .o_irq        (irq)
  );

  tnd_apb_bfm u_apb (
    .i_clk    (clk),
    .o_psel   (psel),
    .o_penable(penable),
    .o_pwrite (pwrite),
    .o_paddr  (paddr),
    .o_pwdata (pwdata),
    .o_pstrb  (pstrb),
    .o_pprot  (pprot),
    .i_pready (pready),
    .i_prdata (prdata),
    .i_pslverr(pslverr)
  );

  tnd_chan_bfm u_chan (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .o_tvalid(chan_tvalid),
    .o_tdata (chan_tdata),
    .o_tuser (chan_tuser),
    .o_tick  (file_tick)
  );

  tnd_timing_bfm #(
    .MIN_GAP(SWEEP_CYCLES)
  ) u_timing (
    .i_clk       (clk),
    .i_ext_tick  (file_tick),
    .o_sf_tick   (sf_tick),
    .o_slot_count(slot_count)
  );

  tnd_switch_bfm u_switch (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_tvalid(sw_tvalid),
    .o_tready(sw_tready),
    .i_tdata (sw_tdata),
    .i_tkeep (sw_tkeep),
    .i_tlast (sw_tlast),
    .i_tuser (sw_tuser)
  );

  tnd_scoreboard u_sb (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_tvalid(sw_tvalid),
    .i_tready(sw_tready),
    .i_tdata (sw_tdata),
    .i_tkeep (sw_tkeep),
    .i_tlast (sw_tlast),
    .i_tuser (sw_tuser)
  );

  tnd_model_mon u_model_mon (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_chan_tvalid(chan_tvalid),
    .i_chan_tdata (chan_tdata),
    .i_chan_tuser (chan_tuser),
    .i_sf_tick    (sf_tick),
    .i_slot_count (slot_count),
    .i_psel       (psel),
    .i_penable    (penable),
    .i_pwrite     (pwrite),
    .i_paddr      (paddr),
    .i_pwdata     (pwdata),
    .i_pstrb      (pstrb),
    .i_pready     (pready),
    .i_pslverr    (pslverr)
  );

  `include "tb_regs.svh"

  string       test_name;
  string       case_dir;
  int unsigned n_errors;
  longint      cycle;
  longint      watchdog_limit;
  string       first_error;

  initial begin
    cycle          = 0;
    n_errors       = 0;
    watchdog_limit = 2_000_000;
    first_error    = "";
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog_limit) begin
      $display("FAIL %s watchdog after %0d cycles", test_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  // irq and switch outputs known once out of reset
  always @(posedge clk) begin
    if (rst_n === 1'b1 && (^{irq, sw_tvalid, pready} === 1'bx))
      error($sformatf("unknown control output irq %b tvalid %b pready %b", irq, sw_tvalid, pready));
  end

  bit apb_trace;
  initial apb_trace = $test$plusargs("apb_trace");
  always @(posedge clk)
    if (apb_trace)
      $display("%0t rst %b psel %b en %b wr %b addr %04h pready %b prdata %08h slverr %b tick %b", $time,
               rst_n, psel, penable, pwrite, paddr, pready, prdata, pslverr, sf_tick);


  function automatic void error(input string msg);
    if (n_errors == 0) first_error = msg;
    n_errors++;
    $display("ERROR: %s (cycle %0d)", msg, cycle);
  endfunction

  function automatic void check(input bit cond, input string msg);
    if (!cond) error(msg);
  endfunction

  task automatic wait_cycles(input longint n);
    repeat (n) @(posedge clk);
  endtask

  // reset held for n cycles; returns right after the edge that ends it, so the caller's next
  // drive lands in the first cycle out of reset
  task automatic apply_reset(input int n = 8);
    rst_n <= 1'b0;
    repeat (n) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // ram model arrays found by name at run time
  import "DPI-C" context function int tb_flip_bit(input string path, input int word,
                                                  input int bit_index);
  import "DPI-C" context function int tb_word_bits(input string path, input int word);
  import "DPI-C" context function int tb_get_bit(input string path, input int word,
                                                 input int bit_index);
  import "DPI-C" context function int tb_flip_vector_bit(input string path, input int bit_index);
  import "DPI-C" context function int tb_vector_bits(input string path);
  import "DPI-C" context function int tb_find_memories(input string name);
  import "DPI-C" context function string tb_memory_path(input int index);

  // The simulator treats a public register as a primary input and settles the logic it feeds only
  // at the start of the next time step, after sampling the operands of the concurrent assertions.
  // An upset is therefore given a time step of its own before the next rising edge, so that the
  // edge samples the settled logic as the flops take it.
  task automatic upset_copy_bit(input string path, input int bit_index, output int status);
    status = tb_flip_vector_bit(path, bit_index);
    #0.1ns;
  endtask

  string memories[$];

  function automatic void find_memories();
    int n;
    memories.delete();
    n = tb_find_memories("mem");
    for (int k = 0; k < n; k++) memories.push_back(tb_memory_path(k));
  endfunction

  // flip one bit of one word of a named ram model array
  function automatic void flip_mem_bit(input string path, input int word, input int bit_index);
    int rc;
    rc = tb_flip_bit(path, word, bit_index);
    if (rc != 0) error($sformatf("cannot flip bit %0d of %s[%0d] (%0d)", bit_index, path, word, rc));
  endfunction

  `include "tb_tests.svh"
  `include "tb_tests_order.svh"
  `include "tb_tests_protect.svh"
  `include "tb_tests_perf.svh"
  `include "tb_tests_signal.svh"
  `include "tb_tests_queues.svh"
  `include "tb_tests_faults.svh"
  `include "tb_tests_symlink.svh"
  `include "tb_tests_sweep.svh"
  `include "tb_tests_closure.svh"
  `include "tb_tests_reach.svh"
  `include "tb_tests_guard.svh"
  `include "tb_tests_hang.svh"
  `include "tb_tests_lost.svh"
  `include "tb_tests_upset.svh"
  `include "tb_tests_settings.svh"
  `include "tb_tests_fullrate.svh"
  `include "tb_tests_soak.svh"
  `include "tb_tests_uwplace.svh"
  `include "tb_tests_hold.svh"
  `include "tb_tests_runvisit.svh"
  `include "tb_tests_unserved.svh"
  `include "tb_tests_fullvisit.svh"

  initial begin
    string line;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "reset_values";
    // each test writes its own case folder, so tests that share a case can run side by side
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = {"cases/", test_name};
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    $display("test %s", test_name);

    test_done = 1'b0;
    test_started = 1'b1;
    #1;
    if (test_claimed) wait (test_done);
    else error($sformatf("unknown test %s", test_name));

    u_sb.final_check();
    n_errors += u_sb.n_errors + u_apb.n_mismatch + u_apb.n_timeout + u_switch.n_protocol_err +
        u_switch.n_reset_valid;
    if (u_sb.n_errors != 0 && first_error == "") first_error = "scoreboard mismatch";
    if (u_apb.n_mismatch + u_apb.n_timeout != 0 && first_error == "") first_error = "apb mismatch";
    if (u_switch.n_protocol_err + u_switch.n_reset_valid != 0 && first_error == "")
      first_error = "switch protocol";
    if (n_errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s %0d errors, first: %s", test_name, n_errors, first_error);
      $fatal(1, "test failed");
    end
  end

endmodule
