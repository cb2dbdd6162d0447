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

  // timing offset, averaged over a power-of-two window at the end of the burst
  localparam int DRIFT_W = POS_W + 1;
  localparam int DRIFT_CLAMP_W = 18;
  localparam int ACC_W = 30;
  localparam int AVG_SHIFT_W = 4;
  localparam int BIAS_W = 16;
  localparam int BIAS_SUM_W = BIAS_W + 1;
  localparam int TABLE_W = BIAS_W + GAIN_CODE_W;
  localparam int BASE_W = BIAS_W + 3;
  localparam int START_CYCLES = 6;

  // bias table entry: edge bias in the low bits, bin curvature above
  localparam int EDGE_W = 11;
  localparam int CURVE_W = BIAS_W - EDGE_W;
  localparam int BIAS_DIFF_W = EDGE_W + 1;
  localparam int BIAS_PROD_W = BIAS_DIFF_W + 5;
  localparam int CURVE_PROD_W = CURVE_W + 7;
  localparam int BIAS_ACC_W = BIAS_SUM_W + 4;

  // shared pipeline: issue in stage 0, symbol in stage 8, loop update in stage 11
  localparam int ST_SYMBOL = 8;
  localparam int ST_LOOP = 11;

endpackage
