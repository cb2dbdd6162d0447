module tnd_top
  import tnd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // channelizer, one sample a beat, no ready
    input logic                 i_chan_tvalid,
    input logic [         31:0] i_chan_tdata,
    input logic [CARRIER_W-1:0] i_chan_tuser,

    // payload timing unit
    input logic              i_sf_tick,
    input logic [SLOT_W-1:0] i_slot_count,

    // apb4
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    input  logic [             2:0] i_pprot,
    output logic                    o_pready,
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pslverr,

    // switch, tuser[0] header beat, tuser[1] uncorrectable error
    output logic               o_sw_tvalid,
    input  logic               i_sw_tready,
    output logic [  AXO_W-1:0] o_sw_tdata,
    output logic [AXO_W/8-1:0] o_sw_tkeep,
    output logic               o_sw_tlast,
    output logic [        1:0] o_sw_tuser,

    output logic o_irq
);

  localparam int N_PROT = 11;
  localparam int N_INIT = 8;

  // protection event sources
  localparam int P_INGRESS = 0;
  localparam int P_NOTCH = 1;
  localparam int P_DETECTOR = 2;
  localparam int P_BUFFER = 3;
  localparam int P_TIMING = 4;
  localparam int P_CARRIER = 5;
  localparam int P_DEMAPPER = 6;
  localparam int P_ASSEMBLY = 7;
  localparam int P_DECODER = 8;
  localparam int P_EGRESS = 9;
  localparam int P_SCRUB = 10;

  // units that initialize memory after reset
  localparam int I_INGRESS = 0;
  localparam int I_NOTCH = 1;
  localparam int I_DETECTOR = 2;
  localparam int I_BUFFER = 3;
  localparam int I_TIMING = 4;
  localparam int I_ASSEMBLY = 5;
  localparam int I_DECODER = 6;
  localparam int I_EGRESS = 7;

  cfg_t                                              cfg;
  logic                                              tick;
  logic          [     SLOT_W-1:0]                   slot;
  logic                                              plan_bank;
  code_entry_t   [    N_CODES-1:0]                   code_table;
  logic          [      N_UWS-1:0][    2*UW_LEN-1:0] uw_table;
  logic                                              fe_enable;
  logic                                              ccfg_re;
  logic          [  CARRIER_W-1:0]                   ccfg_raddr;
  carrier_cfg_t                                      ccfg_rdata;
  logic                                              ccfg_dbe;
  logic          [ N_CARRIERS-1:0]                   ccfg_enable;
  logic          [ N_CARRIERS-1:0]                   ccfg_lost;
  side_visit_t                                       side_visit;
  logic                                              side_ready;
  tbus_req_t                                         tbus;
  tbus_rsp_t                                         det_tbus;
  tbus_rsp_t                                         tr_tbus;
  logic          [     N_INIT-1:0]                   init_done;
  prot_evt_t     [     N_PROT-1:0]                   prot;
  fe_evt_t                                           fe_evt;
  hdr_evt_t                                          hdr_evt;
  logic                                              lost_header;
  logic                                              drop_plan_rd_req;
  logic                                              drop_plan_rd_bank;
  logic          [ PLAN_IDX_W-1:0]                   drop_plan_rd_addr;
  logic                                              drop_plan_rd_gnt;
  logic                                              drop_plan_rd_valid;
  plan_entry_t                                       drop_plan_rd_entry;
  logic                                              drop_plan_rd_dbe;
  logic          [            1:0]                   drop_hold;

  fe_entry_t                                         s1_entry;
  carrier_cfg_t                                      s1_ccfg;
  logic                                              s1_ccfg_dbe;
  logic          [           15:0]                   s3_in_power;
  logic                                              s3_ingress_dbe;
  logic                                              s3_notch_dbe;
  fe_notch_out_t                                     s5_notch;
  logic                                              s4_capture_open;
  logic                                              s4_capture_first;
  entry_t                                            s7_sample;
  logic          [     GAIN_W-1:0]                   s7_gain;
  notch_state_t  [    N_NOTCH-1:0]                   s7_notch;
  logic          [    N_NOTCH-1:0][NOTCH_FRAC_W-1:0] s7_notch_frac;
  carrier_evt_t                                      spacing;

  buf_wr_t                                           fe_wr;
  logic                                              fe_page_req;
  logic                                              fe_page_gnt;
  logic          [     PAGE_W-1:0]                   fe_page;
  link_wr_t                                          fe_link_wr;
  chain_free_t                                       fe_chain_free;
  job_req_t                                          job_req;
  job_rsp_t                                          job_rsp;
  job_snap_t                                         job_snap;
  job_close_t                                        job_close;
  buf_rd_req_t                                       det_rd;
  logic                                              det_rd_ready;
  buf_rd_rsp_t                                       det_rd_rsp;
  det_rsp_t                                          det;

  tr_job_t                                           tr_job;
  logic                                              tr_job_ready;
  buf_rd_req_t                                       tr_rd;
  logic                                              tr_rd_ready;
  buf_rd_rsp_t                                       tr_rd_rsp;
  buf_wr_t                                           tr_wr;
  logic                                              tr_wr_ready;
  logic                                              tr_page_req;
  logic                                              tr_page_gnt;
  logic          [     PAGE_W-1:0]                   tr_page;
  link_wr_t                                          tr_link_wr;
  chain_free_t                                       tr_page_free;
  tr_rsp_t                                           tr_rsp;

  det_req_t                                          uw_take;
  cr_job_t                                           cr_job;
  logic                                              cr_job_ready;
  buf_rd_req_t                                       cr_rd;
  logic                                              cr_rd_ready;
  buf_rd_rsp_t                                       cr_rd_rsp;
  chain_free_t                                       cr_page_free;
  cr_rsp_t                                           cr_rsp;
  dm_sym_t                                           dm_sym;
  logic                                              dm_sym_ready;
  llr_beat_t                                         llr;
  logic                                              llr_ready;

  cw_desc_t                                          cw;
  dec_wr_t                                           dec_wr;
  logic                                              cw_ready;
  logic                                              cw_release;
  logic                                              cw_release_half;
  logic                                              llr_rd_en;
  logic                                              llr_rd_half;
  logic          [TILE_ADDR_W-1:0]                   llr_rd_addr;
  logic          [     TILE_W-1:0]                   llr_rd_data;
  logic                                              llr_rd_sbe;
  logic                                              llr_rd_dbe;

  dec_done_t                                         dec_done;
  logic                                              dec_done_ready;
  logic                                              hd_rd_en;
  logic          [TILE_ADDR_W-1:0]                   hd_rd_addr;
  logic          [  TILE_LLRS-1:0]                   hd_rd_data;
  logic                                              hd_rd_sbe;
  logic                                              hd_rd_dbe;
  logic                                              hd_release;

  eg_job_t                                           eg_job;
  logic                                              eg_job_ready;
  logic                                              eg_idle;
  logic                                              stale;
  logic          [    N_WDOGS-1:0][      WDOG_W-1:0] wdog_count;

  scrub_req_t    [    N_SCRUB-1:0]                   scrub;
  logic          [    N_SCRUB-1:0]                   scrub_done;
  prot_evt_t                                         scrub_job_evt;
  prot_evt_t                                         scrub_plan_evt;
  prot_evt_t                                         scrub_xw_evt;
  prot_evt_t                                         scrub_payload_evt;
  prot_evt_t                                         scrub_llr_evt;

  // the carrier configuration is scrubbed inside control
  logic                                              unused_scrub_ccfg;
  assign unused_scrub_ccfg = ^scrub[SC_CCFG];
  assign scrub_done[SC_CCFG] = 1'b0;

  // one scrub visit at a time, so these never report in the same cycle
  assign prot[P_SCRUB] = scrub_job_evt | scrub_plan_evt | scrub_xw_evt | scrub_payload_evt | scrub_llr_evt;

  tnd_control #(
      .N_PROT(N_PROT),
      .N_INIT(N_INIT)
  ) u_control (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_pready     (o_pready),
      .o_prdata     (o_prdata),
      .o_pslverr    (o_pslverr),
      .i_sf_tick    (i_sf_tick),
      .i_slot_count (i_slot_count),
      .o_cfg        (cfg),
      .o_tick       (tick),
      .o_slot       (slot),
      .o_plan_bank  (plan_bank),
      .o_code_table (code_table),
      .o_uw_table   (uw_table),
      .o_fe_enable  (fe_enable),
      .i_ccfg_re    (ccfg_re),
      .i_ccfg_raddr (ccfg_raddr),
      .o_ccfg_rdata (ccfg_rdata),
      .o_ccfg_dbe   (ccfg_dbe),
      .o_ccfg_enable(ccfg_enable),
      .o_ccfg_lost  (ccfg_lost),
      .o_tbus       (tbus),
      .i_det_tbus   (det_tbus),
      .i_tr_tbus    (tr_tbus),
      .o_scrub      (scrub),
      .i_scrub_done (scrub_done),
      .i_init_done  (init_done),
      .i_prot       (prot),
      .i_fe_evt     (fe_evt),
      .i_lost_header(lost_header),
      .i_hdr_evt    (hdr_evt),
      .i_stale      (stale),
      .i_wdog_count (wdog_count),
      .o_irq        (o_irq)
  );

  tnd_ingress u_ingress (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg),
      .i_enable          (fe_enable),
      .i_tick            (tick),
      .i_axis_tvalid     (i_chan_tvalid),
      .i_axis_tdata      (i_chan_tdata),
      .i_axis_tuser      (i_chan_tuser),
      .o_ccfg_re         (ccfg_re),
      .o_ccfg_raddr      (ccfg_raddr),
      .i_ccfg_rdata      (ccfg_rdata),
      .i_ccfg_dbe        (ccfg_dbe),
      .i_ccfg_enable     (ccfg_enable),
      .i_ccfg_lost       (ccfg_lost),
      .i_side_ready      (side_ready),
      .o_side            (side_visit),
      .o_s1_entry        (s1_entry),
      .o_s1_ccfg         (s1_ccfg),
      .o_s1_ccfg_dbe     (s1_ccfg_dbe),
      .o_s3_in_power     (s3_in_power),
      .o_s3_ctx_dbe      (s3_ingress_dbe),
      .i_s5_notch        (s5_notch),
      .i_s4_capture_open (s4_capture_open),
      .i_s4_capture_first(s4_capture_first),
      .o_s7_sample       (s7_sample),
      .o_s7_gain         (s7_gain),
      .i_det             (det),
      .o_spacing         (spacing),
      .o_fe_evt          (fe_evt),
      .o_prot            (prot[P_INGRESS]),
      .o_init_done       (init_done[I_INGRESS])
  );

  tnd_notch_bank u_notch_bank (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (cfg),
      .i_s1_entry       (s1_entry),
      .i_s1_ccfg        (s1_ccfg),
      .i_s3_in_power    (s3_in_power),
      .i_s4_capture_open(s4_capture_open),
      .o_s3_ctx_dbe     (s3_notch_dbe),
      .o_s5_notch       (s5_notch),
      .o_s7_state       (s7_notch),
      .o_s7_frac        (s7_notch_frac),
      .o_prot           (prot[P_NOTCH]),
      .o_init_done      (init_done[I_NOTCH])
  );

  tnd_burst_detector u_burst_detector (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg),
      .i_tick            (tick),
      .i_slot            (slot),
      .i_plan_bank       (plan_bank),
      .i_code_table      (code_table),
      .i_uw_table        (uw_table),
      .i_s1_entry        (s1_entry),
      .i_s1_ccfg         (s1_ccfg),
      .i_s1_ccfg_dbe     (s1_ccfg_dbe),
      .i_side            (side_visit),
      .o_side_ready      (side_ready),
      .i_s3_ingress_dbe  (s3_ingress_dbe),
      .i_s3_notch_dbe    (s3_notch_dbe),
      .o_s4_capture_open (s4_capture_open),
      .o_s4_capture_first(s4_capture_first),
      .i_s7_sample       (s7_sample),
      .i_s7_gain         (s7_gain),
      .i_s7_notch        (s7_notch),
      .i_s7_notch_frac   (s7_notch_frac),
      .i_spacing         (spacing),
      .o_buf_wr          (fe_wr),
      .o_page_req        (fe_page_req),
      .i_page_gnt        (fe_page_gnt),
      .i_page            (fe_page),
      .o_link_wr         (fe_link_wr),
      .o_chain_free      (fe_chain_free),
      .o_job_req         (job_req),
      .i_job_rsp         (job_rsp),
      .o_job_snap        (job_snap),
      .o_job_close       (job_close),
      .o_rd              (det_rd),
      .i_rd_ready        (det_rd_ready),
      .i_rd              (det_rd_rsp),
      .o_det             (det),
      .o_uw_take         (uw_take),
      .i_tbus            (tbus),
      .o_tbus_rsp        (det_tbus),
      .i_eg_plan_rd_req  (drop_plan_rd_req),
      .i_eg_plan_rd_bank (drop_plan_rd_bank),
      .i_eg_plan_rd_addr (drop_plan_rd_addr),
      .o_eg_plan_rd_gnt  (drop_plan_rd_gnt),
      .o_eg_plan_rd_valid(drop_plan_rd_valid),
      .o_eg_plan_rd_entry(drop_plan_rd_entry),
      .o_eg_plan_rd_dbe  (drop_plan_rd_dbe),
      .i_drop_hold       (drop_hold),
      .i_scrub_plan      (scrub[SC_PLAN]),
      .o_scrub_plan_done (scrub_done[SC_PLAN]),
      .o_scrub_evt       (scrub_plan_evt),
      .o_prot            (prot[P_DETECTOR]),
      .o_init_done       (init_done[I_DETECTOR])
  );

  tnd_burst_buffer u_burst_buffer (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (cfg),
      .i_fe_wr          (fe_wr),
      .i_fe_page_req    (fe_page_req),
      .o_fe_page_gnt    (fe_page_gnt),
      .o_fe_page        (fe_page),
      .i_fe_link_wr     (fe_link_wr),
      .i_fe_chain_free  (fe_chain_free),
      .i_job_req        (job_req),
      .o_job_rsp        (job_rsp),
      .i_job_snap       (job_snap),
      .i_job_close      (job_close),
      .i_det_rd         (det_rd),
      .o_det_rd_ready   (det_rd_ready),
      .o_det_rd         (det_rd_rsp),
      .i_det            (det),
      .o_tr_job         (tr_job),
      .i_tr_job_ready   (tr_job_ready),
      .i_tr_rd          (tr_rd),
      .o_tr_rd_ready    (tr_rd_ready),
      .o_tr_rd          (tr_rd_rsp),
      .i_tr_wr          (tr_wr),
      .o_tr_wr_ready    (tr_wr_ready),
      .i_tr_page_req    (tr_page_req),
      .o_tr_page_gnt    (tr_page_gnt),
      .o_tr_page        (tr_page),
      .i_tr_link_wr     (tr_link_wr),
      .i_tr_page_free   (tr_page_free),
      .i_tr             (tr_rsp),
      .o_cr_job         (cr_job),
      .i_cr_job_ready   (cr_job_ready),
      .i_cr_rd          (cr_rd),
      .o_cr_rd_ready    (cr_rd_ready),
      .o_cr_rd          (cr_rd_rsp),
      .i_cr_page_free   (cr_page_free),
      .i_cr             (cr_rsp),
      .o_eg_job         (eg_job),
      .i_eg_job_ready   (eg_job_ready),
      .i_eg_idle        (eg_idle),
      .o_wdog_count     (wdog_count),
      .o_stale          (stale),
      .o_lost_header    (lost_header),
      .o_plan_rd_req    (drop_plan_rd_req),
      .o_plan_rd_bank   (drop_plan_rd_bank),
      .o_plan_rd_addr   (drop_plan_rd_addr),
      .i_plan_rd_gnt    (drop_plan_rd_gnt),
      .i_plan_rd_valid  (drop_plan_rd_valid),
      .i_plan_rd_entry  (drop_plan_rd_entry),
      .i_plan_rd_dbe    (drop_plan_rd_dbe),
      .o_drop_hold      (drop_hold),
      .i_scrub_word     (scrub[SC_BUFFER]),
      .o_scrub_word_done(scrub_done[SC_BUFFER]),
      .i_scrub_link     (scrub[SC_LINK]),
      .o_scrub_link_done(scrub_done[SC_LINK]),
      .i_scrub_job      (scrub[SC_JOB]),
      .o_scrub_job_done (scrub_done[SC_JOB]),
      .o_scrub_evt      (scrub_job_evt),
      .o_prot           (prot[P_BUFFER]),
      .o_init_done      (init_done[I_BUFFER])
  );

  tnd_timing_recovery u_timing_recovery (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (cfg),
      .i_job      (tr_job),
      .o_job_ready(tr_job_ready),
      .o_rd       (tr_rd),
      .i_rd_ready (tr_rd_ready),
      .i_rd       (tr_rd_rsp),
      .o_wr       (tr_wr),
      .i_wr_ready (tr_wr_ready),
      .o_page_req (tr_page_req),
      .i_page_gnt (tr_page_gnt),
      .i_page     (tr_page),
      .o_link_wr  (tr_link_wr),
      .o_page_free(tr_page_free),
      .o_rsp      (tr_rsp),
      .i_tbus     (tbus),
      .o_tbus_rsp (tr_tbus),
      .o_prot     (prot[P_TIMING]),
      .o_init_done(init_done[I_TIMING])
  );

  tnd_carrier_recovery u_carrier_recovery (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (cfg),
      .i_uw_table (uw_table),
      .i_bank     (plan_bank),
      .i_uw_take  (uw_take),
      .i_det      (det),
      .i_job_free (eg_job.valid && eg_job_ready && (eg_job.cause != CAUSE_NO_JOB)),
      .i_free_job (eg_job.job),
      .i_job      (cr_job),
      .o_job_ready(cr_job_ready),
      .o_rd       (cr_rd),
      .i_rd_ready (cr_rd_ready),
      .i_rd       (cr_rd_rsp),
      .o_page_free(cr_page_free),
      .o_rsp      (cr_rsp),
      .o_sym      (dm_sym),
      .i_sym_ready(dm_sym_ready),
      .o_prot     (prot[P_CARRIER])
  );

  tnd_demapper u_demapper (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (cfg),
      .i_sym      (dm_sym),
      .o_sym_ready(dm_sym_ready),
      .o_llr      (llr),
      .i_llr_ready(llr_ready),
      .o_prot     (prot[P_DEMAPPER])
  );

  // decoder settings of each job granted at a window open
  always_comb begin
    dec_wr       = '0;
    dec_wr.valid = job_req.valid && !job_req.drop && job_rsp.gnt;
    dec_wr.job   = job_rsp.job;
    dec_wr.dec   = job_req.dec;
  end

  tnd_cw_assembly u_cw_assembly (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (cfg),
      .i_llr         (llr),
      .o_llr_ready   (llr_ready),
      .o_cw          (cw),
      .i_cw_ready    (cw_ready),
      .i_release     (cw_release),
      .i_release_half(cw_release_half),
      .i_dec_wr      (dec_wr),
      .i_rd_en       (llr_rd_en),
      .i_rd_half     (llr_rd_half),
      .i_rd_addr     (llr_rd_addr),
      .o_rd_data     (llr_rd_data),
      .o_rd_sbe      (llr_rd_sbe),
      .o_rd_dbe      (llr_rd_dbe),
      .i_scrub       (scrub[SC_LLR]),
      .o_scrub_done  (scrub_done[SC_LLR]),
      .o_scrub_evt   (scrub_llr_evt),
      .o_prot        (prot[P_ASSEMBLY]),
      .o_init_done   (init_done[I_ASSEMBLY])
  );

  tnd_tpc_decoder u_tpc_decoder (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (cfg),
      .i_cw          (cw),
      .o_cw_ready    (cw_ready),
      .o_release     (cw_release),
      .o_release_half(cw_release_half),
      .o_llr_rd_en   (llr_rd_en),
      .o_llr_rd_half (llr_rd_half),
      .o_llr_rd_addr (llr_rd_addr),
      .i_llr_rd_data (llr_rd_data),
      .i_llr_rd_sbe  (llr_rd_sbe),
      .i_llr_rd_dbe  (llr_rd_dbe),
      .o_done        (dec_done),
      .i_done_ready  (dec_done_ready),
      .i_hd_rd_en    (hd_rd_en),
      .i_hd_rd_addr  (hd_rd_addr),
      .o_hd_rd_data  (hd_rd_data),
      .o_hd_rd_sbe   (hd_rd_sbe),
      .o_hd_rd_dbe   (hd_rd_dbe),
      .i_hd_release  (hd_release),
      .i_scrub       (scrub[SC_XW]),
      .o_scrub_done  (scrub_done[SC_XW]),
      .o_scrub_evt   (scrub_xw_evt),
      .o_prot        (prot[P_DECODER]),
      .o_init_done   (init_done[I_DECODER])
  );

  tnd_egress u_egress (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg),
      .i_job        (eg_job),
      .o_job_ready  (eg_job_ready),
      .o_idle       (eg_idle),
      .i_done       (dec_done),
      .o_done_ready (dec_done_ready),
      .o_hd_rd_en   (hd_rd_en),
      .o_hd_rd_addr (hd_rd_addr),
      .i_hd_rd_data (hd_rd_data),
      .i_hd_rd_sbe  (hd_rd_sbe),
      .i_hd_rd_dbe  (hd_rd_dbe),
      .o_hd_release (hd_release),
      .o_axis_tvalid(o_sw_tvalid),
      .i_axis_tready(i_sw_tready),
      .o_axis_tdata (o_sw_tdata),
      .o_axis_tkeep (o_sw_tkeep),
      .o_axis_tlast (o_sw_tlast),
      .o_axis_tuser (o_sw_tuser),
      .o_hdr_evt    (hdr_evt),
      .i_scrub      (scrub[SC_PAYLOAD]),
      .o_scrub_done (scrub_done[SC_PAYLOAD]),
      .o_scrub_evt  (scrub_payload_evt),
      .o_prot       (prot[P_EGRESS]),
      .o_init_done  (init_done[I_EGRESS])
  );

endmodule
