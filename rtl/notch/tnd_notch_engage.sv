module tnd_notch_engage
  import tnd_pkg::*;
  import tnd_notch_pkg::*;
(
    input logic [N_NOTCH-1:0]             i_enable,
    input logic [        7:0]             i_hold_cfg,
    input logic [N_NOTCH-1:0]             i_engaged,
    input logic [N_NOTCH-1:0][HOLD_W-1:0] i_hold,
    input logic                           i_cond_engage [N_NOTCH],
    input logic                           i_cond_release[N_NOTCH],
    input logic                           i_capture_open,

    output logic [N_NOTCH-1:0]             o_engaged,
    output logic [N_NOTCH-1:0][HOLD_W-1:0] o_hold,
    output logic                           o_engage_new
);

  logic [ HOLD_W-1:0] hold_limit;
  logic [ HOLD_W-1:0] count      [N_NOTCH];
  logic [N_NOTCH-1:0] went_on;

  // a hold of zero acts as one
  assign hold_limit = (i_hold_cfg == '0) ? HOLD_W'(1) : HOLD_W'(i_hold_cfg);

  for (genvar n = 0; n < N_NOTCH; n++) begin : g_count
    assign count[n] = (i_hold[n] == '1) ? i_hold[n] : i_hold[n] + HOLD_W'(1);
  end

  // engage and release, notch 1 first
  always_comb begin
    for (int n = 0; n < N_NOTCH; n++) begin
      o_engaged[n] = 1'b0;
      o_hold[n]    = '0;
      went_on[n]   = 1'b0;
      if (!i_enable[n]) begin
        o_engaged[n] = 1'b0;
      end else if (!i_engaged[n]) begin
        if (i_cond_engage[n]) begin
          if (count[n] >= hold_limit) begin
            o_engaged[n] = 1'b1;
            went_on[n]   = 1'b1;
          end else begin
            o_hold[n] = count[n];
          end
        end
      end else if (n == 1 && i_enable[0] && !o_engaged[0]) begin
        o_engaged[n] = 1'b0;
      end else if (i_cond_release[n]) begin
        if (count[n] >= hold_limit && !i_capture_open) begin
          o_engaged[n] = 1'b0;
        end else begin
          o_engaged[n] = 1'b1;
          o_hold[n]    = count[n];
        end
      end else begin
        o_engaged[n] = 1'b1;
      end
    end
  end

  assign o_engage_new = |went_on;

endmodule
