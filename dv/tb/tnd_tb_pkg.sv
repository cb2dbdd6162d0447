package tnd_tb_pkg;
  import tnd_pkg::*;

  // the sweep of entries left at a tick ends within this many cycles of the tick
  localparam int SWEEP_CYCLES = 2048;

  // header fields as the switch sees them
  typedef struct {
    logic [7:0]  magic;
    logic        lost;
    logic        dbe;
    logic        sbe;
    logic        spacing;
    logic        step;
    logic        crc_ok;
    logic [2:0]  iterations;
    logic [3:0]  cause;
    logic [2:0]  status;
    logic [1:0]  uw;
    logic [2:0]  code;
    logic [1:0]  modulation;
    logic        bank;
    logic [7:0]  plan_idx;
    logic [4:0]  carrier;
    logic [15:0] payload_bytes;
    logic [31:0] slot;
    logic [15:0] timing_offset;
    logic [15:0] freq_offset;
    logic [7:0]  esn0;
    logic [7:0]  gain;
    logic [17:0] notch;
    bit          rsvd_ok;
  } hdr_fields_t;

  // one planned burst and what its header and payload must show
  class exp_burst;
    int          carrier;
    int          bank;
    int          plan_idx;
    logic [31:0] slot;
    int          modulation;
    int          code;
    int          uw;
    bit          check_slot = 1;
    // allowed outcomes, one bit per burst_status_e value
    bit [3:0]    status_ok = 4'b1111;
    int          cause = -1;
    // header flags expected, -1 for either
    int          spacing = 0;
    int          step = 0;
    int          sbe = 0;
    int          dbe = 0;
    int          lost = 0;
    // notch 1 state at the end of the UW, -1 for either
    int          notch0_engaged = -1;
    int          notch0_bin = -1;
    // sign of the header timing offset, 0 for either
    int          timing_sign = 0;
    // payload expected when the burst decodes with a good CRC
    bit          have_payload;
    byte         payload[$];
    string       name;
  endclass

  // memories of planted errors as the C model numbers them
  localparam int FAULT_MODEL_PLAN = 0;
  localparam int FAULT_MODEL_CCFG = 1;
  localparam int FAULT_MODEL_UW_REQ = 2;
  localparam int FAULT_MODEL_UW_TAG = 3;
  localparam int FAULT_MODEL_INGRESS_CTX = 4;
  localparam int FAULT_MODEL_NOTCH_CTX = 5;
  localparam int FAULT_MODEL_SEQ_CTX = 6;
  localparam int FAULT_MODEL_STAGING = 7;
  localparam int FAULT_MODEL_SYM_WORD = 8;
  localparam int FAULT_MODEL_JOB_EVENT = 9;
  localparam int FAULT_MODEL_LINK_WRITE = 10;
  localparam int FAULT_MODEL_CTX_C = 11;
  localparam int FAULT_MODEL_CTX_C_SECOND = 12;
  localparam int FAULT_MODEL_DATA = 13;
  localparam int FAULT_MODEL_JOB_ROW = 14;
  localparam int FAULT_MODEL_LINK = 15;
  localparam int FAULT_MODEL_PAYLOAD = 16;
  localparam int FAULT_MODEL_DROP = 17;
  localparam int FAULT_MODEL_LLR_BIT = 18;
  localparam int FAULT_MODEL_BUFFER_BIT = 19;

  // a context C row holds its first code (48 data and 7 check bits) below its second
  localparam int CTX_C_FIRST_BITS = 55;

endpackage
