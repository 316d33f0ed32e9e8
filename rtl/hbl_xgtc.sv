module hbl_xgtc #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    parameter type grant_req_t = hbl_pkg::hbl_grant_req_t,
    parameter type grant_rsp_t = hbl_pkg::hbl_grant_rsp_t,
    parameter type xgem_tuser_t = hbl_xgtc_pkg::hbl_xgem_tuser_t,
    parameter type sdu_req_t = hbl_xgtc_pkg::hbl_sdu_req_t,
    parameter type sdu_tuser_t = hbl_xgtc_pkg::hbl_sdu_tuser_t,
    localparam int unsigned W = Cfg.width,
    localparam int unsigned US_W = 2 * Cfg.width,
    localparam int unsigned US_LANES = US_W / 32
) (
    // line domain
    input  logic                                  clk_line,
    input  logic                                  rst_line_n,
    // XGTC frame from the PHY
    input  logic                                  s_ds_tvalid,
    input  logic                   [       W-1:0] s_ds_tdata,
    input  logic                                  s_ds_tlast,
    input  hbl_pkg::hbl_ds_tuser_t                s_ds_tuser,
    // grants to the PHY
    output logic                                  grant_req_valid,
    input  logic                                  grant_req_ready,
    output grant_req_t                            grant_req,
    input  logic                                  grant_rsp_valid,
    input  grant_rsp_t                            grant_rsp,
    // upstream payload to the PHY
    output logic                                  m_us_tvalid,
    input  logic                                  m_us_tready,
    output logic                   [    US_W-1:0] m_us_tdata,
    output logic                   [US_LANES-1:0] m_us_tkeep,
    output logic                                  m_us_tlast,
    // XGEM stream
    output logic                                  m_xgem_tvalid,
    output logic                   [       W-1:0] m_xgem_tdata,
    output logic                   [     W/8-1:0] m_xgem_tkeep,
    output logic                                  m_xgem_tlast,
    output xgem_tuser_t                           m_xgem_tuser,
    // SDU source
    output logic                                  sdu_req_valid,
    input  logic                                  sdu_req_ready,
    output sdu_req_t                              sdu_req,
    input  logic                                  s_sdu_tvalid,
    output logic                                  s_sdu_tready,
    input  logic                   [    US_W-1:0] s_sdu_tdata,
    input  logic                   [  US_W/8-1:0] s_sdu_tkeep,
    input  logic                                  s_sdu_tlast,
    input  sdu_tuser_t                            s_sdu_tuser,
    input  logic                                  dying_gasp,
    // APB4
    input  logic                                  pclk,
    input  logic                                  presetn,
    input  logic                   [        11:0] paddr,
    input  logic                                  psel,
    input  logic                                  penable,
    input  logic                                  pwrite,
    input  logic                   [        31:0] pwdata,
    input  logic                   [         3:0] pstrb,
    input  logic                   [         2:0] pprot,
    output logic                   [        31:0] prdata,
    output logic                                  pready,
    output logic                                  pslverr,
    output logic                                  irq
);

  import hbl_xgtc_pkg::*;

  localparam int unsigned LANES = W / 32;
  localparam int unsigned MESSAGE_BITS = PLOAM_BYTES * 8;

  // line reset

  logic line_rst_n;

  hbl_reset_sync u_line_reset_sync (
      .clk       (clk_line),
      .rst_n     (rst_line_n),
      .rst_sync_n(line_rst_n)
  );

  // frame parser

  hbl_xgtc_frame_t                frame;
  hbl_xgtc_unit_t                 unit;
  hbl_xgtc_pay_side_t             pay_side;
  logic               [    W-1:0] pay_data;
  logic               [LANES-1:0] pay_keep;
  logic               [LANES-1:0] pay_errored;
  hbl_parse_event_t               parse_events;

  hbl_xgtc_ds_parse #(
      .Cfg(Cfg)
  ) u_ds_parse (
      .clk        (clk_line),
      .rst_n      (line_rst_n),
      .ds_tvalid  (s_ds_tvalid),
      .ds_tdata   (s_ds_tdata),
      .ds_tlast   (s_ds_tlast),
      .ds_tuser   (s_ds_tuser),
      .frame      (frame),
      .unit       (unit),
      .pay_side   (pay_side),
      .pay_data   (pay_data),
      .pay_keep   (pay_keep),
      .pay_errored(pay_errored),
      .events     (parse_events)
  );

  // PLOAM receive

  logic                [                     ONU_ID_BITS-1:0] onu_id;
  logic                                                       onu_id_valid;
  logic                                                       ploam_rd_en;
  logic                [ hbl_xgtc_regs_pkg::RX_WORD_BITS-1:0] ploam_rd_word;
  logic                                                       ploam_rd_valid;
  logic                [                                31:0] ploam_rd_data;
  logic                                                       ploam_pop;
  logic                [hbl_xgtc_regs_pkg::RX_COUNT_BITS-1:0] ploam_count;
  hbl_ploam_rx_event_t                                        ploam_rx_events;

  hbl_xgtc_ploam_rx #(
      .Cfg(Cfg)
  ) u_ploam_rx (
      .clk         (clk_line),
      .rst_n       (line_rst_n),
      .frame       (frame),
      .unit        (unit),
      .onu_id      (onu_id),
      .onu_id_valid(onu_id_valid),
      .rd_en       (ploam_rd_en),
      .rd_word     (ploam_rd_word),
      .rd_valid    (ploam_rd_valid),
      .rd_data     (ploam_rd_data),
      .pop         (ploam_pop),
      .count       (ploam_count),
      .events      (ploam_rx_events)
  );

  // XGEM delineation

  hbl_port_entry_t    [Cfg.xgem_ports-1:0] port_table;
  logic                                    rx_tvalid;
  logic               [             W-1:0] rx_tdata;
  logic               [           W/8-1:0] rx_tkeep;
  logic                                    rx_tlast;
  xgem_tuser_t                             rx_tuser;
  hbl_key_type_e                           rx_key_type;
  hbl_xgem_rx_event_t                      rx_events;

  hbl_xgem_rx #(
      .Cfg    (Cfg),
      .tuser_t(xgem_tuser_t)
  ) u_xgem_rx (
      .clk        (clk_line),
      .rst_n      (line_rst_n),
      .frame      (frame),
      .pay_side   (pay_side),
      .pay_data   (pay_data),
      .pay_keep   (pay_keep),
      .pay_errored(pay_errored),
      .port_table (port_table),
      .m_tvalid   (rx_tvalid),
      .m_tdata    (rx_tdata),
      .m_tkeep    (rx_tkeep),
      .m_tlast    (rx_tlast),
      .m_tuser    (rx_tuser),
      .m_key_type (rx_key_type),
      .events     (rx_events)
  );

  // XGEM decryption

  hbl_key_slot_t           [KEY_SLOTS-1:0] key_slots;
  hbl_xgem_rx_event_t                      xgem_rx_events;
  hbl_xgem_decrypt_event_t                 decrypt_events;

  hbl_xgem_decrypt #(
      .Cfg    (Cfg),
      .tuser_t(xgem_tuser_t)
  ) u_xgem_decrypt (
      .clk           (clk_line),
      .rst_n         (line_rst_n),
      .key_slots     (key_slots),
      .s_tvalid      (rx_tvalid),
      .s_tdata       (rx_tdata),
      .s_tkeep       (rx_tkeep),
      .s_tlast       (rx_tlast),
      .s_tuser       (rx_tuser),
      .s_key_type    (rx_key_type),
      .rx_events     (rx_events),
      .m_tvalid      (m_xgem_tvalid),
      .m_tdata       (m_xgem_tdata),
      .m_tkeep       (m_xgem_tkeep),
      .m_tlast       (m_xgem_tlast),
      .m_tuser       (m_xgem_tuser),
      .events        (xgem_rx_events),
      .decrypt_events(decrypt_events)
  );

  // registers

  hbl_alloc_entry_t [Cfg.alloc_ids-1:0] alloc_table;
  logic [hbl_xgtc_regs_pkg::FEC_PROFILES-1:0] fec_on;
  logic [IND_BITS-1:0] ind;
  logic [MESSAGE_BITS-1:0] ploam_tx_message;
  logic ploam_tx_push;
  logic [MESSAGE_BITS-1:0] ploam_default;
  logic [SN_DELAY_BITS-1:0] sn_delay;
  logic pair_commit;
  logic commit_refused;
  logic pair_busy;
  logic pair_bank;
  logic [SN_DELAY_BITS-1:0] pair_delay;
  hbl_bwmap_event_t bwmap_events;
  hbl_xgtc_us_framer_pkg::hbl_xgtc_us_event_t us_events;
  logic [Cfg.alloc_ids-1:0] lost_tconts;
  logic lost_bytes_valid;
  logic [TCONT_BITS-1:0] lost_bytes_tcont;
  logic [BUDGET_BITS-1:0] lost_bytes;
  logic [hbl_xgtc_regs_pkg::TX_COUNT_BITS-1:0] ploam_tx_count;

  hbl_xgtc_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .pclk            (pclk),
      .presetn         (presetn),
      .paddr           (paddr),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq),
      .clk_line        (clk_line),
      .rst_line_n      (line_rst_n),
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

  // bandwidth map

  localparam int unsigned QUEUE_DEPTH = Cfg.max_allocs * (Cfg.max_eqd_frames + 2);
  localparam int unsigned QUEUE_COUNT_BITS = $clog2(QUEUE_DEPTH + 1);

  hbl_xgtc_alloc_t                        alloc_head;
  logic                                   alloc_head_valid;
  logic                                   alloc_pop;
  logic                                   pair_take;
  logic                                   pair_hold;
  // the queue's fill is not read here
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [QUEUE_COUNT_BITS-1:0] alloc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hbl_xgtc_bwmap #(
      .Cfg        (Cfg),
      .grant_req_t(grant_req_t)
  ) u_bwmap (
      .clk             (clk_line),
      .rst_n           (line_rst_n),
      .frame           (frame),
      .unit            (unit),
      .alloc_table     (alloc_table),
      .profile_fec     (fec_on),
      .pair_bank       (pair_bank),
      .pair_delay      (pair_delay),
      .pair_take       (pair_take),
      .pair_hold       (pair_hold),
      .grant_valid     (grant_req_valid),
      .grant_ready     (grant_req_ready),
      .grant           (grant_req),
      .alloc_head      (alloc_head),
      .alloc_head_valid(alloc_head_valid),
      .alloc_pop       (alloc_pop),
      .alloc_count     (alloc_count),
      .events          (bwmap_events)
  );

  // upstream framer with the PLOAM transmit FIFO and the serial-number pair

  hbl_xgtc_us_framer #(
      .Cfg        (Cfg),
      .grant_rsp_t(grant_rsp_t),
      .sdu_req_t  (sdu_req_t),
      .sdu_tuser_t(sdu_tuser_t)
  ) u_us_framer (
      .clk             (clk_line),
      .rst_n           (line_rst_n),
      .onu_id          (onu_id),
      .onu_id_valid    (onu_id_valid),
      .ind             (ind),
      .dying_gasp      (dying_gasp),
      .alloc_head      (alloc_head),
      .alloc_head_valid(alloc_head_valid),
      .alloc_pop       (alloc_pop),
      .grant_rsp_valid (grant_rsp_valid),
      .grant_rsp       (grant_rsp),
      .m_tvalid        (m_us_tvalid),
      .m_tready        (m_us_tready),
      .m_tdata         (m_us_tdata),
      .m_tkeep         (m_us_tkeep),
      .m_tlast         (m_us_tlast),
      .sdu_req_valid   (sdu_req_valid),
      .sdu_req_ready   (sdu_req_ready),
      .sdu_req         (sdu_req),
      .s_sdu_tvalid    (s_sdu_tvalid),
      .s_sdu_tready    (s_sdu_tready),
      .s_sdu_tdata     (s_sdu_tdata),
      .s_sdu_tkeep     (s_sdu_tkeep),
      .s_sdu_tlast     (s_sdu_tlast),
      .s_sdu_tuser     (s_sdu_tuser),
      .ploam_wr_message(ploam_tx_message),
      .ploam_wr_push   (ploam_tx_push),
      .ploam_count     (ploam_tx_count),
      .pair_commit     (pair_commit),
      .wr_delay        (sn_delay),
      .commit_refused  (commit_refused),
      .pair_busy       (pair_busy),
      .default_message (ploam_default),
      .pair_bank       (pair_bank),
      .pair_delay      (pair_delay),
      .pair_take       (pair_take),
      .pair_hold       (pair_hold),
      .events          (us_events),
      .lost_tconts     (lost_tconts),
      .lost_bytes_valid(lost_bytes_valid),
      .lost_bytes_tcont(lost_bytes_tcont),
      .lost_bytes      (lost_bytes)
  );

`ifndef SYNTHESIS
  ap_xgem_quiet_in_reset :
  assert property (@(posedge clk_line) !line_rst_n |-> !m_xgem_tvalid)
  else $error("XGEM stream valid while the line domain is in reset");

  ap_upstream_quiet_in_reset :
  assert property (@(posedge clk_line)
      !line_rst_n |-> !grant_req_valid && !m_us_tvalid && !sdu_req_valid && !s_sdu_tready)
  else $error("upstream port active while the line domain is in reset");

  ap_grant_start_ref :
  assert property (@(posedge clk_line) disable iff (!line_rst_n)
      grant_req_valid |-> grant_req.start_ref)
  else $error("grant offered without the start reference");
`endif

endmodule
