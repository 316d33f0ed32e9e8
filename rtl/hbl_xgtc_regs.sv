module hbl_xgtc_regs #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    localparam int unsigned MESSAGE_BITS = hbl_xgtc_pkg::PLOAM_BYTES * 8
) (
    // APB domain
    input logic pclk,
    input logic presetn,
    input logic [11:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    // protection attributes are not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,
    output logic irq,
    // line domain
    input logic clk_line,
    input logic rst_line_n,
    output logic [hbl_xgtc_pkg::ONU_ID_BITS-1:0] onu_id,
    output logic onu_id_valid,
    output hbl_xgtc_pkg::hbl_alloc_entry_t [Cfg.alloc_ids-1:0] alloc_table,
    output hbl_xgtc_pkg::hbl_port_entry_t [Cfg.xgem_ports-1:0] port_table,
    output hbl_xgtc_pkg::hbl_key_slot_t [hbl_xgtc_pkg::KEY_SLOTS-1:0] key_slots,
    output logic ploam_rd_en,
    output logic [hbl_xgtc_regs_pkg::RX_WORD_BITS-1:0] ploam_rd_word,
    input logic ploam_rd_valid,
    input logic [31:0] ploam_rd_data,
    output logic ploam_pop,
    input logic [hbl_xgtc_regs_pkg::RX_COUNT_BITS-1:0] ploam_count,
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
    output logic [hbl_xgtc_regs_pkg::FEC_PROFILES-1:0] fec_on,
    output logic [hbl_xgtc_pkg::IND_BITS-1:0] ind,
    output logic [MESSAGE_BITS-1:0] ploam_tx_message,
    output logic ploam_tx_push,
    input logic [hbl_xgtc_regs_pkg::TX_COUNT_BITS-1:0] ploam_tx_count,
    output logic [hbl_xgtc_pkg::SN_DELAY_BITS-1:0] sn_delay,
    output logic pair_commit,
    input logic commit_refused,
    input logic pair_busy,
    input logic pair_bank,
    input logic [hbl_xgtc_pkg::SN_DELAY_BITS-1:0] pair_delay,
    input logic [MESSAGE_BITS-1:0] ploam_default
);

  // APB slave

  localparam hbl_regs_pkg::hbl_regs_cdc_cfg_t CdcCfg = hbl_xgtc_regs_pkg::cdc_cfg(Cfg);

  typedef hbl_regs_pkg::hbl_regs_req_t req_t;
  typedef hbl_regs_pkg::hbl_regs_rsp_t rsp_t;

  logic cdc_req;
  req_t cdc_req_data;
  logic cdc_ack;
  rsp_t cdc_rsp;
  logic cdc_beat;
  logic line_irq;
  // the line clock is watched by the PHY only
  /* verilator lint_off UNUSEDSIGNAL */
  logic tx_force_off;
  /* verilator lint_on UNUSEDSIGNAL */

  hbl_regs_apb #(
      .CdcCfg(CdcCfg),
      .req_t (req_t),
      .rsp_t (rsp_t)
  ) u_apb (
      .pclk        (pclk),
      .presetn     (presetn),
      .rst_line_n  (rst_line_n),
      .paddr       (paddr),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .irq         (irq),
      .tx_force_off(tx_force_off),
      .cdc_req     (cdc_req),
      .cdc_req_data(cdc_req_data),
      .cdc_ack     (cdc_ack),
      .cdc_rsp     (cdc_rsp),
      .cdc_beat    (cdc_beat),
      .line_irq    (line_irq)
  );

  // line-domain register file

  hbl_xgtc_regs_line #(
      .Cfg   (Cfg),
      .CdcCfg(CdcCfg),
      .req_t (req_t),
      .rsp_t (rsp_t)
  ) u_line (
      .clk             (clk_line),
      .rst_n           (rst_line_n),
      .cdc_req         (cdc_req),
      .cdc_req_data    (cdc_req_data),
      .cdc_ack         (cdc_ack),
      .cdc_rsp         (cdc_rsp),
      .cdc_beat        (cdc_beat),
      .irq             (line_irq),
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

endmodule
