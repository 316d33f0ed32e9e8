module hbl_xgtc_regs_line #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    parameter hbl_regs_pkg::hbl_regs_cdc_cfg_t CdcCfg = hbl_xgtc_regs_pkg::cdc_cfg(Cfg),
    parameter type req_t = hbl_regs_pkg::hbl_regs_req_t,
    parameter type rsp_t = hbl_regs_pkg::hbl_regs_rsp_t,
    localparam int unsigned MESSAGE_BITS = hbl_xgtc_pkg::PLOAM_BYTES * 8
) (
    input logic clk,
    input logic rst_n,
    // clock crossing
    input logic cdc_req,
    input req_t cdc_req_data,
    output logic cdc_ack,
    output rsp_t cdc_rsp,
    output logic cdc_beat,
    output logic irq,
    // lookups
    output logic [hbl_xgtc_pkg::ONU_ID_BITS-1:0] onu_id,
    output logic onu_id_valid,
    output hbl_xgtc_pkg::hbl_alloc_entry_t [Cfg.alloc_ids-1:0] alloc_table,
    output hbl_xgtc_pkg::hbl_port_entry_t [Cfg.xgem_ports-1:0] port_table,
    output hbl_xgtc_pkg::hbl_key_slot_t [hbl_xgtc_pkg::KEY_SLOTS-1:0] key_slots,
    // PLOAM receive window
    output logic ploam_rd_en,
    output logic [hbl_xgtc_regs_pkg::RX_WORD_BITS-1:0] ploam_rd_word,
    input logic ploam_rd_valid,
    input hbl_xgtc_regs_pkg::data_t ploam_rd_data,
    output logic ploam_pop,
    input logic [hbl_xgtc_regs_pkg::RX_COUNT_BITS-1:0] ploam_count,
    // events
    input hbl_xgtc_pkg::hbl_parse_event_t parse_events,
    input hbl_xgtc_pkg::hbl_bwmap_event_t bwmap_events,
    input hbl_xgtc_pkg::hbl_ploam_rx_event_t ploam_rx_events,
    input hbl_xgtc_pkg::hbl_xgem_rx_event_t xgem_rx_events,
    input hbl_xgtc_pkg::hbl_xgem_decrypt_event_t decrypt_events,
    input hbl_xgtc_us_framer_pkg::hbl_xgtc_us_event_t us_events,
    input logic [Cfg.alloc_ids-1:0] lost_tconts,
    input logic lost_bytes_valid,
    input logic [hbl_xgtc_pkg::TCONT_BITS-1:0] lost_bytes_tcont,
    input logic [hbl_xgtc_pkg::BUDGET_BITS-1:0] lost_bytes,
    // upstream settings
    output logic [hbl_xgtc_regs_pkg::FEC_PROFILES-1:0] fec_on,
    output logic [hbl_xgtc_pkg::IND_BITS-1:0] ind,
    // PLOAM transmit window
    output logic [MESSAGE_BITS-1:0] ploam_tx_message,
    output logic ploam_tx_push,
    input logic [hbl_xgtc_regs_pkg::TX_COUNT_BITS-1:0] ploam_tx_count,
    // serial-number pair
    output logic [hbl_xgtc_pkg::SN_DELAY_BITS-1:0] sn_delay,
    output logic pair_commit,
    input logic commit_refused,
    input logic pair_busy,
    input logic pair_bank,
    input logic [hbl_xgtc_pkg::SN_DELAY_BITS-1:0] pair_delay,
    input logic [MESSAGE_BITS-1:0] ploam_default
);

  import hbl_xgtc_regs_pkg::*;
  import hbl_regs_pkg::hit;

  localparam int unsigned STAGES = CdcCfg.response_cycles - 1;
  localparam int unsigned ONU_ID_BITS = hbl_xgtc_pkg::ONU_ID_BITS;
  localparam logic [TX_COUNT_BITS-1:0] TX_DEPTH = TX_COUNT_BITS'(Cfg.ploam_tx_depth);
  localparam int unsigned TCONT_INDEX_BITS = (Cfg.alloc_ids > 1) ? $clog2(Cfg.alloc_ids) : 1;

  // line end of the crossing

  req_t              access;
  // the response is loaded by the second stage, or from the receive RAM
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STAGES-1:0] stage;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              settle;
  logic              write_strobe;
  logic              read_strobe;
  logic              rsp_load;
  rsp_t              response;

  hbl_regs_cdc_line #(
      .CdcCfg(CdcCfg),
      .req_t (req_t),
      .rsp_t (rsp_t)
  ) u_port (
      .clk         (clk),
      .rst_n       (rst_n),
      .cdc_req     (cdc_req),
      .cdc_req_data(cdc_req_data),
      .cdc_ack     (cdc_ack),
      .cdc_rsp     (cdc_rsp),
      .cdc_beat    (cdc_beat),
      .access      (access),
      .stage       (stage),
      .write_strobe(write_strobe),
      .read_strobe (read_strobe),
      .rsp_load    (rsp_load),
      .rsp         (response)
  );

  assign settle = stage[1];

  // access decode

  data_t wdata;
  logic [RX_WORD_BITS-1:0] rx_index;
  logic [RX_WORD_BITS-1:0] tx_index;
  logic [RX_WORD_BITS-1:0] default_index;
  logic [COUNTER_INDEX_BITS-1:0] counter_index;
  logic [TCONT_INDEX_BITS-1:0] tcont_index;
  logic [TCONT_INDEX_BITS-1:0] tcont_bytes_index;
  logic [DECRYPT_INDEX_BITS-1:0] decrypt_index;
  logic rx_hit;
  logic tx_hit;
  logic default_hit;
  logic counter_hit;
  logic tcont_hit;
  logic tcont_bytes_hit;
  logic key_hit;
  logic decrypt_hit;

  assign wdata             = access.wdata;
  assign rx_index          = RX_WORD_BITS'(access.word - word_of(REG_PLOAM_RX_DATA));
  assign tx_index          = RX_WORD_BITS'(access.word - word_of(REG_PLOAM_TX_DATA));
  assign default_index     = RX_WORD_BITS'(access.word - word_of(REG_PLOAM_DEFAULT));
  assign counter_index     = COUNTER_INDEX_BITS'(access.word - word_of(REG_COUNTER_BASE));
  assign tcont_index       = TCONT_INDEX_BITS'(access.word - word_of(REG_TCONT_LOST_BASE));
  assign rx_hit            = in_window(access.word, REG_PLOAM_RX_DATA, RX_WINDOW_WORDS);
  assign tx_hit            = in_window(access.word, REG_PLOAM_TX_DATA, MESSAGE_WORDS);
  assign default_hit       = in_window(access.word, REG_PLOAM_DEFAULT, MESSAGE_WORDS);
  assign counter_hit       = in_window(access.word, REG_COUNTER_BASE, COUNTERS);
  assign tcont_hit         = in_window(access.word, REG_TCONT_LOST_BASE, Cfg.alloc_ids);

  assign tcont_bytes_index = TCONT_INDEX_BITS'(access.word - word_of(REG_TCONT_LOST_BYTES_BASE));
  assign tcont_bytes_hit   = in_window(access.word, REG_TCONT_LOST_BYTES_BASE, Cfg.alloc_ids);

  assign key_hit           = in_window(access.word, REG_KEY_DATA, KEY_WINDOW_WORDS);
  assign decrypt_index     = DECRYPT_INDEX_BITS'(access.word - word_of(REG_DECRYPT_BASE));
  assign decrypt_hit       = in_window(access.word, REG_DECRYPT_BASE, DECRYPT_COUNTERS);

  // configuration

  logic [IND_REGISTER_BITS-1:0] ind_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      onu_id       <= '0;
      onu_id_valid <= 1'b0;
      fec_on       <= '0;
      sn_delay     <= '0;
      ind_q        <= '0;
    end else if (write_strobe) begin
      if (hit(access.word, REG_ONU_ID)) begin
        onu_id       <= wdata[ONU_ID_BITS-1:0];
        onu_id_valid <= wdata[ONU_ID_VALID_BIT];
      end
      if (hit(access.word, REG_FEC_CTRL)) begin
        fec_on <= wdata[FEC_PROFILES-1:0];
      end
      if (hit(access.word, REG_SN_DELAY)) begin
        sn_delay <= wdata[SN_DELAY_BITS-1:0];
      end
      if (hit(access.word, REG_IND)) begin
        ind_q <= wdata[IND_REGISTER_BITS-1:0];
      end
    end
  end

  // the PLOAM queue status bit is the framer's own
  assign ind = {1'b0, ind_q};

  // PLOAM transmit window

  data_t [MESSAGE_WORDS-1:0] staged;
  data_t [MESSAGE_WORDS-1:0] default_words;
  logic                      tx_command;
  logic                      tx_refused;

  assign tx_command = write_strobe && hit(access.word, REG_PLOAM_TX_CTRL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged <= '0;
    end else if (write_strobe && tx_hit) begin
      staged[tx_index] <= wdata;
    end
  end

  // The count answers within a cycle of a push, long before the next access.
  // A commit is judged by the PLOAM transmitter, which holds both banks.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ploam_tx_push <= 1'b0;
      tx_refused    <= 1'b0;
      pair_commit   <= 1'b0;
    end else begin
      ploam_tx_push <= tx_command && wdata[PLOAM_SEND_BIT] && (ploam_tx_count < TX_DEPTH);
      tx_refused    <= tx_command && wdata[PLOAM_SEND_BIT] && (ploam_tx_count >= TX_DEPTH);
      pair_commit   <= tx_command && wdata[PLOAM_DEFAULT_BIT];
    end
  end

  // word 0 leads, so byte 0 of the message is its most significant byte
  always_comb begin
    for (int unsigned index = 0; index < MESSAGE_WORDS; index++) begin
      ploam_tx_message[MESSAGE_BITS-1-DATA_BITS*index-:DATA_BITS] = staged[index];
      default_words[index] = ploam_default[MESSAGE_BITS-1-DATA_BITS*index-:DATA_BITS];
    end
  end

  // PLOAM receive window

  assign ploam_rd_en   = read_strobe && rx_hit;
  assign ploam_rd_word = rx_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ploam_pop <= 1'b0;
    end else begin
      ploam_pop <= write_strobe && hit(access.word, REG_PLOAM_RX_POP) && wdata[PLOAM_POP_BIT];
    end
  end

  // tables

  data_t table_rdata;

  hbl_xgtc_regs_tables #(
      .Cfg(Cfg)
  ) u_tables (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_strobe(write_strobe),
      .word        (access.word),
      .wdata       (wdata),
      .rdata       (table_rdata),
      .alloc_table (alloc_table),
      .port_table  (port_table)
  );

  // key slots

  data_t key_rdata;

  hbl_xgtc_regs_keys u_keys (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_strobe(write_strobe),
      .word        (access.word),
      .wdata       (wdata),
      .rdata       (key_rdata),
      .key_slots   (key_slots)
  );

  // counters

  logic  [     COUNTERS-1:0] counted;
  logic  [     COUNTERS-1:0] counted_q;
  logic  [Cfg.alloc_ids-1:0] lost_q;
  logic                      snapshot;
  data_t                     counter_rdata;
  data_t                     tcont_rdata;

  always_comb begin
    counted                         = '0;
    counted[CNT_FRAMES_ACCEPTED]    = parse_events.frame_ok;
    counted[CNT_HLEND_CORRECTED]    = parse_events.hlend_corrected;
    counted[CNT_HLEND_FAILS]        = parse_events.hlend_fail;
    counted[CNT_ALLOC_CORRECTED]    = bwmap_events.alloc_corrected;
    counted[CNT_ALLOC_FAILS]        = bwmap_events.alloc_fail;
    counted[CNT_ALLOC_MATCHED]      = bwmap_events.alloc_matched;
    counted[CNT_CHAIN_ORPHANS]      = bwmap_events.chain_orphan;
    counted[CNT_FWI]                = bwmap_events.fwi;
    counted[CNT_BURSTS_DROPPED]     = bwmap_events.burst_dropped;
    counted[CNT_ALLOCS_DROPPED]     = bwmap_events.allocs_dropped;
    counted[CNT_PLOAM_RECEIVED]     = ploam_rx_events.received;
    counted[CNT_PLOAM_ERRORED]      = ploam_rx_events.errored;
    counted[CNT_PLOAM_DROPPED]      = ploam_rx_events.dropped_full;
    counted[CNT_XGEM_DELIVERED]     = xgem_rx_events.frame_delivered;
    counted[CNT_XGEM_ERRORED]       = xgem_rx_events.frame_errored;
    counted[CNT_XGEM_IDLE]          = xgem_rx_events.frame_idle;
    counted[CNT_XGEM_OTHER_PORT]    = xgem_rx_events.frame_other_port;
    counted[CNT_XGEM_HDR_CORRECTED] = xgem_rx_events.hdr_corrected;
    counted[CNT_XGEM_LOSS_HEC]      = xgem_rx_events.loss_hec;
    counted[CNT_XGEM_LOSS_ERRORED]  = xgem_rx_events.loss_errored;
    counted[CNT_XGEM_LOSS_PLI]      = xgem_rx_events.loss_pli;
    counted[CNT_GRANTS_REJECTED]    = us_events.list_dropped;
    counted[CNT_PACKETS_BUILT]      = us_events.packet_built;
    counted[CNT_BURSTS_SENT]        = us_events.burst_sent;
    counted[CNT_BURSTS_UNDERRUN]    = us_events.burst_underrun;
    counted[CNT_BURSTS_ABANDONED]   = us_events.burst_abandoned;
    counted[CNT_LENGTH_MISMATCHES]  = us_events.length_mismatch;
    counted[CNT_BUDGET_CUTS]        = us_events.budget_cut;
    counted[CNT_PLOAM_SENT]         = us_events.ploam_sent;
    counted[CNT_PLOAM_DEFAULT_SENT] = us_events.ploam_default_sent;
    counted[CNT_SN_PAIRS_USED]      = bwmap_events.sn_pair_used;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_q <= '0;
      lost_q    <= '0;
      snapshot  <= 1'b0;
    end else begin
      counted_q <= counted;
      lost_q    <= lost_tconts;
      snapshot  <= write_strobe && hit(access.word, REG_SNAPSHOT) && wdata[SNAPSHOT_TAKE_BIT];
    end
  end

  hbl_xgtc_regs_counters #(
      .COUNT(COUNTERS)
  ) u_counters (
      .clk     (clk),
      .rst_n   (rst_n),
      .events  (counted_q),
      .snapshot(snapshot),
      .index   (counter_index),
      .rdata   (counter_rdata)
  );

  hbl_xgtc_regs_counters #(
      .COUNT(Cfg.alloc_ids)
  ) u_tcont_counters (
      .clk     (clk),
      .rst_n   (rst_n),
      .events  (lost_q),
      .snapshot(snapshot),
      .index   (tcont_index),
      .rdata   (tcont_rdata)
  );

  // lost bytes, added to the counter of their T-CONT

  // The framer's output flops are the only register stage on the way, and
  // at most one total arrives in a cycle, so the counts share one adder.
  typedef logic [hbl_xgtc_pkg::BUDGET_BITS-1:0] bytes_t;

  bytes_t [Cfg.alloc_ids-1:0] lost_amounts;
  data_t                      tcont_bytes_rdata;

  always_comb begin
    for (int t = 0; t < int'(Cfg.alloc_ids); t++) begin
      lost_amounts[t] = (lost_bytes_valid && lost_bytes_tcont == hbl_xgtc_pkg::TCONT_BITS'(t)) ? lost_bytes : '0;
    end
  end

  hbl_xgtc_regs_counters #(
      .COUNT    (Cfg.alloc_ids),
      .STEP_BITS(hbl_xgtc_pkg::BUDGET_BITS),
      .SHARED   (1'b1)
  ) u_tcont_bytes_counters (
      .clk     (clk),
      .rst_n   (rst_n),
      .events  (lost_amounts),
      .snapshot(snapshot),
      .index   (tcont_bytes_index),
      .rdata   (tcont_bytes_rdata)
  );

  // decryption counters

  // The slot counts and the drop counts each step at most once a cycle, so
  // each group shares one adder.
  localparam int unsigned KEY_SLOTS = hbl_xgtc_pkg::KEY_SLOTS;
  localparam int unsigned DROP_INDEX_BITS = $clog2(DROP_CAUSES);

  logic  [  KEY_SLOTS-1:0] decrypted_q;
  logic  [DROP_CAUSES-1:0] drops;
  logic  [DROP_CAUSES-1:0] drops_q;
  data_t                   decrypted_rdata;
  data_t                   drop_rdata;
  data_t                   decrypt_rdata;

  // in the order of the map
  assign drops = {
    decrypt_events.drop_key_type, decrypt_events.drop_key_invalid, decrypt_events.drop_key_reserved
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decrypted_q <= '0;
      drops_q     <= '0;
    end else begin
      decrypted_q <= decrypt_events.frame_decrypted;
      drops_q     <= drops;
    end
  end

  hbl_xgtc_regs_counters #(
      .COUNT (KEY_SLOTS),
      .SHARED(1'b1)
  ) u_decrypted_counters (
      .clk     (clk),
      .rst_n   (rst_n),
      .events  (decrypted_q),
      .snapshot(snapshot),
      .index   (hbl_xgtc_pkg::KEY_SLOT_BITS'(decrypt_index)),
      .rdata   (decrypted_rdata)
  );

  hbl_xgtc_regs_counters #(
      .COUNT (DROP_CAUSES),
      .SHARED(1'b1)
  ) u_drop_counters (
      .clk     (clk),
      .rst_n   (rst_n),
      .events  (drops_q),
      .snapshot(snapshot),
      .index   (DROP_INDEX_BITS'(decrypt_index - DECRYPT_INDEX_BITS'(CNT_DROP_KEY_RESERVED))),
      .rdata   (drop_rdata)
  );

  assign decrypt_rdata = (decrypt_index < DECRYPT_INDEX_BITS'(CNT_DROP_KEY_RESERVED)) ? decrypted_rdata : drop_rdata;

  // interrupts

  irq_t events;
  irq_t irq_status;
  irq_t irq_enable;

  always_comb begin
    events = '0;
    events[IRQ_HLEND_FAIL] = parse_events.hlend_fail;
    events[IRQ_PLOAM_RECEIVED] = ploam_rx_events.received;
    events[IRQ_PLOAM_ERRORED] = ploam_rx_events.errored;
    events[IRQ_PLOAM_RX_OVERFLOW] = ploam_rx_events.dropped_full;
    events[IRQ_ALLOC_FAIL] = bwmap_events.alloc_fail;
    events[IRQ_CHAIN_ORPHAN] = bwmap_events.chain_orphan;
    events[IRQ_FWI] = bwmap_events.fwi;
    events[IRQ_BURST_DROPPED] = bwmap_events.burst_dropped;
    events[IRQ_ALLOCS_DROPPED] = bwmap_events.allocs_dropped;
    events[IRQ_XGEM_LOSS]         = xgem_rx_events.loss_hec || xgem_rx_events.loss_errored
        || xgem_rx_events.loss_pli;
    events[IRQ_XGEM_ERRORED] = xgem_rx_events.frame_errored;
    events[IRQ_PLOAM_TX_REFUSED] = tx_refused || commit_refused;
    events[IRQ_GRANT_REJECTED] = us_events.list_dropped;
    events[IRQ_BURST_UNDERRUN] = us_events.burst_underrun;
    events[IRQ_BURST_ABANDONED] = us_events.burst_abandoned;
    events[IRQ_LENGTH_MISMATCH] = us_events.length_mismatch;
    events[IRQ_BUDGET_CUT] = us_events.budget_cut;
    events[IRQ_SN_PAIR_USED] = bwmap_events.sn_pair_used;
    events[IRQ_XGEM_KEY_DROP] = decrypt_events.drop_key_reserved || decrypt_events.drop_key_invalid
        || decrypt_events.drop_key_type;
  end

  hbl_regs_irq #(
      .BITS(IRQ_BITS)
  ) u_irq (
      .clk         (clk),
      .rst_n       (rst_n),
      .events      (events),
      .enable_write(write_strobe && hit(access.word, REG_IRQ_ENABLE)),
      .status_write(write_strobe && hit(access.word, REG_IRQ_STATUS)),
      .write_data  (wdata[IRQ_BITS-1:0]),
      .status      (irq_status),
      .enable      (irq_enable),
      .irq         (irq)
  );

  // read mux

  data_t rdata;

  always_comb begin
    rdata = '0;
    if (tx_hit) begin
      rdata = (tx_index < RX_WORD_BITS'(MESSAGE_WORDS)) ? staged[tx_index] : '0;
    end else if (default_hit) begin
      rdata = (default_index < RX_WORD_BITS'(MESSAGE_WORDS)) ? default_words[default_index] : '0;
    end else if (counter_hit) begin
      rdata = counter_rdata;
    end else if (tcont_hit) begin
      rdata = tcont_rdata;
    end else if (tcont_bytes_hit) begin
      rdata = tcont_bytes_rdata;
    end else if (decrypt_hit) begin
      rdata = decrypt_rdata;
    end else if (key_hit) begin
      rdata = key_rdata;
    end else begin
      unique case (access.word)
        word_of(
            REG_ONU_ID
        ): begin
          rdata[ONU_ID_BITS-1:0]  = onu_id;
          rdata[ONU_ID_VALID_BIT] = onu_id_valid;
        end
        word_of(REG_IRQ_STATUS): rdata[IRQ_BITS-1:0] = irq_status;
        word_of(REG_IRQ_ENABLE): rdata[IRQ_BITS-1:0] = irq_enable;
        word_of(REG_FEC_CTRL): rdata[FEC_PROFILES-1:0] = fec_on;
        word_of(REG_SN_DELAY): rdata[SN_DELAY_BITS-1:0] = sn_delay;
        word_of(
            REG_SN_PAIR
        ): begin
          rdata[SN_DELAY_BITS-1:0] = pair_delay;
          rdata[SN_PAIR_BANK_BIT]  = pair_bank;
          rdata[SN_PAIR_BUSY_BIT]  = pair_busy;
        end
        word_of(REG_IND): rdata[IND_REGISTER_BITS-1:0] = ind_q;
        word_of(REG_PLOAM_RX_STATUS): rdata[RX_COUNT_BITS-1:0] = ploam_count;
        word_of(REG_PLOAM_TX_STATUS): rdata[TX_COUNT_BITS-1:0] = ploam_tx_count;
        default: rdata = table_rdata;
      endcase
    end
  end

  // response

  // an empty receive FIFO reads 0 whatever its RAM holds; only the register
  // file pops, so a head seen here stays until the read is answered
  data_t rdata_q;
  logic  rx_read;
  logic  rx_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q   <= '0;
      rx_read   <= 1'b0;
      rx_read_q <= 1'b0;
    end else begin
      if (read_strobe) begin
        rdata_q <= rdata;
      end
      if (stage[0]) begin
        rx_read <= read_strobe && rx_hit && (ploam_count != '0);
      end
      rx_read_q <= rx_read && settle;
    end
  end

  assign rsp_load       = (settle && !access.write) || rx_read_q;
  assign response.rdata = (settle && !access.write) ? rdata_q : ploam_rd_data;

`ifndef SYNTHESIS
  ap_ploam_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) ploam_rd_en |-> ##2 ploam_rd_valid)
  else $error("PLOAM receive read not answered two cycles after its request");

  ap_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
      snapshot || ploam_pop || ploam_tx_push || pair_commit
      |=> !(snapshot || ploam_pop || ploam_tx_push || pair_commit))
  else $error("command pulse longer than one cycle");

  ap_one_slot_decrypted :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(decrypt_events.frame_decrypted))
  else $error("frames of two key slots decrypted in one cycle");

  ap_one_drop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(drops))
  else $error("two decryption drops in one cycle");

  ap_push_below_depth :
  assert property (@(posedge clk) disable iff (!rst_n) ploam_tx_push |-> $past(
      ploam_tx_count < TX_DEPTH
  ))
  else $error("PLOAM pushed into a full transmit FIFO");
`endif

endmodule
