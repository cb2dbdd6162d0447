// error-free stand-ins for the secded encoder and decoder. nothing in the
// allocator proof corrupts a word, so the codes only slow the solver down.
module tnd_secded_enc
  import tnd_pkg::*;
#(
    parameter int DATA_W  = 32,
    parameter int CHECK_W = secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] i_data,
    output logic [CHECK_W-1:0] o_check
);

  logic unused_data;

  assign unused_data = ^i_data;
  assign o_check     = '0;

endmodule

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

  logic unused_check;

  assign unused_check = ^i_check;
  assign o_data       = i_data;
  assign o_sbe        = 1'b0;
  assign o_dbe        = 1'b0;

endmodule
