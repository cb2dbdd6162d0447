module tnd_secded_dec
  import tnd_pkg::*;
#(
    parameter int DATA_W  = 32,
    parameter int CHECK_W = secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] i_data,
    input  logic [CHECK_W-1:0] i_check,
    output logic [ DATA_W-1:0] o_data,
    output logic               o_sbe,
    output logic               o_dbe
);

  localparam int HAM_W = CHECK_W - 1;

  typedef logic [DATA_W-1:0][HAM_W-1:0] pos_t;

  function automatic pos_t positions();
    pos_t table_out;
    int   pos;
    pos = 2;
    for (int d = 0; d < DATA_W; d++) begin
      pos++;
      if ((pos & (pos - 1)) == 0) pos++;
      table_out[d] = HAM_W'(pos);
    end
    return table_out;
  endfunction

  localparam pos_t POS = positions();

  logic [HAM_W-1:0] syndrome;
  logic             parity;

  for (genvar c = 0; c < HAM_W; c++) begin : g_syndrome
    logic [DATA_W-1:0] mask;
    for (genvar d = 0; d < DATA_W; d++) begin : g_mask
      assign mask[d] = POS[d][c];
    end
    assign syndrome[c] = i_check[c] ^ (^(i_data & mask));
  end

  assign parity = (^i_data) ^ (^i_check);

  // odd parity means one flip, which the syndrome locates
  for (genvar d = 0; d < DATA_W; d++) begin : g_correct
    assign o_data[d] = i_data[d] ^ (parity && (syndrome == POS[d]));
  end

  assign o_sbe = parity;
  assign o_dbe = !parity && (syndrome != '0);

endmodule
