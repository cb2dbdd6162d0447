module tnd_uw_accum
  import tnd_pkg::*;
  import tnd_uw_pkg::*;
#(
    parameter int OFFSETS = N_OFFSETS
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input pair_t i_pair,

    output logic signed [   ACC_W-1:0] o_acc_re [OFFSETS],
    output logic signed [   ACC_W-1:0] o_acc_im [OFFSETS],
    output logic                       o_acc_we,
    output logic                       o_done,
    output logic        [ENERGY_W-1:0] o_energy,
    output logic                       o_tmr_err
);

  localparam int WINDOW = OFFSETS + 1;

  pair_t pa_r;
  prod_t pb_nxt, pb_r;
  win_t pc_r;
  entry_t prev0_r, prev1_r;
  logic signed [Y_W-1:0] win_re[WINDOW];
  logic signed [Y_W-1:0] win_im[WINDOW];
  logic [ENERGY_W-1:0] energy_nxt, energy_r;
  logic signed [  ACC_W-1:0] acc_re     [OFFSETS];
  logic signed [  ACC_W-1:0] acc_im     [OFFSETS];
  logic signed [  ACC_W-1:0] acc_re_nxt [OFFSETS];
  logic signed [  ACC_W-1:0] acc_im_nxt [OFFSETS];
  logic                      acc_we;
  logic                      energy_err;
  logic        [OFFSETS-1:0] acc_err;

  // differential products and energy
  function automatic logic signed [Y_W-1:0] mul8(input logic signed [ENTRY_W-1:0] a,
                                                 input logic signed [ENTRY_W-1:0] b);
    return Y_W'(a * b);
  endfunction

  always_comb begin
    pb_nxt = '0;
    pb_nxt.valid = pa_r.valid;
    pb_nxt.first = pa_r.first;
    pb_nxt.last = pa_r.last;
    pb_nxt.corr = pa_r.corr;
    pb_nxt.corr_first = pa_r.corr_first;
    pb_nxt.rot = pa_r.rot;
    pb_nxt.y0_re = mul8(pa_r.x0.i, prev0_r.i) + mul8(pa_r.x0.q, prev0_r.q);
    pb_nxt.y0_im = mul8(pa_r.x0.q, prev0_r.i) - mul8(pa_r.x0.i, prev0_r.q);
    pb_nxt.y1_re = mul8(pa_r.x1.i, prev1_r.i) + mul8(pa_r.x1.q, prev1_r.q);
    pb_nxt.y1_im = mul8(pa_r.x1.q, prev1_r.i) - mul8(pa_r.x1.i, prev1_r.q);
    pb_nxt.energy = 17'(mul8(pa_r.x0.i, pa_r.x0.i)) + 17'(mul8(pa_r.x0.q, pa_r.x0.q)) +
        17'(mul8(pa_r.x1.i, pa_r.x1.i)) + 17'(mul8(pa_r.x1.q, pa_r.x1.q));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pa_r.valid <= 1'b0;
      pb_r.valid <= 1'b0;
      pc_r.valid <= 1'b0;
    end else begin
      pa_r.valid <= i_pair.valid;
      pb_r.valid <= pb_nxt.valid;
      pc_r.valid <= pb_r.valid;
    end
    pa_r.first      <= i_pair.first;
    pa_r.last       <= i_pair.last;
    pa_r.corr       <= i_pair.corr;
    pa_r.corr_first <= i_pair.corr_first;
    pa_r.rot        <= i_pair.rot;
    pa_r.x0         <= i_pair.x0;
    pa_r.x1         <= i_pair.x1;
    if (pa_r.valid) begin
      prev0_r <= pa_r.x0;
      prev1_r <= pa_r.x1;
    end
    pb_r.first      <= pb_nxt.first;
    pb_r.last       <= pb_nxt.last;
    pb_r.corr       <= pb_nxt.corr;
    pb_r.corr_first <= pb_nxt.corr_first;
    pb_r.rot        <= pb_nxt.rot;
    pb_r.y0_re      <= pb_nxt.y0_re;
    pb_r.y0_im      <= pb_nxt.y0_im;
    pb_r.y1_re      <= pb_nxt.y1_re;
    pb_r.y1_im      <= pb_nxt.y1_im;
    pb_r.energy     <= pb_nxt.energy;
    pc_r.last       <= pb_r.last;
    pc_r.corr       <= pb_r.corr;
    pc_r.corr_first <= pb_r.corr_first;
    pc_r.rot        <= pb_r.rot;
  end

  // window of the last 34 products, two in a cycle
  always_ff @(posedge i_clk) begin
    if (pb_r.valid) begin
      for (int j = 0; j < WINDOW - 2; j++) begin
        win_re[j] <= win_re[j+2];
        win_im[j] <= win_im[j+2];
      end
      win_re[WINDOW-2] <= pb_r.y0_re;
      win_im[WINDOW-2] <= pb_r.y0_im;
      win_re[WINDOW-1] <= pb_r.y1_re;
      win_im[WINDOW-1] <= pb_r.y1_im;
    end
  end

  assign energy_nxt = !pb_r.valid ? energy_r
                    : pb_r.first ? ENERGY_W'(pb_r.energy) : energy_r + ENERGY_W'(pb_r.energy);

  tnd_tmr_reg #(
      .WIDTH(ENERGY_W)
  ) u_energy_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (energy_nxt),
      .o_q    (energy_r),
      .o_err  (energy_err)
  );

  // 33 accumulators, one UW symbol a cycle
  assign acc_we = pc_r.valid && pc_r.corr;

  for (genvar d = 0; d < OFFSETS; d++) begin : g_acc
    logic signed [ACC_W-1:0] y_re;
    logic signed [ACC_W-1:0] y_im;
    logic signed [ACC_W-1:0] t_re;
    logic signed [ACC_W-1:0] t_im;

    assign y_re = ACC_W'(win_re[d]);
    assign y_im = ACC_W'(win_im[d]);

    always_comb begin
      case (pc_r.rot)
        2'd0: begin
          t_re = y_re;
          t_im = y_im;
        end
        2'd1: begin
          t_re = y_im;
          t_im = -y_re;
        end
        2'd2: begin
          t_re = -y_re;
          t_im = -y_im;
        end
        default: begin
          t_re = -y_im;
          t_im = y_re;
        end
      endcase
      acc_re_nxt[d] = pc_r.corr_first ? t_re : acc_re[d] + t_re;
      acc_im_nxt[d] = pc_r.corr_first ? t_im : acc_im[d] + t_im;
    end

    tnd_tmr_reg #(
        .WIDTH(2 * ACC_W)
    ) u_acc_r (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (acc_we),
        .i_d    ({acc_re_nxt[d], acc_im_nxt[d]}),
        .o_q    ({acc_re[d], acc_im[d]}),
        .o_err  (acc_err[d])
    );
  end

  assign o_acc_re  = acc_re;
  assign o_acc_im  = acc_im;
  assign o_acc_we  = acc_we;
  assign o_done    = pc_r.valid && pc_r.last;
  assign o_energy  = energy_r;
  assign o_tmr_err = energy_err || (|acc_err);

`ifndef SYNTHESIS
  // requests never interleave in the pipeline
  a_first_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                    (pb_r.valid && pb_r.first) |-> !(pc_r.valid && !pc_r.last));
`endif

endmodule
