module tnd_cr_uw_store
  import tnd_pkg::*;
  import tnd_cr_pkg::*;
#(
    parameter int PLACES = N_UW_PLACES,
    parameter int HOLDS  = N_JOBS
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic [N_UWS-1:0][2*UW_LEN-1:0] i_uw_table,
    input logic                           i_bank,

    input det_req_t i_take,
    input det_rsp_t i_det,

    input logic             i_release,
    input logic [JOB_W-1:0] i_release_job,
    input logic             i_release_gen,

    input logic             i_free,
    input logic [JOB_W-1:0] i_free_job,

    input  logic                i_busy,
    input  logic [   JOB_W-1:0] i_job,
    output logic [2*UW_LEN-1:0] o_uw,
    output logic                o_held,

    output logic o_tmr_err
);

  localparam logic [N_UWS-1:0][PLACE_W-1:0] MAP_RESET = {3'd3, 3'd2, 3'd1, 3'd0};

  typedef struct packed {
    logic               valid;
    logic               gen;
    logic [PLACE_W-1:0] place;
  } hold_t;

  typedef struct packed {
    logic                valid;
    logic [JOB_W-1:0]    job;
    logic                gen;
    logic [UW_IDX_W-1:0] uw;
  } take_t;

  logic  [  PLACES-1:0][2*UW_LEN-1:0] place_r;
  logic  [  PLACES-1:0]               place_we;
  logic  [  PLACES-1:0][UW_IDX_W-1:0] place_uw;
  logic  [   N_UWS-1:0][ PLACE_W-1:0] map_nxt;
  logic  [   N_UWS-1:0][ PLACE_W-1:0] map_r;
  logic  [   N_UWS-1:0]               unsaved_nxt;
  logic  [   N_UWS-1:0]               unsaved_r;
  logic  [   N_UWS-1:0]               changed_nxt;
  logic  [   N_UWS-1:0]               changed_r;
  logic                               switch_seen;
  logic                               switch_r;
  logic                               bank_r;
  logic  [  PLACES-1:0]               mapped;
  logic  [  PLACES-1:0]               mapped_r;
  logic  [  PLACES-1:0]               in_use;
  logic  [  PLACES-1:0]               in_use_r;
  logic  [  PLACES-1:0]               free;
  logic  [   N_UWS-1:0]               need;
  take_t                              take_in;
  take_t                              take_d1_r;
  take_t                              take_d2_r;
  hold_t [   HOLDS-1:0]               hold_nxt;
  hold_t [   HOLDS-1:0]               hold_r;
  logic                               job_held_r;
  logic  [ PLACE_W-1:0]               job_place_r;
  logic  [PLACES+6-1:0]               tmr_err;

  // switch detection and comparison with the mapped places
  assign switch_seen = (i_bank != bank_r);

  always_comb begin
    for (int u = 0; u < N_UWS; u++) begin
      changed_nxt[u] = switch_seen && (i_uw_table[u] != place_r[map_r[u]]);
    end
  end

  tnd_tmr_reg #(
      .WIDTH(2 + N_UWS)
  ) u_switch_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({i_bank, switch_seen, changed_nxt}),
      .o_q    ({bank_r, switch_r, changed_r}),
      .o_err  (tmr_err[0])
  );

  // free places
  always_comb begin
    mapped = '0;
    in_use = '0;
    for (int u = 0; u < N_UWS; u++) mapped[map_r[u]] = 1'b1;
    for (int j = 0; j < HOLDS; j++) begin
      if (hold_r[j].valid) in_use[hold_r[j].place] = 1'b1;
    end
  end

  // a place unmapped in the last cycle may still get a hold from a take in flight
  assign free = ~(mapped | mapped_r | in_use_r);

  tnd_tmr_reg #(
      .WIDTH(2 * PLACES),
      .RESET_VALUE({{PLACES{1'b0}}, {(PLACES - N_UWS) {1'b0}}, {N_UWS{1'b1}}})
  ) u_use_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({in_use, mapped}),
      .o_q    ({in_use_r, mapped_r}),
      .o_err  (tmr_err[1])
  );

  // place allocation, UW 0 first
  always_comb begin
    logic [PLACES-1:0] avail;
    logic              found;
    avail       = free;
    map_nxt     = map_r;
    unsaved_nxt = unsaved_r;
    place_we    = '0;
    place_uw    = '0;
    for (int u = 0; u < N_UWS; u++) begin
      need[u] = switch_r ? changed_r[u] : (unsaved_r[u] && !switch_seen);
      if (switch_r && !changed_r[u]) unsaved_nxt[u] = 1'b0;
      found = 1'b0;
      for (int p = 0; p < PLACES; p++) begin
        if (need[u] && !found && avail[p]) begin
          found       = 1'b1;
          avail[p]    = 1'b0;
          place_we[p] = 1'b1;
          place_uw[p] = UW_IDX_W'(u);
          map_nxt[u]  = PLACE_W'(p);
        end
      end
      if (need[u]) unsaved_nxt[u] = !found;
    end
  end

  for (genvar p = 0; p < PLACES; p++) begin : g_place
    tnd_tmr_reg #(
        .WIDTH(2 * UW_LEN)
    ) u_place_r (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (place_we[p]),
        .i_d    (i_uw_table[place_uw[p]]),
        .o_q    (place_r[p]),
        .o_err  (tmr_err[6+p])
    );
  end

  tnd_tmr_reg #(
      .WIDTH(N_UWS * (PLACE_W + 1)),
      .RESET_VALUE({MAP_RESET, {N_UWS{1'b0}}})
  ) u_map_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({map_nxt, unsaved_nxt}),
      .o_q    ({map_r, unsaved_r}),
      .o_err  (tmr_err[2])
  );

  // takes wait two cycles, so a take in the switch cycle meets the map of its symbols
  assign take_in = '{valid: i_take.valid, job: i_take.job, gen: i_take.gen, uw: i_take.uw};

  tnd_tmr_reg #(
      .WIDTH(2 * $bits(take_t))
  ) u_take_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({take_in, take_d1_r}),
      .o_q    ({take_d1_r, take_d2_r}),
      .o_err  (tmr_err[3])
  );

  // holds; a result of an earlier use of the job leaves the hold alone
  always_comb begin
    hold_nxt = hold_r;
    if (i_release && (i_release_gen == hold_r[i_release_job].gen)) begin
      hold_nxt[i_release_job].valid = 1'b0;
    end

    // a job freed while carrier recovery still works on it keeps its place until the result
    if (i_free && !(i_busy && (i_free_job == i_job))) hold_nxt[i_free_job].valid = 1'b0;

    if (i_det.valid && !i_det.detected && (i_det.gen == hold_r[i_det.job].gen)) begin
      hold_nxt[i_det.job].valid = 1'b0;
    end
    if (take_d2_r.valid) begin
      hold_nxt[take_d2_r.job] = '{
          valid: !unsaved_r[take_d2_r.uw],
          gen: take_d2_r.gen,
          place: map_r[take_d2_r.uw]
      };
    end
  end

  tnd_tmr_reg #(
      .WIDTH(HOLDS * $bits(hold_t))
  ) u_hold_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    (hold_nxt),
      .o_q    (hold_r),
      .o_err  (tmr_err[4])
  );

  // symbols of the job in progress
  tnd_tmr_reg #(
      .WIDTH(1 + PLACE_W)
  ) u_job_hold_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_d    ({hold_r[i_job].valid, hold_r[i_job].place}),
      .o_q    ({job_held_r, job_place_r}),
      .o_err  (tmr_err[5])
  );

  assign o_uw      = place_r[job_place_r];
  assign o_held    = job_held_r;
  assign o_tmr_err = |tmr_err;

  logic unused_inputs;
  assign unused_inputs = ^{i_take.carrier, i_take.page, i_det};

`ifndef SYNTHESIS
  a_write_unheld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (place_we & in_use) == '0);
  a_write_unmapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (place_we & (mapped | mapped_r)) == '0);
  a_take_mapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_d2_r.valid && !unsaved_r[take_d2_r.uw] |-> mapped[map_r[take_d2_r.uw]]);
  a_free_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free && !(i_busy && (i_free_job == i_job)) && !(take_d2_r.valid && (take_d2_r.job == i_free_job))
    |-> !hold_nxt[i_free_job].valid);
`endif

endmodule
