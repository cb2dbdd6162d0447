module tnd_cr_noise
  import tnd_pkg::*;
  import tnd_cr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_start,
    input logic                i_restart,
    input logic                i_pilot,
    input logic [ENERGY_W-1:0] i_energy,
    input logic [ENERGY_W-1:0] i_signal,

    output logic              o_done,
    output logic [       4:0] o_noise_shift,
    output logic [       3:0] o_noise_mant,
    output logic [ESN0_W-1:0] o_esn0,
    output logic              o_tmr_err
);

  typedef enum logic [2:0] {
    N_IDLE   = 3'd0,
    N_EXCESS = 3'd1,
    N_POWER  = 3'd2,
    N_LOG    = 3'd3,
    N_SCALE  = 3'd4
  } noise_state_e;

  typedef struct packed {
    noise_state_e            state;
    logic                    pilot;
    logic [ENERGY_W-1:0]     sum_e;
    logic [ENERGY_W-1:0]     sum_q;
    logic [ENERGY_W-1:0]     noise;
    logic [ENERGY_W-1:0]     signal;
    logic signed [LOG_W-1:0] log_ratio;
    logic [4:0]              noise_shift;
    logic [3:0]              noise_mant;
    logic [ESN0_W-1:0]       esn0;
  } noise_ctrl_t;

  noise_ctrl_t ctrl_nxt;
  noise_ctrl_t ctrl_r;

  always_comb begin
    logic        [ENERGY_W-1:0] bias;
    logic signed [   LOG_W-1:0] log_int;
    logic signed [  LOG_W+10:0] esn0_wide;

    ctrl_nxt = ctrl_r;

    // the coherent sum of a block also holds about one symbol of noise
    bias = ctrl_r.pilot ? ctrl_r.noise >> 4 : ctrl_r.noise >> 5;

    // esn0 is 771/1024 of -L, in 0.25 dB
    log_int = ctrl_r.log_ratio >>> 4;
    esn0_wide    = ((LOG_W+11)'(ctrl_r.log_ratio) <<< 9) + ((LOG_W+11)'(ctrl_r.log_ratio) <<< 8)
                 + ((LOG_W+11)'(ctrl_r.log_ratio) <<< 1) + (LOG_W+11)'(ctrl_r.log_ratio);
    esn0_wide = -((esn0_wide + (LOG_W + 11)'(512)) >>> 10);

    case (ctrl_r.state)
      N_IDLE: begin
        if (i_start) begin
          ctrl_nxt.state = N_EXCESS;
          ctrl_nxt.pilot = i_pilot;
          ctrl_nxt.sum_e = i_restart ? i_energy : ctrl_r.sum_e + i_energy;
          ctrl_nxt.sum_q = i_restart ? i_signal : ctrl_r.sum_q + i_signal;
        end
      end

      N_EXCESS: begin
        ctrl_nxt.state = N_POWER;
        ctrl_nxt.noise = (ctrl_r.sum_e > ctrl_r.sum_q) ? ctrl_r.sum_e - ctrl_r.sum_q : '0;
      end

      N_POWER: begin
        ctrl_nxt.state  = N_LOG;
        ctrl_nxt.noise  = ctrl_r.noise + bias;
        ctrl_nxt.signal = (ctrl_r.sum_q > bias) ? ctrl_r.sum_q - bias : ENERGY_W'(1);
        if (ctrl_r.noise == '0) ctrl_nxt.noise = ENERGY_W'(1);
      end

      N_LOG: begin
        ctrl_nxt.state     = N_SCALE;
        ctrl_nxt.log_ratio = signed'(log16(ctrl_r.noise)) - signed'(log16(ctrl_r.signal));
      end

      N_SCALE: begin
        ctrl_nxt.state = N_IDLE;
        if (log_int < -16) begin
          ctrl_nxt.noise_shift = '0;
          ctrl_nxt.noise_mant  = '0;
        end else if (log_int > 15) begin
          ctrl_nxt.noise_shift = 5'd31;
          ctrl_nxt.noise_mant  = 4'd15;
        end else begin
          ctrl_nxt.noise_shift = 5'(log_int + 16);
          ctrl_nxt.noise_mant  = ctrl_r.log_ratio[3:0];
        end
        if (esn0_wide > 127) begin
          ctrl_nxt.esn0 = 8'd127;
        end else if (esn0_wide < -128) begin
          ctrl_nxt.esn0 = 8'h80;
        end else begin
          ctrl_nxt.esn0 = ESN0_W'(esn0_wide);
        end
      end

      default: begin
        ctrl_nxt.state = N_IDLE;
      end
    endcase
  end

  tnd_tmr_reg #(
      .WIDTH($bits(noise_ctrl_t))
  ) u_ctrl_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (ctrl_nxt),
      .o_q    (ctrl_r),
      .o_err  (o_tmr_err)
  );

  assign o_done        = (ctrl_r.state == N_SCALE);
  assign o_noise_shift = ctrl_r.noise_shift;
  assign o_noise_mant  = ctrl_r.noise_mant;
  assign o_esn0        = ctrl_r.esn0;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> ctrl_r.state == N_IDLE);
  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);
`endif

endmodule
