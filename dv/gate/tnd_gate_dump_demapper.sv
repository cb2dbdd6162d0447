module tnd_gate_dump_demapper
  import tnd_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input cfg_t      i_cfg,
    input dm_sym_t   i_sym,
    input logic      i_sym_ready,
    input llr_beat_t i_llr,
    input logic      i_llr_ready,
    input prot_evt_t i_prot
);

  int        file = 0;
  string     path;
  llr_beat_t probe;

  // the replay takes the valid flag of an LLR beat as its top bit
  initial begin
    probe       = '0;
    probe.valid = 1'b1;
    if (probe != {1'b1, {($bits(llr_beat_t) - 1) {1'b0}}}) $fatal(1, "llr_beat_t valid is not the top bit");
    if ($value$plusargs("gate_dump=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) $fatal(1, "cannot write %s", path);
      $fdisplay(file, "widths %0d %0d %0d %0d", $bits(cfg_t), $bits(dm_sym_t), $bits(llr_beat_t),
                $bits(prot_evt_t));
    end
  end

  // values before the edge, inputs then outputs
  always @(posedge i_clk) begin
    if (file != 0) begin
      $fdisplay(file, "%h %h %h %h %h %h %h", i_rst_n, i_cfg, i_sym, i_llr_ready, i_sym_ready, i_llr,
                i_prot);
    end
  end

  final begin
    if (file != 0) $fclose(file);
  end

endmodule

bind tnd_demapper tnd_gate_dump_demapper u_gate_dump (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_cfg      (i_cfg),
    .i_sym      (i_sym),
    .i_sym_ready(o_sym_ready),
    .i_llr      (o_llr),
    .i_llr_ready(i_llr_ready),
    .i_prot     (o_prot)
);
