// stands in for the 512-word link ram macro, with only the words a small
// allocator can address, so the proof stays small
module fakeram_512x8 #(
    parameter int WORDS = 4
) (
    input  logic       clk,
    input  logic       ce_in,
    input  logic       we_in,
    input  logic [8:0] addr_in,
    input  logic [7:0] wd_in,
    output logic [7:0] rd_out
);

  logic [7:0] mem[WORDS];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in[$clog2(WORDS)-1:0]] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in[$clog2(WORDS)-1:0]];
  end

  always_comb begin
    if (ce_in) assert (int'(addr_in) < WORDS);
  end

endmodule
