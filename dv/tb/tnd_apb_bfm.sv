module tnd_apb_bfm
  import tnd_pkg::*;
(
  input  logic                    i_clk,
  output logic                    o_psel,
  output logic                    o_penable,
  output logic                    o_pwrite,
  output logic [APB_ADDR_W-1:0]   o_paddr,
  output logic [APB_DATA_W-1:0]   o_pwdata,
  output logic [APB_DATA_W/8-1:0] o_pstrb,
  output logic [2:0]              o_pprot,
  input  logic                    i_pready,
  input  logic [APB_DATA_W-1:0]   i_prdata,
  input  logic                    i_pslverr
);

  // inputs change shortly after the edge; several nonblocking drives of one signal in a time step
  // are not ordered by execution in this simulator
  localparam realtime DRIVE_DELAY = 0.1ns;

  int unsigned max_wait = 20000;
  int unsigned last_wait;
  logic        last_slverr;
  int unsigned n_access;
  int unsigned n_slverr;
  int unsigned n_mismatch;
  int unsigned n_timeout;
  logic [2:0]  prot = 3'b000;
  bit          abort;
  bit          trace;
  bit          random_prot;

  initial begin
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
    o_pstrb   = '0;
    o_pprot   = '0;
    n_access   = 0;
    n_slverr   = 0;
    n_mismatch = 0;
    n_timeout  = 0;
    abort      = 1'b0;
    trace      = $test$plusargs("apb_trace");
    random_prot = 1'b0;
  end

  // one transfer, setup phase driven in the cycle after the current edge
  task automatic access(input logic write, input logic [APB_ADDR_W-1:0] addr,
                        input logic [APB_DATA_W-1:0] wdata, input logic [3:0] strb,
                        input logic [2:0] pprot, output logic [APB_DATA_W-1:0] rdata,
                        output logic slverr);
    int unsigned waits;
    if (random_prot) pprot = 3'($urandom);
    #(DRIVE_DELAY);
    o_psel    = 1'b1;
    o_penable = 1'b0;
    o_pwrite  = write;
    o_paddr   = addr;
    o_pwdata  = write ? wdata : 32'h0;
    o_pstrb   = write ? strb : 4'h0;
    o_pprot   = pprot;
    @(posedge i_clk);
    #(DRIVE_DELAY);
    o_penable = 1'b1;
    waits = 0;
    forever begin
      @(posedge i_clk);
      if (trace) $display("%0t bfm sees pready %b prdata %08h", $time, i_pready, i_prdata);
      if (abort) break;
      if (i_pready === 1'b1) break;
      waits++;
      if (waits >= max_wait) begin
        $display("ERROR: apb %s 0x%04h no pready after %0d cycles", write ? "write" : "read", addr,
                 waits);
        n_timeout++;
        break;
      end
    end
    if (trace) $display("%0t bfm done %s %04h", $time, write ? "write" : "read", addr);
    rdata       = i_prdata;
    slverr      = i_pslverr;
    last_wait   = waits;
    last_slverr = i_pslverr;
    n_access++;
    if (i_pslverr === 1'b1) n_slverr++;
    #(DRIVE_DELAY);
    o_psel    = 1'b0;
    o_penable = 1'b0;
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                       input logic [3:0] strb = 4'hf);
    logic [APB_DATA_W-1:0] unused;
    logic                  err;
    access(1'b1, addr, data, strb, prot, unused, err);
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    logic err;
    access(1'b0, addr, 32'h0, 4'h0, prot, data, err);
  endtask

  // read and compare under a mask; slverr must match as well
  task automatic expect_read(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] exp,
                             input logic [APB_DATA_W-1:0] mask = '1, input logic exp_err = 1'b0,
                             input string what = "");
    logic [APB_DATA_W-1:0] data;
    logic                  err;
    access(1'b0, addr, 32'h0, 4'h0, prot, data, err);
    if (err !== exp_err || (!exp_err && ((data & mask) !== (exp & mask)))) begin
      n_mismatch++;
      $display("ERROR: apb read 0x%04h %s: got 0x%08h slverr %b, expected 0x%08h mask 0x%08h slverr %b",
               addr, what, data, err, exp, mask, exp_err);
    end
  endtask

  task automatic expect_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                              input logic exp_err, input logic [3:0] strb = 4'hf,
                              input string what = "");
    logic [APB_DATA_W-1:0] unused;
    logic                  err;
    access(1'b1, addr, data, strb, prot, unused, err);
    if (err !== exp_err) begin
      n_mismatch++;
      $display("ERROR: apb write 0x%04h %s: slverr %b, expected %b", addr, what, err, exp_err);
    end
  endtask

  task automatic idle();
    o_psel    = 1'b0;
    o_penable = 1'b0;
  endtask

endmodule
