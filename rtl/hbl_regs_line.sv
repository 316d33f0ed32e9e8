module hbl_regs_line #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    parameter type req_t = hbl_regs_pkg::hbl_regs_req_t,
    parameter type rsp_t = hbl_regs_pkg::hbl_regs_rsp_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // clock crossing
    input  logic                         cdc_req,
    input  req_t                         cdc_req_data,
    output logic                         cdc_ack,
    output rsp_t                         cdc_rsp,
    output logic                         cdc_beat,
    output logic                         irq,
    // controls
    output hbl_pkg::hbl_sync_ctrl_t      sync_ctrl,
    output hbl_pkg::hbl_stats_ctrl_t     stats_ctrl,
    output logic                         snapshot,
    // status and events
    input  hbl_pkg::hbl_sync_status_t    sync_status,
    input  hbl_pkg::hbl_sync_event_t     sync_events,
    input  hbl_pkg::hbl_psbd_status_t    psbd_status,
    input  hbl_pkg::hbl_psbd_event_t     psbd_events,
    // frame counts reach software through the counters, not as interrupts
    /* verilator lint_off UNUSEDSIGNAL */
    input  hbl_pkg::hbl_delivery_event_t delivery_events,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hbl_pkg::hbl_stats_counters_t stats_counters,
    input  hbl_pkg::hbl_stats_status_t   stats_status,
    input  hbl_pkg::hbl_stats_event_t    stats_events
);

  import hbl_regs_pkg::*;

  localparam int unsigned BEAT_CYCLES = 4;
  localparam int unsigned DIST_BITS = $bits(sync_ctrl.psync_dist);
  localparam logic [DIST_BITS-1:0] MAX_DIST = DIST_BITS'(Cfg.max_psync_dist);

  function automatic logic [DIST_BITS-1:0] clip_dist(logic [DIST_BITS-1:0] distance);
    return (distance > MAX_DIST) ? MAX_DIST : distance;
  endfunction

  // request synchronizer

  logic req;

  hbl_sync #(
      .WIDTH(1)
  ) u_request_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (cdc_req),
      .q    (req)
  );

  // handshake

  // armed only after the request has been seen low since reset, so a request
  // raised before a line reset is never taken after it
  logic armed;
  logic take;
  logic access_valid;
  logic respond;
  req_t access;

  assign take = req && armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed        <= 1'b0;
      access_valid <= 1'b0;
      respond      <= 1'b0;
      cdc_ack      <= 1'b0;
    end else begin
      if (!req) begin
        armed <= 1'b1;
      end else if (take) begin
        armed <= 1'b0;
      end
      access_valid <= take;
      respond      <= access_valid;
      cdc_ack      <= respond || (cdc_ack && req);
    end
  end

  // heartbeat, one edge every BEAT_CYCLES line cycles

  logic [$clog2(BEAT_CYCLES)-1:0] beat_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count <= '0;
      cdc_beat   <= 1'b0;
    end else begin
      beat_count <= beat_count + 1'b1;
      if (beat_count == '1) begin
        cdc_beat <= !cdc_beat;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      access <= cdc_req_data;
    end
  end

  // access decode

  logic  write_strobe;
  logic  read_strobe;
  data_t wdata;

  assign write_strobe = access_valid && access.write;
  assign read_strobe  = access_valid && !access.write;
  assign wdata        = access.wdata;

  function automatic logic hit(word_t word, addr_t addr);
    return word == word_of(addr);
  endfunction

  // configuration

  localparam hbl_pkg::hbl_sync_ctrl_t SYNC_RESET = '{
      compat: SYNC_CTRL_RESET[SYNC_COMPAT_BIT],
      psync_dist: clip_dist(SYNC_CTRL_RESET[SYNC_PSYNC_DIST_LSB+:DIST_BITS]),
      confirm_count: SYNC_CTRL_RESET[SYNC_CONFIRM_LSB+:3],
      loss_count: SYNC_CTRL_RESET[SYNC_LOSS_LSB+:4],
      los_run: LOS_CTRL_RESET[15:0]
  };

  localparam hbl_pkg::hbl_stats_ctrl_t STATS_RESET = '{
      ber_interval: BER_INTERVAL_RESET[15:0],
      sf_set: SF_SET_RESET,
      sf_clear: SF_CLEAR_RESET,
      sd_set: SD_SET_RESET,
      sd_clear: SD_CLEAR_RESET
  };

  hbl_pkg::hbl_sync_ctrl_t  sync_ctrl_q;
  hbl_pkg::hbl_stats_ctrl_t stats_ctrl_q;
  irq_t                     irq_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_ctrl_q  <= SYNC_RESET;
      stats_ctrl_q <= STATS_RESET;
      irq_enable   <= '0;
    end else if (write_strobe) begin
      if (hit(access.word, REG_SYNC_CTRL)) begin
        sync_ctrl_q.compat        <= wdata[SYNC_COMPAT_BIT];
        sync_ctrl_q.psync_dist    <= clip_dist(wdata[SYNC_PSYNC_DIST_LSB+:DIST_BITS]);
        sync_ctrl_q.confirm_count <= wdata[SYNC_CONFIRM_LSB+:3];
        sync_ctrl_q.loss_count    <= wdata[SYNC_LOSS_LSB+:4];
      end
      if (hit(access.word, REG_LOS_CTRL)) begin
        sync_ctrl_q.los_run <= wdata[15:0];
      end
      if (hit(access.word, REG_BER_INTERVAL)) begin
        stats_ctrl_q.ber_interval <= wdata[15:0];
      end
      if (hit(access.word, REG_SF_SET)) begin
        stats_ctrl_q.sf_set <= wdata;
      end
      if (hit(access.word, REG_SF_CLEAR)) begin
        stats_ctrl_q.sf_clear <= wdata;
      end
      if (hit(access.word, REG_SD_SET)) begin
        stats_ctrl_q.sd_set <= wdata;
      end
      if (hit(access.word, REG_SD_CLEAR)) begin
        stats_ctrl_q.sd_clear <= wdata;
      end
      if (hit(access.word, REG_IRQ_ENABLE)) begin
        irq_enable <= wdata[IRQ_BITS-1:0];
      end
    end
  end

  assign sync_ctrl  = sync_ctrl_q;
  assign stats_ctrl = stats_ctrl_q;

  // snapshot pulse

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot <= 1'b0;
    end else begin
      snapshot <= write_strobe && hit(access.word, REG_SNAPSHOT) && wdata[SNAPSHOT_TAKE_BIT];
    end
  end

  // interrupts

  irq_t events;
  irq_t events_q;
  irq_t irq_status;
  irq_t irq_clear;

  always_comb begin
    events                      = '0;
    events[IRQ_SYNC_GAINED]     = sync_events.sync_gained;
    events[IRQ_FRAME_LOST]      = sync_events.frame_lost;
    events[IRQ_SIGNAL_LOST]     = sync_events.signal_lost;
    events[IRQ_PSYNC_MISSED]    = sync_events.psync_missed;
    events[IRQ_SFC_HEC_FAIL]    = psbd_events.sfc_hec_fail;
    events[IRQ_SFC_JUMP]        = psbd_events.sfc_jump;
    events[IRQ_PONID_HEC_FAIL]  = psbd_events.ponid_hec_fail;
    events[IRQ_PONID_CHANGE]    = psbd_events.ponid_change;
    events[IRQ_FRAME_TRUNCATED] = delivery_events.frame_truncated;
    events[IRQ_UNCORRECTABLE]   = delivery_events.uncorrectable;
    events[IRQ_SF_SET]          = stats_events.sf_set;
    events[IRQ_SF_CLEAR]        = stats_events.sf_clear;
    events[IRQ_SD_SET]          = stats_events.sd_set;
    events[IRQ_SD_CLEAR]        = stats_events.sd_clear;
    events[IRQ_INTERVAL_DONE]   = stats_events.interval_done;
  end

  assign irq_clear = (write_strobe && hit(access.word, REG_IRQ_STATUS)) ? wdata[IRQ_BITS-1:0] : '0;

  // an event that lands with the clearing write wins, so none is lost
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q   <= '0;
      irq_status <= '0;
      irq        <= 1'b0;
    end else begin
      events_q   <= events;
      irq_status <= (irq_status & ~irq_clear) | events_q;
      irq        <= |(irq_status & irq_enable);
    end
  end

  // split reads

  logic [HI_BITS-1:0] sfc_high;
  logic [HI_BITS-1:0] ponid_high;
  logic               ponid_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfc_high    <= '0;
      ponid_high  <= '0;
      ponid_known <= 1'b0;
    end else if (read_strobe) begin
      if (hit(access.word, REG_SFC_LO)) begin
        sfc_high <= psbd_status.last_sfc[DATA_BITS+:HI_BITS];
      end
      if (hit(access.word, REG_PONID_LO)) begin
        ponid_high  <= psbd_status.ponid[DATA_BITS+:HI_BITS];
        ponid_known <= psbd_status.ponid_known;
      end
    end
  end

  // read mux

  data_t rdata;

  always_comb begin
    rdata = '0;
    unique case (access.word)
      word_of(
          REG_SYNC_CTRL
      ): begin
        rdata[SYNC_COMPAT_BIT]                = sync_ctrl_q.compat;
        rdata[SYNC_PSYNC_DIST_LSB+:DIST_BITS] = sync_ctrl_q.psync_dist;
        rdata[SYNC_CONFIRM_LSB+:3]            = sync_ctrl_q.confirm_count;
        rdata[SYNC_LOSS_LSB+:4]               = sync_ctrl_q.loss_count;
      end
      word_of(REG_LOS_CTRL):          rdata[15:0] = sync_ctrl_q.los_run;
      word_of(
          REG_SYNC_STATUS
      ): begin
        rdata[STATUS_STATE_LSB+:2] = sync_status.state;
        rdata[STATUS_LOS_BIT] = sync_status.los;
        rdata[STATUS_OFFSET_LSB+:hbl_pkg::MAX_OFFSET_BITS] = sync_status.bit_offset;
      end
      word_of(REG_SFC_LO):            rdata = psbd_status.last_sfc[DATA_BITS-1:0];
      word_of(REG_SFC_HI):            rdata[HI_BITS-1:0] = sfc_high;
      word_of(REG_PONID_LO):          rdata = psbd_status.ponid[DATA_BITS-1:0];
      word_of(
          REG_PONID_HI
      ): begin
        rdata[HI_BITS-1:0]     = ponid_high;
        rdata[PONID_KNOWN_BIT] = ponid_known;
      end
      word_of(REG_IRQ_STATUS):        rdata[IRQ_BITS-1:0] = irq_status;
      word_of(REG_IRQ_ENABLE):        rdata[IRQ_BITS-1:0] = irq_enable;
      word_of(REG_BER_INTERVAL):      rdata[15:0] = stats_ctrl_q.ber_interval;
      word_of(REG_SF_SET):            rdata = stats_ctrl_q.sf_set;
      word_of(REG_SF_CLEAR):          rdata = stats_ctrl_q.sf_clear;
      word_of(REG_SD_SET):            rdata = stats_ctrl_q.sd_set;
      word_of(REG_SD_CLEAR):          rdata = stats_ctrl_q.sd_clear;
      word_of(
          REG_STATS_STATUS
      ): begin
        rdata[STATS_SF_BIT] = stats_status.sf;
        rdata[STATS_SD_BIT] = stats_status.sd;
      end
      word_of(REG_CORRECTED_SYMBOLS): rdata = stats_counters.corrected_symbols;
      word_of(REG_CORRECTED_BITS):    rdata = stats_counters.corrected_bits;
      word_of(REG_UNCORRECTABLE_CWS): rdata = stats_counters.uncorrectable_cws;
      word_of(REG_FRAMES_DELIVERED):  rdata = stats_counters.frames_delivered;
      word_of(REG_FRAMES_DISCARDED):  rdata = stats_counters.frames_discarded;
      word_of(REG_FRAMES_TRUNCATED):  rdata = stats_counters.frames_truncated;
      word_of(REG_PSYNC_MISSED):      rdata = stats_counters.psync_missed;
      word_of(REG_SFC_HEC_FAILS):     rdata = stats_counters.sfc_hec_fails;
      word_of(REG_PONID_HEC_FAILS):   rdata = stats_counters.ponid_hec_fails;
      word_of(REG_SFC_JUMPS):         rdata = stats_counters.sfc_jumps;
      word_of(REG_BER_LAST):          rdata = stats_counters.ber_last;
      default:                        rdata = '0;
    endcase
  end

  // registered one cycle ahead of the acknowledge
  always_ff @(posedge clk) begin
    if (read_strobe) begin
      cdc_rsp.rdata <= rdata;
    end
  end

`ifndef SYNTHESIS
  ap_take_once :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> !take)
  else $error("one request taken twice");

  ap_ack_held :
  assert property (@(posedge clk) disable iff (!rst_n) cdc_ack && req |=> cdc_ack)
  else $error("acknowledge dropped while the request is up");

  ap_ack_after_access :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(cdc_ack) |-> $past(respond))
  else $error("acknowledge without an access");

  ap_response_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cdc_ack && $past(
      cdc_ack
  ) |-> $stable(
      cdc_rsp
  ))
  else $error("response changed under the acknowledge");

  ap_one_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> !(access_valid || respond || cdc_ack))
  else $error("request taken while an access is in flight");

  ap_snapshot_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) snapshot |=> !snapshot)
  else $error("snapshot longer than one cycle");

  ap_dist_clipped :
  assert property (@(posedge clk) disable iff (!rst_n) sync_ctrl.psync_dist <= MAX_DIST)
  else $error("psync distance above the build maximum");
`endif

endmodule
