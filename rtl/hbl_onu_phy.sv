module hbl_onu_phy #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    parameter type grant_req_t = hbl_pkg::hbl_grant_req_t,
    parameter type grant_rsp_t = hbl_pkg::hbl_grant_rsp_t,
    localparam int unsigned W = Cfg.width,
    localparam int unsigned US_W = 2 * Cfg.width,
    localparam int unsigned US_LANES = US_W / 32
) (
    // line domain
    input  logic                                  clk_line,
    input  logic                                  rst_line_n,
    output logic                                  line_active,
    // SerDes receive
    input  logic                   [       W-1:0] rx_data,
    input  logic                                  rx_sd,
    output logic                                  rx_slip,
    // SerDes transmit
    output logic                   [       W-1:0] tx_data,
    output logic                   [       W-1:0] tx_en,
    input  logic                                  tx_strobe,
    // downstream XGTC frame
    output logic                                  m_axis_tvalid,
    output logic                   [       W-1:0] m_axis_tdata,
    output logic                                  m_axis_tlast,
    output hbl_pkg::hbl_ds_tuser_t                m_axis_tuser,
    // upstream grants
    input  logic                                  grant_req_valid,
    output logic                                  grant_req_ready,
    input  grant_req_t                            grant_req,
    output logic                                  grant_rsp_valid,
    output grant_rsp_t                            grant_rsp,
    // upstream payload
    input  logic                                  s_axis_tvalid,
    output logic                                  s_axis_tready,
    input  logic                   [    US_W-1:0] s_axis_tdata,
    input  logic                   [US_LANES-1:0] s_axis_tkeep,
    input  logic                                  s_axis_tlast,
    // time of day
    output logic                                  pps,
    output logic                   [        47:0] tod_sec,
    output logic                   [        29:0] tod_ns,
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

  logic                                                          tx_force_off;
  hbl_pkg::hbl_sync_ctrl_t                                       sync_ctrl;
  hbl_pkg::hbl_stats_ctrl_t                                      stats_ctrl;
  logic                                                          snapshot;
  hbl_pkg::hbl_sync_status_t                                     sync_status;
  hbl_pkg::hbl_sync_event_t                                      sync_events;
  hbl_pkg::hbl_psbd_status_t                                     psbd_status;
  hbl_pkg::hbl_psbd_event_t                                      psbd_events;
  hbl_pkg::hbl_delivery_event_t                                  delivery_events;
  hbl_pkg::hbl_stats_counters_t                                  stats_counters;
  hbl_pkg::hbl_stats_status_t                                    stats_status;
  hbl_pkg::hbl_stats_event_t                                     stats_events;
  hbl_pkg::hbl_us_ctrl_t                                         us_ctrl;
  hbl_pkg::hbl_us_profile_t     [1:0][hbl_pkg::MAX_PROFILES-1:0] profiles;
  logic                                                          active_bank;
  hbl_pkg::hbl_us_status_t                                       us_status;
  hbl_pkg::hbl_us_event_t                                        us_events;
  hbl_pkg::hbl_us_counters_t                                     us_counters;
  logic                         [1:0]                            bank_in_use;
  hbl_pkg::hbl_tod_ctrl_t                                        tod_ctrl;
  hbl_pkg::hbl_tod_time_t                                        tod_now;
  hbl_pkg::hbl_tod_status_t                                      tod_status;
  logic                                                          tod_capture_event;

  hbl_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .pclk             (pclk),
      .presetn          (presetn),
      .paddr            (paddr),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq),
      .tx_force_off     (tx_force_off),
      .clk_line         (clk_line),
      .rst_line_n       (line_rst_n),
      .sync_ctrl        (sync_ctrl),
      .stats_ctrl       (stats_ctrl),
      .snapshot         (snapshot),
      .sync_status      (sync_status),
      .sync_events      (sync_events),
      .psbd_status      (psbd_status),
      .psbd_events      (psbd_events),
      .delivery_events  (delivery_events),
      .stats_counters   (stats_counters),
      .stats_status     (stats_status),
      .stats_events     (stats_events),
      .us_ctrl          (us_ctrl),
      .profiles         (profiles),
      .active_bank      (active_bank),
      .us_status        (us_status),
      .us_events        (us_events),
      .us_counters      (us_counters),
      .bank_in_use      (bank_in_use),
      .tod_ctrl         (tod_ctrl),
      .tod_now          (tod_now),
      .tod_status       (tod_status),
      .tod_capture_event(tod_capture_event)
  );

  // clock stop as loss of signal

  // the force is raised while the line clock is stopped, so it must already
  // be seen at the first edge after the clock resumes: it clears the
  // synchronizer at once and is released through it on the line clock
  logic clock_running;
  logic rx_signal;

  hbl_reset_sync u_clock_stop_sync (
      .clk       (clk_line),
      .rst_n     (!tx_force_off),
      .rst_sync_n(clock_running)
  );

  assign rx_signal = rx_sd && clock_running;

  // downstream: alignment and frame sync

  localparam int unsigned OFFSET_BITS = hbl_pkg::offset_bits(Cfg);
  localparam int unsigned ARRIVAL_BITS = OFFSET_BITS + 1;
  localparam int unsigned MARK_OFFSET_BITS = hbl_pkg::ARRIVAL_OFFSET_BITS;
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
      .rx_sd      (rx_signal),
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
  logic [ARRIVAL_BITS-1:0] arrival_offset;

  hbl_frame_sync #(
      .Cfg(Cfg)
  ) u_frame_sync (
      .clk           (clk_line),
      .rst_n         (line_rst_n),
      .ctrl          (sync_ctrl),
      .compat        (compat),
      .match         (match),
      .pick_valid    (pick_valid),
      .pick_offset   (pick_offset),
      .next_sd       (next_sd),
      .next_flat     (next_flat),
      .word          (word),
      .slip_offset   (slip_offset),
      .hunting       (hunting),
      .sel_offset    (sel_offset),
      .slip_load     (slip_load),
      .slip_count    (slip_count),
      .out_data      (sync_data),
      .out_side      (sync_side),
      .loss          (loss),
      .status        (sync_status),
      .arrival_offset(arrival_offset),
      .events        (sync_events)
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

  // PSync mark

  // the synchronizer's sof comes a fixed psync_mark_latency() edges after the
  // edge that sampled the PSync's first bit, and the offset is already held
  hbl_pkg::hbl_psync_mark_t psync_mark;

  assign psync_mark.valid          = sync_side.sof;
  assign psync_mark.frame_tag      = sync_side.frame_tag;
  assign psync_mark.arrival_offset = MARK_OFFSET_BITS'(arrival_offset);

  // upstream: time base

  logic [hbl_pkg::US_TIME_BITS-1:0] us_now;
  logic [hbl_pkg::US_TIME_BITS+1:0] line_now;

  hbl_us_timebase #(
      .Cfg(Cfg)
  ) u_us_timebase (
      .clk     (clk_line),
      .rst_n   (line_rst_n),
      .now     (us_now),
      .line_now(line_now)
  );

  // upstream: grant scheduler

  logic                     burst_valid;
  logic                     burst_ready;
  hbl_pkg::hbl_us_burst_t   burst;
  logic                     flush;
  logic                     outcome_valid;
  hbl_pkg::hbl_us_outcome_t outcome;

  hbl_us_grant_sched #(
      .Cfg        (Cfg),
      .grant_req_t(grant_req_t),
      .grant_rsp_t(grant_rsp_t)
  ) u_us_grant_sched (
      .clk            (clk_line),
      .rst_n          (line_rst_n),
      .ctrl           (us_ctrl),
      .now            (us_now),
      .line_now       (line_now),
      .psync_mark     (psync_mark),
      .frame_info     (frame_info),
      .sync_status    (sync_status),
      .grant_req_valid(grant_req_valid),
      .grant_req_ready(grant_req_ready),
      .grant_req      (grant_req),
      .grant_rsp_valid(grant_rsp_valid),
      .grant_rsp      (grant_rsp),
      .profiles       (profiles),
      .active_bank    (active_bank),
      .bank_in_use    (bank_in_use),
      .burst_valid    (burst_valid),
      .burst_ready    (burst_ready),
      .burst          (burst),
      .flush          (flush),
      .outcome_valid  (outcome_valid),
      .outcome        (outcome),
      .snapshot       (snapshot),
      .counters       (us_counters),
      .status         (us_status),
      .events         (us_events)
  );

  // upstream: burst builder

  logic [W-1:0] builder_tx_en;

  hbl_us_burst_builder #(
      .Cfg(Cfg)
  ) u_us_burst_builder (
      .clk          (clk_line),
      .rst_n        (line_rst_n),
      .now          (us_now),
      .tx_strobe    (tx_strobe),
      .burst_valid  (burst_valid),
      .burst_ready  (burst_ready),
      .burst        (burst),
      .flush        (flush),
      .profiles     (profiles),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .tx_data      (tx_data),
      .tx_en        (builder_tx_en),
      .outcome_valid(outcome_valid),
      .outcome      (outcome)
  );

  // the clock-stop force comes from the APB domain and needs no line edge
  assign tx_en = builder_tx_en & ~{W{tx_force_off}};

  // time of day

  hbl_tod #(
      .Cfg(Cfg)
  ) u_tod (
      .clk          (clk_line),
      .rst_n        (line_rst_n),
      .ctrl         (tod_ctrl),
      .psync_mark   (psync_mark),
      .frame_info   (frame_info),
      .sync_status  (sync_status),
      .now          (tod_now),
      .pps          (pps),
      .status       (tod_status),
      .capture_event(tod_capture_event)
  );

  assign tod_sec = tod_now.sec;
  assign tod_ns  = tod_now.ns;

  // APB protection is not checked
  logic unused_pprot;
  assign unused_pprot = ^pprot;

`ifndef SYNTHESIS
  // mark check: the received words psync_mark_latency() edges back hold the
  // PSync at the mark's offset (at offset 0 of the slipped word in
  // compatibility mode), unless the synchronizer counted it as missing
  localparam int unsigned MARK_LATENCY = hbl_pkg::psync_mark_latency(Cfg);
  localparam int unsigned PSYNC_BITS = $bits(hbl_pkg::PSYNC);
  localparam int unsigned MARK_WINDOW = 3 * W;

  logic [MARK_LATENCY:0][W-1:0] rx_history;
  logic psync_missed_q;
  logic [MARK_WINDOW-1:0] mark_window;
  logic [PSYNC_BITS-1:0] mark_bits;
  int unsigned mark_offset;
  int unsigned mark_distance;

  always_ff @(posedge clk_line) begin
    rx_history <= {rx_history[MARK_LATENCY-1:0], rx_data};
    psync_missed_q <= sync_events.psync_missed;
  end

  always_comb begin
    mark_window = {
      rx_history[MARK_LATENCY], rx_history[MARK_LATENCY-1], rx_history[MARK_LATENCY-2]
    };
    mark_offset = compat ? 0 : 32'(sync_status.bit_offset);
    mark_bits = mark_window[MARK_WINDOW-1-mark_offset-:PSYNC_BITS] ^ hbl_pkg::PSYNC;
    mark_distance = $countones(mark_bits);
  end

  ap_psync_mark :
  assert property (@(posedge clk_line) disable iff (!line_rst_n)
      psync_mark.valid && !psync_missed_q |-> mark_distance <= Cfg.max_psync_dist)
  else $error("PSync mark does not point at a PSync");

  ap_mark_offset_stable :
  assert property (@(posedge clk_line) disable iff (!line_rst_n) psync_mark.valid |-> $stable(
      sync_status.bit_offset
  ))
  else $error("PSync mark with an offset that is still changing");

  // The arrival offset is summed from the lock offset one edge after the
  // status offset is loaded, so it settles at the first mark of a sync.
  // From there it must hold until sync is lost.
  logic mark_held_q;

  always_ff @(posedge clk_line or negedge line_rst_n) begin
    if (!line_rst_n) begin
      mark_held_q <= 1'b0;
    end else if (sync_status.state != hbl_pkg::HBL_SYNC_SYNC) begin
      mark_held_q <= 1'b0;
    end else if (psync_mark.valid) begin
      mark_held_q <= 1'b1;
    end
  end

  ap_mark_arrival_stable :
  assert property (@(posedge clk_line) disable iff (!line_rst_n) mark_held_q |-> $stable(
      psync_mark.arrival_offset
  ))
  else $error("PSync mark with an arrival offset that changed in sync");
`endif

endmodule
