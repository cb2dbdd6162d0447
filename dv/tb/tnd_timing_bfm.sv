module tnd_timing_bfm
  import tnd_pkg::*;
#(
  parameter longint MIN_GAP = 0
) (
  input  logic              i_clk,
  input  logic              i_ext_tick,
  output logic              o_sf_tick,
  output logic [SLOT_W-1:0] o_slot_count
);

  logic              tick_r;
  logic [SLOT_W-1:0] slot_r;
  logic [SLOT_W-1:0] next_slot;
  longint            period;
  longint            count;
  int unsigned       n_ticks;
  longint            last_tick_cycle;
  longint            cycle;

  initial begin
    tick_r    = 1'b0;
    slot_r    = 32'h0000_1000;
    next_slot = 32'h0000_1001;
    period    = 0;
    count     = 0;
    n_ticks   = 0;
    cycle     = 0;
    last_tick_cycle = -1;
  end

  // the slot count moves to the new superframe's number with the tick
  assign o_sf_tick    = tick_r | i_ext_tick;
  assign o_slot_count = i_ext_tick ? next_slot : slot_r;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (period > 0) begin
      if (count + 1 >= period) begin
        count  <= 0;
        tick_r <= 1'b1;
        slot_r <= next_slot;
        next_slot <= next_slot + 1;
      end else begin
        count  <= count + 1;
        tick_r <= 1'b0;
      end
    end else if (i_ext_tick) begin
      slot_r    <= next_slot;
      next_slot <= next_slot + 1;
    end
    if (o_sf_tick) begin
      n_ticks <= n_ticks + 1;
      last_tick_cycle <= cycle;
    end
  end

  // one tick on the next cycle; the slot count changes with it. A tick is held back until
  // MIN_GAP cycles have passed since the last one, the block's least tick period.
  task automatic tick();
    wait_tick_allowed();
    tick_r    <= 1'b1;
    slot_r    <= next_slot;
    next_slot <= next_slot + 1;
    @(posedge i_clk);
    tick_r <= 1'b0;
  endtask

  // returns once a tick on the next cycle would keep MIN_GAP
  task automatic wait_tick_allowed();
    while ((last_tick_cycle >= 0) && (cycle + 1 - last_tick_cycle < MIN_GAP)) @(posedge i_clk);
  endtask

  task automatic set_slot(input logic [SLOT_W-1:0] slot);
    slot_r    <= slot;
    next_slot <= slot + 1;
  endtask

  task automatic set_period(input longint cycles);
    period = cycles;
    count  = 0;
  endtask

endmodule
