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
  localparam addr_t REG_US_SENT = 12'h1AC;
  localparam addr_t REG_US_UNDERRUN = 12'h1B0;
  localparam addr_t REG_US_ABANDONED = 12'h1B4;
  localparam addr_t REG_US_LATE = 12'h1B8;
  localparam addr_t REG_US_OVERLAP = 12'h1BC;
  localparam addr_t REG_US_BAD_FRAME = 12'h1C0;
  localparam addr_t REG_US_BAD_PROFILE = 12'h1C4;
  localparam addr_t REG_US_FLUSHED = 12'h1C8;
  localparam addr_t REG_US_LENGTH_MISMATCH = 12'h1CC;
  localparam addr_t REG_US_CTRL = 12'h200;
  localparam addr_t REG_EQ_DELAY = 12'h204;
  localparam addr_t REG_RESPONSE_TIME = 12'h208;
  localparam addr_t REG_LASER_CTRL = 12'h20C;
  localparam addr_t REG_ISSUE_LEAD = 12'h210;
  localparam addr_t REG_PROFILE_COUNT = 12'h214;
  localparam addr_t REG_US_STATUS = 12'h218;
  localparam addr_t REG_PROFILE_BANK = 12'h21C;
  localparam addr_t REG_TOD_CTRL = 12'h300;
  localparam addr_t REG_TOD_SEC_LO = 12'h304;
  localparam addr_t REG_TOD_SEC_HI = 12'h308;
  localparam addr_t REG_TOD_NS = 12'h30C;
  localparam addr_t REG_TOD_INCR_LO = 12'h310;
  localparam addr_t REG_TOD_INCR_HI = 12'h314;
  localparam addr_t REG_TOD_SET_SEC_LO = 12'h318;
  localparam addr_t REG_TOD_SET_SEC_HI = 12'h31C;
  localparam addr_t REG_TOD_SET_NS = 12'h320;
  localparam addr_t REG_TOD_STEP = 12'h324;
  localparam addr_t REG_TOD_CAP_SFC_LO = 12'h328;
  localparam addr_t REG_TOD_CAP_SFC_HI = 12'h32C;
  localparam addr_t REG_TOD_CAP_STATUS = 12'h330;
  localparam addr_t REG_TOD_CAP_SEC_LO = 12'h334;
  localparam addr_t REG_TOD_CAP_SEC_HI = 12'h338;
  localparam addr_t REG_TOD_CAP_NS = 12'h33C;
  localparam addr_t REG_TOD_CAP_FRAC = 12'h340;
  localparam addr_t REG_PROFILE_BASE = 12'h400;

  localparam int unsigned COUNTERS = 20;

  // profile registers, at REG_PROFILE_BASE + PROFILE_STRIDE * p
  localparam addr_t PROFILE_STRIDE = 12'h020;
  localparam addr_t PROFILE_PREAMBLE_HI = 12'h000;
  localparam addr_t PROFILE_PREAMBLE_LO = 12'h004;
  localparam addr_t PROFILE_REPEATS = 12'h008;
  localparam addr_t PROFILE_DELIMITER_HI = 12'h00C;
  localparam addr_t PROFILE_DELIMITER_LO = 12'h010;
  localparam int unsigned PROFILE_FIELD_BITS = 3;
  localparam int unsigned PROFILE_INDEX_BITS = 3;

  // reset values

  localparam logic [15:0] ID_BLOCK = 16'h4842;
  localparam logic [7:0] ID_MAJOR = 8'd1;
  localparam logic [3:0] ID_MINOR = 4'd2;
  localparam logic [3:0] ID_PATCH = 4'd1;
  localparam data_t ID_VALUE = {ID_BLOCK, ID_MAJOR, ID_MINOR, ID_PATCH};
  localparam data_t SYNC_CTRL_RESET = 32'h0000_3120;
  localparam data_t LOS_CTRL_RESET = 32'h0000_0040;
  localparam data_t BER_INTERVAL_RESET = 32'h0000_1F40;
  localparam data_t SF_SET_RESET = 32'hFFFF_FFFF;
  localparam data_t SF_CLEAR_RESET = 32'h0000_0000;
  localparam data_t SD_SET_RESET = 32'hFFFF_FFFF;
  localparam data_t SD_CLEAR_RESET = 32'h0000_0000;
  localparam data_t US_CTRL_RESET = 32'h0000_0000;
  localparam data_t EQ_DELAY_RESET = 32'h0000_0000;
  localparam data_t RESPONSE_TIME_RESET = 32'h0005_50CD;
  localparam data_t LASER_CTRL_RESET = 32'h0040_0040;
  localparam data_t ISSUE_LEAD_RESET = 32'h0000_2000;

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
  localparam int unsigned CDC_LINE_STOPPED_BIT = 3;
  localparam int unsigned CDC_STOPPED_BIT = 4;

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

  localparam int unsigned US_ENABLE_BIT = 0;
  localparam int unsigned LASER_LEAD_LSB = 0;
  localparam int unsigned LASER_LAG_LSB = 16;
  localparam int unsigned PROFILE_COUNT_BITS = 4;
  localparam int unsigned US_QUEUED_BITS = 16;

  localparam int unsigned BANK_ACTIVE_BIT = 0;
  localparam int unsigned BANK_PENDING_BIT = 1;
  localparam int unsigned BANK_COMMIT_BIT = 8;

  localparam int unsigned TOD_SET_BIT = 0;
  localparam int unsigned TOD_STEP_BIT = 1;
  localparam int unsigned TOD_RATE_BIT = 2;
  localparam int unsigned TOD_ARM_BIT = 3;
  localparam int unsigned TOD_DISARM_BIT = 4;

  localparam int unsigned TOD_SEC_HI_BITS = hbl_pkg::TOD_SEC_BITS - DATA_BITS;
  localparam int unsigned TOD_INCR_HI_BITS = hbl_pkg::TOD_INCR_BITS - DATA_BITS;
  localparam int unsigned TOD_FRAC_LSB = 12;
  localparam int unsigned NS_MAX = hbl_pkg::NS_PER_SECOND - 1;
  localparam int unsigned STEP_MAX = hbl_pkg::TOD_STEP_LIMIT;

  localparam int unsigned CAP_ARMED_BIT = 0;
  localparam int unsigned CAP_DONE_BIT = 1;
  localparam int unsigned CAP_MISSED_BIT = 2;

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
  localparam int unsigned IRQ_US_REJECT = 15;
  localparam int unsigned IRQ_US_UNDERRUN = 16;
  localparam int unsigned IRQ_US_LENGTH_MISMATCH = 17;
  localparam int unsigned IRQ_TOD_CAPTURE = 18;
  localparam int unsigned IRQ_BITS = 19;

  typedef logic [IRQ_BITS-1:0] irq_t;

  // one access carried across the clock boundary

  typedef struct packed {
    logic  write;
    word_t word;
    data_t wdata;
  } hbl_regs_req_t;

  typedef struct packed {data_t rdata;} hbl_regs_rsp_t;

  // what sets one block's register file apart at the crossing
  localparam int unsigned WORDS = 2 ** WORD_BITS;

  typedef struct packed {
    data_t            id;
    data_t            build;
    // line cycles from the take of a request to its acknowledge
    int unsigned      response_cycles;
    logic             clock_watch;
    logic [WORDS-1:0] line_words;
  } hbl_regs_cdc_cfg_t;

  // the byte lanes of an address are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic word_t word_of(addr_t addr);
    return addr[ADDR_BITS-1:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic addr_t addr_of(word_t word);
    return {word, 2'b00};
  endfunction

  function automatic logic hit(word_t word, addr_t addr);
    return word == word_of(addr);
  endfunction

  // the APB-domain registers are the same in every block
  function automatic logic is_apb_register(word_t word);
    return addr_of(word) inside {REG_ID, REG_BUILD, REG_CDC_STATUS};
  endfunction

  // the profile slots of a build; the words past the delimiter are unused
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_profile_register(hbl_pkg::hbl_cfg_t cfg, word_t word);
    addr_t addr;
    addr_t limit;
    addr  = addr_of(word);
    limit = REG_PROFILE_BASE + PROFILE_STRIDE * addr_t'(cfg.profiles);
    return addr >= REG_PROFILE_BASE && addr < limit
        && (addr & (PROFILE_STRIDE - 1)) <= PROFILE_DELIMITER_LO;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic is_line_register(hbl_pkg::hbl_cfg_t cfg, word_t word);
    logic fixed;
    fixed = addr_of(word)
        inside {REG_SYNC_CTRL, REG_LOS_CTRL, REG_SYNC_STATUS, REG_SFC_LO, REG_SFC_HI, REG_PONID_LO,
                REG_PONID_HI, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_BER_INTERVAL, REG_SF_SET,
                REG_SF_CLEAR, REG_SD_SET, REG_SD_CLEAR, REG_STATS_STATUS, REG_SNAPSHOT,
                [REG_CORRECTED_SYMBOLS : REG_US_LENGTH_MISMATCH], [REG_US_CTRL : REG_PROFILE_BANK],
                [REG_TOD_CTRL : REG_TOD_CAP_FRAC]};
    return fixed || is_profile_register(cfg, word);
  endfunction

  // the framing sublayer's fields of the configuration are not part of BUILD
  /* verilator lint_off UNUSEDSIGNAL */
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
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic hbl_regs_cdc_cfg_t cdc_cfg(hbl_pkg::hbl_cfg_t cfg);
    hbl_regs_cdc_cfg_t value;
    value.id              = ID_VALUE;
    value.build           = build_value(cfg);
    value.response_cycles = 3;
    value.clock_watch     = 1'b1;
    for (int unsigned word = 0; word < WORDS; word++) begin
      value.line_words[word] = is_line_register(cfg, word_t'(word));
    end
    return value;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
