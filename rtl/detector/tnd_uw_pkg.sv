package tnd_uw_pkg;
  import tnd_pkg::*;

  localparam int N_WORDS = DET_ENTRIES / WORD_ENTRIES;
  localparam int N_PAIRS = DET_ENTRIES / 2;
  localparam int PAIR_W = $clog2(N_PAIRS);
  localparam int WCNT_W = $clog2(N_WORDS + 1);
  localparam int FIRST_M = WINDOW_HALF + 1;
  localparam int Y_W = 2 * ENTRY_W + 1;
  localparam int ACC_W = 22;
  localparam int MAG_W = 22;
  localparam int ENERGY_W = 23;
  localparam int D_W = $clog2(N_OFFSETS + 1);

  typedef struct packed {
    logic                   gen;
    logic [JOB_W-1:0]       job;
    logic [CARRIER_W-1:0]   carrier;
    logic [UW_IDX_W-1:0]    uw;
    logic [2:0][PAGE_W-1:0] page;
  } req_t;

  typedef struct packed {
    logic                   gen;
    logic [JOB_W-1:0]       job;
    logic [CARRIER_W-1:0]   carrier;
    logic [2*UW_LEN-1:0]    uw_bits;
    logic [7:0]             threshold;
    logic [2:0][PAGE_W-1:0] page;
    logic                   sbe;
    logic                   dbe;
  } front_t;

  typedef struct packed {
    logic                 gen;
    logic [JOB_W-1:0]     job;
    logic [CARRIER_W-1:0] carrier;
    logic                 sbe;
    logic                 dbe;
    logic [7:0]           threshold;
    logic [ENERGY_W-1:0]  energy;
  } meta_t;

  // the peak and the magnitudes of the offsets either side of it
  typedef struct packed {
    logic [MAG_W-1:0]        mag;
    logic signed [ACC_W-1:0] re;
    logic signed [ACC_W-1:0] im;
    logic [D_W-1:0]          d;
    logic [MAG_W-1:0]        mag_lo;
    logic [MAG_W-1:0]        mag_hi;
    logic                    hi_wait;
  } best_t;

  // parabola through the peak and its neighbours, one quotient bit a cycle
  localparam int QUOT_W = UW_FRAC_W;
  localparam int DIV_W = MAG_W + 3;
  localparam int DIV_ITER_W = $clog2(QUOT_W + 1);

  typedef struct packed {
    logic                  busy;
    logic [DIV_ITER_W-1:0] iter;
    logic                  neg;
    logic [DIV_W-1:0]      rem;
    logic [DIV_W-1:0]      den;
    logic [QUOT_W-1:0]     quot;
  } div_t;

  typedef struct packed {
    logic       valid;
    logic       first;
    logic       last;
    logic       corr;
    logic       corr_first;
    logic [1:0] rot;
    entry_t     x0;
    entry_t     x1;
  } pair_t;

  typedef struct packed {
    logic                  valid;
    logic                  first;
    logic                  last;
    logic                  corr;
    logic                  corr_first;
    logic [1:0]            rot;
    logic signed [Y_W-1:0] y0_re;
    logic signed [Y_W-1:0] y0_im;
    logic signed [Y_W-1:0] y1_re;
    logic signed [Y_W-1:0] y1_im;
    logic [16:0]           energy;
  } prod_t;

  typedef struct packed {
    logic       valid;
    logic       last;
    logic       corr;
    logic       corr_first;
    logic [1:0] rot;
  } win_t;

  typedef struct packed {
    logic                    valid;
    logic                    last;
    logic [D_W-1:0]          d;
    logic signed [ACC_W-1:0] re;
    logic signed [ACC_W-1:0] im;
    logic [ACC_W-1:0]        abs_re;
    logic [ACC_W-1:0]        abs_im;
    logic [ACC_W-1:0]        hi;
    logic [ACC_W-1:0]        lo;
    logic [MAG_W-1:0]        mag;
  } search_t;

endpackage
