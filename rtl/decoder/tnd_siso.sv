module tnd_siso
  import tnd_pkg::*;
  import tnd_tpc_pkg::*;
#(
    parameter int BANKS = tnd_tpc_pkg::N_BANKS,
    parameter int TESTS = tnd_tpc_pkg::N_TESTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // load stage, four positions a cycle
    input logic                                  i_ld_valid,
    input logic                                  i_ld_first,
    input logic                                  i_ld_last,
    input logic        [ GROUP_W-1:0]            i_ld_group,
    input logic        [  BANK_W-1:0]            i_ld_bank,
    input logic                                  i_ld_long,
    input logic signed [TILE_DIM-1:0][RIN_W-1:0] i_ld_rin,

    // test stage, one pattern a cycle
    input logic       i_ts_valid,
    input logic [3:0] i_ts_pattern,

    // output stage, four positions a cycle
    input  logic                           i_op_valid,
    input  logic [ GROUP_W-1:0]            i_op_group,
    input  logic [  BETA_W-1:0]            i_op_beta,
    output logic [TILE_DIM-1:0][EXT_W-1:0] o_ext,
    output logic [TILE_DIM-1:0]            o_hd,
    output logic                           o_sbe,
    output logic                           o_dbe
);

  localparam int GROUPS = VEC_MAX / TILE_DIM;
  localparam int GROUP_DATA_W = TILE_DIM * RIN_W;
  localparam int GROUP_CHECK_W = secded_check_w(GROUP_DATA_W);
  localparam int GROUP_ROW_W = GROUP_DATA_W + GROUP_CHECK_W;

  typedef struct packed {
    logic [MAG_W-1:0] mag;
    logic [POS_W-1:0] pos;
    syn_t             col;
  } lrp_t;

  typedef struct packed {
    logic             valid;
    logic [MET_W-1:0] metric;
  } best_t;

  typedef struct packed {
    logic             valid;
    logic [POS_W-1:0] pos;
    logic [MET_W-1:0] metric;
  } corr_t;

  // decision and competitor trackers of one vector
  typedef struct packed {
    logic [MET_W-1:0]       best_metric;
    logic [N_LRP-1:0]       best_mask;
    logic                   best_corr;
    logic [POS_W-1:0]       best_pos;
    logic                   best_flip;
    best_t                  second;
    best_t [N_LRP-1:0][1:0] lrp_min;
    best_t [1:0]            flip_min;
    corr_t [TESTS-1:0]      corr;
    logic [4:0]             corr_count;
  } track_t;

  // rin store, one bank per vector in flight and one codeword a group of four
  // Three banks are enough: the output stage reads a position before the vector
  // three slots later loads the same position into the same bank.
  logic        [  GROUP_ROW_W-1:0]            mem            [BANKS * GROUPS];
  logic        [GROUP_CHECK_W-1:0]            ld_check;
  logic        [  GROUP_ROW_W-1:0]            rd_row         [             2];
  logic        [ GROUP_DATA_W-1:0]            rd_data        [             2];
  logic        [              1:0]            rd_sbe;
  logic        [              1:0]            rd_dbe;
  logic                                       oa_sbe_q;
  logic                                       oa_dbe_q;

  // load stage
  lrp_t        [        N_LRP-1:0]            ld_lrp_q;
  lrp_t        [        N_LRP-1:0]            ld_lrp_nxt;
  syn_t                                       ld_syn_q;
  syn_t                                       ld_syn_nxt;
  logic                                       ld_par_q;
  logic                                       ld_par_nxt;

  // test context
  lrp_t        [        N_LRP-1:0]            ts_lrp_q;
  syn_t                                       ts_syn_q;
  logic                                       ts_par_q;
  logic                                       ts_long_q;
  logic        [       BANK_W-1:0]            ts_bank_q;
  logic        [        MAG_W-1:0]            ts_mag_l_q;

  // test pipeline
  logic                                       p1_valid_q;
  logic                                       p1_first_q;
  logic                                       p1_last_q;
  logic        [        N_LRP-1:0]            p1_mask_q;
  logic                                       p1_corr_q;
  logic        [        POS_W-1:0]            p1_pos_q;
  logic                                       p1_flip_q;
  lrp_t        [        N_LRP-1:0]            p1_lrp_q;
  logic                                       p1_long_q;
  logic        [       BANK_W-1:0]            p1_bank_q;
  logic        [        MAG_W-1:0]            p1_mag_l_q;
  logic                                       pb_valid_q;
  logic                                       pb_first_q;
  logic                                       pb_last_q;
  logic        [        N_LRP-1:0]            pb_mask_q;
  logic                                       pb_corr_q;
  logic        [        POS_W-1:0]            pb_pos_q;
  logic                                       pb_flip_q;
  lrp_t        [        N_LRP-1:0]            pb_lrp_q;
  logic                                       pb_long_q;
  logic        [       BANK_W-1:0]            pb_bank_q;
  logic        [        MAG_W-1:0]            pb_mag_e_q;
  logic        [        MAG_W-1:0]            pb_mag_l_q;


  logic                                       p2_valid_q;
  logic                                       p2_first_q;
  logic                                       p2_last_q;
  logic        [        N_LRP-1:0]            p2_mask_q;
  logic                                       p2_corr_q;
  logic        [        POS_W-1:0]            p2_pos_q;
  logic                                       p2_flip_q;
  logic        [        MET_W-1:0]            p2_metric_q;
  lrp_t        [        N_LRP-1:0]            p2_lrp_q;
  logic                                       p2_long_q;
  logic        [       BANK_W-1:0]            p2_bank_q;

  track_t                                     track_q;
  track_t                                     track_nxt;

  // output stage
  logic signed [     TILE_DIM-1:0][RIN_W-1:0] oa_value_q;
  logic        [     TILE_DIM-1:0]            oa_decision_q;
  best_t       [     TILE_DIM-1:0]            oa_comp_q;
  logic        [        MET_W-1:0]            oa_best_q;
  logic        [        EXT_W-1:0]            oa_beta_q;

  logic        [      GROUP_W-1:0]            op_group_q;
  logic        [        TESTS-1:0]            corr_group_hit;
  logic        [        N_LRP-1:0]            lrp_group_hit;
  logic                                       best_group_hit;

  // output context
  track_t                                     op_track_q;
  lrp_t        [        N_LRP-1:0]            op_lrp_q;
  logic                                       op_long_q;
  logic        [       BANK_W-1:0]            op_bank_q;

  // load: running four least reliable positions and syndrome

  lrp_t        [              7:0]            merge_in;
  logic        [              7:0]            merge_ok;

  function automatic logic lrp_less(input logic [MAG_W-1:0] mag_a, input logic [POS_W-1:0] pos_a,
                                    input logic [MAG_W-1:0] mag_b, input logic [POS_W-1:0] pos_b);
    return (mag_a < mag_b) || ((mag_a == mag_b) && (pos_a < pos_b));
  endfunction

  always_comb begin
    logic [2:0] rank[8];
    syn_t       syn;
    logic       par;

    for (int i = 0; i < N_LRP; i++) begin
      merge_in[i] = ld_lrp_q[i];
      merge_ok[i] = !i_ld_first;
    end
    for (int k = 0; k < TILE_DIM; k++) begin
      logic signed [RIN_W-1:0] value;
      logic        [POS_W-1:0] pos;
      value                 = i_ld_rin[k];
      pos                   = {i_ld_group, 2'(k)};
      merge_in[N_LRP+k].mag = value[RIN_W-1] ? MAG_W'(-value) : MAG_W'(value);
      merge_in[N_LRP+k].pos = pos;
      merge_in[N_LRP+k].col = hcol(i_ld_long, pos);
      merge_ok[N_LRP+k]     = 1'b1;
    end

    // rank among the valid entries; invalid ones rank after all valid ones
    for (int a = 0; a < 8; a++) begin
      rank[a] = '0;
      for (int b = 0; b < 8; b++) begin
        if (a != b) begin
          if (merge_ok[b] && (!merge_ok[a] || lrp_less(
                  merge_in[b].mag, merge_in[b].pos, merge_in[a].mag, merge_in[a].pos
              )))
            rank[a] = rank[a] + 3'd1;
        end
      end
    end

    ld_lrp_nxt = ld_lrp_q;
    for (int s = 0; s < N_LRP; s++) begin
      for (int a = 0; a < 8; a++) begin
        if (merge_ok[a] && (rank[a] == 3'(s))) ld_lrp_nxt[s] = merge_in[a];
      end
    end

    syn = i_ld_first ? '0 : ld_syn_q;
    par = i_ld_first ? 1'b0 : ld_par_q;
    for (int k = 0; k < TILE_DIM; k++) begin
      if (i_ld_rin[k][RIN_W-1]) begin
        syn = syn ^ merge_in[N_LRP+k].col;
        par = ~par;
      end
    end
    ld_syn_nxt = syn;
    ld_par_nxt = par;
  end

  always_ff @(posedge i_clk) begin
    if (i_ld_valid) begin
      ld_lrp_q <= ld_lrp_nxt;
      ld_syn_q <= ld_syn_nxt;
      ld_par_q <= ld_par_nxt;
      mem[int'(i_ld_bank)*GROUPS+int'(i_ld_group)] <= {ld_check, i_ld_rin};
    end
    if (i_ld_valid && i_ld_last) begin
      ts_lrp_q   <= ld_lrp_nxt;
      ts_syn_q   <= ld_syn_nxt;
      ts_par_q   <= ld_par_nxt;
      ts_long_q  <= i_ld_long;
      ts_bank_q  <= i_ld_bank;
      // the parity position is the last of the last group, so its magnitude is kept
      // from the load rather than read back for every pattern
      ts_mag_l_q <= rin_mag(i_ld_rin[TILE_DIM-1]);
    end
  end

  // test pattern: flips, hamming correction, extended parity

  always_ff @(posedge i_clk) begin
    syn_t             syn;
    logic             par;
    logic             nonzero;
    logic [POS_W-1:0] pos;
    logic [N_LRP-1:0] hit;
    logic [N_LRP-1:0] at_last;
    logic [N_LRP-1:0] mask;
    logic             flip;

    syn = ts_syn_q;
    par = ts_par_q;
    for (int i = 0; i < N_LRP; i++) begin
      if (i_ts_pattern[i]) begin
        syn = syn ^ ts_lrp_q[i].col;
        par = ~par;
      end
    end

    nonzero = (syn != '0);
    pos     = errpos(ts_long_q, syn);
    for (int i = 0; i < N_LRP; i++) begin
      hit[i]     = nonzero && (ts_lrp_q[i].pos == pos);
      at_last[i] = (ts_lrp_q[i].pos == last_pos(ts_long_q));
    end
    mask = i_ts_pattern ^ hit;
    par  = par ^ nonzero;

    flip = 1'b0;
    if (par) begin
      if (at_last != '0) mask = mask ^ at_last;
      else flip = 1'b1;
    end

    p1_valid_q <= i_ts_valid && i_rst_n;
    p1_first_q <= (i_ts_pattern == 4'd0);
    p1_last_q  <= (i_ts_pattern == 4'd15);
    p1_mask_q  <= mask;
    p1_corr_q  <= nonzero && (hit == '0);
    p1_pos_q   <= pos;
    p1_flip_q  <= flip;
    p1_lrp_q   <= ts_lrp_q;
    p1_long_q  <= ts_long_q;
    p1_bank_q  <= ts_bank_q;
    p1_mag_l_q <= ts_mag_l_q;
  end

  // candidate metric

  function automatic logic [MAG_W-1:0] rin_mag(input logic signed [RIN_W-1:0] value);
    return value[RIN_W-1] ? MAG_W'(-value) : MAG_W'(value);
  endfunction

  // group first, bank last, so the bank select drives a few muxes only
  function automatic logic [GROUP_ROW_W-1:0] group_row(input logic [BANK_W-1:0] bank,
                                                       input logic [GROUP_W-1:0] group);
    logic [GROUP_ROW_W-1:0] row      [BANKS];
    logic [      BANKS-1:0] hit;
    logic [GROUP_ROW_W-1:0] selected;
    for (int b = 0; b < BANKS; b++) row[b] = mem[b*GROUPS+int'(group)];
    // compares from the top bank down, so the three-bank build keeps its netlist
    hit = '0;
    for (int b = BANKS - 1; b > 0; b--) hit[b] = (bank == BANK_W'(b));
    selected = row[0];
    for (int b = 1; b < BANKS; b++) selected = hit[b] ? row[b] : selected;
    return selected;
  endfunction

  function automatic logic signed [RIN_W-1:0] group_value(input logic [GROUP_DATA_W-1:0] data,
                                                          input logic [1:0] k);
    return data[k*RIN_W+:RIN_W];
  endfunction

  tnd_secded_enc #(
      .DATA_W(GROUP_DATA_W)
  ) u_rin_enc (
      .i_data (i_ld_rin),
      .o_check(ld_check)
  );

  // reads: correction position, output group
  // Only the output read reports errors, since it reads every group of a
  // vector exactly once.
  assign rd_row[0] = group_row(p1_bank_q, p1_pos_q[POS_W-1:2]);
  assign rd_row[1] = group_row(op_bank_q, op_group_q);

  for (genvar r = 0; r < 2; r++) begin : g_rd
    tnd_secded_dec #(
        .DATA_W(GROUP_DATA_W)
    ) u_rin_dec (
        .i_data (rd_row[r][GROUP_DATA_W-1:0]),
        .i_check(rd_row[r][GROUP_ROW_W-1:GROUP_DATA_W]),
        .o_data (rd_data[r]),
        .o_sbe  (rd_sbe[r]),
        .o_dbe  (rd_dbe[r])
    );
  end

  // magnitudes at the correction position and at the parity position, one
  // cycle ahead of the sum because the bank select fans out to every entry
  always_ff @(posedge i_clk) begin
    pb_valid_q <= p1_valid_q && i_rst_n;
    pb_first_q <= p1_first_q;
    pb_last_q  <= p1_last_q;
    pb_mask_q  <= p1_mask_q;
    pb_corr_q  <= p1_corr_q;
    pb_pos_q   <= p1_pos_q;
    pb_flip_q  <= p1_flip_q;
    pb_lrp_q   <= p1_lrp_q;
    pb_long_q  <= p1_long_q;
    pb_bank_q  <= p1_bank_q;
    pb_mag_e_q <= rin_mag(group_value(rd_data[0], p1_pos_q[1:0]));
    pb_mag_l_q <= p1_mag_l_q;
  end

  always_ff @(posedge i_clk) begin
    logic [MET_W-1:0] lrp_sum;
    logic [MET_W-1:0] extra;
    lrp_sum = '0;
    for (int i = 0; i < N_LRP; i++) begin
      if (pb_mask_q[i]) lrp_sum = lrp_sum + MET_W'(pb_lrp_q[i].mag);
    end
    extra = '0;
    if (pb_corr_q) extra = extra + MET_W'(pb_mag_e_q);
    if (pb_flip_q) extra = extra + MET_W'(pb_mag_l_q);

    p2_valid_q  <= pb_valid_q && i_rst_n;
    p2_first_q  <= pb_first_q;
    p2_last_q   <= pb_last_q;
    p2_mask_q   <= pb_mask_q;
    p2_corr_q   <= pb_corr_q;
    p2_pos_q    <= pb_pos_q;
    p2_flip_q   <= pb_flip_q;
    p2_metric_q <= lrp_sum + extra;
    p2_lrp_q    <= pb_lrp_q;
    p2_long_q   <= pb_long_q;
    p2_bank_q   <= pb_bank_q;
  end

  // decision and competitor trackers

  function automatic best_t best_update(input best_t old, input logic first,
                                        input logic [MET_W-1:0] metric);
    best_t result;
    result = first ? '0 : old;
    if (!result.valid || (metric < result.metric)) begin
      result.valid  = 1'b1;
      result.metric = metric;
    end
    return result;
  endfunction

  always_comb begin
    track_t old;
    logic   same_key;
    logic   found;

    old = p2_first_q ? '0 : track_q;
    track_nxt = old;
    found = 1'b0;

    // best candidate and the best one with another correction key
    same_key = (p2_corr_q == old.best_corr) && (!p2_corr_q || (p2_pos_q == old.best_pos));
    if (p2_first_q) begin
      track_nxt.best_metric = p2_metric_q;
      track_nxt.best_mask   = p2_mask_q;
      track_nxt.best_corr   = p2_corr_q;
      track_nxt.best_pos    = p2_pos_q;
      track_nxt.best_flip   = p2_flip_q;
      track_nxt.second      = '0;
    end else if (same_key) begin
      if (p2_metric_q < old.best_metric) begin
        track_nxt.best_metric = p2_metric_q;
        track_nxt.best_mask   = p2_mask_q;
        track_nxt.best_flip   = p2_flip_q;
      end
    end else if (p2_metric_q < old.best_metric) begin
      track_nxt.second.valid  = 1'b1;
      track_nxt.second.metric = old.best_metric;
      track_nxt.best_metric   = p2_metric_q;
      track_nxt.best_mask     = p2_mask_q;
      track_nxt.best_corr     = p2_corr_q;
      track_nxt.best_pos      = p2_pos_q;
      track_nxt.best_flip     = p2_flip_q;
    end else begin
      track_nxt.second = best_update(old.second, 1'b0, p2_metric_q);
    end

    // per least reliable position and per parity flip
    for (int i = 0; i < N_LRP; i++) begin
      track_nxt.lrp_min[i][p2_mask_q[i]] =
          best_update(old.lrp_min[i][p2_mask_q[i]], 1'b0, p2_metric_q);
    end
    track_nxt.flip_min[p2_flip_q] = best_update(old.flip_min[p2_flip_q], 1'b0, p2_metric_q);

    // best metric per correction position
    if (p2_corr_q) begin
      for (int k = 0; k < TESTS; k++) begin
        if (old.corr[k].valid && (old.corr[k].pos == p2_pos_q)) begin
          found = 1'b1;
          if (p2_metric_q < old.corr[k].metric) track_nxt.corr[k].metric = p2_metric_q;
        end
      end
      if (!found) begin
        for (int k = 0; k < TESTS; k++) begin
          if (5'(k) == old.corr_count) begin
            track_nxt.corr[k].valid  = 1'b1;
            track_nxt.corr[k].pos    = p2_pos_q;
            track_nxt.corr[k].metric = p2_metric_q;
          end
        end
        track_nxt.corr_count = old.corr_count + 5'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (p2_valid_q) track_q <= track_nxt;
    if (p2_valid_q && p2_last_q) begin
      op_track_q <= track_nxt;
      op_lrp_q   <= p2_lrp_q;
      op_long_q  <= p2_long_q;
      op_bank_q  <= p2_bank_q;
    end
  end

  // output: decision, competitor and extrinsic value

  // own copy of the group count, so the position select fans out inside the engine only
  always_ff @(posedge i_clk) begin
    op_group_q <= i_op_group;
  end

  // the group count runs a cycle ahead of the valid, so the copy above and
  // the valid input describe the same group
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oa_sbe_q <= 1'b0;
      oa_dbe_q <= 1'b0;
      o_sbe    <= 1'b0;
      o_dbe    <= 1'b0;
    end else begin
      oa_sbe_q <= i_op_valid && rd_sbe[1];
      oa_dbe_q <= i_op_valid && rd_dbe[1];
      o_sbe    <= oa_sbe_q;
      o_dbe    <= oa_dbe_q;
    end
  end

  // first cycle: position, decision and competitor metric
  // The group part of each position compare is shared by the four lanes.
  always_comb begin
    for (int c = 0; c < TESTS; c++) begin
      corr_group_hit[c] = op_track_q.corr[c].valid && (op_track_q.corr[c].pos[POS_W-1:2] == op_group_q);
    end
    for (int i = 0; i < N_LRP; i++) lrp_group_hit[i] = (op_lrp_q[i].pos[POS_W-1:2] == op_group_q);
    best_group_hit = op_track_q.best_corr && (op_track_q.best_pos[POS_W-1:2] == op_group_q);
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < TILE_DIM; k++) begin
      logic        [POS_W-1:0] pos;
      logic signed [RIN_W-1:0] value;
      logic        [N_LRP-1:0] is_lrp;
      logic                    is_last;
      logic                    is_corr;
      logic                    in_best;
      best_t                   comp;
      best_t                   lrp_comp;
      best_t                   corr_comp;

      pos   = {op_group_q, 2'(k)};
      value = group_value(rd_data[1], 2'(k));
      for (int i = 0; i < N_LRP; i++)
      is_lrp[i] = lrp_group_hit[i] && (op_lrp_q[i].pos[1:0] == 2'(k));
      is_last = (pos == last_pos(op_long_q));
      is_corr = best_group_hit && (op_track_q.best_pos[1:0] == 2'(k));
      in_best  = ((is_lrp & op_track_q.best_mask) != '0) || is_corr || (op_track_q.best_flip && is_last);

      // at most one entry matches, so the selections are or-trees
      lrp_comp = '0;
      for (int i = 0; i < N_LRP; i++) begin
        if (is_lrp[i]) lrp_comp = lrp_comp | op_track_q.lrp_min[i][!op_track_q.best_mask[i]];
      end
      corr_comp = '0;
      for (int c = 0; c < TESTS; c++) begin
        if (corr_group_hit[c] && (op_track_q.corr[c].pos[1:0] == 2'(k))) begin
          corr_comp = corr_comp | {1'b1, op_track_q.corr[c].metric};
        end
      end

      if (is_lrp != '0) comp = lrp_comp;
      else if (is_last) comp = op_track_q.flip_min[!op_track_q.best_flip];
      else if (is_corr) comp = op_track_q.second;
      else comp = corr_comp;

      oa_value_q[k]    <= value;
      oa_decision_q[k] <= value[RIN_W-1] ^ in_best;
      oa_comp_q[k]     <= comp;
    end
    oa_best_q <= op_track_q.best_metric;
    oa_beta_q <= (i_op_beta > BETA_W'(EXT_MAX)) ? EXT_W'(EXT_MAX) : EXT_W'(i_op_beta);
  end

  // second cycle: extrinsic value
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < TILE_DIM; k++) begin
      logic signed [MET_W+2:0] gap;
      logic signed [MET_W+2:0] ext;
      if (oa_comp_q[k].valid) begin
        gap = (MET_W + 3)'(oa_comp_q[k].metric) - (MET_W + 3)'(oa_best_q);
        ext = (oa_decision_q[k] ? -gap : gap) - (MET_W + 3)'($signed(oa_value_q[k]));
        if (ext > (MET_W + 3)'(EXT_MAX)) ext = (MET_W + 3)'(EXT_MAX);
        if (ext < -(MET_W + 3)'(EXT_MAX)) ext = -(MET_W + 3)'(EXT_MAX);
      end else begin
        ext = oa_decision_q[k] ? -(MET_W + 3)'(oa_beta_q) : (MET_W + 3)'(oa_beta_q);
      end
      o_ext[k] <= EXT_W'(ext);
      o_hd[k]  <= oa_decision_q[k];
    end
  end

  logic unused_siso;
  assign unused_siso = (^op_track_q.corr_count) ^ rd_sbe[0] ^ rd_dbe[0];

`ifndef SYNTHESIS
  a_lrp_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p1_valid_q |-> (p1_lrp_q[0].pos != p1_lrp_q[1].pos) && (p1_lrp_q[0].pos != p1_lrp_q[2].pos)
                && (p1_lrp_q[0].pos != p1_lrp_q[3].pos) && (p1_lrp_q[1].pos != p1_lrp_q[2].pos)
                && (p1_lrp_q[1].pos != p1_lrp_q[3].pos) && (p1_lrp_q[2].pos != p1_lrp_q[3].pos));
  a_lrp_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_valid_q |-> !lrp_less(
      p1_lrp_q[1].mag, p1_lrp_q[1].pos, p1_lrp_q[0].mag, p1_lrp_q[0].pos
  ) && !lrp_less(
      p1_lrp_q[2].mag, p1_lrp_q[2].pos, p1_lrp_q[1].mag, p1_lrp_q[1].pos
  ) && !lrp_less(
      p1_lrp_q[3].mag, p1_lrp_q[3].pos, p1_lrp_q[2].mag, p1_lrp_q[2].pos
  ));
  a_corr_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p2_valid_q && !p2_first_q |-> track_q.corr_count < 5'(TESTS));
  a_best_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p2_valid_q && !p2_first_q |-> track_nxt.best_metric <= track_q.best_metric);
`endif

endmodule
