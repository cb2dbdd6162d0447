package tnd_notch_pkg;

  import tnd_pkg::*;

  localparam int X_W = 17;
  localparam int Z_W = 16;
  localparam int ZAVG_W = 10;
  localparam int POW_W = 28;
  localparam int HOLD_W = 8;
  localparam int KEY_W = 16;
  localparam int OP_W = 14;
  localparam int PROD_W = 19;
  localparam int SUM_W = 22;
  localparam int GRAD_W = 28;

  typedef struct packed {
    logic [HOLD_W-1:0]        hold;
    logic                     engaged;
    logic [POW_W-1:0]         pout;
    logic signed [ZAVG_W-1:0] zavg_q;
    logic signed [ZAVG_W-1:0] zavg_i;
    logic signed [X_W-1:0]    kx_q;
    logic signed [X_W-1:0]    kx_i;
    logic signed [IN_W-1:0]   rp_q;
    logic signed [IN_W-1:0]   rp_i;
    logic signed [Z_W-1:0]    zs;
    logic signed [Z_W-1:0]    zc;
    logic [THETA_W-1:0]       theta;
  } first_ctx_t;

  typedef struct packed {
    logic [HOLD_W-1:0]        hold;
    logic                     engaged;
    logic [POW_W-1:0]         pout;
    logic signed [ZAVG_W-1:0] zavg_q;
    logic signed [ZAVG_W-1:0] zavg_i;
    logic signed [X_W-1:0]    kx_q;
    logic signed [X_W-1:0]    kx_i;
    logic signed [X_W-1:0]    rp_q;
    logic signed [X_W-1:0]    rp_i;
    logic signed [Z_W-1:0]    zs;
    logic signed [Z_W-1:0]    zc;
    logic [THETA_W-1:0]       theta;
  } second_ctx_t;

  typedef struct packed {
    logic        engage_new;
    second_ctx_t second;
    first_ctx_t  first;
  } ctx_t;

  // one notch in flight, previous input in bank units; the engage fields travel apart
  typedef struct packed {
    logic [THETA_W-1:0]       theta;
    logic signed [Z_W-1:0]    zc;
    logic signed [Z_W-1:0]    zs;
    logic signed [X_W-1:0]    rp_i;
    logic signed [X_W-1:0]    rp_q;
    logic signed [X_W-1:0]    kx_i;
    logic signed [X_W-1:0]    kx_q;
    logic signed [ZAVG_W-1:0] zavg_i;
    logic signed [ZAVG_W-1:0] zavg_q;
    logic [POW_W-1:0]         pout;
  } nctx_t;

  localparam int CTX_W = $bits(ctx_t);

  localparam logic signed [Z_W-1:0] ZC_RESET = 16'sd16382;
  localparam logic signed [Z_W-1:0] ZS_RESET = -16'sd1;

  function automatic ctx_t reset_ctx();
    ctx_t c;
    c = '0;
    c.first.pout = '1;
    c.second.pout = '1;
    c.first.zc = ZC_RESET;
    c.first.zs = ZS_RESET;
    c.second.zc = ZC_RESET;
    c.second.zs = ZS_RESET;
    return c;
  endfunction

  localparam ctx_t CTX_RESET = reset_ctx();

  /* verilator lint_off UNUSEDSIGNAL */
  // the engage fields are not part of a notch
  function automatic nctx_t unpack_notch(input ctx_t c, input int n);
    nctx_t u;
    if (n == 0) begin
      u.theta  = c.first.theta;
      u.zc     = c.first.zc;
      u.zs     = c.first.zs;
      u.rp_i   = X_W'(c.first.rp_i) <<< 4;
      u.rp_q   = X_W'(c.first.rp_q) <<< 4;
      u.kx_i   = c.first.kx_i;
      u.kx_q   = c.first.kx_q;
      u.zavg_i = c.first.zavg_i;
      u.zavg_q = c.first.zavg_q;
      u.pout   = c.first.pout;
    end else begin
      u.theta  = c.second.theta;
      u.zc     = c.second.zc;
      u.zs     = c.second.zs;
      u.rp_i   = c.second.rp_i;
      u.rp_q   = c.second.rp_q;
      u.kx_i   = c.second.kx_i;
      u.kx_q   = c.second.kx_q;
      u.zavg_i = c.second.zavg_i;
      u.zavg_q = c.second.zavg_q;
      u.pout   = c.second.pout;
    end
    return u;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic ctx_t pack_ctx(input nctx_t first, input nctx_t second, input logic engage_new,
                                    input logic [N_NOTCH-1:0] engaged,
                                    input logic [N_NOTCH-1:0][HOLD_W-1:0] hold);
    ctx_t c;
    c.engage_new     = engage_new;
    c.first.theta    = first.theta;
    c.first.zc       = first.zc;
    c.first.zs       = first.zs;
    c.first.rp_i     = IN_W'(first.rp_i >>> 4);
    c.first.rp_q     = IN_W'(first.rp_q >>> 4);
    c.first.kx_i     = first.kx_i;
    c.first.kx_q     = first.kx_q;
    c.first.zavg_i   = first.zavg_i;
    c.first.zavg_q   = first.zavg_q;
    c.first.pout     = first.pout;
    c.first.engaged  = engaged[0];
    c.first.hold     = hold[0];
    c.second.theta   = second.theta;
    c.second.zc      = second.zc;
    c.second.zs      = second.zs;
    c.second.rp_i    = second.rp_i;
    c.second.rp_q    = second.rp_q;
    c.second.kx_i    = second.kx_i;
    c.second.kx_q    = second.kx_q;
    c.second.zavg_i  = second.zavg_i;
    c.second.zavg_q  = second.zavg_q;
    c.second.pout    = second.pout;
    c.second.engaged = engaged[1];
    c.second.hold    = hold[1];
    return c;
  endfunction

  // exponent in bits 15:11, the 11 bits below the leading one in 10:0
  function automatic logic [KEY_W-1:0] power_key(input logic [POW_W-1:0] v);
    logic [       4:0] e;
    logic [POW_W+10:0] norm;
    e = '0;
    for (int b = 0; b < POW_W; b++) begin
      if (v[b]) e = 5'(b);
    end
    norm = {11'd0, v} << (6'd11 + 6'(POW_W - 1) - {1'b0, e});
    norm = norm >> (POW_W - 1);
    return (v == '0) ? '0 : {e, norm[10:0]};
  endfunction

  function automatic logic signed [X_W-1:0] sat_x(input logic signed [SUM_W-1:0] v);
    if (v > SUM_W'(65535)) return 17'sd65535;
    if (v < -SUM_W'(65536)) return -17'sd65536;
    return X_W'(v);
  endfunction

  function automatic logic signed [OP_W-1:0] sat_op(input logic signed [SUM_W-1:0] v);
    if (v > SUM_W'(8191)) return 14'sd8191;
    if (v < -SUM_W'(8192)) return -14'sd8192;
    return OP_W'(v);
  endfunction

  function automatic logic signed [7:0] sat_byte(input logic signed [X_W-1:0] v);
    if (v > X_W'(127)) return 8'sd127;
    if (v < -X_W'(128)) return -8'sd128;
    return 8'(v);
  endfunction

endpackage
