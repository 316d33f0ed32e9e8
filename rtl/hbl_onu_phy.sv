module hbl_onu_phy #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    parameter type grant_req_t = hbl_pkg::hbl_grant_req_t,
    parameter type grant_rsp_t = hbl_pkg::hbl_grant_rsp_t,
    localparam int unsigned W = Cfg.width,
    localparam int unsigned US_W = 2 * Cfg.width,
    localparam int unsigned US_LANES = US_W / 32
) (
    // line domain
    input  logic                   clk_line,
    input  logic                   rst_line_n,
    output logic                   line_active,
    // SerDes receive
    input  logic [          W-1:0] rx_data,
    input  logic                   rx_sd,
    output logic                   rx_slip,
    // SerDes transmit
    output logic [          W-1:0] tx_data,
    output logic [          W-1:0] tx_en,
    input  logic                   tx_strobe,
    // downstream XGTC frame
    output logic                   m_axis_tvalid,
    output logic [          W-1:0] m_axis_tdata,
    output logic                   m_axis_tlast,
    output hbl_pkg::hbl_ds_tuser_t m_axis_tuser,
    // upstream grants
    input  logic                   grant_req_valid,
    output logic                   grant_req_ready,
    input  grant_req_t             grant_req,
    output logic                   grant_rsp_valid,
    output grant_rsp_t             grant_rsp,
    // upstream payload
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,
    input  logic [       US_W-1:0] s_axis_tdata,
    input  logic [   US_LANES-1:0] s_axis_tkeep,
    input  logic                   s_axis_tlast,
    // time of day
    output logic                   pps,
    output logic [           47:0] tod_sec,
    output logic [           29:0] tod_ns,
    // APB4
    input  logic                   pclk,
    input  logic                   presetn,
    input  logic [           11:0] paddr,
    input  logic                   psel,
    input  logic                   penable,
    input  logic                   pwrite,
    input  logic [           31:0] pwdata,
    input  logic [            3:0] pstrb,
    input  logic [            2:0] pprot,
    output logic [           31:0] prdata,
    output logic                   pready,
    output logic                   pslverr,
    output logic                   irq
);

  // line reset

  logic line_rst_n;

  hbl_reset_sync u_line_reset_sync (
      .clk       (clk_line),
      .rst_n     (rst_line_n),
      .rst_sync_n(line_rst_n)
  );

  always_ff @(posedge clk_line or negedge line_rst_n) begin
    if (!line_rst_n) begin
      line_active <= 1'b0;
    end else begin
      line_active <= 1'b1;
    end
  end

  // registers

  hbl_pkg::hbl_sync_ctrl_t      sync_ctrl;
  hbl_pkg::hbl_stats_ctrl_t     stats_ctrl;
  logic                         snapshot;
  hbl_pkg::hbl_sync_status_t    sync_status;
  hbl_pkg::hbl_sync_event_t     sync_events;
  hbl_pkg::hbl_psbd_status_t    psbd_status;
  hbl_pkg::hbl_psbd_event_t     psbd_events;
  hbl_pkg::hbl_delivery_event_t delivery_events;
  hbl_pkg::hbl_stats_counters_t stats_counters;
  hbl_pkg::hbl_stats_status_t   stats_status;
  hbl_pkg::hbl_stats_event_t    stats_events;

  hbl_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .pclk           (pclk),
      .presetn        (presetn),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq),
      .clk_line       (clk_line),
      .rst_line_n     (line_rst_n),
      .sync_ctrl      (sync_ctrl),
      .stats_ctrl     (stats_ctrl),
      .snapshot       (snapshot),
      .sync_status    (sync_status),
      .sync_events    (sync_events),
      .psbd_status    (psbd_status),
      .psbd_events    (psbd_events),
      .delivery_events(delivery_events),
      .stats_counters (stats_counters),
      .stats_status   (stats_status),
      .stats_events   (stats_events)
  );

  // downstream: alignment and frame sync

  localparam int unsigned OFFSET_BITS = hbl_pkg::offset_bits(Cfg);
  localparam int unsigned PICKS = hbl_pkg::SYNC_CANDIDATES;

  logic compat;
  logic [W-1:0] match;
  logic [PICKS-1:0] pick_valid;
  logic [PICKS-1:0][OFFSET_BITS-1:0] pick_offset;
  logic next_sd;
  logic next_flat;
  logic [W-1:0] word;
  logic [OFFSET_BITS-1:0] slip_offset;
  logic hunting;
  logic [OFFSET_BITS-1:0] sel_offset;
  logic slip_load;
  logic [OFFSET_BITS-1:0] slip_count;

  hbl_aligner #(
      .Cfg(Cfg)
  ) u_aligner (
      .clk        (clk_line),
      .rst_n      (line_rst_n),
      .ctrl       (sync_ctrl),
      .rx_data    (rx_data),
      .rx_sd      (rx_sd),
      .rx_slip    (rx_slip),
      .compat     (compat),
      .match      (match),
      .pick_valid (pick_valid),
      .pick_offset(pick_offset),
      .next_sd    (next_sd),
      .next_flat  (next_flat),
      .word       (word),
      .slip_offset(slip_offset),
      .hunting    (hunting),
      .sel_offset (sel_offset),
      .slip_load  (slip_load),
      .slip_count (slip_count)
  );

  logic [W-1:0] sync_data;
  hbl_pkg::hbl_ds_side_t sync_side;
  hbl_pkg::hbl_ds_loss_t loss;

  hbl_frame_sync #(
      .Cfg(Cfg)
  ) u_frame_sync (
      .clk        (clk_line),
      .rst_n      (line_rst_n),
      .ctrl       (sync_ctrl),
      .compat     (compat),
      .match      (match),
      .pick_valid (pick_valid),
      .pick_offset(pick_offset),
      .next_sd    (next_sd),
      .next_flat  (next_flat),
      .word       (word),
      .slip_offset(slip_offset),
      .hunting    (hunting),
      .sel_offset (sel_offset),
      .slip_load  (slip_load),
      .slip_count (slip_count),
      .out_data   (sync_data),
      .out_side   (sync_side),
      .loss       (loss),
      .status     (sync_status),
      .events     (sync_events)
  );

  // downstream: PSBd and descrambler

  logic [W-1:0] psbd_data;
  hbl_pkg::hbl_ds_side_t psbd_side;
  logic [hbl_pkg::SFC_BITS-1:0] frame_sfc;
  hbl_pkg::hbl_frame_info_t frame_info;

  hbl_psbd_decoder #(
      .Cfg(Cfg)
  ) u_psbd_decoder (
      .clk       (clk_line),
      .rst_n     (line_rst_n),
      .in_data   (sync_data),
      .in_side   (sync_side),
      .out_data  (psbd_data),
      .out_side  (psbd_side),
      .out_sfc   (frame_sfc),
      .frame_info(frame_info),
      .status    (psbd_status),
      .events    (psbd_events)
  );

  logic [W-1:0] plain_data;
  hbl_pkg::hbl_ds_side_t plain_side;

  hbl_descrambler #(
      .Cfg(Cfg)
  ) u_descrambler (
      .clk     (clk_line),
      .rst_n   (line_rst_n),
      .in_data (psbd_data),
      .in_side (psbd_side),
      .in_sfc  (frame_sfc),
      .out_data(plain_data),
      .out_side(plain_side)
  );

  // downstream: RS(248,216) decoder

  logic [W-1:0] decoded_data;
  hbl_pkg::hbl_ds_side_t decoded_side;
  hbl_pkg::hbl_cw_status_t decoded_status;
  hbl_pkg::hbl_cw_stat_t decoded_cw_stat;

  hbl_rs_decoder #(
      .Cfg(Cfg)
  ) u_rs_decoder (
      .clk       (clk_line),
      .rst_n     (line_rst_n),
      .in_data   (plain_data),
      .in_side   (plain_side),
      .out_data  (decoded_data),
      .out_side  (decoded_side),
      .out_status(decoded_status),
      .cw_stat   (decoded_cw_stat)
  );

  // downstream: delivery and statistics

  hbl_pkg::hbl_cw_stat_t delivered_cw_stat;

  hbl_ds_delivery #(
      .Cfg(Cfg)
  ) u_ds_delivery (
      .clk          (clk_line),
      .rst_n        (line_rst_n),
      .in_data      (decoded_data),
      .in_side      (decoded_side),
      .in_status    (decoded_status),
      .in_cw_stat   (decoded_cw_stat),
      .frame_info   (frame_info),
      .loss         (loss),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .cw_stat      (delivered_cw_stat),
      .events       (delivery_events)
  );

  hbl_ds_stats #(
      .Cfg(Cfg)
  ) u_ds_stats (
      .clk            (clk_line),
      .rst_n          (line_rst_n),
      .ctrl           (stats_ctrl),
      .snapshot       (snapshot),
      .cw_stat        (delivered_cw_stat),
      .delivery_events(delivery_events),
      .sync_events    (sync_events),
      .psbd_events    (psbd_events),
      .counters       (stats_counters),
      .status         (stats_status),
      .events         (stats_events)
  );

  // upstream and time of day are not built: their outputs idle

  assign tx_data = '0;
  assign tx_en = '0;
  assign grant_req_ready = 1'b0;
  assign grant_rsp_valid = 1'b0;
  assign grant_rsp = '0;
  assign s_axis_tready = 1'b0;
  assign pps = 1'b0;
  assign tod_sec = '0;
  assign tod_ns = '0;

  // inputs of the units that are not built yet
  logic unused_inputs;
  assign unused_inputs = ^{tx_strobe, grant_req_valid, grant_req, s_axis_tvalid, s_axis_tdata,
                           s_axis_tkeep, s_axis_tlast, pprot};

endmodule
