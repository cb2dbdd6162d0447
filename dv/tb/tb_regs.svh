  // register map
  localparam logic [15:0] A_ID          = 16'h0000;
  localparam logic [15:0] A_STATUS      = 16'h0004;
  localparam logic [15:0] A_COMMIT      = 16'h0008;
  localparam logic [15:0] A_CTRL        = 16'h0010;
  localparam logic [15:0] A_DETECT      = 16'h0014;
  localparam logic [15:0] A_NOTCH       = 16'h0018;
  localparam logic [15:0] A_LOOP        = 16'h001C;
  localparam logic [15:0] A_ALPHA_LO    = 16'h0020;
  localparam logic [15:0] A_ALPHA_HI    = 16'h0024;
  localparam logic [15:0] A_BETA_LO     = 16'h0028;
  localparam logic [15:0] A_BETA_HI     = 16'h002C;
  localparam logic [15:0] A_IRQ_STATUS  = 16'h0040;
  localparam logic [15:0] A_IRQ_ENABLE  = 16'h0044;
  localparam logic [15:0] A_CNT_DECODED = 16'h0080;
  localparam logic [15:0] A_CNT_CRC     = 16'h0084;
  localparam logic [15:0] A_CNT_NOTDET  = 16'h0088;
  localparam logic [15:0] A_CNT_DROPPED = 16'h008C;
  localparam logic [15:0] A_CNT_CAUSE1  = 16'h0090;
  localparam logic [15:0] A_CNT_SBE     = 16'h00B0;
  localparam logic [15:0] A_CNT_DBE     = 16'h00B4;
  localparam logic [15:0] A_CNT_TMR     = 16'h00B8;
  localparam logic [15:0] A_CNT_FATAL   = 16'h00BC;
  localparam logic [15:0] A_CNT_SPACING = 16'h00C0;
  localparam logic [15:0] A_CNT_DISABLED = 16'h00C4;
  localparam logic [15:0] A_CNT_LOST    = 16'h00C8;
  localparam logic [15:0] A_CNT_SCRUB_PASS = 16'h00CC;
  localparam logic [15:0] A_CNT_STALLED = 16'h00D0;
  localparam logic [15:0] A_CNT_STALE   = 16'h00D4;
  localparam logic [15:0] A_WDOG_PEAK_TR = 16'h00D8;
  localparam logic [15:0] A_WDOG_PEAK_CR = 16'h00DC;
  localparam logic [15:0] A_WDOG_PEAK_EG = 16'h00E0;
  localparam logic [15:0] A_CNT_CLEAR   = 16'h00FC;
  localparam logic [15:0] ACTIVE_OFFSET = 16'h0100;
  localparam logic [15:0] A_CTRL_ACTIVE_ADDR = A_CTRL + ACTIVE_OFFSET;

  localparam logic [31:0] ID_VALUE   = 32'h544E_4401;
  localparam logic [31:0] CTRL_RESET = 32'h0000_0040;
  localparam logic [31:0] LOOP_RESET = 32'h0D3D_6D37;

  localparam int ST_INIT_DONE      = 0;
  localparam int ST_COMMIT_PENDING = 1;
  localparam int ST_BANK           = 2;

  localparam int IRQ_DROPPED      = 0;
  localparam int IRQ_NOT_DETECTED = 1;
  localparam int IRQ_CRC_FAIL     = 2;
  localparam int IRQ_SBE          = 3;
  localparam int IRQ_DBE          = 4;
  localparam int IRQ_TMR          = 5;
  localparam int IRQ_FATAL        = 6;
  localparam int IRQ_SPACING      = 7;
  localparam int IRQ_DISABLED     = 8;
  localparam int IRQ_LOST         = 9;
  localparam logic [31:0] IRQ_MASK = 32'h0000_03FF;

  // tables
  localparam logic [15:0] TABLE_BASE = 16'h4000;
  localparam int T_PLAN       = 0;
  localparam int T_PLAN_INDEX = 1;
  localparam int T_CODE       = 2;
  localparam int T_UW         = 3;
  localparam int T_BIAS       = 4;
  localparam int T_CCFG       = 5;
  localparam int TABLE_ENTRIES[6] = '{256, 32, 8, 8, 128, 32};
  localparam logic [63:0] TABLE_MASK[6] = '{
    64'h0000_FFFF_FFFF_FFFF,
    64'h0000_0000_0001_FFFF,
    64'h0000_0000_0000_1FFF,
    64'hFFFF_FFFF_FFFF_FFFF,
    64'h0000_3FFF_FFFF_FFFF,
    64'h0000_0000_07FF_FFFF
  };

  typedef enum int {
    REG_RO,
    REG_RW,
    REG_SHADOW,
    REG_W1C,
    REG_WO
  } reg_kind_e;

  typedef struct {
    logic [15:0] addr;
    string       name;
    reg_kind_e   kind;
    logic [31:0] reset;
    logic [31:0] mask;
  } reg_desc_t;

  reg_desc_t regs[$];

  function automatic void add_reg(input logic [15:0] addr, input string name, input reg_kind_e kind,
                                  input logic [31:0] reset, input logic [31:0] mask);
    reg_desc_t r;
    r.addr  = addr;
    r.name  = name;
    r.kind  = kind;
    r.reset = reset;
    r.mask  = mask;
    regs.push_back(r);
  endfunction

  // every register of the map with its writable or defined bits
  function automatic void build_reg_map();
    string cause_name;
    regs.delete();
    add_reg(A_ID, "ID", REG_RO, ID_VALUE, '1);
    add_reg(A_STATUS, "STATUS", REG_RO, 32'h0, 32'h7);
    add_reg(A_COMMIT, "COMMIT", REG_RW, 32'h0, 32'h1);
    add_reg(A_CTRL, "CTRL", REG_SHADOW, CTRL_RESET, 32'h00FF_0173);
    add_reg(A_DETECT, "DETECT", REG_SHADOW, 32'h0, 32'h0000_FFFF);
    add_reg(A_NOTCH, "NOTCH", REG_SHADOW, 32'h0, 32'hFFFF_FFFF);
    add_reg(A_LOOP, "LOOP", REG_SHADOW, LOOP_RESET, 32'h0FFF_FFFF);
    add_reg(A_ALPHA_LO, "ALPHA_LO", REG_SHADOW, 32'h0, 32'h3FFF_FFFF);
    add_reg(A_ALPHA_HI, "ALPHA_HI", REG_SHADOW, 32'h0, 32'h0003_FFFF);
    add_reg(A_BETA_LO, "BETA_LO", REG_SHADOW, 32'h0, 32'h3FFF_FFFF);
    add_reg(A_BETA_HI, "BETA_HI", REG_SHADOW, 32'h0, 32'h0003_FFFF);
    add_reg(A_IRQ_STATUS, "IRQ_STATUS", REG_W1C, 32'h0, IRQ_MASK);
    add_reg(A_IRQ_ENABLE, "IRQ_ENABLE", REG_RW, 32'h0, IRQ_MASK);
    add_reg(A_CNT_DECODED, "CNT_DECODED", REG_RO, 32'h0, '1);
    add_reg(A_CNT_CRC, "CNT_CRC_FAIL", REG_RO, 32'h0, '1);
    add_reg(A_CNT_NOTDET, "CNT_NOT_DETECTED", REG_RO, 32'h0, '1);
    add_reg(A_CNT_DROPPED, "CNT_DROPPED", REG_RO, 32'h0, '1);
    for (int k = 1; k <= 8; k++) begin
      cause_name = $sformatf("CNT_CAUSE%0d", k);
      add_reg(A_CNT_CAUSE1 + 16'(4 * (k - 1)), cause_name, REG_RO, 32'h0, '1);
    end
    add_reg(A_CNT_SBE, "CNT_SBE", REG_RO, 32'h0, '1);
    add_reg(A_CNT_DBE, "CNT_DBE", REG_RO, 32'h0, '1);
    add_reg(A_CNT_TMR, "CNT_TMR", REG_RO, 32'h0, '1);
    add_reg(A_CNT_FATAL, "CNT_FATAL", REG_RO, 32'h0, '1);
    add_reg(A_CNT_SPACING, "CNT_SPACING", REG_RO, 32'h0, '1);
    add_reg(A_CNT_DISABLED, "CNT_DISABLED", REG_RO, 32'h0, '1);
    add_reg(A_CNT_LOST, "CNT_LOST", REG_RO, 32'h0, '1);
    add_reg(A_CNT_SCRUB_PASS, "CNT_SCRUB_PASS", REG_RO, 32'h0, '1);
    add_reg(A_CNT_STALLED, "CNT_STALLED", REG_RO, 32'h0, '1);
    add_reg(A_CNT_STALE, "CNT_STALE", REG_RO, 32'h0, '1);
    add_reg(A_WDOG_PEAK_TR, "WDOG_PEAK_TR", REG_RO, 32'h0, '1);
    add_reg(A_WDOG_PEAK_CR, "WDOG_PEAK_CR", REG_RO, 32'h0, '1);
    add_reg(A_WDOG_PEAK_EG, "WDOG_PEAK_EG", REG_RO, 32'h0, '1);
    add_reg(A_CNT_CLEAR, "CNT_CLEAR", REG_WO, 32'h0, 32'h01FF_FFFF);
    add_reg(A_CTRL + ACTIVE_OFFSET, "CTRL_ACTIVE", REG_RO, CTRL_RESET, 32'h00FF_0173);
    add_reg(A_DETECT + ACTIVE_OFFSET, "DETECT_ACTIVE", REG_RO, 32'h0, 32'h0000_FFFF);
    add_reg(A_NOTCH + ACTIVE_OFFSET, "NOTCH_ACTIVE", REG_RO, 32'h0, 32'hFFFF_FFFF);
    add_reg(A_LOOP + ACTIVE_OFFSET, "LOOP_ACTIVE", REG_RO, LOOP_RESET, 32'h0FFF_FFFF);
    add_reg(A_ALPHA_LO + ACTIVE_OFFSET, "ALPHA_LO_ACTIVE", REG_RO, 32'h0, 32'h3FFF_FFFF);
    add_reg(A_ALPHA_HI + ACTIVE_OFFSET, "ALPHA_HI_ACTIVE", REG_RO, 32'h0, 32'h0003_FFFF);
    add_reg(A_BETA_LO + ACTIVE_OFFSET, "BETA_LO_ACTIVE", REG_RO, 32'h0, 32'h3FFF_FFFF);
    add_reg(A_BETA_HI + ACTIVE_OFFSET, "BETA_HI_ACTIVE", REG_RO, 32'h0, 32'h0003_FFFF);
  endfunction

  function automatic logic [15:0] table_addr(input int table_id, input int entry, input int word);
    return TABLE_BASE + 16'(table_id * 'h800 + entry * 8 + word * 4);
  endfunction

  // traffic settings
  // carrier enable, notches off, mu_shift 7, agc_target 32, agc_init_gain 90 (about 0.04 for rms 400 input)
  localparam logic [63:0] CCFG_ON = 64'(1 | (7 << 7) | (32 << 11) | (90 << 19));
  // run, early stop, four iterations
  localparam logic [31:0] CTRL_RUN = 32'h0000_0043;
  localparam logic [31:0] CTRL_SCRUB_ON = 32'h0000_0100;
