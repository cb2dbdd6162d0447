module tnd_model_mon
  import tnd_pkg::*;
(
  input logic                    i_clk,
  input logic                    i_rst_n,
  input logic                    i_chan_tvalid,
  input logic [31:0]             i_chan_tdata,
  input logic [CARRIER_W-1:0]    i_chan_tuser,
  input logic                    i_sf_tick,
  input logic [SLOT_W-1:0]       i_slot_count,
  input logic                    i_psel,
  input logic                    i_penable,
  input logic                    i_pwrite,
  input logic [APB_ADDR_W-1:0]   i_paddr,
  input logic [APB_DATA_W-1:0]   i_pwdata,
  input logic [APB_DATA_W/8-1:0] i_pstrb,
  input logic                    i_pready,
  input logic                    i_pslverr
);

  import "DPI-C" function void tnd_model_reset();
  import "DPI-C" function void tnd_model_reset_release(input longint cycle);
  import "DPI-C" function void tnd_model_advance(input longint cycle);
  import "DPI-C" function void tnd_model_apb_write(input longint cycle, input int addr, input int data,
                                                   input int strb);
  import "DPI-C" function void tnd_model_tick(input longint cycle, input int slot);
  import "DPI-C" function void tnd_model_beat(input longint cycle, input int carrier, input int tdata);
  import "DPI-C" function void tnd_model_dump_dir(input string dir);
  import "DPI-C" function void tnd_model_follow(input int on);
  import "DPI-C" function void tnd_model_job(input longint cycle, input int carrier, input int bank,
                                             input int plan_idx, input int slot, input int drop, input int gnt,
                                             input int job);
  import "DPI-C" function void tnd_model_job_close(input longint cycle, input int job, input int aborted,
                                                   input int cause);
  import "DPI-C" function void tnd_model_det(input longint cycle, input int carrier, input int job,
                                             input int detected, input int offset, input int frac,
                                             input int coarse_freq, input int sbe, input int dbe,
                                             input int lost);
  import "DPI-C" function void tnd_model_mem_flags(input int on);
  import "DPI-C" function void tnd_model_fault(input longint cycle, input int memory, input int word,
                                               input int n_bits);

  longint      cycle;
  bit          enable;
  bit          follow;
  bit          was_reset;
  bit          mem_flags;
  int          trace_fd;
  string       trace_name;
  string       dump_name;
  int unsigned n_beats;
  int unsigned n_writes;
  int unsigned n_ticks;
  int unsigned n_resets;

  initial begin
    cycle     = 0;
    enable    = !$test$plusargs("model_off");
    follow    = enable && !$test$plusargs("model_alone");
    was_reset = 1'b0;
    mem_flags = 1'b1;
    trace_fd  = 0;
    n_beats   = 0;
    n_writes  = 0;
    n_ticks   = 0;
    n_resets  = 0;
    if ($value$plusargs("model_trace=%s", trace_name)) begin
      trace_fd = $fopen(trace_name, "w");
      if (trace_fd == 0) $display("ERROR: model monitor cannot write %s", trace_name);
    end
    if ($value$plusargs("model_dump=%s", dump_name)) tnd_model_dump_dir(dump_name);
    if (follow) begin
      tnd_model_follow(1);
      if (trace_fd != 0) $fdisplay(trace_fd, "f 0");
    end
  end

  // events of one cycle go to the model in the order reset release, write, tick, beat, and the
  // model then runs up to the end of that cycle
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (i_rst_n !== 1'b1) begin
      if (!was_reset && enable) tnd_model_reset();
      was_reset <= 1'b1;
    end else if (enable) begin
      if (was_reset) begin
        was_reset <= 1'b0;
        n_resets++;
        tnd_model_reset_release(cycle);
        if (trace_fd != 0) $fdisplay(trace_fd, "r %0d", cycle);
      end
      if (i_psel === 1'b1 && i_penable === 1'b1 && i_pwrite === 1'b1 && i_pready === 1'b1 &&
          i_pslverr === 1'b0) begin
        n_writes++;
        tnd_model_apb_write(cycle, int'(i_paddr), int'(i_pwdata), int'(i_pstrb));
        if (trace_fd != 0) $fdisplay(trace_fd, "w %0d %h %h %h", cycle, i_paddr, i_pwdata, i_pstrb);
      end
      if (i_sf_tick === 1'b1) begin
        n_ticks++;
        tnd_model_tick(cycle, int'(i_slot_count));
        if (trace_fd != 0) begin
          $fdisplay(trace_fd, "t %0d %h", cycle, i_slot_count);
          $fflush(trace_fd);
        end
      end
      if (i_chan_tvalid === 1'b1) begin
        n_beats++;
        tnd_model_beat(cycle, int'(i_chan_tuser), int'(i_chan_tdata));
        if (trace_fd != 0) $fdisplay(trace_fd, "b %0d %0d %h", cycle, i_chan_tuser, i_chan_tdata);
      end
      if (follow) follow_boundary();
      if (tb_top.u_sb.model_mem_flags !== mem_flags) begin
        mem_flags = tb_top.u_sb.model_mem_flags;
        tnd_model_mem_flags(int'(mem_flags));
        if (trace_fd != 0) $fdisplay(trace_fd, "m %0d %0d", cycle, mem_flags);
      end
      tnd_model_advance(cycle);
    end
  end

  // job grants, closes and detection reports between the sequencer and the buffer, which depend on
  // decoder timing and switch backpressure that a transaction-level model does not predict
  task automatic follow_boundary();
    job_req_t   request;
    job_rsp_t   response;
    job_close_t close;
    det_rsp_t   report;
    request  = tb_top.u_dut.job_req;
    response = tb_top.u_dut.job_rsp;
    close    = tb_top.u_dut.job_close;
    report   = tb_top.u_dut.det;
    if (request.valid === 1'b1) begin
      tnd_model_job(cycle, int'(request.carrier), int'(request.bank), int'(request.plan_idx),
                    int'(request.slot), int'(request.drop), int'(response.gnt), int'(response.job));
      if (trace_fd != 0)
        $fdisplay(trace_fd, "j %0d %0d %0d %0d %h %0d %0d %0d", cycle, request.carrier, request.bank,
                  request.plan_idx, request.slot, request.drop, response.gnt, response.job);
    end
    if (close.valid === 1'b1) begin
      tnd_model_job_close(cycle, int'(close.job), int'(close.aborted), int'(close.cause));
      if (trace_fd != 0)
        $fdisplay(trace_fd, "c %0d %0d %0d %0d", cycle, close.job, close.aborted, close.cause);
    end
    if (report.valid === 1'b1) begin
      int offset;
      int frac;
      int coarse_freq;
      offset      = int'($signed(report.offset));
      frac        = int'($signed(report.frac));
      coarse_freq = int'($signed(report.coarse_freq));
      tnd_model_det(cycle, int'(report.carrier), int'(report.job), int'(report.detected), offset, frac,
                    coarse_freq, int'(report.sbe), int'(report.dbe), int'(report.lost));
      if (trace_fd != 0)
        $fdisplay(trace_fd, "d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle, report.carrier, report.job,
                  report.detected, offset, coarse_freq, report.sbe, report.dbe, report.lost, frac);
    end
  endtask

  // an error the testbench has just planted, from its own record of the flip; a flip between two edges is seen
  // by reads from the next edge, which the monitor reports with its current count
  function automatic void note_fault(input int memory, input int word, input int n_bits);
    if (!enable) return;
    tnd_model_fault(cycle, memory, word, n_bits);
    if (trace_fd != 0) $fdisplay(trace_fd, "e %0d %0d %0d %0d", cycle, memory, word, n_bits);
  endfunction

  final begin
    if (trace_fd != 0) $fclose(trace_fd);
  end

endmodule
