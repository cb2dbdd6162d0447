module tnd_burst_geometry
  import tnd_pkg::*;
(
    input  logic                      i_clk,
    input  code_entry_t [N_CODES-1:0] i_code_table,
    input  logic        [  MOD_W-1:0] i_modulation,
    input  logic        [ CODE_W-1:0] i_code,
    output logic                      o_bad_code,
    output logic        [  LEN_W-1:0] o_n_data,
    output logic        [  LEN_W-1:0] o_n_symbols
);

  localparam int DIM_W = 7;
  localparam int BITS_W = 13;

  typedef logic [5:0] third_table_t[128];

  // floor(x / 3) for x < 128
  function automatic third_table_t third_table();
    third_table_t table_rows;
    for (int x = 0; x < 128; x++) table_rows[x] = 6'(x / 3);
    return table_rows;
  endfunction

  localparam third_table_t THIRD_TABLE = third_table();

  code_entry_t              code;
  logic        [ DIM_W-1:0] dim;
  logic        [ DIM_W-1:0] rows;
  logic        [ DIM_W-1:0] cols;
  logic                     bad_code;
  logic        [BITS_W-1:0] bits;
  logic        [BITS_W-1:0] bits_r;
  logic        [ MOD_W-1:0] modulation_r;
  logic                     bad_code_r;
  logic        [BITS_W-1:0] third_in;
  logic        [       6:0] third_hi;
  logic        [       5:0] third_lo;
  logic        [       6:0] third_sum;
  logic        [       5:0] third_rem;
  logic        [ LEN_W-1:0] third;
  logic        [ LEN_W-1:0] n_data;
  logic        [ LEN_W-1:0] n_data_r;
  logic                     bad_code_rr;

  // product code size, stage 4
  assign code     = i_code_table[i_code];
  assign dim      = code.long_code ? DIM_W'(64) : DIM_W'(32);
  assign rows     = dim - DIM_W'(code.short_rows);
  assign cols     = dim - DIM_W'(code.short_cols);
  assign bad_code = ({1'b0, code.short_rows} >= dim) || ({1'b0, code.short_cols} >= dim);
  assign bits     = BITS_W'(rows * cols);

  always_ff @(posedge i_clk) begin
    bits_r       <= bad_code ? '0 : bits;
    modulation_r <= i_modulation;
    bad_code_r   <= bad_code;
  end

  // ceil(bits / 3) as floor((bits + 2) / 3) with 64a + c = bits + 2
  assign third_in = bits_r + BITS_W'(2);
  assign third_hi = third_in[12:6];
  assign third_lo = third_in[5:0];
  assign third_sum = third_hi + {1'b0, third_lo};
  assign third_rem = THIRD_TABLE[third_sum];
  assign third     = LEN_W'({third_hi, 4'b0000}) + LEN_W'({third_hi, 2'b00}) + LEN_W'(third_hi)
                   + LEN_W'(third_rem);

  // data symbols, stage 5
  always_comb begin
    case (modulation_r)
      2'd0:    n_data = LEN_W'((bits_r + BITS_W'(1)) >> 1);
      2'd1:    n_data = third;
      default: n_data = LEN_W'((bits_r + BITS_W'(3)) >> 2);
    endcase
  end

  always_ff @(posedge i_clk) begin
    n_data_r    <= n_data;
    bad_code_rr <= bad_code_r;
  end

  // burst symbols, stage 6
  assign o_n_data    = n_data_r;
  assign o_n_symbols = LEN_W'(UW_LEN) + n_data_r + LEN_W'({n_data_r[LEN_W-1:8], 4'b0000});
  assign o_bad_code  = bad_code_rr;

`ifndef SYNTHESIS
  a_third_exact :
  assert property (@(posedge i_clk)
    (int'(bits_r) <= MAX_CW_DIM * MAX_CW_DIM)
    |-> (3 * int'(third) == int'(bits_r) + 2 - (int'(bits_r) + 2) % 3));
`endif

endmodule
