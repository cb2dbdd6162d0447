module tnd_secded_mark
  import tnd_pkg::*;
#(
    parameter int DATA_W  = 32,
    parameter int CHECK_W = secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] i_data,
    input  logic [CHECK_W-1:0] i_check,
    output logic               o_marked
);

  localparam logic [CHECK_W-1:0] MARK = CHECK_W'(secded_mark(DATA_W));

  logic [CHECK_W-1:0] check;

  tnd_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data (i_data),
      .o_check(check)
  );

  assign o_marked = (check ^ i_check) == MARK;

  // the all-ones syndrome must lie beyond every hamming position in use
  if (DATA_W + CHECK_W - 1 >= (1 << (CHECK_W - 1)) - 1) begin : g_no_room
    $error("tnd_secded_mark: no free syndrome for the mark");
  end

endmodule
