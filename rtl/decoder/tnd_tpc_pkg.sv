package tnd_tpc_pkg;

  import tnd_pkg::*;

  localparam int RIN_W = 6;
  localparam int MAG_W = 5;
  localparam int EXT_W = 6;
  localparam int POS_W = 6;
  localparam int SYN_W = 6;
  localparam int MET_W = 8;
  localparam int RIN_MAX = 31;
  localparam int EXT_MAX = 31;
  localparam int N_ENGINES = 4;
  localparam int N_TESTS = 16;
  localparam int N_LRP = 4;
  localparam int VEC_MAX = MAX_CW_DIM;
  localparam int GROUP_W = 4;
  localparam int N_BANKS = 3;
  localparam int BANK_W = 2;
  localparam int PASS_W = 3;
  localparam int ERR_CNT_W = 6;

  // extrinsic and hard-decision word
  localparam int XW_EXT_W = TILE_LLRS * EXT_W;
  localparam int XW_DATA_W = XW_EXT_W + TILE_LLRS;
  localparam int XW_CHECK_W = secded_check_w(XW_DATA_W);
  localparam int XW_W = 128;

  // line spacing in cycles: within a pass, and from a pass's last line to the next pass
  localparam int LINE_SLOT = 16;
  localparam int PASS_GAP = 26;

  typedef logic [SYN_W-1:0] syn_t;

  // column j of the hamming check matrix is x^(n-1-j) mod g(x)
  function automatic syn_t [VEC_MAX-1:0] hcol_table(input int m, input logic [SYN_W:0] poly);
    syn_t [VEC_MAX-1:0] table_out;
    syn_t power[VEC_MAX];
    int n;
    n = (1 << m) - 1;
    power[0] = syn_t'(1);
    for (int k = 1; k < VEC_MAX; k++) begin
      logic [SYN_W:0] shifted;
      shifted = {power[k-1], 1'b0};
      if (shifted[m]) shifted = shifted ^ poly;
      power[k] = shifted[SYN_W-1:0];
    end
    table_out = '0;
    for (int j = 0; j < n; j++) table_out[j] = power[n-1-j];
    return table_out;
  endfunction

  // error position for every nonzero syndrome
  function automatic syn_t [VEC_MAX-1:0] errpos_table(input int m, input logic [SYN_W:0] poly);
    syn_t [VEC_MAX-1:0] columns;
    syn_t [VEC_MAX-1:0] table_out;
    int n;
    n = (1 << m) - 1;
    columns = hcol_table(m, poly);
    table_out = '0;
    for (int j = 0; j < n; j++) table_out[columns[j]] = syn_t'(j);
    return table_out;
  endfunction

  localparam syn_t [VEC_MAX-1:0] HCOL_LONG = hcol_table(6, 'h43);
  localparam syn_t [VEC_MAX-1:0] HCOL_SHORT = hcol_table(5, 'h25);
  localparam syn_t [VEC_MAX-1:0] ERRPOS_LONG = errpos_table(6, 'h43);
  localparam syn_t [VEC_MAX-1:0] ERRPOS_SHORT = errpos_table(5, 'h25);

  function automatic syn_t hcol(input logic long_code, input logic [POS_W-1:0] pos);
    return long_code ? HCOL_LONG[pos] : HCOL_SHORT[pos];
  endfunction

  function automatic logic [POS_W-1:0] errpos(input logic long_code, input syn_t syn);
    return long_code ? ERRPOS_LONG[syn] : ERRPOS_SHORT[syn];
  endfunction

  function automatic logic [POS_W-1:0] last_pos(input logic long_code);
    return long_code ? POS_W'(63) : POS_W'(31);
  endfunction

  // tiles along one line less one
  function automatic logic [GROUP_W-1:0] last_group(input logic long_code);
    return long_code ? GROUP_W'(15) : GROUP_W'(7);
  endfunction

  // one line (four rows or columns) on its way through the engines
  typedef struct packed {
    logic                 live;
    logic [JOB_W-1:0]     job;
    logic                 long_code;
    logic [PASS_W-1:0]    pass;
    logic                 final_pass;
    logic                 early_stop;
    logic [GROUP_W-1:0]   line;
    logic [ALPHA_W-1:0]   alpha;
    logic [BETA_W-1:0]    beta;
    logic                 sbe;
    logic                 dbe;
    logic [ERR_CNT_W-1:0] sbe_count;
    logic [ERR_CNT_W-1:0] dbe_count;
    logic                 ctrl;
  } line_tag_t;

  // one tile read or written along a line
  typedef struct packed {
    logic               valid;
    logic               first;
    logic               last;
    logic [GROUP_W-1:0] group;
    line_tag_t          tag;
  } tile_step_t;

endpackage
