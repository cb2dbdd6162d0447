module tnd_switch_bfm
  import tnd_pkg::*;
(
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic               i_tvalid,
  output logic               o_tready,
  input  logic [AXO_W-1:0]   i_tdata,
  input  logic [AXO_W/8-1:0] i_tkeep,
  input  logic               i_tlast,
  input  logic [1:0]         i_tuser
);

  typedef struct {
    logic [AXO_W-1:0]   data;
    logic [AXO_W/8-1:0] keep;
    logic               last;
    logic [1:0]         user;
    longint             cycle;
  } beat_t;

  beat_t       beats[$];
  int unsigned ready_percent = 100;
  bit          stall;
  int unsigned seed = 32'h0bad_5eed;

  // own generator, so the stream depends on the seed alone
  function automatic int unsigned next_random();
    seed = seed * 32'd1664525 + 32'd1013904223;
    return seed ^ (seed >> 16);
  endfunction
  longint      cycle;
  longint      n_beats;
  int unsigned n_protocol_err;
  int unsigned n_reset_valid;

  // previous cycle, for the stability rule
  logic               held;
  logic               in_reset;
  logic [AXO_W-1:0]   prev_data;
  logic [AXO_W/8-1:0] prev_keep;
  logic               prev_last;
  logic [1:0]         prev_user;

  initial begin
    o_tready       = 1'b0;
    stall          = 1'b0;
    cycle          = 0;
    n_beats        = 0;
    n_protocol_err = 0;
    n_reset_valid  = 0;
    held           = 1'b0;
    in_reset       = 1'b0;
  end

  always @(posedge i_clk) begin
    beat_t b;
    cycle <= cycle + 1;

    if (!i_rst_n) begin
      // a registered valid may still be high in the first reset cycle
      if (i_tvalid === 1'b1 && in_reset) begin
        n_reset_valid++;
        $display("ERROR: switch tvalid high during reset at cycle %0d", cycle);
      end
      in_reset <= 1'b1;
      held <= 1'b0;
    end else begin
      in_reset <= 1'b0;
      if ($isunknown(i_tvalid)) begin
        n_protocol_err++;
        $display("ERROR: switch tvalid unknown at cycle %0d", cycle);
      end
      if (held) begin
        if (i_tvalid !== 1'b1) begin
          n_protocol_err++;
          $display("ERROR: switch tvalid dropped without ready at cycle %0d", cycle);
        end else if (i_tdata !== prev_data || i_tkeep !== prev_keep || i_tlast !== prev_last ||
                     i_tuser !== prev_user) begin
          n_protocol_err++;
          $display("ERROR: switch beat changed while stalled at cycle %0d", cycle);
        end
      end
      if (i_tvalid === 1'b1 && o_tready) begin
        b.data  = i_tdata;
        b.keep  = i_tkeep;
        b.last  = i_tlast;
        b.user  = i_tuser;
        b.cycle = cycle;
        beats.push_back(b);
        n_beats++;
      end
      held      <= (i_tvalid === 1'b1) && !o_tready;
      prev_data <= i_tdata;
      prev_keep <= i_tkeep;
      prev_last <= i_tlast;
      prev_user <= i_tuser;
    end

    // backpressure for the next cycle
    if (stall) o_tready <= 1'b0;
    else if (ready_percent >= 100) o_tready <= 1'b1;
    else begin
      o_tready <= (next_random() % 100) < ready_percent;
    end
  end

  function automatic int available();
    return beats.size();
  endfunction

  task automatic pop(output beat_t b);
    b = beats.pop_front();
  endtask

endmodule
