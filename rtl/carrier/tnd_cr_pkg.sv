package tnd_cr_pkg;

  import tnd_pkg::*;

  localparam int PHASE_W = 24;
  localparam int ANGLE_W = 16;
  localparam int CORR_W = 20;
  localparam int ENERGY_W = 28;
  localparam int GAIN_MANT_W = 16;
  localparam int GAIN_SHIFT_W = 5;
  localparam int POS_W = 13;
  localparam int WORD_IDX_W = 8;
  localparam int ENTRY_IDX_W = 5;
  localparam int DD_MAG_W = 14;
  localparam int CORDIC_W = 24;
  localparam int ROT_W = 13;
  localparam int SEG_W = 6;

  // places of the UW store: the active UWs and superseded ones still held by bursts
  localparam int N_UW_PLACES = 8;
  localparam int PLACE_W = 3;

  // pipeline slots from issue to the reference sums and to the loop
  localparam int REF_BUBBLES = 4;
  localparam int END_BUBBLES = 20;

  typedef enum logic [1:0] {
    SEG_UW    = 2'd0,
    SEG_PILOT = 2'd1,
    SEG_DATA  = 2'd2
  } seg_e;

  typedef enum logic [1:0] {
    EL_NONE = 2'd0,
    EL_REF  = 2'd1,
    EL_DATA = 2'd2
  } elem_e;

  typedef struct packed {
    elem_e                   kind;
    logic [1:0]              uw_bits;
    logic                    half_end;
    logic                    first;
    logic                    last;
    logic [GAIN_MANT_W-1:0]  gain_mant;
    logic [GAIN_SHIFT_W-1:0] gain_shift;
    logic [4:0]              noise_shift;
    logic [3:0]              noise_mant;
  } elem_t;

  // buffered word of the symbol chain with the entries to use
  typedef struct packed {
    logic [ENTRY_IDX_W-1:0] first;
    logic [ENTRY_IDX_W-1:0] last;
    logic [WORD_W-1:0]      data;
  } chain_word_t;

  // segment of the processing order: index 0 is the unique word, then pilot
  // and data alternate, and a final partial data segment may close the list
  function automatic seg_e seg_kind(input logic [SEG_W-1:0] seg, input logic [3:0] n_pilots);
    if (seg == '0) return SEG_UW;
    if (seg[0] && ((seg >> 1) < SEG_W'(n_pilots))) return SEG_PILOT;
    return SEG_DATA;
  endfunction

  function automatic logic [3:0] seg_block(input logic [SEG_W-1:0] seg);
    return (seg == '0) ? '0 : 4'((seg - 1'b1) >> 1);
  endfunction

  function automatic logic [POS_W-1:0] block_offset(input logic [3:0] block);
    return (POS_W'(block) << 8) + (POS_W'(block) << 4);
  endfunction

  function automatic logic [POS_W-1:0] seg_start(input logic [SEG_W-1:0] seg,
                                                 input logic [3:0] n_pilots);
    case (seg_kind(
        seg, n_pilots
    ))
      SEG_UW:    return '0;
      SEG_PILOT: return POS_W'(320) + block_offset(seg_block(seg));
      default:   return POS_W'(64) + block_offset(seg_block(seg));
    endcase
  endfunction

  function automatic logic [8:0] seg_length(input logic [SEG_W-1:0] seg, input logic [3:0] n_pilots,
                                            input logic [7:0] remainder);
    case (seg_kind(
        seg, n_pilots
    ))
      SEG_UW:    return 9'd64;
      SEG_PILOT: return 9'd16;
      default:   return (seg_block(seg) < n_pilots) ? 9'd256 : {1'b0, remainder};
    endcase
  endfunction

  function automatic logic [SEG_W-1:0] seg_count(input logic [3:0] n_pilots,
                                                 input logic [7:0] remainder);
    return SEG_W'(1) + (SEG_W'(n_pilots) << 1) + SEG_W'(remainder != '0);
  endfunction

  localparam int MAG_W = 19;
  localparam int MUL_W = 20;
  localparam int LOG_W = 10;

  // verilog_format: off
  localparam logic [GAIN_MANT_W-1:0] GAIN_RECIP[64] = '{
    16'd45982, 16'd45280, 16'd44599, 16'd43938, 16'd43297, 16'd42674, 16'd42068, 16'd41480,
    16'd40908, 16'd40351, 16'd39810, 16'd39282, 16'd38769, 16'd38269, 16'd37781, 16'd37306,
    16'd36842, 16'd36390, 16'd35949, 16'd35519, 16'd35098, 16'd34688, 16'd34287, 16'd33895,
    16'd33512, 16'd33138, 16'd32772, 16'd32413, 16'd32063, 16'd31720, 16'd31384, 16'd31056,
    16'd30734, 16'd30419, 16'd30110, 16'd29807, 16'd29511, 16'd29220, 16'd28935, 16'd28655,
    16'd28381, 16'd28112, 16'd27848, 16'd27589, 16'd27335, 16'd27085, 16'd26840, 16'd26599,
    16'd26363, 16'd26131, 16'd25902, 16'd25678, 16'd25458, 16'd25241, 16'd25028, 16'd24819,
    16'd24613, 16'd24410, 16'd24211, 16'd24015, 16'd23822, 16'd23632, 16'd23445, 16'd23261
  };
  // verilog_format: on

  // verilog_format: off
  localparam logic [4:0] LOG_FRAC[32] = '{
    5'd0, 5'd1, 5'd2, 5'd2, 5'd3, 5'd4, 5'd4, 5'd5, 5'd5, 5'd6, 5'd7, 5'd7, 5'd8, 5'd8, 5'd9, 5'd9,
    5'd10, 5'd10, 5'd11, 5'd11, 5'd11, 5'd12, 5'd12, 5'd13, 5'd13, 5'd14, 5'd14, 5'd14, 5'd15, 5'd15, 5'd15, 5'd16
  };
  // verilog_format: on

  typedef logic [10:0] ring_table_t[256];

  // outer/inner decision threshold on the detector magnitude
  function automatic ring_table_t build_ring_threshold();
    ring_table_t table_out;
    int          rr;
    int          r1;
    for (int ratio = 0; ratio < 256; ratio++) begin
      rr               = (ratio < 64) ? 64 : ratio;
      r1               = (2 * 16384 + rr) / (2 * rr);
      table_out[ratio] = 11'(((256 + r1) * 843 + 512) >> 10);
    end
    return table_out;
  endfunction

  localparam ring_table_t RING_THRESHOLD = build_ring_threshold();

  typedef struct packed {
    logic [GAIN_MANT_W-1:0]  mant;
    logic [GAIN_SHIFT_W-1:0] shift;
  } gain_t;

  function automatic logic [4:0] lead_one(input logic [31:0] value);
    logic [4:0] position;
    position = '0;
    for (int b = 0; b < 32; b++) begin
      if (value[b]) position = 5'(b);
    end
    return position;
  endfunction

  function automatic gain_t gain_of(input logic [MAG_W-1:0] value, input int log_n);
    gain_t       gain;
    logic  [4:0] lead;
    logic  [5:0] frac;
    int          shift;
    lead       = lead_one(32'(value));
    frac       = 6'((64'(value) << 6) >> lead);
    shift      = 7 + int'(lead) - log_n;
    gain.mant  = GAIN_RECIP[frac];
    gain.shift = (shift < 1) ? 5'd1 : (shift > 31) ? 5'd31 : 5'(shift);
    return gain;
  endfunction

  function automatic logic [LOG_W-1:0] log16(input logic [ENERGY_W-1:0] value);
    logic [4:0] lead;
    logic [4:0] frac;
    lead = lead_one(32'(value));
    frac = 5'((64'(value) << 5) >> lead);
    return (LOG_W'(lead) << 4) + LOG_W'(LOG_FRAC[frac]);
  endfunction

  function automatic logic [PHASE_W-1:0] times8(input logic [PHASE_W-1:0] v);
    return v << 3;
  endfunction

  function automatic logic [PHASE_W-1:0] times32(input logic [PHASE_W-1:0] v);
    return v << 5;
  endfunction

  function automatic logic [PHASE_W-1:0] times264(input logic [PHASE_W-1:0] v);
    return (v << 8) + (v << 3);
  endfunction

  function automatic logic [PHASE_W-1:0] times288(input logic [PHASE_W-1:0] v);
    return (v << 8) + (v << 5);
  endfunction

  function automatic logic signed [ANGLE_W-1:0] phase_error(
      input mod_e modulation, input logic [ANGLE_W-1:0] angle, input logic [DD_MAG_W-1:0] magnitude,
      input logic [10:0] threshold);
    logic        [       13:0] offset;
    logic signed [ANGLE_W-1:0] outer;
    offset = 14'(angle - 16'd8192);
    outer  = (angle << 3) + (angle << 2) - 16'd32768;
    case (modulation)
      MOD_8PSK: return ANGLE_W'(signed'(angle[12:0]));
      MOD_16APSK: begin
        if (magnitude < DD_MAG_W'(threshold)) return ANGLE_W'(signed'(offset));
        return (outer >>> 4) + (outer >>> 6);
      end
      default:  return ANGLE_W'(signed'(offset));
    endcase
  endfunction

  // control of carrier recovery
  typedef enum logic [4:0] {
    M_IDLE   = 5'd0,
    M_SETUP  = 5'd1,
    M_ISSUE  = 5'd2,
    M_BUBBLE = 5'd3,
    M_CORD   = 5'd4,
    M_CWAIT  = 5'd5,
    M_MC     = 5'd6,
    M_MC2    = 5'd7,
    M_SQ     = 5'd8,
    M_Q      = 5'd9,
    M_UW_FIN = 5'd10,
    M_P_FIN1 = 5'd11,
    M_P_FIN2 = 5'd12,
    M_NOISE  = 5'd13,
    M_FLUSH  = 5'd15,
    M_RSP    = 5'd16,
    M_Q2     = 5'd17,
    M_P_FIN3 = 5'd18,
    M_MC1    = 5'd20,
    M_SQ1    = 5'd21,
    M_P_FIN4 = 5'd22
  } main_state_e;

  typedef struct packed {
    main_state_e               state;
    logic [JOB_W-1:0]          job;
    logic                      gen;
    mod_e                      modulation;
    logic [CODE_W-1:0]         code;
    logic [PHASE_W-1:0]        f0;
    logic                      step;
    logic [POS_W-1:0]          step_pos;
    logic [3:0]                n_pilots;
    logic [7:0]                remainder;
    logic [SEG_W-1:0]          seg;
    logic [8:0]                elem;
    logic [POS_W-1:0]          pos;
    logic [ENTRY_IDX_W-1:0]    entry;
    logic [4:0]                bubbles;
    logic                      uw_half;
    logic                      first_pending;
    logic [PHASE_W-1:0]        ph_acc;
    logic [PHASE_W-1:0]        ph_back;
    logic [PHASE_W-1:0]        f_use;
    logic [PHASE_W-1:0]        phi_a;
    logic [PHASE_W-1:0]        f_a;
    logic [PHASE_W-1:0]        phi_b;
    logic [PHASE_W-1:0]        f_b;
    logic [PHASE_W-1:0]        psi0;
    logic [PHASE_W-1:0]        dd_phase;
    logic [PHASE_W-1:0]        dd_freq;
    logic signed [CORR_W-1:0]  c_i;
    logic signed [CORR_W-1:0]  c_q;
    logic signed [CORR_W-1:0]  c1_i;
    logic signed [CORR_W-1:0]  c1_q;
    logic [ENERGY_W-1:0]       energy;
    logic [ENERGY_W-1:0]       q_sum;
    logic [ANGLE_W-1:0]        alpha;
    logic [ANGLE_W-1:0]        alpha1;
    logic [MAG_W-1:0]          mc;
    logic [MAG_W-1:0]          mc1;
    logic signed [2*MUL_W-1:0] product;
    gain_t                     gain_cur;
    gain_t                     gain_new;
    logic                      back_mode;
    logic                      reref_done;
    logic [7:0]                ring_ratio;
    logic [3:0]                kp_shift;
    logic [3:0]                ki_shift;
  } cr_ctrl_t;

endpackage
