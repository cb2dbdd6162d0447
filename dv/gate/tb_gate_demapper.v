`timescale 1ns / 1ps

module tb_gate_demapper;

  reg                clk = 1'b0;
  reg                rst_n;
  reg  [`CFG_W-1:0]  cfg;
  reg  [`SYM_W-1:0]  sym;
  reg                llr_ready;
  wire               sym_ready;
  wire [`LLR_W-1:0]  llr;
  wire [`PROT_W-1:0] prot;

  reg                exp_rst_n;
  reg  [`CFG_W-1:0]  exp_cfg;
  reg  [`SYM_W-1:0]  exp_sym;
  reg                exp_llr_ready;
  reg                exp_sym_ready;
  reg  [`LLR_W-1:0]  exp_llr;
  reg  [`PROT_W-1:0] exp_prot;

  tnd_demapper u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_sym      (sym),
      .o_sym_ready(sym_ready),
      .o_llr      (llr),
      .i_llr_ready(llr_ready),
      .o_prot     (prot)
  );

  integer file;
  integer count;
  integer cycle;
  integer checked;
  integer beats;
  integer errors;
  integer idle_unknown;
  integer width_cfg, width_sym, width_llr, width_prot;
  integer bit_index;
  reg     in_reset;
  reg     released;
  reg [8*512-1:0] path;
  reg [8*16-1:0]  word;

  task fail_cycle(input [8*40-1:0] what);
    begin
      errors = errors + 1;
      if (errors <= 20) begin
        $display("MISMATCH cycle %0d %0s", cycle, what);
        $display("  expected sym_ready %h llr %h prot %h", exp_sym_ready, exp_llr, exp_prot);
        $display("  netlist  sym_ready %h llr %h prot %h", sym_ready, llr, prot);
      end
    end
  endtask

  initial begin
    errors       = 0;
    checked      = 0;
    beats        = 0;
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
    count = $fscanf(file, "%s %d %d %d %d\n", word, width_cfg, width_sym, width_llr, width_prot);
    if (count != 5 || word != "widths" || width_cfg != `CFG_W || width_sym != `SYM_W
        || width_llr != `LLR_W || width_prot != `PROT_W) begin
      $display("FAIL  port widths of %0s do not match the testbench", path);
      $finish;
    end

    // inputs after the falling edge, outputs checked just before the rising edge
    while (!$feof(file)) begin
      count = $fscanf(file, "%h %h %h %h %h %h %h\n", exp_rst_n, exp_cfg, exp_sym, exp_llr_ready,
                      exp_sym_ready, exp_llr, exp_prot);
      if (count != 7) begin
        $display("FAIL  unparsed line after cycle %0d of %0s", cycle, path);
        $finish;
      end
      rst_n     = exp_rst_n;
      cfg       = exp_cfg;
      sym       = exp_sym;
      llr_ready = exp_llr_ready;
      if (exp_rst_n === 1'b1 && in_reset) released = 1'b1;
      #0.9;

      // from the release of reset on, control outputs must be known and equal
      if (released) begin
        checked = checked + 1;
        if (exp_llr[`LLR_W-1]) beats = beats + 1;
        if (^{sym_ready, llr[`LLR_W-1], prot} === 1'bx) fail_cycle("control output unknown");
        else if ({sym_ready, llr[`LLR_W-1], prot} !== {exp_sym_ready, exp_llr[`LLR_W-1], exp_prot})
          fail_cycle("control output");
        else begin
          // beat fields: a known bit must match, an unknown one only while no beat is valid
          for (bit_index = 0; bit_index < `LLR_W - 1; bit_index = bit_index + 1) begin
            if (llr[bit_index] === 1'bx || llr[bit_index] === 1'bz) begin
              if (exp_llr[`LLR_W-1]) begin
                fail_cycle("beat field unknown");
                bit_index = `LLR_W;
              end else idle_unknown = idle_unknown + 1;
            end else if (llr[bit_index] !== exp_llr[bit_index]) begin
              fail_cycle("beat field");
              bit_index = `LLR_W;
            end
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
    end else if (beats == 0) begin
      $display("FAIL  the trace holds no LLR beat");
    end else begin
      $display("PASS  %0d cycles checked after reset, %0d LLR beats, %0d unknown beat-field bits while idle",
               checked, beats, idle_unknown);
    end
    $finish;
  end

endmodule
