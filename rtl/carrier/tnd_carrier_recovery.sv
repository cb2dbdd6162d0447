module tnd_carrier_recovery
  import tnd_pkg::*;
  import tnd_cr_pkg::*;
#(
    parameter int UW_PLACES    = N_UW_PLACES,
    parameter int HOLD_JOBS    = N_JOBS,
    parameter int READ_CREDITS = 4,
    parameter int TAG_DEPTH    = 8,
    parameter int LINK_DEPTH   = 8,
    parameter int OUT_DEPTH    = 4
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input cfg_t                           i_cfg,
    input logic [N_UWS-1:0][2*UW_LEN-1:0] i_uw_table,
    input logic                           i_bank,

    // requests taken by the correlator and its results, for the UW store
    input det_req_t i_uw_take,
    input det_rsp_t i_det,

    // job freed by the buffer, whatever ended it
    input logic             i_job_free,
    input logic [JOB_W-1:0] i_free_job,

    input  cr_job_t i_job,
    output logic    o_job_ready,

    output buf_rd_req_t o_rd,
    input  logic        i_rd_ready,
    input  buf_rd_rsp_t i_rd,
    output chain_free_t o_page_free,
    output cr_rsp_t     o_rsp,

    output dm_sym_t o_sym,
    input  logic    i_sym_ready,

    output prot_evt_t o_prot
);

  cr_ctrl_t                   ctrl_nxt;
  cr_ctrl_t                   ctrl_r;
  logic                       ctrl_err;

  // uw store
  logic        [2*UW_LEN-1:0] uw;
  logic                       uw_held;
  logic                       uw_err;

  // reader
  logic                       reader_start;
  chain_word_t                word;
  logic                       word_valid;
  logic                       word_pop;
  logic                       reader_done;
  logic                       reader_sbe;
  logic                       reader_dbe;
  logic                       reader_link_dbe;
  logic                       reader_err;

  // segment under issue
  seg_e                       kind;
  logic        [         3:0] block;
  logic        [         8:0] seg_len;
  logic                       seg_last;
  logic                       elem_last;

  // datapath
  logic                       adv;
  elem_t                      elem;
  logic signed [ ENTRY_W-1:0] x_i;
  logic signed [ ENTRY_W-1:0] x_q;
  logic        [ PHASE_W-1:0] theta;
  logic                       ref_valid;
  elem_t                      ref_elem;
  logic signed [   ROT_W-1:0] ref_y_i;
  logic signed [   ROT_W-1:0] ref_y_q;
  logic        [        16:0] ref_energy;
  logic                       out_valid;
  elem_t                      out_elem;
  logic signed [   SYM_W-1:0] out_i;
  logic signed [   SYM_W-1:0] out_q;
  logic                       dd_valid;
  logic signed [ ANGLE_W-1:0] dd_error;
  logic        [ ANGLE_W-1:0] dd_used;
  logic        [         3:0] kp_shift;
  logic        [         3:0] ki_shift;
  logic        [         4:0] ki_used;

  // estimator
  logic                       cordic_start;
  logic                       cordic_done;
  logic        [ ANGLE_W-1:0] cordic_angle;
  logic        [CORDIC_W-1:0] cordic_magnitude;
  logic                       cordic_err;
  logic signed [   MUL_W-1:0] mul_a;
  logic signed [   MUL_W-1:0] mul_b;
  logic signed [   MUL_W-1:0] mul_a_r;
  logic signed [   MUL_W-1:0] mul_b_r;
  logic signed [ 2*MUL_W-1:0] mul_r;
  logic                       noise_start;
  logic                       noise_done;
  logic        [         4:0] noise_shift;
  logic        [         3:0] noise_mant;
  logic        [  ESN0_W-1:0] esn0;
  logic                       noise_err;

  // output queue
  dm_sym_t                    sym_in;
  cr_rsp_t                    rsp_in;
  logic                       unused_freq;
  logic                       sym_empty;
  logic                       sym_full;
  prot_evt_t                  output_prot;

  // loop shifts; the integral gain stays below half the square of the proportional gain, so the
  // loop is stable and damped for every register value
  assign kp_shift = ctrl_r.kp_shift;
  assign ki_shift = ctrl_r.ki_shift;
  assign ki_used = ({1'b0, ki_shift} > {kp_shift, 1'b0}) ? {1'b0, ki_shift} : {kp_shift, 1'b1};

  // reader
  assign reader_start = (ctrl_r.state == M_IDLE) && i_job.valid && o_job_ready;

  tnd_cr_reader #(
      .CREDITS   (READ_CREDITS),
      .TAG_DEPTH (TAG_DEPTH),
      .LINK_DEPTH(LINK_DEPTH)
  ) u_reader (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (reader_start),
      .i_head      (i_job.head),
      .i_n_pilots  (i_job.n_data[11:8]),
      .i_remainder (i_job.n_data[7:0]),
      .o_rd        (o_rd),
      .i_rd_ready  (i_rd_ready),
      .i_rd        (i_rd),
      .o_page_free (o_page_free),
      .o_word      (word),
      .o_word_valid(word_valid),
      .i_word_pop  (word_pop),
      .o_done      (reader_done),
      .o_sbe       (reader_sbe),
      .o_dbe       (reader_dbe),
      .o_link_dbe  (reader_link_dbe),
      .o_tmr_err   (reader_err)
  );

  assign o_job_ready = (ctrl_r.state == M_IDLE) && i_rst_n;

  // segment under issue
  assign kind        = seg_kind(ctrl_r.seg, ctrl_r.n_pilots);
  assign block       = seg_block(ctrl_r.seg);
  assign seg_len     = seg_length(ctrl_r.seg, ctrl_r.n_pilots, ctrl_r.remainder);
  assign seg_last    = (ctrl_r.seg + 1'b1 == seg_count(ctrl_r.n_pilots, ctrl_r.remainder));
  assign elem_last   = (ctrl_r.elem + 1'b1 == seg_len);

  // next slot: a symbol while issuing, a bubble while flushing
  always_comb begin
    logic [ENTRY_IDX_W-1:0] entry;
    logic                   back;
    entry            = word.first + ctrl_r.entry;
    back             = ctrl_r.back_mode && (ctrl_r.pos >= ctrl_r.step_pos);

    x_i              = word.data[{entry, 4'd0}+:ENTRY_W];
    x_q              = word.data[{entry, 4'd8}+:ENTRY_W];

    elem             = '0;
    elem.kind        = (kind == SEG_DATA) ? EL_DATA : EL_REF;
    elem.uw_bits     = uw[{ctrl_r.elem[5:0], 1'b0}+:2];
    elem.half_end    = (kind == SEG_UW) && (ctrl_r.elem == 9'd31);
    elem.first       = (kind == SEG_DATA) && ctrl_r.first_pending;
    elem.last        = (kind == SEG_DATA) && seg_last && elem_last;
    elem.gain_mant   = back ? ctrl_r.gain_new.mant : ctrl_r.gain_cur.mant;
    elem.gain_shift  = back ? ctrl_r.gain_new.shift : ctrl_r.gain_cur.shift;
    elem.noise_shift = noise_shift;
    elem.noise_mant  = noise_mant;

    if (kind == SEG_DATA) begin
      theta = (back ? ctrl_r.ph_back : ctrl_r.ph_acc) + ctrl_r.dd_phase;
    end else begin
      theta = ctrl_r.ph_acc;
    end

    adv      = 1'b0;
    word_pop = 1'b0;
    if (!sym_full) begin
      case (ctrl_r.state)
        M_ISSUE: begin
          adv      = word_valid;
          word_pop = word_valid && (entry == word.last);
        end
        M_BUBBLE, M_FLUSH: adv = 1'b1;
        default: adv = 1'b0;
      endcase
    end
    if (ctrl_r.state != M_ISSUE) elem.kind = EL_NONE;
  end

  tnd_cr_datapath u_datapath (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_adv       (adv),
      .i_elem      (elem),
      .i_x_i       (x_i),
      .i_x_q       (x_q),
      .i_phase     (theta[PHASE_W-1-:12]),
      .i_modulation(ctrl_r.modulation),
      .i_threshold (RING_THRESHOLD[ctrl_r.ring_ratio]),
      .i_dd_phase  (ctrl_r.dd_phase[PHASE_W-1-:ANGLE_W]),
      .o_ref_valid (ref_valid),
      .o_ref_elem  (ref_elem),
      .o_ref_y_i   (ref_y_i),
      .o_ref_y_q   (ref_y_q),
      .o_ref_energy(ref_energy),
      .o_out_valid (out_valid),
      .o_out_elem  (out_elem),
      .o_out_i     (out_i),
      .o_out_q     (out_q),
      .o_dd_valid  (dd_valid),
      .o_dd_error  (dd_error),
      .o_dd_phase  (dd_used)
  );

  // reference estimator
  assign cordic_start = (ctrl_r.state == M_CORD);

  tnd_cr_cordic u_cordic (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (cordic_start),
      .i_x        ((ctrl_r.seg == '0) && !ctrl_r.uw_half ? ctrl_r.c1_i : ctrl_r.c_i),
      .i_y        ((ctrl_r.seg == '0) && !ctrl_r.uw_half ? ctrl_r.c1_q : ctrl_r.c_q),
      .o_done     (cordic_done),
      .o_angle    (cordic_angle),
      .o_magnitude(cordic_magnitude),
      .o_tmr_err  (cordic_err)
  );

  // shared multiplier operands
  always_comb begin
    case (ctrl_r.state)
      M_MC: begin
        mul_a = MUL_W'(signed'({1'b0, cordic_magnitude[MAG_W:0]}));
        mul_b = MUL_W'(19898);
      end
      M_SQ: begin
        mul_a = MUL_W'(signed'({1'b0, ctrl_r.mc}));
        mul_b = MUL_W'(signed'({1'b0, ctrl_r.mc}));
      end
      default: begin
        mul_a = MUL_W'(signed'(ctrl_r.alpha));
        mul_b = (block == '0) ? MUL_W'(3542) : MUL_W'(3855);
      end
    endcase
  end

  // operands and product are registered, so a product is read two states later
  always_ff @(posedge i_clk) begin
    mul_a_r <= mul_a;
    mul_b_r <= mul_b;
    mul_r   <= mul_a_r * mul_b_r;
  end

  // control
  always_comb begin
    logic signed [  CORR_W-1:0] term_i;
    logic signed [  CORR_W-1:0] term_q;
    logic signed [ PHASE_W-1:0] error_wide;
    logic        [ PHASE_W-1:0] anchor_phi;
    logic        [ PHASE_W-1:0] anchor_f;
    logic signed [ ANGLE_W-1:0] half_diff;
    logic        [ENERGY_W-1:0] q_block;
    logic        [         3:0] q_shift;
    logic        [ PHASE_W-1:0] phi_new;
    logic                       shift_anchor;

    ctrl_nxt = ctrl_r;

    // slot bookkeeping
    if (adv && ctrl_r.state == M_ISSUE) begin
      ctrl_nxt.elem    = ctrl_r.elem + 1'b1;
      ctrl_nxt.pos     = ctrl_r.pos + 1'b1;
      ctrl_nxt.entry   = word_pop ? '0 : ctrl_r.entry + 1'b1;
      ctrl_nxt.ph_acc  = ctrl_r.ph_acc + ctrl_r.f_use;
      ctrl_nxt.ph_back = ctrl_r.ph_back + ctrl_r.f_use;
      if (kind == SEG_DATA) ctrl_nxt.first_pending = 1'b0;
    end

    // reference sums
    term_i = (ref_elem.uw_bits[0] ? -CORR_W'(ref_y_i) : CORR_W'(ref_y_i))
           + (ref_elem.uw_bits[1] ? -CORR_W'(ref_y_q) : CORR_W'(ref_y_q));
    term_q = (ref_elem.uw_bits[0] ? -CORR_W'(ref_y_q) : CORR_W'(ref_y_q))
           - (ref_elem.uw_bits[1] ? -CORR_W'(ref_y_i) : CORR_W'(ref_y_i));
    if (adv && ref_valid) begin
      ctrl_nxt.energy = ctrl_r.energy + ENERGY_W'(ref_energy);
      if (ref_elem.half_end) begin
        ctrl_nxt.c1_i = ctrl_r.c_i + term_i;
        ctrl_nxt.c1_q = ctrl_r.c_q + term_q;
        ctrl_nxt.c_i  = '0;
        ctrl_nxt.c_q  = '0;
      end else begin
        ctrl_nxt.c_i = ctrl_r.c_i + term_i;
        ctrl_nxt.c_q = ctrl_r.c_q + term_q;
      end
    end

    // decision-directed loop; the error is moved to the loop's present phase, which
    // takes the 21-slot delay out of the loop
    error_wide = PHASE_W'(signed'(dd_error + dd_used - ctrl_r.dd_phase[PHASE_W-1-:ANGLE_W])) <<< 8;
    if (adv && dd_valid) begin
      ctrl_nxt.dd_phase = ctrl_r.dd_phase + ctrl_r.dd_freq
                        + ((kp_shift != '0) ? PHASE_W'(error_wide >>> kp_shift) : '0);
      ctrl_nxt.dd_freq  = ctrl_r.dd_freq
                        + ((kp_shift != '0 && ki_used <= 5'd15 && ki_shift != '0) ? PHASE_W'(error_wide >>> ki_used) : '0);
    end

    // estimator values
    half_diff = signed'(ctrl_r.alpha - ctrl_r.alpha1);
    q_shift = (ctrl_r.seg == '0) ? 4'd12 : 4'd11;
    q_block = ENERGY_W'((mul_r + (40'sd1 <<< (q_shift - 1'b1))) >>> q_shift);

    phi_new = ctrl_r.psi0 + times8(ctrl_r.f_a) + (PHASE_W'(ctrl_r.alpha) << 8);

    // anchor after a data segment
    shift_anchor = (ctrl_r.seg >= SEG_W'(2)) &&
        (seg_kind(ctrl_r.seg - 1'b1, ctrl_r.n_pilots) == SEG_DATA);
    anchor_phi = ctrl_r.phi_a;
    anchor_f = ctrl_r.f_a;
    if (shift_anchor) begin
      anchor_phi = ctrl_r.phi_b;
      anchor_f   = ctrl_r.f_b;
    end

    case (ctrl_r.state)
      M_IDLE: begin
        if (reader_start) begin
          ctrl_nxt.state         = M_SETUP;
          ctrl_nxt.job           = i_job.job;
          ctrl_nxt.gen           = i_job.gen;
          ctrl_nxt.modulation    = i_job.modulation;
          ctrl_nxt.code          = i_job.code;
          ctrl_nxt.f0            = PHASE_W'(i_job.coarse_freq) << 8;
          ctrl_nxt.step          = i_job.step;
          ctrl_nxt.step_pos      = POS_W'(i_job.step_offset[LEN_W:1]);
          ctrl_nxt.n_pilots      = i_job.n_data[11:8];
          ctrl_nxt.remainder     = i_job.n_data[7:0];
          ctrl_nxt.ring_ratio    = i_job.cfg.ring_ratio;
          ctrl_nxt.kp_shift      = i_job.cfg.cr_kp_shift;
          ctrl_nxt.ki_shift      = i_job.cfg.cr_ki_shift;
          ctrl_nxt.seg           = '0;
          ctrl_nxt.first_pending = 1'b1;
          ctrl_nxt.dd_phase      = '0;
          ctrl_nxt.dd_freq       = '0;
          ctrl_nxt.back_mode     = 1'b0;
          ctrl_nxt.reref_done    = 1'b0;
          ctrl_nxt.entry         = '0;
        end
      end

      M_SETUP: begin
        ctrl_nxt.state   = M_ISSUE;
        ctrl_nxt.elem    = '0;
        ctrl_nxt.pos     = seg_start(ctrl_r.seg, ctrl_r.n_pilots);
        ctrl_nxt.c_i     = '0;
        ctrl_nxt.c_q     = '0;
        ctrl_nxt.energy  = '0;
        ctrl_nxt.uw_half = 1'b0;
        ctrl_nxt.phi_a   = anchor_phi;
        ctrl_nxt.f_a     = anchor_f;
        if (shift_anchor) begin
          ctrl_nxt.back_mode = 1'b0;
          if (ctrl_r.back_mode) ctrl_nxt.gain_cur = ctrl_r.gain_new;
        end
        case (kind)
          SEG_UW: begin
            ctrl_nxt.ph_acc = '0;
            ctrl_nxt.f_use  = ctrl_r.f0;
          end
          SEG_PILOT: begin
            ctrl_nxt.psi0 = anchor_phi + ((block == '0) ? times288(anchor_f) : times264(anchor_f));
            ctrl_nxt.ph_acc = anchor_phi +
                ((block == '0) ? times288(anchor_f) : times264(anchor_f));
            ctrl_nxt.f_use = anchor_f;
          end
          default: begin
            if (block < ctrl_r.n_pilots) begin
              ctrl_nxt.ph_acc = anchor_phi +
                  ((block == '0) ? times32(ctrl_r.f_b) : times8(ctrl_r.f_b));
              ctrl_nxt.f_use = ctrl_r.f_b;
            end else begin
              ctrl_nxt.ph_acc = anchor_phi + ((block == '0) ? times32(anchor_f) : times8(anchor_f));
              ctrl_nxt.f_use = anchor_f;
            end
          end
        endcase
      end

      M_ISSUE: begin
        if (adv && elem_last) begin
          if (kind != SEG_DATA) begin
            ctrl_nxt.state   = M_BUBBLE;
            ctrl_nxt.bubbles = 5'(REF_BUBBLES);
          end else if (seg_last) begin
            ctrl_nxt.state   = M_FLUSH;
            ctrl_nxt.bubbles = 5'(END_BUBBLES);
          end else begin
            ctrl_nxt.state = M_SETUP;
            ctrl_nxt.seg   = ctrl_r.seg + 1'b1;
          end
        end
      end

      M_BUBBLE: begin
        if (adv) begin
          ctrl_nxt.bubbles = ctrl_r.bubbles - 1'b1;
          if (ctrl_r.bubbles == 5'd1) ctrl_nxt.state = M_CORD;
        end
      end

      M_CORD: begin
        ctrl_nxt.state = M_CWAIT;
      end

      M_CWAIT: begin
        if (cordic_done) begin
          ctrl_nxt.state = M_MC;
          ctrl_nxt.alpha = cordic_angle;
        end
      end

      M_MC: begin
        ctrl_nxt.state = M_MC1;
      end

      M_MC1: begin
        ctrl_nxt.state = M_MC2;
      end

      M_MC2: begin
        ctrl_nxt.state = M_SQ;
        ctrl_nxt.mc    = MAG_W'((mul_r + 40'sd16384) >>> 15);
      end

      M_SQ: begin
        ctrl_nxt.state = M_SQ1;
      end

      M_SQ1: begin
        ctrl_nxt.state = M_Q;
      end

      M_Q: begin
        ctrl_nxt.state   = M_Q2;
        ctrl_nxt.product = (2 * MUL_W)'(q_block);
      end

      M_Q2: begin
        ctrl_nxt.q_sum = ENERGY_W'(ctrl_r.product);
        if (kind == SEG_UW && ctrl_r.uw_half)
          ctrl_nxt.q_sum = ctrl_r.q_sum + ENERGY_W'(ctrl_r.product);
        if (kind == SEG_UW && !ctrl_r.uw_half) begin
          ctrl_nxt.state   = M_CORD;
          ctrl_nxt.uw_half = 1'b1;
          ctrl_nxt.alpha1  = ctrl_r.alpha;
          ctrl_nxt.mc1     = ctrl_r.mc;
        end else if (kind == SEG_UW) begin
          ctrl_nxt.state = M_UW_FIN;
          ctrl_nxt.mc1   = ctrl_r.mc1 + ctrl_r.mc;
        end else begin
          ctrl_nxt.state = M_P_FIN1;
        end
      end

      M_UW_FIN: begin
        ctrl_nxt.state = M_NOISE;
        ctrl_nxt.f_a = ctrl_r.f0 + PHASE_W'(PHASE_W'(half_diff) <<< 3);
        ctrl_nxt.phi_a = times32(ctrl_r.f0) + (PHASE_W'(ctrl_r.alpha1) << 8) +
            PHASE_W'(PHASE_W'(half_diff) <<< 7);
        ctrl_nxt.gain_cur = gain_of(ctrl_r.mc1, 6);
      end

      M_P_FIN1: begin
        ctrl_nxt.state = M_P_FIN2;
        ctrl_nxt.phi_b = phi_new;
        if (ctrl_r.step && !ctrl_r.reref_done && (seg_start(
                ctrl_r.seg, ctrl_r.n_pilots
            ) >= ctrl_r.step_pos)) begin
          ctrl_nxt.gain_new   = gain_of(ctrl_r.mc, 4);
          ctrl_nxt.f_b        = ctrl_r.f_a;
          ctrl_nxt.back_mode  = 1'b1;
          ctrl_nxt.reref_done = 1'b1;
        end
      end

      M_P_FIN2: begin
        ctrl_nxt.state   = M_P_FIN3;
        ctrl_nxt.ph_back = ctrl_r.phi_b - times264(ctrl_r.f_a);
      end

      M_P_FIN3: begin
        ctrl_nxt.state   = M_P_FIN4;
        ctrl_nxt.product = (mul_r + 40'sd2048) >>> 12;
      end

      M_P_FIN4: begin
        ctrl_nxt.state = M_NOISE;
        if (!ctrl_r.back_mode) ctrl_nxt.f_b = ctrl_r.f_a + PHASE_W'(ctrl_r.product);
      end

      M_NOISE: begin
        if (noise_done) begin
          ctrl_nxt.state = M_SETUP;
          ctrl_nxt.seg   = ctrl_r.seg + 1'b1;
          if (seg_last) begin
            // a burst without data ends after its unique word
            ctrl_nxt.state   = M_FLUSH;
            ctrl_nxt.bubbles = 5'(END_BUBBLES);
          end
        end
      end

      M_FLUSH: begin
        if (adv) begin
          ctrl_nxt.bubbles = ctrl_r.bubbles - 1'b1;
          if (ctrl_r.bubbles == 5'd1) ctrl_nxt.state = M_RSP;
        end
      end

      M_RSP: begin
        if (reader_done && sym_empty) ctrl_nxt.state = M_IDLE;
      end

      default: begin
        ctrl_nxt.state = M_IDLE;
      end
    endcase
  end

  // noise and Es/N0; the unique word is taken while timing recovery pulls in, so the totals
  // restart at the first pilot block
  assign noise_start = (ctrl_r.state == M_UW_FIN) || (ctrl_r.state == M_P_FIN4);

  tnd_cr_noise u_noise (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (noise_start),
      .i_restart    ((kind == SEG_UW) || (block == '0)),
      .i_pilot      (kind == SEG_PILOT),
      .i_energy     (ctrl_r.energy),
      .i_signal     (ctrl_r.q_sum),
      .o_done       (noise_done),
      .o_noise_shift(noise_shift),
      .o_noise_mant (noise_mant),
      .o_esn0       (esn0),
      .o_tmr_err    (noise_err)
  );

  tnd_tmr_reg #(
      .WIDTH($bits(cr_ctrl_t))
  ) u_ctrl_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (ctrl_nxt),
      .o_q    (ctrl_r),
      .o_err  (ctrl_err)
  );

  // response and output queue
  assign sym_in = '{
          valid: 1'b1,
          first: out_elem.first,
          last: out_elem.last,
          job: ctrl_r.job,
          modulation: ctrl_r.modulation,
          code: ctrl_r.code,
          i: out_i,
          q: out_q,
          noise_shift: out_elem.noise_shift,
          noise_mant: out_elem.noise_mant,
          ring_ratio: ctrl_r.ring_ratio
      };

  always_comb begin
    logic [PHASE_W-1:0] freq;
    freq               = ctrl_r.f_use + ctrl_r.dd_freq + PHASE_W'(128);
    rsp_in             = '0;
    rsp_in.job         = ctrl_r.job;
    rsp_in.gen         = ctrl_r.gen;
    rsp_in.esn0        = esn0;
    rsp_in.freq_offset = freq[PHASE_W-1:8];
    rsp_in.sbe         = reader_sbe;
    rsp_in.dbe         = reader_dbe || !uw_held;
    rsp_in.ctrl        = reader_link_dbe || !uw_held;
    unused_freq        = ^freq[7:0];
  end

  tnd_cr_output #(
      .OUT_DEPTH(OUT_DEPTH)
  ) u_output (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (adv && out_valid),
      .i_sym      (sym_in),
      .o_full     (sym_full),
      .o_empty    (sym_empty),
      .o_sym      (o_sym),
      .i_sym_ready(i_sym_ready),
      .i_end      ((ctrl_r.state == M_RSP) && reader_done),
      .i_rsp      (rsp_in),
      .o_rsp      (o_rsp),
      .o_prot     (output_prot)
  );

  // unique words the correlator took, kept while bursts hold them
  tnd_cr_uw_store #(
      .PLACES(UW_PLACES),
      .HOLDS (HOLD_JOBS)
  ) u_uw_store (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_uw_table   (i_uw_table),
      .i_bank       (i_bank),
      .i_take       (i_uw_take),
      .i_det        (i_det),
      .i_release    (o_rsp.valid),
      .i_release_job(o_rsp.job),
      .i_release_gen(o_rsp.gen),
      .i_free       (i_job_free),
      .i_free_job   (i_free_job),
      .i_busy       (ctrl_r.state != M_IDLE),
      .i_job        (ctrl_r.job),
      .o_uw         (uw),
      .o_held       (uw_held),
      .o_tmr_err    (uw_err)
  );

  logic tmr_any;
  logic unused_inputs;
  assign unused_inputs = ^{
    i_cfg, i_job.cfg, i_job.uw, ref_elem, out_elem, cordic_magnitude, theta[11:0]
  };

  assign tmr_any = ctrl_err || reader_err || cordic_err || noise_err || uw_err
                 || output_prot.tmr_err;

  assign o_prot = '{
          tmr_err: tmr_any,
          sbe: output_prot.sbe,
          dbe: output_prot.dbe,
          fatal: output_prot.fatal
      };

`ifndef SYNTHESIS
  a_job_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job.valid && o_job_ready |-> ctrl_r.state == M_IDLE);
  a_issue_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    adv && ctrl_r.state == M_ISSUE |-> word_valid);
  a_ctrl_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp.valid && o_rsp.ctrl |-> o_rsp.dbe);
  a_cordic_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cordic_start |-> cordic_done);
`endif

endmodule
