package hbl_regs_pkg;

  // constants serve the APB side, the line side and the testbench
  /* verilator lint_off UNUSEDPARAM */

  localparam int unsigned ADDR_BITS = 12;
  localparam int unsigned DATA_BITS = 32;
  localparam int unsigned STRB_BITS = DATA_BITS / 8;
  localparam int unsigned WORD_BITS = ADDR_BITS - 2;

  typedef logic [ADDR_BITS-1:0] addr_t;
  typedef logic [DATA_BITS-1:0] data_t;
  typedef logic [WORD_BITS-1:0] word_t;

  // register map

  localparam addr_t REG_ID = 12'h000;
  localparam addr_t REG_BUILD = 12'h004;
  localparam addr_t REG_CDC_STATUS = 12'h008;
  localparam addr_t REG_SYNC_CTRL = 12'h100;
  localparam addr_t REG_LOS_CTRL = 12'h104;
  localparam addr_t REG_SYNC_STATUS = 12'h108;
  localparam addr_t REG_SFC_LO = 12'h110;
  localparam addr_t REG_SFC_HI = 12'h114;
  localparam addr_t REG_PONID_LO = 12'h118;
  localparam addr_t REG_PONID_HI = 12'h11C;
  localparam addr_t REG_IRQ_STATUS = 12'h120;
  localparam addr_t REG_IRQ_ENABLE = 12'h124;
  localparam addr_t REG_BER_INTERVAL = 12'h140;
  localparam addr_t REG_SF_SET = 12'h144;
  localparam addr_t REG_SF_CLEAR = 12'h148;
  localparam addr_t REG_SD_SET = 12'h14C;
  localparam addr_t REG_SD_CLEAR = 12'h150;
  localparam addr_t REG_STATS_STATUS = 12'h154;
  localparam addr_t REG_SNAPSHOT = 12'h158;
  localparam addr_t REG_CORRECTED_SYMBOLS = 12'h180;
  localparam addr_t REG_CORRECTED_BITS = 12'h184;
  localparam addr_t REG_UNCORRECTABLE_CWS = 12'h188;
  localparam addr_t REG_FRAMES_DELIVERED = 12'h18C;
  localparam addr_t REG_FRAMES_DISCARDED = 12'h190;
  localparam addr_t REG_FRAMES_TRUNCATED = 12'h194;
  localparam addr_t REG_PSYNC_MISSED = 12'h198;
  localparam addr_t REG_SFC_HEC_FAILS = 12'h19C;
  localparam addr_t REG_PONID_HEC_FAILS = 12'h1A0;
  localparam addr_t REG_SFC_JUMPS = 12'h1A4;
  localparam addr_t REG_BER_LAST = 12'h1A8;

  localparam int unsigned COUNTERS = 11;

  // reset values

  localparam data_t ID_VALUE = 32'h4842_4C01;
  localparam data_t SYNC_CTRL_RESET = 32'h0000_3120;
  localparam data_t LOS_CTRL_RESET = 32'h0000_0040;
  localparam data_t BER_INTERVAL_RESET = 32'h0000_1F40;
  localparam data_t SF_SET_RESET = 32'hFFFF_FFFF;
  localparam data_t SF_CLEAR_RESET = 32'h0000_0000;
  localparam data_t SD_SET_RESET = 32'hFFFF_FFFF;
  localparam data_t SD_CLEAR_RESET = 32'h0000_0000;

  // field positions

  localparam int unsigned BUILD_WIDTH_LSB = 0;
  localparam int unsigned BUILD_XGSPON_BIT = 8;
  localparam int unsigned BUILD_MAX_EQD_LSB = 12;
  localparam int unsigned BUILD_PROFILES_LSB = 16;
  localparam int unsigned BUILD_MAX_PSYNC_LSB = 20;
  localparam int unsigned BUILD_MAX_GRANTS_LSB = 24;

  localparam int unsigned CDC_LINE_RESET_BIT = 0;
  localparam int unsigned CDC_TIMEOUT_BIT = 1;
  localparam int unsigned CDC_PENDING_BIT = 2;

  localparam int unsigned SYNC_COMPAT_BIT = 0;
  localparam int unsigned SYNC_PSYNC_DIST_LSB = 4;
  localparam int unsigned SYNC_CONFIRM_LSB = 8;
  localparam int unsigned SYNC_LOSS_LSB = 12;

  localparam int unsigned STATUS_STATE_LSB = 0;
  localparam int unsigned STATUS_LOS_BIT = 4;
  localparam int unsigned STATUS_OFFSET_LSB = 8;

  localparam int unsigned HI_BITS = 19;
  localparam int unsigned PONID_KNOWN_BIT = 31;

  localparam int unsigned STATS_SF_BIT = 0;
  localparam int unsigned STATS_SD_BIT = 1;

  localparam int unsigned SNAPSHOT_TAKE_BIT = 0;

  // interrupt events

  localparam int unsigned IRQ_SYNC_GAINED = 0;
  localparam int unsigned IRQ_FRAME_LOST = 1;
  localparam int unsigned IRQ_SIGNAL_LOST = 2;
  localparam int unsigned IRQ_PSYNC_MISSED = 3;
  localparam int unsigned IRQ_SFC_HEC_FAIL = 4;
  localparam int unsigned IRQ_SFC_JUMP = 5;
  localparam int unsigned IRQ_PONID_HEC_FAIL = 6;
  localparam int unsigned IRQ_PONID_CHANGE = 7;
  localparam int unsigned IRQ_FRAME_TRUNCATED = 8;
  localparam int unsigned IRQ_UNCORRECTABLE = 9;
  localparam int unsigned IRQ_SF_SET = 10;
  localparam int unsigned IRQ_SF_CLEAR = 11;
  localparam int unsigned IRQ_SD_SET = 12;
  localparam int unsigned IRQ_SD_CLEAR = 13;
  localparam int unsigned IRQ_INTERVAL_DONE = 14;
  localparam int unsigned IRQ_BITS = 15;

  typedef logic [IRQ_BITS-1:0] irq_t;

  // one access carried across the clock boundary

  typedef struct packed {
    logic  write;
    word_t word;
    data_t wdata;
  } hbl_regs_req_t;

  typedef struct packed {data_t rdata;} hbl_regs_rsp_t;

  // the byte lanes of an address are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic word_t word_of(addr_t addr);
    return addr[ADDR_BITS-1:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic addr_t addr_of(word_t word);
    return {word, 2'b00};
  endfunction

  function automatic logic is_apb_register(word_t word);
    return addr_of(word) inside {REG_ID, REG_BUILD, REG_CDC_STATUS};
  endfunction

  function automatic logic is_line_register(word_t word);
    return addr_of(word) inside {REG_SYNC_CTRL, REG_LOS_CTRL, REG_SYNC_STATUS, REG_SFC_LO,
                                 REG_SFC_HI, REG_PONID_LO, REG_PONID_HI, REG_IRQ_STATUS,
                                 REG_IRQ_ENABLE, REG_BER_INTERVAL, REG_SF_SET, REG_SF_CLEAR,
                                 REG_SD_SET, REG_SD_CLEAR, REG_STATS_STATUS, REG_SNAPSHOT,
                                 [REG_CORRECTED_SYMBOLS : REG_BER_LAST]};
  endfunction

  function automatic data_t build_value(hbl_pkg::hbl_cfg_t cfg);
    data_t value;
    value = '0;
    value[BUILD_WIDTH_LSB+:8] = 8'(cfg.width);
    value[BUILD_XGSPON_BIT] = (cfg.mode == hbl_pkg::HBL_XGSPON);
    value[BUILD_MAX_EQD_LSB+:4] = 4'(cfg.max_eqd_frames);
    value[BUILD_PROFILES_LSB+:4] = 4'(cfg.profiles);
    value[BUILD_MAX_PSYNC_LSB+:3] = 3'(cfg.max_psync_dist);
    value[BUILD_MAX_GRANTS_LSB+:8] = 8'(cfg.max_grants);
    return value;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
