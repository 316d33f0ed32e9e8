package hbl_xgtc_regs_pkg;

  // constants serve the APB side, the line side and the testbench
  /* verilator lint_off UNUSEDPARAM */

  // the APB slave and the crossing are the PHY's
  localparam int unsigned ADDR_BITS = hbl_regs_pkg::ADDR_BITS;
  localparam int unsigned DATA_BITS = hbl_regs_pkg::DATA_BITS;
  localparam int unsigned WORD_BITS = hbl_regs_pkg::WORD_BITS;

  typedef hbl_regs_pkg::addr_t addr_t;
  typedef hbl_regs_pkg::data_t data_t;
  typedef hbl_regs_pkg::word_t word_t;

  // register map

  localparam addr_t REG_ID = 12'h000;
  localparam addr_t REG_BUILD = 12'h004;
  localparam addr_t REG_CDC_STATUS = 12'h008;
  localparam addr_t REG_ONU_ID = 12'h100;
  localparam addr_t REG_IRQ_STATUS = 12'h104;
  localparam addr_t REG_IRQ_ENABLE = 12'h108;
  localparam addr_t REG_SNAPSHOT = 12'h10C;
  localparam addr_t REG_FEC_CTRL = 12'h110;
  localparam addr_t REG_SN_DELAY = 12'h114;
  localparam addr_t REG_SN_PAIR = 12'h118;
  localparam addr_t REG_IND = 12'h11C;
  localparam addr_t REG_KEY_DATA = 12'h120;
  localparam addr_t REG_KEY_COMMIT = 12'h130;
  localparam addr_t REG_KEY_STATUS = 12'h134;
  localparam addr_t REG_PLOAM_RX_STATUS = 12'h140;
  localparam addr_t REG_PLOAM_RX_POP = 12'h144;
  localparam addr_t REG_PLOAM_TX_CTRL = 12'h148;
  localparam addr_t REG_PLOAM_TX_STATUS = 12'h14C;
  localparam addr_t REG_PLOAM_RX_DATA = 12'h180;
  localparam addr_t REG_PLOAM_TX_DATA = 12'h200;
  localparam addr_t REG_PLOAM_DEFAULT = 12'h240;
  localparam addr_t REG_COUNTER_BASE = 12'h300;
  localparam addr_t REG_TCONT_LOST_BASE = 12'h380;
  localparam addr_t REG_ALLOC_BASE = 12'h400;
  localparam addr_t REG_TCONT_LOST_BYTES_BASE = 12'h480;
  localparam addr_t REG_DECRYPT_BASE = 12'h500;
  localparam addr_t REG_PORT_BASE = 12'h800;

  // PLOAM windows: 12 message words, then the errored mark and SFC
  localparam int unsigned MESSAGE_WORDS = hbl_xgtc_pkg::PLOAM_BYTES / 4;
  localparam int unsigned RX_WINDOW_WORDS = MESSAGE_WORDS + 2;
  localparam int unsigned RX_WORD_BITS = 4;
  localparam int unsigned RX_COUNT_BITS = 5;
  localparam int unsigned TX_COUNT_BITS = 4;

  // counters, in the order of the map
  localparam int unsigned CNT_FRAMES_ACCEPTED = 0;
  localparam int unsigned CNT_HLEND_CORRECTED = 1;
  localparam int unsigned CNT_HLEND_FAILS = 2;
  localparam int unsigned CNT_ALLOC_CORRECTED = 3;
  localparam int unsigned CNT_ALLOC_FAILS = 4;
  localparam int unsigned CNT_ALLOC_MATCHED = 5;
  localparam int unsigned CNT_CHAIN_ORPHANS = 6;
  localparam int unsigned CNT_FWI = 7;
  localparam int unsigned CNT_BURSTS_DROPPED = 8;
  localparam int unsigned CNT_ALLOCS_DROPPED = 9;
  localparam int unsigned CNT_PLOAM_RECEIVED = 10;
  localparam int unsigned CNT_PLOAM_ERRORED = 11;
  localparam int unsigned CNT_PLOAM_DROPPED = 12;
  localparam int unsigned CNT_XGEM_DELIVERED = 13;
  localparam int unsigned CNT_XGEM_ERRORED = 14;
  localparam int unsigned CNT_XGEM_IDLE = 15;
  localparam int unsigned CNT_XGEM_OTHER_PORT = 16;
  localparam int unsigned CNT_XGEM_HDR_CORRECTED = 17;
  localparam int unsigned CNT_XGEM_LOSS_HEC = 18;
  localparam int unsigned CNT_XGEM_LOSS_ERRORED = 19;
  localparam int unsigned CNT_XGEM_LOSS_PLI = 20;
  localparam int unsigned CNT_GRANTS_REJECTED = 21;
  localparam int unsigned CNT_PACKETS_BUILT = 22;
  localparam int unsigned CNT_BURSTS_SENT = 23;
  localparam int unsigned CNT_BURSTS_UNDERRUN = 24;
  localparam int unsigned CNT_BURSTS_ABANDONED = 25;
  localparam int unsigned CNT_LENGTH_MISMATCHES = 26;
  localparam int unsigned CNT_BUDGET_CUTS = 27;
  localparam int unsigned CNT_PLOAM_SENT = 28;
  localparam int unsigned CNT_PLOAM_DEFAULT_SENT = 29;
  localparam int unsigned CNT_SN_PAIRS_USED = 30;
  localparam int unsigned COUNTERS = 31;
  localparam int unsigned COUNTER_INDEX_BITS = $clog2(COUNTERS);

  // decryption counters: frames decrypted per key slot, then the drops
  localparam int unsigned CNT_DECRYPTED = 0;
  localparam int unsigned CNT_DROP_KEY_RESERVED = hbl_xgtc_pkg::KEY_SLOTS;
  localparam int unsigned CNT_DROP_KEY_INVALID = CNT_DROP_KEY_RESERVED + 1;
  localparam int unsigned CNT_DROP_KEY_TYPE = CNT_DROP_KEY_RESERVED + 2;
  localparam int unsigned DROP_CAUSES = 3;
  localparam int unsigned DECRYPT_COUNTERS = hbl_xgtc_pkg::KEY_SLOTS + DROP_CAUSES;
  localparam int unsigned DECRYPT_INDEX_BITS = $clog2(DECRYPT_COUNTERS);

  // key registers: the staging words, the commit and the status
  localparam int unsigned KEY_DATA_WORDS = hbl_xgtc_pkg::AES_KEY_BITS / DATA_BITS;
  localparam int unsigned KEY_WINDOW_WORDS = KEY_DATA_WORDS + 2;

  // reset values

  localparam logic [15:0] ID_BLOCK = 16'h4858;
  localparam logic [7:0] ID_MAJOR = 8'd1;
  localparam logic [3:0] ID_MINOR = 4'd2;
  localparam logic [3:0] ID_PATCH = 4'd1;
  localparam data_t ID_VALUE = {ID_BLOCK, ID_MAJOR, ID_MINOR, ID_PATCH};

  // field positions

  localparam int unsigned BUILD_XGEM_PORTS_LSB = 0;
  localparam int unsigned BUILD_MAX_ALLOCS_LSB = 8;
  localparam int unsigned BUILD_ALLOC_IDS_LSB = 16;
  localparam int unsigned BUILD_PLOAM_RX_LSB = 22;
  localparam int unsigned BUILD_PLOAM_TX_LSB = 27;

  localparam int unsigned ONU_ID_VALID_BIT = 31;
  localparam int unsigned SNAPSHOT_TAKE_BIT = 0;
  localparam int unsigned FEC_PROFILES = 2 ** hbl_xgtc_pkg::BURST_PROFILE_BITS;
  localparam int unsigned SN_DELAY_BITS = hbl_xgtc_pkg::SN_DELAY_BITS;
  localparam int unsigned SN_PAIR_BANK_BIT = 16;
  localparam int unsigned SN_PAIR_BUSY_BIT = 31;
  localparam int unsigned IND_REGISTER_BITS = 8;
  localparam int unsigned PLOAM_POP_BIT = 0;
  localparam int unsigned PLOAM_SEND_BIT = 0;
  localparam int unsigned PLOAM_DEFAULT_BIT = 1;
  localparam int unsigned RX_ERRORED_BIT = 31;
  localparam int unsigned SFC_HI_BITS = hbl_pkg::SFC_BITS - DATA_BITS;

  localparam int unsigned ENTRY_VALID_BIT = 31;
  localparam int unsigned ALLOC_RANDOM_DELAY_BIT = 16;
  localparam int unsigned PORT_OMCI_BIT = 16;
  localparam int unsigned PORT_KEY_TYPE_LSB = 17;
  localparam int unsigned KEY_TYPE_BITS = $bits(hbl_xgtc_pkg::hbl_key_type_e);
  localparam int unsigned KEY_COMMIT_SLOT_LSB = 0;
  localparam int unsigned KEY_COMMIT_VALID_BIT = 31;

  // interrupt events

  localparam int unsigned IRQ_HLEND_FAIL = 0;
  localparam int unsigned IRQ_PLOAM_RECEIVED = 1;
  localparam int unsigned IRQ_PLOAM_ERRORED = 2;
  localparam int unsigned IRQ_PLOAM_RX_OVERFLOW = 3;
  localparam int unsigned IRQ_ALLOC_FAIL = 4;
  localparam int unsigned IRQ_CHAIN_ORPHAN = 5;
  localparam int unsigned IRQ_FWI = 6;
  localparam int unsigned IRQ_BURST_DROPPED = 7;
  localparam int unsigned IRQ_ALLOCS_DROPPED = 8;
  localparam int unsigned IRQ_XGEM_LOSS = 9;
  localparam int unsigned IRQ_XGEM_ERRORED = 10;
  localparam int unsigned IRQ_PLOAM_TX_REFUSED = 11;
  localparam int unsigned IRQ_GRANT_REJECTED = 12;
  localparam int unsigned IRQ_BURST_UNDERRUN = 13;
  localparam int unsigned IRQ_BURST_ABANDONED = 14;
  localparam int unsigned IRQ_LENGTH_MISMATCH = 15;
  localparam int unsigned IRQ_BUDGET_CUT = 16;
  localparam int unsigned IRQ_SN_PAIR_USED = 17;
  localparam int unsigned IRQ_XGEM_KEY_DROP = 18;
  localparam int unsigned IRQ_BITS = 19;

  typedef logic [IRQ_BITS-1:0] irq_t;

  // the byte lanes of an address are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic word_t word_of(addr_t addr);
    return addr[ADDR_BITS-1:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic addr_t addr_of(word_t word);
    return {word, 2'b00};
  endfunction

  // a window of registers from base; no window reaches past the map
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic in_window(word_t word, addr_t base, int unsigned words);
    return word >= word_of(base) && word < word_of(base) + WORD_BITS'(words);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // the table windows hold exactly the entries of a build
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_line_register(hbl_pkg::hbl_cfg_t cfg, word_t word);
    logic fixed;
    fixed =
        addr_of(word) inside {REG_ONU_ID, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_SNAPSHOT,
                              REG_FEC_CTRL, REG_SN_DELAY, REG_SN_PAIR, REG_IND, REG_PLOAM_RX_STATUS,
                              REG_PLOAM_RX_POP, REG_PLOAM_TX_CTRL, REG_PLOAM_TX_STATUS};
    return fixed || in_window(
        word, REG_KEY_DATA, KEY_WINDOW_WORDS
    ) || in_window(
        word, REG_PLOAM_RX_DATA, RX_WINDOW_WORDS
    ) || in_window(
        word, REG_PLOAM_TX_DATA, MESSAGE_WORDS
    ) || in_window(
        word, REG_PLOAM_DEFAULT, MESSAGE_WORDS
    ) || in_window(
        word, REG_COUNTER_BASE, COUNTERS
    ) || in_window(
        word, REG_TCONT_LOST_BASE, cfg.alloc_ids
    ) || in_window(
        word, REG_ALLOC_BASE, cfg.alloc_ids
    ) || in_window(
        word, REG_TCONT_LOST_BYTES_BASE, cfg.alloc_ids
    ) || in_window(
        word, REG_DECRYPT_BASE, DECRYPT_COUNTERS
    ) || in_window(
        word, REG_PORT_BASE, cfg.xgem_ports
    );
  endfunction

  // only the framing sublayer's fields of the configuration are shown
  function automatic data_t build_value(hbl_pkg::hbl_cfg_t cfg);
    data_t value;
    value = '0;
    value[BUILD_XGEM_PORTS_LSB+:8] = 8'(cfg.xgem_ports);
    value[BUILD_MAX_ALLOCS_LSB+:8] = 8'(cfg.max_allocs);
    value[BUILD_ALLOC_IDS_LSB+:6] = 6'(cfg.alloc_ids);
    value[BUILD_PLOAM_RX_LSB+:5] = 5'(cfg.ploam_rx_depth);
    value[BUILD_PLOAM_TX_LSB+:4] = 4'(cfg.ploam_tx_depth);
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // every access takes the four cycles of a PLOAM receive read, and only the
  // PHY, which drives the transmitter, watches the line clock
  function automatic hbl_regs_pkg::hbl_regs_cdc_cfg_t cdc_cfg(hbl_pkg::hbl_cfg_t cfg);
    hbl_regs_pkg::hbl_regs_cdc_cfg_t value;
    value.id              = ID_VALUE;
    value.build           = build_value(cfg);
    value.response_cycles = 4;
    value.clock_watch     = 1'b0;
    for (int unsigned word = 0; word < hbl_regs_pkg::WORDS; word++) begin
      value.line_words[word] = is_line_register(cfg, word_t'(word));
    end
    return value;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
