module hbl_ds_stats #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64
) (
    input  logic                         clk,
    // rst_n also disables the checks at the end of the module
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  hbl_pkg::hbl_stats_ctrl_t     ctrl,
    input  logic                         snapshot,
    input  hbl_pkg::hbl_cw_stat_t        cw_stat,
    input  hbl_pkg::hbl_delivery_event_t delivery_events,
    input  hbl_pkg::hbl_sync_event_t     sync_events,
    input  hbl_pkg::hbl_psbd_event_t     psbd_events,
    output hbl_pkg::hbl_stats_counters_t counters,
    output hbl_pkg::hbl_stats_status_t   status,
    output hbl_pkg::hbl_stats_event_t    events
);

  import hbl_pkg::*;

  localparam int unsigned COUNT_BITS = 32;
  localparam int unsigned STEP_BITS = 8;
  localparam int unsigned ERROR_BITS = 9;
  localparam int unsigned FRAME_BITS = 16;

  // the delivery reports a frame at its TLAST, but the statistics of its
  // last codeword follow after the parity words, so the interval closes late
  localparam int unsigned FRAME_DELAY = cw_parity_words(Cfg) + 2;

  localparam int unsigned CNT_CORRECTED_SYMBOLS = 0;
  localparam int unsigned CNT_CORRECTED_BITS = 1;
  localparam int unsigned CNT_UNCORRECTABLE_CWS = 2;
  localparam int unsigned CNT_FRAMES_DELIVERED = 3;
  localparam int unsigned CNT_FRAMES_DISCARDED = 4;
  localparam int unsigned CNT_FRAMES_TRUNCATED = 5;
  localparam int unsigned CNT_PSYNC_MISSED = 6;
  localparam int unsigned CNT_SFC_HEC_FAILS = 7;
  localparam int unsigned CNT_PONID_HEC_FAILS = 8;
  localparam int unsigned CNT_SFC_JUMPS = 9;
  localparam int unsigned COUNTERS = 10;

  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic [STEP_BITS-1:0] step_t;
  typedef logic [ERROR_BITS-1:0] error_t;
  typedef logic [FRAME_BITS-1:0] frames_t;

  localparam error_t UNCORRECTABLE_WEIGHT = error_t'(128);

  // stage 1: register the increments

  step_t  [   COUNTERS-1:0] step_q;
  error_t                   error_q;
  logic   [FRAME_DELAY-1:0] frame_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q        <= '0;
      error_q       <= '0;
      frame_delay_q <= '0;
    end else begin
      step_q[CNT_CORRECTED_SYMBOLS] <= cw_stat.valid ? step_t'(cw_stat.symbols) : '0;
      step_q[CNT_CORRECTED_BITS]    <= cw_stat.valid ? cw_stat.bits : '0;
      step_q[CNT_UNCORRECTABLE_CWS] <= step_t'(cw_stat.valid && cw_stat.uncorrectable);
      step_q[CNT_FRAMES_DELIVERED]  <= step_t'(delivery_events.frame_delivered);
      step_q[CNT_FRAMES_DISCARDED]  <= step_t'(delivery_events.frame_discarded);
      step_q[CNT_FRAMES_TRUNCATED]  <= step_t'(delivery_events.frame_truncated);
      step_q[CNT_PSYNC_MISSED]      <= step_t'(sync_events.psync_missed);
      step_q[CNT_SFC_HEC_FAILS]     <= step_t'(psbd_events.sfc_hec_fail);
      step_q[CNT_PONID_HEC_FAILS]   <= step_t'(psbd_events.ponid_hec_fail);
      step_q[CNT_SFC_JUMPS]         <= step_t'(psbd_events.sfc_jump);

      error_q                       <= '0;
      if (cw_stat.valid) begin
        error_q <= error_t'(cw_stat.bits) + (cw_stat.uncorrectable ? UNCORRECTABLE_WEIGHT : '0);
      end

      frame_delay_q <= {
        frame_delay_q[FRAME_DELAY-2:0],
        delivery_events.frame_delivered || delivery_events.frame_discarded
      };
    end
  end

  // stage 2: live counters and their snapshot copies

  count_t [COUNTERS-1:0] live_q;
  count_t [COUNTERS-1:0] copy_q;
  count_t                ber_last_q;
  count_t                ber_copy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      for (int i = 0; i < COUNTERS; i++) begin
        live_q[i] <= live_q[i] + count_t'(step_q[i]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_q     <= '0;
      ber_copy_q <= '0;
    end else if (snapshot) begin
      copy_q     <= live_q;
      ber_copy_q <= ber_last_q;
    end
  end

  assign counters.corrected_symbols = copy_q[CNT_CORRECTED_SYMBOLS];
  assign counters.corrected_bits    = copy_q[CNT_CORRECTED_BITS];
  assign counters.uncorrectable_cws = copy_q[CNT_UNCORRECTABLE_CWS];
  assign counters.frames_delivered  = copy_q[CNT_FRAMES_DELIVERED];
  assign counters.frames_discarded  = copy_q[CNT_FRAMES_DISCARDED];
  assign counters.frames_truncated  = copy_q[CNT_FRAMES_TRUNCATED];
  assign counters.psync_missed      = copy_q[CNT_PSYNC_MISSED];
  assign counters.sfc_hec_fails     = copy_q[CNT_SFC_HEC_FAILS];
  assign counters.ponid_hec_fails   = copy_q[CNT_PONID_HEC_FAILS];
  assign counters.sfc_jumps         = copy_q[CNT_SFC_JUMPS];
  assign counters.ber_last          = ber_copy_q;

  // stage 2: bit-error interval

  // the error count saturates instead of wrapping, because a wrapped count
  // would read as a clean interval during the worst error bursts
  logic                   frame_end;
  logic                   interval_on;
  logic                   interval_end;
  logic    [COUNT_BITS:0] error_sum;
  count_t                 error_total;
  count_t                 error_count_q;
  frames_t                frames_q;
  frames_t                frames_next;
  logic                   closed_q;

  assign frame_end    = frame_delay_q[FRAME_DELAY-1];
  assign interval_on  = ctrl.ber_interval != '0;
  assign frames_next  = frames_q + 1'b1;
  assign interval_end = interval_on && frame_end && frames_next >= ctrl.ber_interval;
  assign error_sum    = {1'b0, error_count_q} + (COUNT_BITS + 1)'(error_q);
  assign error_total  = error_sum[COUNT_BITS] ? '1 : error_sum[COUNT_BITS-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_count_q <= '0;
      frames_q      <= '0;
      ber_last_q    <= '0;
      closed_q      <= 1'b0;
    end else begin
      closed_q <= interval_end;
      if (!interval_on) begin
        error_count_q <= '0;
        frames_q      <= '0;
      end else if (interval_end) begin
        error_count_q <= '0;
        frames_q      <= '0;
        ber_last_q    <= error_total;
      end else begin
        error_count_q <= error_total;
        if (frame_end) begin
          frames_q <= frames_next;
        end
      end
    end
  end

  // stage 3: threshold compares

  logic sf_reach_q;
  logic sf_below_q;
  logic sd_reach_q;
  logic sd_below_q;
  logic compared_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_reach_q <= 1'b0;
      sf_below_q <= 1'b0;
      sd_reach_q <= 1'b0;
      sd_below_q <= 1'b0;
      compared_q <= 1'b0;
    end else begin
      sf_reach_q <= ber_last_q >= ctrl.sf_set;
      sf_below_q <= ber_last_q <= ctrl.sf_clear;
      sd_reach_q <= ber_last_q >= ctrl.sd_set;
      sd_below_q <= ber_last_q <= ctrl.sd_clear;
      compared_q <= closed_q;
    end
  end

  // stage 4: signal fail and degrade

  logic sf_set;
  logic sf_clear;
  logic sd_set;
  logic sd_clear;

  assign sf_set   = compared_q && !status.sf && sf_reach_q;
  assign sf_clear = compared_q && status.sf && sf_below_q;
  assign sd_set   = compared_q && !status.sd && sd_reach_q;
  assign sd_clear = compared_q && status.sd && sd_below_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status <= '0;
      events <= '0;
    end else begin
      if (sf_set || sf_clear) begin
        status.sf <= sf_set;
      end
      if (sd_set || sd_clear) begin
        status.sd <= sd_set;
      end
      events.interval_done <= compared_q;
      events.sf_set        <= sf_set;
      events.sf_clear      <= sf_clear;
      events.sd_set        <= sd_set;
      events.sd_clear      <= sd_clear;
    end
  end

`ifndef SYNTHESIS
  logic unused_events;
  assign unused_events = ^{
    sync_events.sync_gained,
    sync_events.frame_lost,
    sync_events.signal_lost,
    psbd_events.ponid_change,
    delivery_events.uncorrectable
  };

  ap_interval_off_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      !interval_on |=> frames_q == '0 && error_count_q == '0)
  else $error("bit-error interval runs while disabled");

  ap_sf_set_edge :
  assert property (@(posedge clk) disable iff (!rst_n) events.sf_set == $rose(status.sf))
  else $error("signal fail rose without its event");

  ap_sf_clear_edge :
  assert property (@(posedge clk) disable iff (!rst_n) events.sf_clear == $fell(status.sf))
  else $error("signal fail fell without its event");

  ap_sd_set_edge :
  assert property (@(posedge clk) disable iff (!rst_n) events.sd_set == $rose(status.sd))
  else $error("signal degrade rose without its event");

  ap_sd_clear_edge :
  assert property (@(posedge clk) disable iff (!rst_n) events.sd_clear == $fell(status.sd))
  else $error("signal degrade fell without its event");

  ap_change_at_interval :
  assert property (@(posedge clk) disable iff (!rst_n)
      events.sf_set || events.sf_clear || events.sd_set || events.sd_clear |->
      events.interval_done)
  else $error("flag change outside an interval end");

  ap_count_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      interval_on && !interval_end && error_count_q == '1 |=> error_count_q == '1 || !interval_on)
  else $error("saturated error count wrapped");
`endif

endmodule
