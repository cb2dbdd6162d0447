module tnd_gate_dump #(
    parameter string UNIT   = "",
    parameter int    N_PORT = 1,
    parameter int    IN_W   = 1,
    parameter int    OUT_W  = 1,
    parameter int    FLAG_W = 1
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [N_PORT*16-1:0] i_widths,
    input logic [     IN_W-1:0] i_in,
    input logic [    OUT_W-1:0] i_out,
    input logic [   FLAG_W-1:0] i_flag
);

  int    file = 0;
  bit    header = 1'b0;
  string path;

  initial begin
    if ($value$plusargs({"gate_", UNIT, "=%s"}, path)) begin
      file = $fopen(path, "w");
      if (file == 0) $fatal(1, "cannot write %s", path);
    end
  end

  // port widths once, then the values before every edge, inputs then outputs
  always @(posedge i_clk) begin
    if (file != 0) begin
      if (!header) begin
        $fwrite(file, "ports %s", UNIT);
        for (int p = N_PORT - 1; p >= 0; p--) $fwrite(file, " %0d", i_widths[p*16+:16]);
        $fwrite(file, "\n");
        header <= 1'b1;
      end
      $fdisplay(file, "%h %h %h %h", i_rst_n, i_in, i_out, i_flag);
    end
  end

  final begin
    if (file != 0) $fclose(file);
  end

endmodule
