(* keep_hierarchy *)
module tnd_tmr_copy #(
    parameter int               WIDTH       = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  (* keep *) logic [WIDTH-1:0] q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_r <= RESET_VALUE;
    end else begin
      q_r <= i_d;
    end
  end

  assign o_q = q_r;

endmodule
