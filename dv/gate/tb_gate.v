`timescale 1ns / 1ps

module tb_gate;

  reg clk = 1'b0;
  reg rst_n;
  reg exp_rst_n;

  `include "gate_widths.vh"

  reg     [  IN_W-1:0] in_r;
  wire    [ OUT_W-1:0] out;
  reg     [  IN_W-1:0] exp_in;
  reg     [ OUT_W-1:0] exp_out;
  reg     [FLAG_W-1:0] exp_flag;
  reg     [ OUT_W-1:0] difference;

  integer              file;
  integer              count;
  integer              cycle;
  integer              checked;
  integer              data_cycles;
  integer              idle_unknown;
  integer              errors;
  integer              bit_index;
  reg                  in_reset;
  reg                  released;
  reg                  cycle_bad;
  reg     [ 8*512-1:0] path;
  reg     [8*4096-1:0] header;

  // netlist instance and masks of the unit
  `include "gate_unit.vh"

  task fail_cycle(input [8*48-1:0] what);
    begin
      errors = errors + 1;
      if (errors <= 10) begin
        $display("MISMATCH cycle %0d %0s", cycle, what);
        $display("  expected");
        show_ports(exp_out);
        $display("  netlist");
        show_ports(out);
      end
    end
  endtask

  initial begin
    errors       = 0;
    checked      = 0;
    data_cycles  = 0;
    idle_unknown = 0;
    cycle        = 0;
    in_reset     = 1'b0;
    released     = 1'b0;
    if (!$value$plusargs("ports=%s", path)) begin
      $display("FAIL  no +ports file");
      $finish;
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("FAIL  cannot read %0s", path);
      $finish;
    end
    count = $fgets(header, file);
    if (count == 0) begin
      $display("FAIL  %0s is empty", path);
      $finish;
    end

    // inputs after the falling edge, outputs checked just before the rising edge
    while ($feof(file) == 0) begin
      count = $fscanf(file, "%h %h %h %h\n", exp_rst_n, exp_in, exp_out, exp_flag);
      if (count != 4) begin
        $display("FAIL  unparsed line after cycle %0d of %0s", cycle, path);
        $finish;
      end
      rst_n = exp_rst_n;
      in_r  = exp_in;
      if (exp_rst_n === 1'b1 && in_reset) released = 1'b1;
      #0.9;

      if (exp_flag !== flag_at_top) begin
        $display("FAIL  a valid flag is not the top bit of its port in cycle %0d", cycle);
        $finish;
      end

      // control bits and qualified data must be known and equal, other data bits equal where known
      if (released) begin
        checked = checked + 1;
        if ((care & ~control) != 0) data_cycles = data_cycles + 1;
        if (out !== exp_out) begin
          cycle_bad  = 1'b0;
          difference = out ^ exp_out;
          for (bit_index = 0; bit_index < OUT_W; bit_index = bit_index + 1) begin
            if (difference[bit_index] === 1'bx) begin
              if (care[bit_index]) cycle_bad = 1'b1;
              else idle_unknown = idle_unknown + 1;
            end else if (difference[bit_index] !== 1'b0) begin
              cycle_bad = 1'b1;
            end
          end
          if (cycle_bad) begin
            if (^(out & control) === 1'bx) fail_cycle("control output unknown");
            else if ((out & control) !== (exp_out & control)) fail_cycle("control output");
            else if (^(out & care) === 1'bx) fail_cycle("data output unknown while qualified");
            else fail_cycle("data output");
          end
        end
      end

      #0.1 clk = 1'b1;
      if (exp_rst_n === 1'b0) in_reset = 1'b1;
      #1 clk = 1'b0;
      cycle = cycle + 1;
    end

    if (!released) begin
      $display("FAIL  the trace never leaves reset");
    end else if (errors != 0) begin
      $display("FAIL  %0d mismatching cycles of %0d checked", errors, checked);
    end else if (data_cycles == 0) begin
      $display("FAIL  the trace holds no cycle with qualified data");
    end else begin
      $display(
          "PASS  %0d cycles checked after reset, %0d with qualified data, %0d unknown data bits while idle",
          checked, data_cycles, idle_unknown);
    end
    $finish;
  end

endmodule
