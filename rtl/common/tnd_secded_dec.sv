module tnd_secded_dec
  import tnd_pkg::*;
#(
  parameter int DATA_W  = 32,
  parameter int CHECK_W = secded_check_w(DATA_W)
) (
  input  logic [DATA_W-1:0]  i_data,
  input  logic [CHECK_W-1:0] i_check,
  output logic [DATA_W-1:0]  o_data,
  output logic               o_sbe,
  output logic               o_dbe
);

  localparam int HAM_W = CHECK_W - 1;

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

  logic [HAM_W-1:0] syndrome;
  logic             parity;

  always_comb begin
    syndrome = i_check[HAM_W-1:0];
    for (int d = 0; d < DATA_W; d++) begin
      for (int c = 0; c < HAM_W; c++) begin
        if (((data_pos(d) >> c) & 1) != 0) syndrome[c] = syndrome[c] ^ i_data[d];
      end
    end
  end

  assign parity = (^i_data) ^ (^i_check);

  // odd parity means one flip, which the syndrome locates
  always_comb begin
    o_data = i_data;
    for (int d = 0; d < DATA_W; d++) begin
      if (parity && (int'(syndrome) == data_pos(d))) o_data[d] = ~i_data[d];
    end
  end

  assign o_sbe = parity;
  assign o_dbe = !parity && (syndrome != '0);

endmodule
