module tb_xgtc_regs #(
    parameter int unsigned BUILD = hbl_pkg::HBL_BUILD_XGSPON_W64
);

  import hbl_xgtc_regs_pkg::addr_t;
  import hbl_xgtc_regs_pkg::data_t;

  localparam hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::build_cfg(BUILD);
  localparam int ALLOCS = Cfg.alloc_ids;
  localparam int PORTS = Cfg.xgem_ports;
  localparam int RX_DEPTH = Cfg.ploam_rx_depth;
  localparam int TX_DEPTH = Cfg.ploam_tx_depth;
  localparam int MESSAGE_WORDS = 12;
  localparam int MESSAGE_BITS = 384;
  localparam int COUNTERS = 31;
  // the T-CONT counters follow the counter table in the event fields, the
  // lost-byte counters follow them, and the decryption counters come last
  localparam int BYTE_COUNTERS = COUNTERS + ALLOCS;
  localparam int DECRYPT_FIRST = COUNTERS + 2 * ALLOCS;
  localparam int KEY_SLOTS = 4;
  localparam int DROP_CAUSES = 3;
  localparam int DECRYPT_COUNTERS = KEY_SLOTS + DROP_CAUSES;
  localparam int COUNTED = DECRYPT_FIRST + DECRYPT_COUNTERS;
  localparam int TCONT_CODES = 32;
  localparam int LOST_BYTES_BITS = 18;
  localparam int IRQ_BITS = 19;

  localparam int PCLK_HALF = 5000;
  localparam int PCLK_PERIOD = 2 * PCLK_HALF;
  localparam int LINE_HALF = (Cfg.width == 32) ? 1608 : 3215;
  localparam int TIMEOUT_CYCLES = 64;
  localparam int QUIET_CYCLES = 8;
  localparam longint WATCHDOG_CYCLES = 2_000_000;

  // register map, typed in from the specification

  localparam addr_t ID = 12'h000;
  localparam addr_t BUILD_REG = 12'h004;
  localparam addr_t CDC_STATUS = 12'h008;
  localparam addr_t ONU_ID = 12'h100;
  localparam addr_t IRQ_STATUS = 12'h104;
  localparam addr_t IRQ_ENABLE = 12'h108;
  localparam addr_t SNAPSHOT = 12'h10C;
  localparam addr_t FEC_CTRL = 12'h110;
  localparam addr_t SN_DELAY = 12'h114;
  localparam addr_t SN_PAIR = 12'h118;
  localparam addr_t IND = 12'h11C;
  localparam addr_t KEY_DATA = 12'h120;
  localparam addr_t KEY_COMMIT = 12'h130;
  localparam addr_t KEY_STATUS = 12'h134;
  localparam addr_t PLOAM_RX_STATUS = 12'h140;
  localparam addr_t PLOAM_RX_POP = 12'h144;
  localparam addr_t PLOAM_TX_CTRL = 12'h148;
  localparam addr_t PLOAM_TX_STATUS = 12'h14C;
  localparam addr_t PLOAM_RX_DATA = 12'h180;
  localparam addr_t PLOAM_TX_DATA = 12'h200;
  localparam addr_t PLOAM_DEFAULT = 12'h240;
  localparam addr_t COUNTER_BASE = 12'h300;
  localparam addr_t TCONT_LOST_BASE = 12'h380;
  localparam addr_t ALLOC_BASE = 12'h400;
  localparam addr_t LOST_BYTES_BASE = 12'h480;
  localparam addr_t DECRYPT_BASE = 12'h500;
  localparam addr_t PORT_BASE = 12'h800;

  localparam data_t ID_EXPECTED = 32'h4858_0121;
  localparam data_t BUILD_EXPECTED = (32'(Cfg.ploam_tx_depth) << 27)
      | (32'(Cfg.ploam_rx_depth) << 22) | (32'(Cfg.alloc_ids) << 16) | (32'(Cfg.max_allocs) << 8)
      | 32'(Cfg.xgem_ports);
  localparam data_t ONU_ID_MASK = 32'h8000_03FF;
  localparam data_t ALLOC_MASK = 32'h8001_3FFF;
  localparam data_t PORT_MASK = 32'h8007_FFFF;
  localparam int KEY_DATA_WORDS = 4;

  // interrupt bits
  localparam int HLEND_FAIL = 0;
  localparam int PLOAM_RECEIVED = 1;
  localparam int PLOAM_ERRORED = 2;
  localparam int PLOAM_RX_OVERFLOW = 3;
  localparam int ALLOC_FAIL = 4;
  localparam int CHAIN_ORPHAN = 5;
  localparam int FWI = 6;
  localparam int BURST_DROPPED = 7;
  localparam int ALLOCS_DROPPED = 8;
  localparam int XGEM_LOSS = 9;
  localparam int XGEM_ERRORED = 10;
  localparam int PLOAM_TX_REFUSED = 11;
  localparam int GRANT_REJECTED = 12;
  localparam int BURST_UNDERRUN = 13;
  localparam int BURST_ABANDONED = 14;
  localparam int LENGTH_MISMATCH = 15;
  localparam int BUDGET_CUT = 16;
  localparam int SN_PAIR_USED = 17;
  localparam int XGEM_KEY_DROP = 18;
  localparam data_t IRQ_ALL = 32'h0007_FFFF;

  // clocks and resets

  // every delay in this testbench is positive
  /* verilator lint_off ZERODLY */

  logic pclk;
  logic clk_line;
  bit   line_stopped;
  logic presetn;
  logic line_reset_n;
  logic rst_line_n;

  initial begin
    pclk = 1'b0;
    forever #(PCLK_HALF) pclk = ~pclk;
  end

  initial begin
    clk_line = 1'b0;
    forever begin
      #(LINE_HALF);
      if (!line_stopped) clk_line = ~clk_line;
    end
  end

  // the line reset reaches the block through the synchronizer of the top
  hbl_reset_sync u_line_reset_sync (
      .clk       (clk_line),
      .rst_n     (line_reset_n),
      .rst_sync_n(rst_line_n)
  );

  // device under test

  logic                                       [               11:0] paddr;
  logic                                                             psel;
  logic                                                             penable;
  logic                                                             pwrite;
  logic                                       [               31:0] pwdata;
  logic                                       [                3:0] pstrb;
  logic                                       [               31:0] prdata;
  logic                                                             pready;
  logic                                                             pslverr;
  logic                                                             irq;
  logic                                       [                9:0] onu_id;
  logic                                                             onu_id_valid;
  hbl_xgtc_pkg::hbl_alloc_entry_t             [         ALLOCS-1:0] alloc_table;
  hbl_xgtc_pkg::hbl_port_entry_t              [          PORTS-1:0] port_table;
  logic                                                             ploam_rd_en;
  logic                                       [                3:0] ploam_rd_word;
  logic                                                             ploam_rd_valid;
  logic                                       [               31:0] ploam_rd_data;
  logic                                                             ploam_pop;
  logic                                       [                4:0] ploam_count;
  hbl_xgtc_pkg::hbl_parse_event_t                                   parse_events;
  hbl_xgtc_pkg::hbl_bwmap_event_t                                   bwmap_events;
  hbl_xgtc_pkg::hbl_ploam_rx_event_t                                ploam_rx_events;
  hbl_xgtc_pkg::hbl_xgem_rx_event_t                                 xgem_rx_events;
  hbl_xgtc_us_framer_pkg::hbl_xgtc_us_event_t                       us_events;
  logic                                       [         ALLOCS-1:0] lost_tconts;
  logic                                                             lost_bytes_valid;
  logic                                       [                4:0] lost_bytes_tcont;
  logic                                       [LOST_BYTES_BITS-1:0] lost_bytes;
  logic                                       [                3:0] fec_on;
  logic                                       [                8:0] ind;
  logic                                       [   MESSAGE_BITS-1:0] ploam_tx_message;
  logic                                                             ploam_tx_push;
  logic                                       [                3:0] ploam_tx_count;
  logic                                       [               15:0] sn_delay;
  logic                                                             pair_commit;
  logic                                                             commit_refused;
  logic                                                             pair_busy;
  logic                                                             pair_bank;
  logic                                       [               15:0] pair_delay;
  logic                                       [   MESSAGE_BITS-1:0] ploam_default;
  hbl_xgtc_pkg::hbl_key_slot_t                [      KEY_SLOTS-1:0] key_slots;
  hbl_xgtc_pkg::hbl_xgem_decrypt_event_t                            decrypt_events;

  hbl_xgtc_regs #(
      .Cfg(Cfg)
  ) dut (
      .pclk            (pclk),
      .presetn         (presetn),
      .paddr           (paddr),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (3'b000),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq),
      .clk_line        (clk_line),
      .rst_line_n      (rst_line_n),
      .onu_id          (onu_id),
      .onu_id_valid    (onu_id_valid),
      .alloc_table     (alloc_table),
      .port_table      (port_table),
      .key_slots       (key_slots),
      .ploam_rd_en     (ploam_rd_en),
      .ploam_rd_word   (ploam_rd_word),
      .ploam_rd_valid  (ploam_rd_valid),
      .ploam_rd_data   (ploam_rd_data),
      .ploam_pop       (ploam_pop),
      .ploam_count     (ploam_count),
      .parse_events    (parse_events),
      .bwmap_events    (bwmap_events),
      .ploam_rx_events (ploam_rx_events),
      .xgem_rx_events  (xgem_rx_events),
      .decrypt_events  (decrypt_events),
      .us_events       (us_events),
      .lost_tconts     (lost_tconts),
      .lost_bytes_valid(lost_bytes_valid),
      .lost_bytes_tcont(lost_bytes_tcont),
      .lost_bytes      (lost_bytes),
      .fec_on          (fec_on),
      .ind             (ind),
      .ploam_tx_message(ploam_tx_message),
      .ploam_tx_push   (ploam_tx_push),
      .ploam_tx_count  (ploam_tx_count),
      .sn_delay        (sn_delay),
      .pair_commit     (pair_commit),
      .commit_refused  (commit_refused),
      .pair_busy       (pair_busy),
      .pair_bank       (pair_bank),
      .pair_delay      (pair_delay),
      .ploam_default   (ploam_default)
  );

  // failure reporting and watchdog

  function automatic void fail(string message);
    $display("%0t FAIL %s", $time, message);
    $fatal(1, "tb_xgtc_regs failed");
  endfunction

  longint pclk_cycles;

  initial begin
    pclk_cycles = 0;
    forever begin
      @(posedge pclk);
      pclk_cycles++;
      if (pclk_cycles > WATCHDOG_CYCLES) fail("watchdog expired");
    end
  end

  function automatic data_t random_word();
    return $urandom();
  endfunction

  // register model

  data_t m_onu_id;
  data_t m_fec;
  data_t m_sn_delay;
  bit    m_bank;
  data_t m_pair_delay;
  data_t m_ind;
  data_t m_irq_enable;
  data_t m_staged[MESSAGE_WORDS];
  data_t m_default[MESSAGE_WORDS];
  data_t m_alloc[ALLOCS];
  data_t m_port[PORTS];
  data_t m_key_data[KEY_DATA_WORDS];
  bit m_slot_valid[KEY_SLOTS];
  logic [127:0] m_slot_key[KEY_SLOTS];

  function automatic void model_line_reset();
    m_onu_id     = '0;
    m_fec        = '0;
    m_sn_delay   = '0;
    m_bank       = 1'b0;
    m_pair_delay = '0;
    m_ind        = '0;
    m_irq_enable = '0;
    foreach (m_staged[i]) m_staged[i] = '0;
    foreach (m_default[i]) m_default[i] = '0;
    foreach (m_alloc[i]) m_alloc[i] = '0;
    foreach (m_port[i]) m_port[i] = '0;
    foreach (m_key_data[i]) m_key_data[i] = '0;
    foreach (m_slot_valid[i]) m_slot_valid[i] = 1'b0;
    foreach (m_slot_key[i]) m_slot_key[i] = '0;
  endfunction

  function automatic bit in_range(addr_t addr, addr_t base, int words);
    return addr >= base && addr < base + addr_t'(4 * words);
  endfunction

  function automatic addr_t counter_addr(int k);
    if (k < COUNTERS) return COUNTER_BASE + addr_t'(4 * k);
    if (k < BYTE_COUNTERS) return TCONT_LOST_BASE + addr_t'(4 * (k - COUNTERS));
    if (k < DECRYPT_FIRST) return LOST_BYTES_BASE + addr_t'(4 * (k - BYTE_COUNTERS));
    return DECRYPT_BASE + addr_t'(4 * (k - DECRYPT_FIRST));
  endfunction

  function automatic int index_of(addr_t addr, addr_t base);
    return (int'(addr) - int'(base)) / 4;
  endfunction

  // the configuration registers whose value the model knows exactly
  function automatic bit is_model_register(addr_t addr);
    return addr inside {ONU_ID, IRQ_ENABLE, FEC_CTRL, SN_DELAY, SN_PAIR, IND} || in_range(
        addr, PLOAM_TX_DATA, MESSAGE_WORDS) || in_range(addr, PLOAM_DEFAULT, MESSAGE_WORDS) ||
        in_range(addr, ALLOC_BASE, ALLOCS) || in_range(addr, PORT_BASE, PORTS);
  endfunction

  // key word k holds key bytes 4k to 4k + 3, byte 0 being bits 127:120
  function automatic logic [127:0] staged_key();
    return {m_key_data[0], m_key_data[1], m_key_data[2], m_key_data[3]};
  endfunction

  function automatic void model_write(addr_t addr, data_t data);
    case (addr)
      KEY_COMMIT: begin
        m_slot_valid[data[1:0]] = data[31];
        m_slot_key[data[1:0]]   = data[31] ? staged_key() : '0;
        foreach (m_key_data[i]) m_key_data[i] = '0;
      end
      ONU_ID: m_onu_id = data & ONU_ID_MASK;
      IRQ_ENABLE: m_irq_enable = data & IRQ_ALL;
      FEC_CTRL: m_fec = data & 32'h0000_000F;
      SN_DELAY: m_sn_delay = data & 32'h0000_FFFF;
      IND: m_ind = data & 32'h0000_00FF;
      // a commit fills the bank not in force and puts it in force, unless
      // that bank is still referenced
      PLOAM_TX_CTRL:
      if (data[1] && !pair_busy) begin
        m_default    = m_staged;
        m_pair_delay = m_sn_delay;
        m_bank       = !m_bank;
      end
      default: begin
        if (in_range(addr, PLOAM_TX_DATA, MESSAGE_WORDS))
          m_staged[index_of(addr, PLOAM_TX_DATA)] = data;
        if (in_range(addr, ALLOC_BASE, ALLOCS))
          m_alloc[index_of(addr, ALLOC_BASE)] = data & ALLOC_MASK;
        if (in_range(addr, PORT_BASE, PORTS)) m_port[index_of(addr, PORT_BASE)] = data & PORT_MASK;
        if (in_range(addr, KEY_DATA, KEY_DATA_WORDS)) m_key_data[index_of(addr, KEY_DATA)] = data;
      end
    endcase
  endfunction

  function automatic data_t model_read(addr_t addr);
    data_t value;
    value = '0;
    case (addr)
      ONU_ID: value = m_onu_id;
      IRQ_ENABLE: value = m_irq_enable;
      FEC_CTRL: value = m_fec;
      SN_DELAY: value = m_sn_delay;
      SN_PAIR: value = {pair_busy, 14'd0, m_bank, m_pair_delay[15:0]};
      IND: value = m_ind;
      KEY_STATUS: for (int s = 0; s < KEY_SLOTS; s++) value[s] = m_slot_valid[s];
      default: begin
        if (in_range(addr, PLOAM_TX_DATA, MESSAGE_WORDS))
          value = m_staged[index_of(addr, PLOAM_TX_DATA)];
        if (in_range(addr, PLOAM_DEFAULT, MESSAGE_WORDS))
          value = m_default[index_of(addr, PLOAM_DEFAULT)];
        if (in_range(addr, ALLOC_BASE, ALLOCS)) value = m_alloc[index_of(addr, ALLOC_BASE)];
        if (in_range(addr, PORT_BASE, PORTS)) value = m_port[index_of(addr, PORT_BASE)];
      end
    endcase
    return value;
  endfunction

  function automatic logic [MESSAGE_BITS-1:0] message_of(data_t words[MESSAGE_WORDS]);
    logic [MESSAGE_BITS-1:0] message;
    for (int k = 0; k < MESSAGE_WORDS; k++) message[MESSAGE_BITS-1-32*k-:32] = words[k];
    return message;
  endfunction

  // the outputs follow the registers
  task automatic check_outputs();
    if (onu_id != m_onu_id[9:0] || onu_id_valid != m_onu_id[31]) fail("onu_id output");
    if (fec_on != m_fec[3:0]) fail("fec_on output");
    if (sn_delay != m_sn_delay[15:0]) fail("sn_delay output");
    if (ind != {1'b0, m_ind[7:0]}) fail("ind output");
    if (ploam_tx_message != message_of(m_staged)) fail("ploam_tx_message output");
    if (pair_bank != m_bank || pair_delay != m_pair_delay[15:0]) fail("pair in force");
    if (ploam_default != message_of(m_default)) fail("default message in force");
    for (int a = 0; a < ALLOCS; a++) begin
      if (alloc_table[a].valid != m_alloc[a][31] || alloc_table[a].alloc_id != m_alloc[a][13:0]
          || alloc_table[a].random_delay != m_alloc[a][16])
        fail($sformatf("alloc_table[%0d]", a));
    end
    for (int p = 0; p < PORTS; p++) begin
      if (port_table[p].valid != m_port[p][31] || port_table[p].port_id != m_port[p][15:0]
          || port_table[p].omci != m_port[p][16] || port_table[p].key_type != m_port[p][18:17])
        fail($sformatf("port_table[%0d]", p));
    end
    for (int s = 0; s < KEY_SLOTS; s++) begin
      if (key_slots[s].valid != m_slot_valid[s] || key_slots[s].key != m_slot_key[s])
        fail($sformatf(
             "key_slots[%0d] valid %0d key 0x%032h, expected %0d 0x%032h",
             s,
             key_slots[s].valid,
             key_slots[s].key,
             m_slot_valid[s],
             m_slot_key[s]
             ));
    end
  endtask

  // PLOAM receive FIFO, answering two cycles after each read

  typedef struct {
    bit                      errored;
    logic [50:0]             sfc;
    logic [MESSAGE_BITS-1:0] message;
  } ploam_t;

  ploam_t       rx_fifo   [$];
  int           pops_seen;
  logic   [1:0] rd_pipe;
  logic   [3:0] rd_word_q;

  function automatic data_t rx_word(ploam_t entry, int word);
    data_t value;
    if (word < MESSAGE_WORDS) value = entry.message[MESSAGE_BITS-1-32*word-:32];
    else if (word == MESSAGE_WORDS) value = {entry.errored, 12'd0, entry.sfc[50:32]};
    else value = entry.sfc[31:0];
    return value;
  endfunction

  // the head is undefined when the FIFO is empty, and the data between
  // answers is too, so both are given as garbage
  always @(posedge clk_line or negedge rst_line_n) begin
    if (!rst_line_n) begin
      rd_pipe <= '0;
      rx_fifo.delete();
      ploam_count <= '0;
    end else begin
      rd_pipe   <= {rd_pipe[0], ploam_rd_en};
      rd_word_q <= ploam_rd_word;
      if (rd_pipe[0] && rx_fifo.size() > 0) ploam_rd_data <= rx_word(rx_fifo[0], int'(rd_word_q));
      else ploam_rd_data <= random_word();
      if (ploam_pop) begin
        pops_seen++;
        if (rx_fifo.size() > 0) void'(rx_fifo.pop_front());
        ploam_count <= 5'(rx_fifo.size());
      end
    end
  end

  assign ploam_rd_valid = rd_pipe[1];

  task automatic push_rx(ploam_t entry);
    @(posedge clk_line);
    #1;
    rx_fifo.push_back(entry);
    ploam_count = 5'(rx_fifo.size());
  endtask

  function automatic ploam_t random_ploam();
    ploam_t entry;
    entry.errored = 1'($urandom_range(0, 1));
    entry.sfc     = 51'({$urandom(), $urandom()});
    for (int k = 0; k < MESSAGE_WORDS; k++) entry.message[32*k+:32] = $urandom();
    return entry;
  endfunction

  // PLOAM transmit FIFO fill and pushes

  int                      pushes_seen;
  logic [MESSAGE_BITS-1:0] pushed;

  always @(posedge clk_line) begin
    if (rst_line_n && ploam_tx_push) begin
      pushes_seen++;
      pushed = ploam_tx_message;
    end
  end

  // the PLOAM transmitter's two banks: a commit copies the staged message
  // and delay into the bank not in force and flips the bank, or is refused
  // while busy; a line reset clears both, an APB reset neither

  logic [MESSAGE_BITS-1:0] bank_message [2];
  logic [            15:0] bank_delay   [2];
  int                      commits_seen;

  always @(posedge clk_line or negedge rst_line_n) begin
    if (!rst_line_n) begin
      bank_message[0] <= '0;
      bank_message[1] <= '0;
      bank_delay[0]   <= '0;
      bank_delay[1]   <= '0;
      pair_bank       <= 1'b0;
      commit_refused  <= 1'b0;
    end else begin
      commit_refused <= pair_commit && pair_busy;
      if (pair_commit) commits_seen++;
      if (pair_commit && !pair_busy) begin
        bank_message[!pair_bank] <= ploam_tx_message;
        bank_delay[!pair_bank]   <= sn_delay;
        pair_bank                <= !pair_bank;
      end
    end
  end

  assign pair_delay    = bank_delay[pair_bank];
  assign ploam_default = bank_message[pair_bank];

  // events and their expected counts

  localparam int EVENT_FIELDS = BYTE_COUNTERS;

  bit                                 events_on;
  int unsigned                        event_percent;
  longint                             expected_counts[COUNTED];
  logic        [    EVENT_FIELDS-1:0] forced_events;
  logic        [DECRYPT_COUNTERS-1:0] forced_decrypt;

  // event field k feeds counter k, in the order of the counter table
  task automatic drive_event_fields(logic [EVENT_FIELDS-1:0] fields);
    parse_events <= '{frame_ok: fields[0], hlend_corrected: fields[1], hlend_fail: fields[2]};
    bwmap_events <= '{
        alloc_corrected: fields[3],
        alloc_fail: fields[4],
        alloc_matched: fields[5],
        chain_orphan: fields[6],
        fwi: fields[7],
        burst_dropped: fields[8],
        allocs_dropped: fields[9],
        sn_pair_used: fields[30]
    };
    ploam_rx_events <= '{received: fields[10], errored: fields[11], dropped_full: fields[12]};
    xgem_rx_events <= '{
        frame_delivered: fields[13],
        frame_errored: fields[14],
        frame_idle: fields[15],
        frame_other_port: fields[16],
        hdr_corrected: fields[17],
        loss_hec: fields[18],
        loss_errored: fields[19],
        loss_pli: fields[20]
    };
    us_events <= '{
        list_dropped: fields[21],
        packet_built: fields[22],
        burst_sent: fields[23],
        burst_underrun: fields[24],
        burst_abandoned: fields[25],
        length_mismatch: fields[26],
        budget_cut: fields[27],
        ploam_sent: fields[28],
        ploam_default_sent: fields[29]
    };
    lost_tconts <= fields[EVENT_FIELDS-1:COUNTERS];
  endtask

  // decryption field k feeds decryption counter k: the frames decrypted with
  // each slot, then the three drop causes
  task automatic drive_decrypt_fields(logic [DECRYPT_COUNTERS-1:0] fields);
    decrypt_events <= '{
        frame_decrypted: fields[KEY_SLOTS-1:0],
        drop_key_reserved: fields[KEY_SLOTS],
        drop_key_invalid: fields[KEY_SLOTS+1],
        drop_key_type: fields[KEY_SLOTS+2]
    };
  endtask

  // lost bytes of one allocation a cycle, for any T-CONT code, with random
  // values while not valid
  task automatic drive_lost_bytes();
    int tcont;
    logic [LOST_BYTES_BITS-1:0] amount;
    logic valid;
    tcont  = $urandom_range(0, TCONT_CODES - 1);
    amount = LOST_BYTES_BITS'($urandom());
    valid  = events_on && $urandom_range(0, 99) < event_percent;
    if (valid && tcont < ALLOCS) expected_counts[BYTE_COUNTERS+tcont] += longint'(amount);
    lost_bytes_valid <= valid;
    lost_bytes_tcont <= 5'(tcont);
    lost_bytes       <= amount;
  endtask

  always @(posedge clk_line or negedge rst_line_n) begin
    if (!rst_line_n) begin
      drive_event_fields('0);
      drive_decrypt_fields('0);
      lost_bytes_valid <= 1'b0;
      lost_bytes_tcont <= '0;
      lost_bytes       <= '0;
      foreach (expected_counts[i]) expected_counts[i] = 0;
    end else begin
      logic [EVENT_FIELDS-1:0] fields;
      logic [DECRYPT_COUNTERS-1:0] decrypt_fields;
      drive_lost_bytes();
      fields = forced_events;
      if (events_on) begin
        for (int k = 0; k < EVENT_FIELDS; k++) begin
          if ($urandom_range(0, 99) < event_percent) fields[k] = 1'b1;
        end
      end
      for (int k = 0; k < EVENT_FIELDS; k++) if (fields[k]) expected_counts[k]++;
      drive_event_fields(fields);

      // at most one frame leaves the decryption stage in a cycle, decrypted
      // or dropped, but the two groups are drawn apart to reach both adders
      decrypt_fields = forced_decrypt;
      if (events_on) begin
        if ($urandom_range(0, 99) < event_percent)
          decrypt_fields[$urandom_range(0, KEY_SLOTS-1)] = 1'b1;
        if ($urandom_range(0, 99) < event_percent)
          decrypt_fields[KEY_SLOTS+$urandom_range(0, DROP_CAUSES-1)] = 1'b1;
      end
      for (int k = 0; k < DECRYPT_COUNTERS; k++)
      if (decrypt_fields[k]) expected_counts[DECRYPT_FIRST+k]++;
      drive_decrypt_fields(decrypt_fields);
    end
  end

  // interrupt bits of each event field, from the event table
  function automatic logic [IRQ_BITS-1:0] irq_of_field(int field);
    logic [IRQ_BITS-1:0] bits;
    bits = '0;
    case (field)
      2: bits[HLEND_FAIL] = 1'b1;
      4: bits[ALLOC_FAIL] = 1'b1;
      6: bits[CHAIN_ORPHAN] = 1'b1;
      7: bits[FWI] = 1'b1;
      8: bits[BURST_DROPPED] = 1'b1;
      9: bits[ALLOCS_DROPPED] = 1'b1;
      10: bits[PLOAM_RECEIVED] = 1'b1;
      11: bits[PLOAM_ERRORED] = 1'b1;
      12: bits[PLOAM_RX_OVERFLOW] = 1'b1;
      14: bits[XGEM_ERRORED] = 1'b1;
      18, 19, 20: bits[XGEM_LOSS] = 1'b1;
      21: bits[GRANT_REJECTED] = 1'b1;
      24: bits[BURST_UNDERRUN] = 1'b1;
      25: bits[BURST_ABANDONED] = 1'b1;
      26: bits[LENGTH_MISMATCH] = 1'b1;
      27: bits[BUDGET_CUT] = 1'b1;
      30: bits[SN_PAIR_USED] = 1'b1;
      default: bits = '0;
    endcase
    return bits;
  endfunction

  // APB master

  `include "dv/common/apb_master.svh"

  // an access that must complete normally, with the model kept up to date
  task automatic write_ok(addr_t addr, data_t data);
    apb_write(addr, data);
    model_write(addr, data);
  endtask

  task automatic read_ok(addr_t addr, output data_t data);
    apb_read(addr, data);
  endtask

  task automatic read_check(addr_t addr, data_t expected);
    data_t data;
    read_ok(addr, data);
    if (data != expected)
      fail($sformatf("0x%03h read 0x%08h, expected 0x%08h", addr, data, expected));
  endtask

  task automatic refused(bit write, addr_t addr, logic [3:0] strb = 4'hF);
    apb_refused(write, addr, random_word(), strb);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge pclk);
  endtask

  task automatic line_idle(int cycles);
    repeat (cycles) @(posedge clk_line);
  endtask

  // a random address among the model's registers
  function automatic addr_t random_model_address();
    addr_t addr;
    case ($urandom_range(
        0, 5
    ))
      0: addr = ONU_ID;
      1: addr = ($urandom_range(0, 1) == 1) ? SN_DELAY : SN_PAIR;
      2: addr = PLOAM_TX_DATA + addr_t'(4 * $urandom_range(0, MESSAGE_WORDS - 1));
      3: addr = ALLOC_BASE + addr_t'(4 * $urandom_range(0, ALLOCS - 1));
      4: addr = PORT_BASE + addr_t'(4 * $urandom_range(0, PORTS - 1));
      default: addr = FEC_CTRL + addr_t'(4 * $urandom_range(0, 3));
    endcase
    return addr;
  endfunction

  // phases

  task automatic check_reset_values();
    read_check(ID, ID_EXPECTED);
    read_check(BUILD_REG, BUILD_EXPECTED);
    read_check(CDC_STATUS, '0);
    read_check(ONU_ID, '0);
    read_check(IRQ_STATUS, '0);
    read_check(IRQ_ENABLE, '0);
    read_check(SNAPSHOT, '0);
    read_check(FEC_CTRL, '0);
    read_check(SN_DELAY, '0);
    read_check(SN_PAIR, '0);
    read_check(IND, '0);
    read_check(PLOAM_RX_STATUS, '0);
    read_check(PLOAM_RX_POP, '0);
    read_check(PLOAM_TX_CTRL, '0);
    read_check(PLOAM_TX_STATUS, '0);
    for (int k = 0; k < KEY_DATA_WORDS; k++) read_check(KEY_DATA + addr_t'(4 * k), '0);
    read_check(KEY_COMMIT, '0);
    read_check(KEY_STATUS, '0);
    for (int k = 0; k < 14; k++) read_check(PLOAM_RX_DATA + addr_t'(4 * k), '0);
    for (int k = 0; k < MESSAGE_WORDS; k++) begin
      read_check(PLOAM_TX_DATA + addr_t'(4 * k), '0);
      read_check(PLOAM_DEFAULT + addr_t'(4 * k), '0);
    end
    for (int k = 0; k < COUNTED; k++) read_check(counter_addr(k), '0);
    for (int a = 0; a < ALLOCS; a++) read_check(ALLOC_BASE + addr_t'(4 * a), '0);
    for (int p = 0; p < PORTS; p++) read_check(PORT_BASE + addr_t'(4 * p), '0);
    if (irq) fail("irq after reset");
    check_outputs();
  endtask

  task automatic decode_phase();
    addr_t holes[$];
    holes = '{
        12'h00C,
        12'h0FC,
        12'h138,
        12'h13C,
        12'h150,
        12'h17C,
        12'h1B8,
        12'h1FC,
        12'h230,
        12'h270,
        12'h2FC,
        12'h37C,
        12'h7FC,
        12'hFFC
    };
    if (ALLOCS < 32) holes.push_back(TCONT_LOST_BASE + addr_t'(4 * ALLOCS));
    if (ALLOCS < 32) holes.push_back(LOST_BYTES_BASE + addr_t'(4 * ALLOCS));
    if (ALLOCS < 32) holes.push_back(LOST_BYTES_BASE + 12'h07C);
    holes.push_back(DECRYPT_BASE + addr_t'(4 * DECRYPT_COUNTERS));
    holes.push_back(DECRYPT_BASE + 12'h07C);
    holes.push_back(DECRYPT_BASE + 12'h0FC);
    holes.push_back(ALLOC_BASE + addr_t'(4 * ALLOCS));
    holes.push_back(PORT_BASE + addr_t'(4 * PORTS));
    foreach (holes[i]) begin
      refused(1'b0, holes[i]);
      refused(1'b1, holes[i]);
    end

    // a write with a strobe clear changes nothing
    refused(1'b1, ONU_ID, 4'h7);
    refused(1'b1, PORT_BASE, 4'hE);
    refused(1'b1, ID, 4'h1);
    read_check(ONU_ID, m_onu_id);
    read_check(PORT_BASE, m_port[0]);

    // byte lanes of the address are ignored
    write_ok(ONU_ID, 32'h8000_0155);
    apb_transfer(1'b0, ONU_ID + 12'h3, '0);
    if (last_result != RESULT_OK || last_rdata != m_onu_id) fail("byte address not ignored");

    // writes to read-only registers are ignored, and write-only ones read 0
    apb_transfer(1'b1, ID, 32'hFFFF_FFFF);
    if (last_result != RESULT_OK) fail("write to ID refused");
    read_check(ID, ID_EXPECTED);
    apb_transfer(1'b1, PLOAM_RX_STATUS, 32'h1F);
    if (last_result != RESULT_OK) fail("write to PLOAM_RX_STATUS refused");
    apb_transfer(1'b1, COUNTER_BASE + 12'h10, 32'hFFFF_FFFF);
    if (last_result != RESULT_OK) fail("write to a counter refused");
    apb_transfer(1'b1, PLOAM_DEFAULT, 32'hFFFF_FFFF);
    if (last_result != RESULT_OK) fail("write to PLOAM_DEFAULT0 refused");
    read_check(PLOAM_DEFAULT, m_default[0]);
    read_check(COUNTER_BASE + 12'h10, '0);
    apb_transfer(1'b1, KEY_STATUS, 32'hFFFF_FFFF);
    if (last_result != RESULT_OK) fail("write to KEY_STATUS refused");
    read_check(KEY_STATUS, '0);
    apb_transfer(1'b1, DECRYPT_BASE + 12'h018, 32'hFFFF_FFFF);
    if (last_result != RESULT_OK) fail("write to a decryption counter refused");
    read_check(DECRYPT_BASE + 12'h018, '0);
    check_outputs();
  endtask

  task automatic fields_phase();

    // every bit written 1 and then 0, unused bits read 0
    for (int pass = 0; pass < 2; pass++) begin
      data_t value;
      value = pass == 0 ? 32'hFFFF_FFFF : 32'h0;
      write_ok(ONU_ID, value);
      write_ok(IRQ_ENABLE, value);
      write_ok(FEC_CTRL, value);
      write_ok(SN_DELAY, value);
      write_ok(SN_PAIR, value);
      write_ok(IND, value);
      read_check(ONU_ID, m_onu_id);
      read_check(IRQ_ENABLE, m_irq_enable);
      read_check(FEC_CTRL, m_fec);
      read_check(SN_DELAY, m_sn_delay);
      read_check(SN_PAIR, model_read(SN_PAIR));
      read_check(IND, m_ind);
      check_outputs();
    end
    write_ok(IRQ_ENABLE, '0);

    // the staged delay reaches the PLOAM transmitter without a commit
    write_ok(SN_DELAY, 32'hABCD_1234);
    read_check(SN_DELAY, 32'h0000_1234);
    check_outputs();

    // random values
    for (int i = 0; i < 200; i++) begin
      addr_t addr;
      addr = random_model_address();
      if ($urandom_range(0, 1) == 1) write_ok(addr, random_word());
      else read_check(addr, model_read(addr));
    end
    check_outputs();
  endtask

  // an entry is seen by the lookup either whole before a write or whole
  // after it, and the new entry is in place once the write has completed
  int    watch_alloc;
  int    watch_port;
  data_t watch_old;
  data_t watch_new;

  initial begin
    watch_alloc = -1;
    watch_port  = -1;
    forever begin
      @(posedge clk_line);
      if (watch_alloc >= 0) begin
        data_t seen;
        seen = {
          alloc_table[watch_alloc].valid,
          14'd0,
          alloc_table[watch_alloc].random_delay,
          2'd0,
          alloc_table[watch_alloc].alloc_id
        };
        if (seen != watch_old && seen != watch_new)
          fail($sformatf("alloc entry %0d seen as 0x%08h", watch_alloc, seen));
      end
      if (watch_port >= 0) begin
        data_t seen;
        seen = {
          port_table[watch_port].valid,
          12'd0,
          port_table[watch_port].key_type,
          port_table[watch_port].omci,
          port_table[watch_port].port_id
        };
        if (seen != watch_old && seen != watch_new)
          fail($sformatf("port entry %0d seen as 0x%08h", watch_port, seen));
      end
    end
  end

  task automatic table_phase();
    for (int a = 0; a < ALLOCS; a++) write_ok(ALLOC_BASE + addr_t'(4 * a), random_word());
    for (int p = 0; p < PORTS; p++) write_ok(PORT_BASE + addr_t'(4 * p), random_word());
    for (int a = 0; a < ALLOCS; a++) read_check(ALLOC_BASE + addr_t'(4 * a), m_alloc[a]);
    for (int p = 0; p < PORTS; p++) read_check(PORT_BASE + addr_t'(4 * p), m_port[p]);
    check_outputs();

    // every field of an entry changes in one write
    for (int i = 0; i < 100; i++) begin
      bit    alloc;
      int    index;
      addr_t addr;
      data_t value;
      alloc = 1'($urandom_range(0, 1));
      index = alloc ? $urandom_range(0, ALLOCS - 1) : $urandom_range(0, PORTS - 1);
      addr = alloc ? ALLOC_BASE + addr_t'(4 * index) : PORT_BASE + addr_t'(4 * index);
      value = ~model_read(addr) & (alloc ? ALLOC_MASK : PORT_MASK);
      watch_old = model_read(addr);
      watch_new = value;
      if (alloc) watch_alloc = index;
      else watch_port = index;
      write_ok(addr, value);
      check_outputs();
      line_idle(2);
      watch_alloc = -1;
      watch_port  = -1;
    end
  endtask

  // key slots

  // Changes are sampled at the falling edges and timed in line cycles from
  // the line side's take of the access, the same way for a key commit as for
  // an ONU_ID write.
  typedef hbl_xgtc_pkg::hbl_key_slot_t [KEY_SLOTS-1:0] slots_t;

  slots_t       slots_seen;
  logic   [9:0] onu_id_seen;
  int           since_take;
  int           slot_changes;
  int           slot_change_cycle;
  int           onu_id_change_cycle;
  int           write_cycle;

  initial begin
    slots_seen   = '0;
    onu_id_seen  = '0;
    since_take   = 0;
    slot_changes = 0;
    forever begin
      @(negedge clk_line);
      if (key_slots != slots_seen) begin
        slot_changes++;
        slot_change_cycle = since_take;
      end
      if (onu_id != onu_id_seen) onu_id_change_cycle = since_take;
      slots_seen  = key_slots;
      onu_id_seen = onu_id;
      since_take  = dut.u_line.u_port.take ? 0 : since_take + 1;
    end
  end

  function automatic data_t commit_word(int slot, bit valid);
    return (random_word() & 32'h7FFF_FFFC) | (data_t'(valid) << 31) | data_t'(slot);
  endfunction

  // a commit changes its slot whole at one edge, in the cycle an ordinary
  // register write lands, and leaves the other slots alone
  task automatic commit_key(int slot, bit valid);
    slots_t previous;
    int     changes_before;
    bit     moves;
    previous       = key_slots;
    changes_before = slot_changes;
    write_ok(KEY_COMMIT, commit_word(slot, valid));
    line_idle(2);
    moves = key_slots != previous;
    check_outputs();
    if (slot_changes != changes_before + int'(moves))
      fail($sformatf("commit to slot %0d seen in %0d steps", slot, slot_changes - changes_before));
    if (moves && slot_change_cycle != write_cycle)
      fail($sformatf(
           "commit to slot %0d landed %0d cycles after the take, a write %0d",
           slot,
           slot_change_cycle,
           write_cycle
           ));
    read_check(KEY_STATUS, model_read(KEY_STATUS));
  endtask

  task automatic stage_key(logic [127:0] key);
    for (int k = 0; k < KEY_DATA_WORDS; k++) write_ok(KEY_DATA + addr_t'(4 * k), key[127-32*k-:32]);
  endtask

  function automatic logic [127:0] random_key();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  task automatic fill_slots();
    for (int slot = 0; slot < KEY_SLOTS; slot++) begin
      stage_key(random_key());
      commit_key(slot, 1'b1);
    end
  endtask

  task automatic key_phase();
    int order[KEY_SLOTS];

    // the cycle in which an ONU_ID write lands, for reference
    write_ok(ONU_ID, m_onu_id ^ 32'h0000_0001);
    line_idle(2);
    write_cycle = onu_id_change_cycle;
    check_outputs();

    // every slot in turn; staging reaches no slot, and no key reads back
    foreach (order[i]) order[i] = i;
    order.shuffle();
    foreach (order[i]) begin
      stage_key(random_key());
      for (int k = 0; k < KEY_DATA_WORDS; k++) read_check(KEY_DATA + addr_t'(4 * k), '0);
      read_check(KEY_COMMIT, '0);
      check_outputs();
      commit_key(order[i], 1'b1);
      read_check(KEY_COMMIT, '0);
    end
    read_check(KEY_STATUS, 32'h0000_000F);

    // byte 0 of the key is the top byte of KEY_DATA0
    for (int k = 0; k < KEY_DATA_WORDS; k++)
      write_ok(KEY_DATA + addr_t'(4 * k), {8'(4 * k), 8'(4 * k + 1), 8'(4 * k + 2), 8'(4 * k + 3)});
    commit_key(1, 1'b1);
    if (key_slots[1].key != 128'h0001_0203_0405_0607_0809_0A0B_0C0D_0E0F) fail("key byte order");

    // a commit clears the staging, so a second one installs key 0
    commit_key(2, 1'b1);
    if (key_slots[2] != {1'b1, 128'h0}) fail("staging kept after a commit");

    // a word written alone, and the last write of a word
    write_ok(KEY_DATA + 12'h008, random_word());
    commit_key(3, 1'b1);
    write_ok(KEY_DATA + 12'h00C, random_word());
    write_ok(KEY_DATA + 12'h00C, random_word());
    write_ok(KEY_DATA, random_word());
    commit_key(0, 1'b1);

    // valid 0 clears the slot whatever is staged, and clears the staging
    fill_slots();
    for (int slot = 0; slot < KEY_SLOTS; slot++) begin
      stage_key(random_key());
      commit_key(slot, 1'b0);
      if (key_slots[slot] != '0) fail($sformatf("slot %0d not cleared", slot));
      commit_key(slot, 1'b0);
    end
    read_check(KEY_STATUS, '0);
    commit_key(3, 1'b1);
    commit_key(3, 1'b0);

    // random staging and commits
    for (int i = 0; i < 200; i++) begin
      case ($urandom_range(
          0, 3
      ))
        0: commit_key($urandom_range(0, KEY_SLOTS - 1), 1'($urandom_range(0, 1)));
        1: read_check(KEY_STATUS, model_read(KEY_STATUS));
        default:
        write_ok(KEY_DATA + addr_t'(4 * $urandom_range(0, KEY_DATA_WORDS - 1)), random_word());
      endcase
    end
    check_outputs();

    // the key type of a Port-ID entry reads back and reaches the table
    for (int key_type = 0; key_type < 4; key_type++) begin
      for (int i = 0; i < 4; i++) begin
        addr_t addr;
        addr = PORT_BASE + addr_t'(4 * $urandom_range(0, PORTS - 1));
        write_ok(addr, (random_word() & ~32'h0006_0000) | (data_t'(key_type) << 17));
        read_check(addr, model_read(addr));
      end
      check_outputs();
    end
  endtask

  // a line reset clears the slots and the staging; an APB reset alone keeps
  // both
  task automatic key_reset_phase();
    fill_slots();
    write_ok(KEY_DATA, random_word());
    write_ok(KEY_DATA + 12'h00C, random_word());
    idle(2);
    apb_reset($urandom_range(100, 50_000));
    apb_resume();
    @(posedge pclk);
    check_outputs();
    read_check(KEY_STATUS, 32'h0000_000F);
    commit_key(1, 1'b1);

    fill_slots();
    write_ok(KEY_DATA + 12'h004, random_word());
    line_reset_n = 1'b0;
    @(negedge rst_line_n);
    #1;
    model_line_reset();
    pair_busy = 1'b0;
    if (key_slots != '0) fail("key slots kept in a line reset");
    check_outputs();
    #($urandom_range(100, 20_000));
    line_reset_n = 1'b1;
    wait (rst_line_n);
    idle(QUIET_CYCLES + 1);
    check_reset_values();
    commit_key(2, 1'b1);
    if (key_slots[2] != {1'b1, 128'h0}) fail("staging kept in a line reset");
    commit_key(2, 1'b0);
  endtask

  task automatic read_counters(output data_t values[COUNTED]);
    for (int k = 0; k < COUNTED; k++) read_ok(counter_addr(k), values[k]);
  endtask

  task automatic snapshot_phase();
    data_t  values [COUNTED];
    data_t  again  [COUNTED];
    longint earlier[COUNTED];
    longint after  [COUNTED];

    // quiet: the snapshot holds every event counted
    for (int round = 0; round < 3; round++) begin
      event_percent = 20 + 20 * round;
      events_on     = 1'b1;
      line_idle($urandom_range(50, 400));
      events_on = 1'b0;
      line_idle(8);
      write_ok(SNAPSHOT, 32'h1);
      read_counters(values);
      for (int k = 0; k < COUNTED; k++) begin
        if (longint'(values[k]) != expected_counts[k])
          fail($sformatf("counter %0d read %0d, expected %0d", k, values[k], expected_counts[k]));
      end
    end

    // later events do not reach the registers before the next snapshot
    events_on = 1'b1;
    line_idle(200);
    events_on = 1'b0;
    read_counters(again);
    foreach (again[k]) if (again[k] != values[k]) fail($sformatf("counter %0d moved", k));

    // writing 0 takes no snapshot
    write_ok(SNAPSHOT, 32'h0);
    read_counters(again);
    foreach (again[k]) if (again[k] != values[k]) fail($sformatf("counter %0d moved on 0", k));

    // with events during the write, each count lies between its values
    // before and after the write
    for (int round = 0; round < 10; round++) begin
      events_on = 1'b1;
      line_idle($urandom_range(0, 30));
      earlier = expected_counts;
      write_ok(SNAPSHOT, 32'h1);
      after     = expected_counts;
      events_on = 1'b0;
      read_counters(values);
      for (int k = 0; k < COUNTED; k++) begin
        if (longint'(values[k]) < earlier[k] || longint'(values[k]) > after[k])
          fail($sformatf(
               "counter %0d read %0d outside %0d to %0d", k, values[k], earlier[k], after[k]));
      end
    end
    event_percent = 0;
  endtask

  task automatic irq_phase();
    data_t status;

    line_idle(8);
    write_ok(IRQ_STATUS, IRQ_ALL);
    read_check(IRQ_STATUS, '0);

    // each event field sets exactly its bit
    for (int field = 0; field < EVENT_FIELDS; field++) begin
      logic [IRQ_BITS-1:0] bits;
      bits = irq_of_field(field);
      write_ok(IRQ_ENABLE, 32'(bits));
      @(posedge clk_line);
      #1 forced_events = EVENT_FIELDS'(1) << field;
      @(posedge clk_line);
      #1 forced_events = '0;
      line_idle(6);
      read_check(IRQ_STATUS, 32'(bits));
      idle(4);
      if (irq != (bits != 0)) fail($sformatf("irq %0d after event field %0d", irq, field));

      // a write of 0 clears nothing, and writing 1 clears the bit
      write_ok(IRQ_STATUS, '0);
      read_check(IRQ_STATUS, 32'(bits));
      write_ok(IRQ_STATUS, 32'(bits));
      read_check(IRQ_STATUS, '0);
      idle(4);
      if (irq) fail("irq high after clear");
    end

    // a masked event is kept in the status without raising irq
    write_ok(IRQ_ENABLE, '0);
    forced_events[2] = 1'b1;
    line_idle(2);
    forced_events = '0;
    line_idle(6);
    read_check(IRQ_STATUS, 32'h1);
    idle(4);
    if (irq) fail("irq high for a masked event");
    write_ok(IRQ_ENABLE, 32'h1);
    idle(4);
    if (!irq) fail("irq low once unmasked");

    // an event that keeps arriving through the clearing write keeps its bit
    forced_events[18] = 1'b1;
    line_idle(4);
    write_ok(IRQ_STATUS, IRQ_ALL);
    forced_events = '0;
    line_idle(6);
    read_ok(IRQ_STATUS, status);
    if (status != (32'h1 << XGEM_LOSS)) fail($sformatf("race left IRQ_STATUS 0x%03h", status));
    write_ok(IRQ_STATUS, IRQ_ALL);

    // an event whose last pulse lands in the cycle of the clearing write
    // keeps its bit; the event stops once the line side has taken the write
    for (int field = 0; field < EVENT_FIELDS; field++) begin
      logic [IRQ_BITS-1:0] bits;
      bits = irq_of_field(field);
      if (bits == 0) continue;
      @(posedge clk_line);
      #1 forced_events = EVENT_FIELDS'(1) << field;
      line_idle(4);
      fork
        write_ok(IRQ_STATUS, IRQ_ALL);
        begin
          do begin
            @(posedge clk_line);
            #1;
          end while (!dut.u_line.u_port.take);
          forced_events = '0;
        end
      join
      line_idle(6);
      read_check(IRQ_STATUS, 32'(bits));
      write_ok(IRQ_STATUS, IRQ_ALL);
      read_check(IRQ_STATUS, '0);
    end
    write_ok(IRQ_ENABLE, '0);
    decrypt_irq_phase();
  endtask

  // every drop cause sets XGEM_KEY_DROP, and a decrypted frame sets nothing
  task automatic decrypt_irq_phase();
    data_t status;

    for (int field = 0; field < DECRYPT_COUNTERS; field++) begin
      data_t bits;
      bits = (field >= KEY_SLOTS) ? 32'h1 << XGEM_KEY_DROP : '0;
      write_ok(IRQ_ENABLE, bits);
      @(posedge clk_line);
      #1 forced_decrypt = DECRYPT_COUNTERS'(1) << field;
      @(posedge clk_line);
      #1 forced_decrypt = '0;
      line_idle(6);
      read_check(IRQ_STATUS, bits);
      idle(4);
      if (irq != (bits != 0)) fail($sformatf("irq %0d after decryption field %0d", irq, field));
      write_ok(IRQ_STATUS, '0);
      read_check(IRQ_STATUS, bits);
      write_ok(IRQ_STATUS, bits);
      read_check(IRQ_STATUS, '0);
      idle(4);
      if (irq) fail("irq high after clear");
    end

    // masked, the bit is kept without raising irq
    write_ok(IRQ_ENABLE, IRQ_ALL & ~(32'h1 << XGEM_KEY_DROP));
    forced_decrypt[KEY_SLOTS+1] = 1'b1;
    line_idle(2);
    forced_decrypt = '0;
    line_idle(6);
    read_check(IRQ_STATUS, 32'h1 << XGEM_KEY_DROP);
    idle(4);
    if (irq) fail("irq high for a masked key drop");
    write_ok(IRQ_ENABLE, 32'h1 << XGEM_KEY_DROP);
    idle(4);
    if (!irq) fail("irq low once the key drop is unmasked");
    write_ok(IRQ_STATUS, IRQ_ALL);

    // a drop whose last pulse lands in the cycle of the clearing write keeps
    // its bit
    for (int field = KEY_SLOTS; field < DECRYPT_COUNTERS; field++) begin
      @(posedge clk_line);
      #1 forced_decrypt = DECRYPT_COUNTERS'(1) << field;
      line_idle(4);
      fork
        write_ok(IRQ_STATUS, IRQ_ALL);
        begin
          do begin
            @(posedge clk_line);
            #1;
          end while (!dut.u_line.u_port.take);
          forced_decrypt = '0;
        end
      join
      line_idle(6);
      read_ok(IRQ_STATUS, status);
      if (status != (32'h1 << XGEM_KEY_DROP))
        fail($sformatf("drop %0d left IRQ_STATUS 0x%05h", field, status));
      write_ok(IRQ_STATUS, IRQ_ALL);
      read_check(IRQ_STATUS, '0);
    end
    write_ok(IRQ_ENABLE, '0);
  endtask

  task automatic ploam_rx_phase();
    ploam_t expected    [$];
    int     pops_before;

    read_check(PLOAM_RX_STATUS, '0);
    for (int k = 0; k < 14; k++) read_check(PLOAM_RX_DATA + addr_t'(4 * k), '0);

    // fill to the depth, then read each head whole and pop it
    for (int i = 0; i < RX_DEPTH; i++) begin
      ploam_t entry;
      entry = random_ploam();
      push_rx(entry);
      expected.push_back(entry);
    end
    read_check(PLOAM_RX_STATUS, 32'(RX_DEPTH));
    while (expected.size() > 0) begin
      ploam_t head;
      head = expected.pop_front();
      for (int k = 0; k < MESSAGE_WORDS; k++)
      read_check(PLOAM_RX_DATA + addr_t'(4 * k), head.message[MESSAGE_BITS-1-32*k-:32]);
      read_check(PLOAM_RX_DATA + 12'h030, {head.errored, 12'd0, head.sfc[50:32]});
      read_check(PLOAM_RX_DATA + 12'h034, head.sfc[31:0]);

      // reading twice changes nothing
      read_check(PLOAM_RX_DATA, head.message[MESSAGE_BITS-1-:32]);
      read_check(PLOAM_RX_STATUS, 32'(expected.size() + 1));
      pops_before = pops_seen;
      write_ok(PLOAM_RX_POP, 32'h1);
      if (pops_seen != pops_before + 1) fail("pop not seen once");
      read_check(PLOAM_RX_STATUS, 32'(expected.size()));
    end

    // a pop of an empty FIFO or with bit 0 clear does nothing
    pops_before = pops_seen;
    write_ok(PLOAM_RX_POP, 32'hFFFF_FFFE);
    if (pops_seen != pops_before) fail("pop with bit 0 clear");
    write_ok(PLOAM_RX_POP, 32'h1);
    read_check(PLOAM_RX_STATUS, '0);
    for (int k = 0; k < 14; k++) read_check(PLOAM_RX_DATA + addr_t'(4 * k), '0);
  endtask

  // commits of the serial-number pair, each followed by the window and
  // SN_PAIR, with the bank busy for some of them
  task automatic pair_phase(int pushes_expected);
    for (int i = 0; i < 8; i++) begin
      int commits_before;
      bit busy;
      data_t delay;
      busy  = (i % 3) == 2;
      delay = (i == 0) ? 32'h0000_FFFF : (i == 1) ? 32'h0 : random_word();
      for (int k = 0; k < MESSAGE_WORDS; k++)
      write_ok(PLOAM_TX_DATA + addr_t'(4 * k), random_word());
      write_ok(SN_DELAY, delay);
      @(posedge clk_line);
      #1 pair_busy = busy;
      read_check(SN_PAIR, model_read(SN_PAIR));
      write_ok(IRQ_STATUS, IRQ_ALL);
      commits_before = commits_seen;
      write_ok(PLOAM_TX_CTRL, 32'h2);
      if (commits_seen != commits_before + 1) fail("default not committed once");
      if (pushes_seen != pushes_expected) fail("default pushed");
      line_idle(6);
      read_check(IRQ_STATUS, busy ? (32'h1 << PLOAM_TX_REFUSED) : '0);
      read_check(SN_PAIR, model_read(SN_PAIR));
      for (int k = 0; k < MESSAGE_WORDS; k++)
      read_check(PLOAM_DEFAULT + addr_t'(4 * k), m_default[k]);
      check_outputs();
      @(posedge clk_line);
      #1 pair_busy = 1'b0;
    end
    write_ok(IRQ_STATUS, IRQ_ALL);
  endtask

  task automatic ploam_tx_phase();
    int pushes_before;

    for (int k = 0; k < MESSAGE_WORDS; k++) write_ok(PLOAM_TX_DATA + addr_t'(4 * k), random_word());
    for (int k = 0; k < MESSAGE_WORDS; k++) read_check(PLOAM_TX_DATA + addr_t'(4 * k), m_staged[k]);
    check_outputs();

    // send pushes the staged message once
    pushes_before = pushes_seen;
    write_ok(PLOAM_TX_CTRL, 32'h1);
    if (pushes_seen != pushes_before + 1) fail("send not pushed once");
    if (pushed != message_of(m_staged)) fail("pushed message");
    check_outputs();

    // default commits the staged message and delay as one pair, and both
    // bits do both
    pair_phase(pushes_before + 1);
    write_ok(PLOAM_TX_DATA + 12'h014, random_word());
    write_ok(SN_DELAY, random_word());
    write_ok(PLOAM_TX_CTRL, 32'h3);
    if (pushes_seen != pushes_before + 2) fail("send with default not pushed");
    read_check(SN_PAIR, model_read(SN_PAIR));
    check_outputs();

    // the count reads back, and a send into a full FIFO is refused
    for (int count = 0; count <= TX_DEPTH; count++) begin
      @(posedge clk_line);
      #1 ploam_tx_count = 4'(count);
      read_check(PLOAM_TX_STATUS, 32'(count));
    end
    write_ok(IRQ_STATUS, IRQ_ALL);
    pushes_before = pushes_seen;
    write_ok(PLOAM_TX_CTRL, 32'h1);
    if (pushes_seen != pushes_before) fail("send into a full FIFO pushed");
    line_idle(6);
    read_check(IRQ_STATUS, 32'h1 << PLOAM_TX_REFUSED);
    write_ok(IRQ_STATUS, IRQ_ALL);
    @(posedge clk_line);
    #1 ploam_tx_count = 4'(TX_DEPTH - 1);
    write_ok(PLOAM_TX_CTRL, 32'h1);
    if (pushes_seen != pushes_before + 1) fail("send below the depth refused");
    line_idle(6);
    read_check(IRQ_STATUS, '0);
    @(posedge clk_line);
    #1 ploam_tx_count = '0;
  endtask

  // a random access whose outcome may be refused; a refused write has no
  // effect and a completed one is applied
  task automatic any_access();
    addr_t addr;
    data_t data;
    addr = random_model_address();
    data = random_word();
    if ($urandom_range(0, 1) == 1) begin
      apb_transfer(1'b1, addr, data);
      if (last_result == RESULT_OK) model_write(addr, data);
    end else begin
      apb_transfer(1'b0, addr, '0);
      if (last_result == RESULT_OK && last_rdata != model_read(addr))
        fail($sformatf("read 0x%03h gave 0x%08h, model 0x%08h", addr, last_rdata, model_read(addr)
             ));
    end
  endtask

  task automatic line_reset_phase(int count);
    for (int i = 0; i < count; i++) begin
      int delay;
      int duration;
      delay    = $urandom_range(0, 30 * PCLK_PERIOD);
      duration = $urandom_range(100, 200_000);
      events_on = 1'b1;
      event_percent = 10;
      fork
        begin
          any_access();
          any_access();
        end
        begin
          #(delay);
          line_reset_n = 1'b0;
          @(negedge rst_line_n);
          model_line_reset();
          pair_busy = 1'b0;
          #(duration);
          line_reset_n = 1'b1;
        end
      join

      // an access in the first cycle after the reset ends, at the block
      wait (rst_line_n);
      @(posedge pclk);
      any_access();
      idle(QUIET_CYCLES + 1);
      for (int k = 0; k < 4; k++) begin
        addr_t addr;
        addr = random_model_address();
        read_check(addr, model_read(addr));
      end
      check_outputs();
    end
    events_on = 1'b0;

    // refused during a long reset, with the APB registers still answering
    line_reset_n = 1'b0;
    @(negedge rst_line_n);
    model_line_reset();
    idle(2);
    refused(1'b0, ONU_ID);
    refused(1'b1, ONU_ID);
    refused(1'b0, PORT_BASE);
    refused(1'b0, PLOAM_RX_DATA);
    read_check(CDC_STATUS, 32'h1);
    read_check(ID, ID_EXPECTED);
    if (irq) fail("irq high in line reset");

    // and an access in the first cycle after the raw reset input rises
    line_reset_n = 1'b1;
    @(posedge pclk);
    apb_transfer(1'b0, ONU_ID, '0);
    if (last_result == RESULT_OK && last_rdata != 0) fail("ONU_ID after the line reset");
    wait (rst_line_n);
    idle(QUIET_CYCLES + 1);
    read_check(CDC_STATUS, '0);
    check_reset_values();
  endtask

  task automatic apb_reset_phase(int count);
    for (int i = 0; i < count; i++) begin
      addr_t addr;
      data_t previous;
      data_t value;
      data_t after;
      int    delay;
      addr = random_model_address();
      previous = model_read(addr);
      value = random_word();
      delay = $urandom_range(0, 20 * PCLK_PERIOD);
      fork
        apb_transfer(1'b1, addr, value);
        apb_reset_after(delay, $urandom_range(100, 50_000));
      join
      if (last_result == RESULT_OK) model_write(addr, value);
      apb_resume();

      // the first access after the reset completes normally
      @(posedge pclk);
      apb_transfer(1'b0, addr, '0);
      if (last_result != RESULT_OK) fail("first access after an APB reset refused");
      after = last_rdata;

      // the cut write is applied at most once, and nothing else moved
      model_write(addr, previous);
      if (after != model_read(addr)) begin
        model_write(addr, value);
        if (after != model_read(addr))
          fail($sformatf("0x%03h holds 0x%08h after a cut write", addr, after));
      end
      check_outputs();
      write_ok(random_model_address(), random_word());
    end
  endtask

  task automatic clock_stop_phase();
    data_t value;
    data_t status;
    data_t old;

    // a write to a stopped line domain times out and may land once later
    value = random_word();
    old = m_onu_id;
    line_stopped = 1'b1;
    idle(4);
    apb_transfer(1'b1, ONU_ID, value);
    if (last_result != RESULT_ERROR || last_cycles < TIMEOUT_CYCLES - 1
        || last_cycles > TIMEOUT_CYCLES + 1)
      fail($sformatf("stopped access ended after %0d cycles", last_cycles));
    read_check(CDC_STATUS, 32'h6);
    refused(1'b0, ONU_ID);
    line_stopped = 1'b0;
    for (int i = 0; i < 100; i++) begin
      read_ok(CDC_STATUS, status);
      if (!status[2]) break;
      idle(10);
    end
    if (status[2]) fail("pending never cleared");
    write_ok(CDC_STATUS, 32'h2);
    read_check(CDC_STATUS, '0);
    model_write(ONU_ID, value);
    read_ok(ONU_ID, status);
    if (status != m_onu_id && status != old) fail("timed-out write applied wrongly");
    m_onu_id = status;
    check_outputs();
  endtask

  // main sequence

  initial begin
    // a two-state simulator starts the reset synchronizers at random, so
    // release them first to give every reset a real falling edge, with the
    // checks off until then
    $assertoff(0, dut);
    presetn      = 1'b1;
    line_reset_n = 1'b1;
    line_stopped = 1'b0;
    #(3 * PCLK_PERIOD);
    presetn        = 1'b0;
    line_reset_n   = 1'b0;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
    apb_abort      = 1'b0;
    events_on      = 1'b0;
    event_percent  = 0;
    forced_events  = '0;
    forced_decrypt = '0;
    ploam_tx_count = '0;
    pair_busy      = 1'b0;
    pops_seen      = 0;
    pushes_seen    = 0;
    commits_seen   = 0;
    count_ok       = 0;
    count_error    = 0;
    model_line_reset();

    #(PCLK_PERIOD);
    $asserton(0, dut);
    #(2 * PCLK_PERIOD + 1234);
    presetn      = 1'b1;
    line_reset_n = 1'b1;
    idle(20);

    check_reset_values();
    decode_phase();
    fields_phase();
    table_phase();
    key_phase();
    snapshot_phase();
    irq_phase();
    ploam_rx_phase();
    ploam_tx_phase();
    line_reset_phase(20);
    fields_phase();
    apb_reset_phase(20);
    clock_stop_phase();
    key_reset_phase();
    snapshot_phase();
    check_outputs();

    $display("%0d accesses completed, %0d refused", count_ok, count_error);
    $display("PASS tb_xgtc_regs");
    $finish;
  end

endmodule
