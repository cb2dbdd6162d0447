module tnd_tmr_reg #(
    parameter int               WIDTH       = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_we,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q,
    output logic             o_err
);

  logic [WIDTH-1:0] copy_q[3];
  logic [WIDTH-1:0] vote;
  logic [WIDTH-1:0] load;

  // every copy reloads from the vote, so an upset lasts one cycle
  assign vote = (copy_q[0] & copy_q[1]) | (copy_q[1] & copy_q[2]) | (copy_q[0] & copy_q[2]);
  assign load = i_we ? i_d : vote;

  for (genvar c = 0; c < 3; c++) begin : g_copy
    tnd_tmr_copy #(
        .WIDTH      (WIDTH),
        .RESET_VALUE(RESET_VALUE)
    ) u_copy (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (load),
        .o_q    (copy_q[c])
    );
  end

  assign o_q   = vote;
  assign o_err = (copy_q[0] != copy_q[1]) || (copy_q[1] != copy_q[2]);

  // checks only
  logic             two_agree;
  logic [WIDTH-1:0] majority;

  assign two_agree = (copy_q[0] == copy_q[1]) || (copy_q[1] == copy_q[2]) || (copy_q[0] == copy_q[2]);
  assign majority = (copy_q[0] == copy_q[1]) ? copy_q[0] : copy_q[2];

`ifndef SYNTHESIS
  // a single upset is masked: the vote never follows a lone copy
  property p_masked;
    @(posedge i_clk) disable iff (!i_rst_n) two_agree;
  endproperty
  a_masked :
  assert property (p_masked);

  // the vote equals the two agreeing copies
  a_vote :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) two_agree |-> (o_q == majority));

  // an upset copy reloads from the vote at the next edge
  a_repaired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err |=> !o_err);
`endif

`ifdef FORMAL
  // the proof starts from any state with at most one copy upset, then runs clean
  logic             formal_first = 1'b1;
  logic [WIDTH-1:0] formal_next_q;

  always_ff @(posedge i_clk) begin
    formal_first  <= 1'b0;
    formal_next_q <= !i_rst_n ? RESET_VALUE : (i_we ? i_d : majority);
  end

  always_comb begin
    if (formal_first) begin
      assume (two_agree);
    end else begin
      assert (!o_err);
      assert (copy_q[0] == formal_next_q);
    end
    if (two_agree) assert (o_q == majority);
  end
`endif

endmodule
