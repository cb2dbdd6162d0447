module tnd_cover
  import tnd_pkg::*;
#(
    parameter int N_PROT = 11
) (
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic                                i_sw_tvalid,
    input logic                                i_sw_tready,
    input logic        [         AXO_W-1:0]    i_sw_tdata,
    input logic                                i_sw_tlast,
    input logic        [               1:0]    i_sw_tuser,
    input code_entry_t [       N_CODES-1:0]    i_code_table,
    input prot_evt_t   [        N_PROT-1:0]    i_prot,
    input scrub_req_t  [       N_SCRUB-1:0]    i_scrub,
    input logic                                i_plan_bank,
    input job_req_t                            i_job_req,
    input job_rsp_t                            i_job_rsp,
    input job_close_t                          i_job_close,
    input logic                                i_fe_page_req,
    input logic                                i_fe_page_gnt
);

  localparam int N_STATUS = 4;
  localparam int N_MODS = 3;
  localparam int RUN_W = 6;

  // protection sources with a SECDED memory: ingress, notch, detector, buffer,
  // assembly, decoder, egress and scrubber (P_* of tnd_top)
  localparam int N_MEM_SOURCES = 8;
  localparam int MEM_SOURCE[N_MEM_SOURCES] = '{0, 1, 2, 3, 7, 8, 9, 10};

  // header beat
  logic                 header_beat;
  logic                 first_beat_r;
  logic [          2:0] status;
  logic [          3:0] cause;
  logic [    MOD_W-1:0] modulation;
  logic [   CODE_W-1:0] code;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) first_beat_r <= 1'b1;
    else if (i_sw_tvalid && i_sw_tready) first_beat_r <= i_sw_tlast;
  end

  assign header_beat = i_sw_tvalid && i_sw_tready && first_beat_r;
  assign status      = i_sw_tdata[26:24];
  assign cause       = i_sw_tdata[31:28];
  assign modulation  = i_sw_tdata[18:17];
  assign code        = i_sw_tdata[21:19];

  // captures open, granted and not yet closed
  logic [JOB_W:0] open_r;
  logic           plan_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r      <= '0;
      plan_bank_r <= 1'b0;
    end else begin
      open_r      <= open_r + (JOB_W + 1)'(i_job_rsp.gnt) - (JOB_W + 1)'(i_job_close.valid && (open_r != '0));
      plan_bank_r <= i_plan_bank;
    end
  end

  // consecutive capture page grants
  logic [RUN_W-1:0] grant_run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) grant_run_r <= '0;
    else if (i_fe_page_req && i_fe_page_gnt) grant_run_r <= (&grant_run_r) ? grant_run_r : grant_run_r + 1'b1;
    else grant_run_r <= '0;
  end

  // header status and drop cause
  for (genvar s = 0; s < N_STATUS; s++) begin : g_status
    c_status :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) header_beat && (int'(status) == s));
  end

  for (genvar c = 1; c <= N_CAUSES; c++) begin : g_cause
    c_cause :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
                    header_beat && (status == 3'd3) && (int'(cause) == c));
  end

  // modulation and code length of decoded bursts
  for (genvar m = 0; m < N_MODS; m++) begin : g_mod
    for (genvar l = 0; l < 2; l++) begin : g_code
      c_decoded :
      cover property (@(posedge i_clk) disable iff (!i_rst_n)
                      header_beat && (status == 3'd0) && (int'(modulation) == m)
                      && (int'(i_code_table[code].long_code) == l));
    end
  end

  // single and double errors by source
  for (genvar p = 0; p < N_MEM_SOURCES; p++) begin : g_mem
    c_sbe :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_prot[MEM_SOURCE[p]].sbe);
    c_dbe :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_prot[MEM_SOURCE[p]].dbe);
  end

  // scrubber visits by target
  for (genvar t = 0; t < N_SCRUB; t++) begin : g_scrub
    c_visit :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_scrub[t].valid);
  end

  // shadow switch with a capture open across it
  c_switch_straddle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_plan_bank != plan_bank_r) && (open_r != '0));

  // egress stalled while a window open finds no free job
  c_stall_no_job :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_job_req.valid && !i_job_req.drop && !i_job_rsp.gnt && i_sw_tvalid && !i_sw_tready);

  // review cases
  c_start_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_job_req.valid && i_job_rsp.gnt && (i_job_req.entry.start == '0));
  c_partial_pilot_group :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_job_req.valid && i_job_rsp.gnt && (i_job_req.n_data[7:0] != '0));
  c_page_grant_run :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) int'(grant_run_r) >= 32);
  c_payload_dbe_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_sw_tvalid && i_sw_tready && i_sw_tuser[1]);
  c_pipeline_upset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_prot[0].tmr_err || i_prot[1].tmr_err || i_prot[2].tmr_err);

endmodule

bind tnd_top tnd_cover #(
    .N_PROT(N_PROT)
) u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_sw_tvalid  (o_sw_tvalid),
    .i_sw_tready  (i_sw_tready),
    .i_sw_tdata   (o_sw_tdata),
    .i_sw_tlast   (o_sw_tlast),
    .i_sw_tuser   (o_sw_tuser),
    .i_code_table (code_table),
    .i_prot       (prot),
    .i_scrub      (scrub),
    .i_plan_bank  (plan_bank),
    .i_job_req    (job_req),
    .i_job_rsp    (job_rsp),
    .i_job_close  (job_close),
    .i_fe_page_req(fe_page_req),
    .i_fe_page_gnt(fe_page_gnt)
);
