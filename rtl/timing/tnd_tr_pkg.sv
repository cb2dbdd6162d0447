package tnd_tr_pkg;

  import tnd_pkg::*;

  // symbol position, in samples with a 12-bit fraction
  localparam int FRAC_W = 12;
  localparam int SAMPLE_W = 14;
  localparam int POS_W = SAMPLE_W + FRAC_W;
  localparam int STEP = 2 << FRAC_W;

  // byte of I in a sample entry, as the capture writes it (entry_t packing)
  localparam int SAMPLE_I_LSB = ENTRY_W;
  localparam int SAMPLE_Q_LSB = ENTRY_W - SAMPLE_I_LSB;

  // word and page counts within one job
  localparam int WIDX_W = SAMPLE_W - 4;
  localparam int PIDX_W = SAMPLE_W - 5;
  localparam int OWORD_W = LEN_W - 5;

  // loop filter
  localparam int ERR_W = 2 * ENTRY_W + 2;
  localparam int V_MAX = 1 << FRAC_W;
  localparam int V_W = FRAC_W + 2;
  localparam int INTEG_W = FRAC_W + 1;

  // proportional gain of a job, unity 32, and the product before its shift
  localparam int GAIN_SHIFT = 5;
  localparam int GAIN_UNITY = 1 << GAIN_SHIFT;
  localparam int LOOP_GAIN_W = 9;
  localparam int GAIN_CODE_W = 8;
  localparam int GAIN_PROD_W = ERR_W + LOOP_GAIN_W + 1;
  localparam int PROP_W = GAIN_PROD_W - GAIN_SHIFT;

  // first strobe moved by twice the job bias, the bias clamped to half a symbol
  localparam int START_BIAS_W = FRAC_W;

  // first strobe also moved by the uw peak fraction (2^-8 sample) less the peak delay of the
  // notches (2^-11 symbol), and kept within the 33 offsets of the correlator
  localparam int JOB_DELAY_W = 11;
  localparam int UW_FRAC_SHIFT = FRAC_W - UW_FRAC_W;
  localparam int DELAY_SHIFT = 2;
  localparam int START_MAX = 2 * WINDOW_HALF << FRAC_W;

  // timing offset, averaged over a power-of-two window at the end of the burst
  localparam int DRIFT_W = POS_W + 1;
  localparam int DRIFT_CLAMP_W = 18;
  localparam int ACC_W = 30;
  localparam int AVG_SHIFT_W = 4;
  localparam int BIAS_SUM_W = 17;
  localparam int BASE_W = BIAS_SUM_W + 2;
  localparam int START_CYCLES = 6;

  // the window is the last 2^m symbols, m one below the leading one of n_symbols
  function automatic logic [AVG_SHIFT_W-1:0] avg_m(input logic [LEN_W-1:0] n_symbols);
    logic [AVG_SHIFT_W-1:0] lead;
    lead = '0;
    for (int b = 0; b < LEN_W; b++) if (n_symbols[b]) lead = AVG_SHIFT_W'(b);
    return (lead == '0) ? '0 : lead - 1'b1;
  endfunction

  function automatic logic in_window(input logic [LEN_W-1:0] k, input logic [LEN_W-1:0] n_symbols);
    return k >= n_symbols - (LEN_W'(1) << avg_m(n_symbols));
  endfunction

  // nominal start S, the strobe on the first uw entry
  function automatic logic [POS_W-1:0] nominal_pos(input logic signed [OFFSET_W-1:0] offset);
    logic signed [OFFSET_W+1:0] start_sample;
    start_sample = (OFFSET_W + 2)'(WINDOW_HALF) + (OFFSET_W + 2)'(offset);
    return POS_W'(start_sample) << FRAC_W;
  endfunction

  // bias table entry: quadratic over the bin in 2^-14 symbol, gain code above
  localparam int COEF_E_W = 13;
  localparam int COEF_L_W = 13;
  localparam int COEF_Q_W = 12;
  localparam int COEF_L_LSB = COEF_E_W;
  localparam int COEF_Q_LSB = COEF_L_LSB + COEF_L_W;
  localparam int GAIN_CODE_LSB = COEF_Q_LSB + COEF_Q_W;
  localparam int TABLE_W = GAIN_CODE_LSB + GAIN_CODE_W;

  // a notch at -f has the bias of one at +f, so the table holds the bins of the lower
  // half and a bin of the upper half reads its mirror at the mirrored fraction
  localparam int BIAS_BIN_W = NOTCH_BIN_W - 1;
  localparam int BIAS_BINS = 1 << BIAS_BIN_W;
  localparam int BIAS_ADDR_W = KSEL_W + BIAS_BIN_W;
  localparam int BIAS_DEPTH = 1 << BIAS_ADDR_W;

  typedef logic [BIAS_ADDR_W-1:0] bias_addr_t;

  function automatic bias_addr_t bias_addr(input logic [KSEL_W-1:0] ksel,
                                           input logic [NOTCH_BIN_W-1:0] bin);
    return {ksel, (bin < NOTCH_BIN_W'(BIAS_BINS)) ? bin[BIAS_BIN_W-1:0] : ~bin[BIAS_BIN_W-1:0]};
  endfunction

  function automatic logic [NOTCH_FRAC_W-1:0] bias_frac(input logic [NOTCH_BIN_W-1:0] bin,
                                                        input logic [NOTCH_FRAC_W-1:0] frac);
    return (bin < NOTCH_BIN_W'(BIAS_BINS)) ? frac : ~frac;
  endfunction

  // position in the bin, u = 2f + 1, and its square in the same scale
  localparam int POINT_W = NOTCH_FRAC_W + 1;
  localparam int LIN_PROD_W = COEF_L_W + POINT_W;
  localparam int SQ_PROD_W = COEF_Q_W + POINT_W;
  localparam int TERM_SUM_W = LIN_PROD_W + 1;
  localparam int NOTCH_BIAS_W = 16;

  // shared pipeline: issue in stage 0, symbol in stage 8, loop update in stage 11
  localparam int ST_SYMBOL = 8;
  localparam int ST_LOOP = 11;

endpackage
