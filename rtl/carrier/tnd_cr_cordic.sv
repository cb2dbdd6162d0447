module tnd_cr_cordic
  import tnd_cr_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_start,
    input  logic signed [  CORR_W-1:0] i_x,
    input  logic signed [  CORR_W-1:0] i_y,
    output logic                       o_done,
    output logic        [ ANGLE_W-1:0] o_angle,
    output logic        [CORDIC_W-1:0] o_magnitude,
    output logic                       o_tmr_err
);

  localparam int ITERATIONS = 16;

  // verilog_format: off
  localparam logic [ANGLE_W-1:0] ATAN[ITERATIONS] = '{
    16'd8192, 16'd4836, 16'd2555, 16'd1297, 16'd651, 16'd326, 16'd163, 16'd81,
    16'd41, 16'd20, 16'd10, 16'd5, 16'd3, 16'd1, 16'd1, 16'd0
  };
  // verilog_format: on

  typedef struct packed {
    logic                       busy;
    logic [4:0]                 iteration;
    logic signed [CORDIC_W-1:0] x;
    logic signed [CORDIC_W-1:0] y;
    logic [ANGLE_W-1:0]         z;
  } cordic_t;

  cordic_t state_nxt;
  cordic_t state_r;

  always_comb begin
    logic signed [CORDIC_W-1:0] x_shift;
    logic signed [CORDIC_W-1:0] y_shift;
    state_nxt = state_r;
    x_shift   = state_r.x >>> state_r.iteration;
    y_shift   = state_r.y >>> state_r.iteration;

    if (i_start) begin
      state_nxt.busy      = 1'b1;
      state_nxt.iteration = '0;
      if (i_x < 0) begin
        state_nxt.x = -CORDIC_W'(i_x);
        state_nxt.y = -CORDIC_W'(i_y);
        state_nxt.z = 16'd32768;
      end else begin
        state_nxt.x = CORDIC_W'(i_x);
        state_nxt.y = CORDIC_W'(i_y);
        state_nxt.z = '0;
      end
    end else if (state_r.busy) begin
      if (state_r.y >= 0) begin
        state_nxt.x = state_r.x + y_shift;
        state_nxt.y = state_r.y - x_shift;
        state_nxt.z = state_r.z + ATAN[state_r.iteration[3:0]];
      end else begin
        state_nxt.x = state_r.x - y_shift;
        state_nxt.y = state_r.y + x_shift;
        state_nxt.z = state_r.z - ATAN[state_r.iteration[3:0]];
      end
      state_nxt.iteration = state_r.iteration + 1'b1;
      if (state_r.iteration == 5'(ITERATIONS - 1)) state_nxt.busy = 1'b0;
    end
  end

  tnd_tmr_reg #(
      .WIDTH($bits(cordic_t))
  ) u_state_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (state_nxt),
      .o_q    (state_r),
      .o_err  (o_tmr_err)
  );

  assign o_done      = !state_r.busy;
  assign o_angle     = state_r.z;
  assign o_magnitude = state_r.x;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !state_r.busy);
  a_magnitude_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !state_r.busy |-> state_r.x >= 0);
`endif

endmodule
