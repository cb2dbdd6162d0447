module tnd_secded_enc
  import tnd_pkg::*;
#(
  parameter int DATA_W  = 32,
  parameter int CHECK_W = secded_check_w(DATA_W)
) (
  input  logic [DATA_W-1:0]  i_data,
  output logic [CHECK_W-1:0] o_check
);

  localparam int HAM_W = CHECK_W - 1;

  // data bit d sits at the d-th hamming position that is not a power of two
  function automatic int data_pos(input int d);
    int pos;
    int seen;
    pos  = 0;
    seen = -1;
    while (seen < d) begin
      pos++;
      if ((pos & (pos - 1)) != 0) seen++;
    end
    return pos;
  endfunction

  logic [HAM_W-1:0] ham;

  always_comb begin
    ham = '0;
    for (int d = 0; d < DATA_W; d++) begin
      for (int c = 0; c < HAM_W; c++) begin
        if (((data_pos(d) >> c) & 1) != 0) ham[c] = ham[c] ^ i_data[d];
      end
    end
  end

  assign o_check = {(^i_data) ^ (^ham), ham};

endmodule
