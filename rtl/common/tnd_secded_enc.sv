module tnd_secded_enc
  import tnd_pkg::*;
#(
    parameter int DATA_W  = 32,
    parameter int CHECK_W = secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] i_data,
    output logic [CHECK_W-1:0] o_check
);

  localparam int HAM_W = CHECK_W - 1;

  typedef logic [DATA_W-1:0][HAM_W-1:0] pos_t;

  // data bit d sits at the d-th hamming position that is not a power of two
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

  logic [HAM_W-1:0] ham;

  for (genvar c = 0; c < HAM_W; c++) begin : g_check
    logic [DATA_W-1:0] mask;
    for (genvar d = 0; d < DATA_W; d++) begin : g_mask
      assign mask[d] = POS[d][c];
    end
    assign ham[c] = ^(i_data & mask);
  end

  assign o_check = {(^i_data) ^ (^ham), ham};

endmodule
