  // capture page grants in a row, and page requests refused
  bit reach_on = 1'b0;
  int reach_run;
  int reach_run_max;
  int reach_refused;

  always @(posedge clk) begin
    if (reach_on && rst_n === 1'b1) begin
      if (u_dut.fe_page_req && u_dut.fe_page_gnt) begin
        reach_run++;
        if (reach_run > reach_run_max) reach_run_max = reach_run;
      end else begin
        reach_run = 0;
      end
      if (u_dut.fe_page_req && !u_dut.fe_page_gnt) reach_refused++;
    end
  end

  // 32 captures opened on the same sample in consecutive cycles take every page they ask for
  task automatic test_aligned_captures();
    reach_run     = 0;
    reach_run_max = 0;
    reach_refused = 0;
    reach_on      = 1'b1;
    perf_traffic("aligned_captures", 100, 600_000, 1'b0);
    reach_on = 1'b0;
    check(perf_n_headers == 64, $sformatf("%0d headers for 64 bursts", perf_n_headers));
    check(reach_run_max >= N_CARRIERS,
          $sformatf("longest run of capture page grants %0d cycles, the case needs %0d", reach_run_max,
                    N_CARRIERS));
    check(reach_refused == 0, $sformatf("%0d capture page requests refused", reach_refused));
    $display("  aligned captures: longest run of page grants %0d cycles, %0d refused", reach_run_max,
             reach_refused);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "aligned_captures") begin
      test_claimed = 1'b1;
      test_aligned_captures();
      test_done = 1'b1;
    end
  end
