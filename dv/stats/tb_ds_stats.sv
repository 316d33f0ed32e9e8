module tb_ds_stats #(
    parameter int unsigned WIDTH = 64
);

  import hbl_pkg::*;

  localparam hbl_cfg_t CFG = (WIDTH == 32) ? HBL_CFG_XGSPON_W32 : HBL_CFG_XGSPON_W64;
  localparam longint unsigned COUNT_MAX = 64'hFFFF_FFFF;
  localparam longint unsigned COUNT_MODULUS = 64'h1_0000_0000;
  localparam longint unsigned UNCORRECTABLE_WEIGHT = 128;
  localparam longint unsigned MAX_SYMBOLS = 16;
  localparam longint unsigned BITS_PER_SYMBOL = 8;
  localparam int unsigned INTERVAL_FRAMES = 2;
  localparam longint unsigned CLOCK_PERIOD = 10;
  // the last codeword's statistics may follow the frame's event by the
  // parity words, so a frame is followed by a gap longer than that
  localparam int unsigned FRAME_GAP = cw_parity_words(CFG) + 24;
  localparam longint unsigned SF_SET = 64'hFFFF_FFFF;
  localparam longint unsigned SF_CLEAR = 1000;
  localparam longint unsigned SD_SET = 50_000;
  localparam longint unsigned SD_CLEAR = 100;

  // clock and device under test

  logic                clk;
  logic                rst_n;
  hbl_stats_ctrl_t     ctrl;
  logic                snapshot;
  hbl_cw_stat_t        cw_stat;
  hbl_delivery_event_t delivery_events;
  hbl_sync_event_t     sync_events;
  hbl_psbd_event_t     psbd_events;
  hbl_stats_counters_t counters;
  hbl_stats_status_t   status;
  hbl_stats_event_t    events;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  hbl_ds_stats #(
      .Cfg(CFG)
  ) u_stats (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl           (ctrl),
      .snapshot       (snapshot),
      .cw_stat        (cw_stat),
      .delivery_events(delivery_events),
      .sync_events    (sync_events),
      .psbd_events    (psbd_events),
      .counters       (counters),
      .status         (status),
      .events         (events)
  );

  // expected values, from the statistics rules

  longint unsigned symbols_total = 0;
  longint unsigned bits_total = 0;
  longint unsigned uncorrectable_total = 0;
  longint unsigned delivered_total = 0;
  longint unsigned discarded_total = 0;
  longint unsigned interval_errors = 0;
  int unsigned     interval_count = 0;
  longint unsigned ber_last = 0;
  bit              sf = 0;
  bit              sd = 0;
  int unsigned     expected_events         [5] = '{0, 0, 0, 0, 0};
  int unsigned     seen_events             [5] = '{0, 0, 0, 0, 0};

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n) begin
        seen_events[0] += int'(events.interval_done);
        seen_events[1] += int'(events.sf_set);
        seen_events[2] += int'(events.sf_clear);
        seen_events[3] += int'(events.sd_set);
        seen_events[4] += int'(events.sd_clear);
      end
    end
  end

  task automatic send_codeword(longint unsigned symbols, bit uncorrectable);
    longint unsigned bits;
    bits = uncorrectable ? 0 : symbols * BITS_PER_SYMBOL;
    @(negedge clk);
    cw_stat.valid         = 1'b1;
    cw_stat.symbols       = uncorrectable ? '0 : CORRECTED_BITS'(symbols);
    cw_stat.bits          = 8'(bits);
    cw_stat.uncorrectable = uncorrectable;
    if (!uncorrectable) begin
      symbols_total += symbols;
      bits_total += bits;
    end
    uncorrectable_total += longint'(uncorrectable);
    interval_errors += bits + (uncorrectable ? UNCORRECTABLE_WEIGHT : 0);
    if (interval_errors > COUNT_MAX) interval_errors = COUNT_MAX;
  endtask

  // the same codeword in each of count cycles, started at a falling edge;
  // one delay covers them all, which keeps the long runs fast
  task automatic repeat_codeword(longint unsigned count, longint unsigned symbols,
                                 bit uncorrectable);
    longint unsigned bits;
    bits = uncorrectable ? 0 : symbols * BITS_PER_SYMBOL;
    cw_stat.valid = 1'b1;
    cw_stat.symbols = uncorrectable ? '0 : CORRECTED_BITS'(symbols);
    cw_stat.bits = 8'(bits);
    cw_stat.uncorrectable = uncorrectable;
    /* verilator lint_off ZERODLY */
    #(CLOCK_PERIOD * count);
    /* verilator lint_on ZERODLY */
    cw_stat = '0;
    if (!uncorrectable) begin
      symbols_total += count * symbols;
      bits_total += count * bits;
    end
    uncorrectable_total += uncorrectable ? count : 0;
    interval_errors += count * (bits + (uncorrectable ? UNCORRECTABLE_WEIGHT : 0));
    if (interval_errors > COUNT_MAX) interval_errors = COUNT_MAX;
  endtask

  // one frame event, then a gap in which its interval may close
  task automatic end_frame(bit discarded);
    @(negedge clk);
    cw_stat = '0;
    delivery_events.frame_delivered = !discarded;
    delivery_events.frame_discarded = discarded;
    @(negedge clk);
    delivery_events = '0;
    if (discarded) discarded_total++;
    else delivered_total++;

    interval_count++;
    if (interval_count == INTERVAL_FRAMES) begin
      ber_last = interval_errors;
      interval_errors = 0;
      interval_count = 0;
      expected_events[0]++;
      if (!sf && ber_last >= SF_SET) begin
        sf = 1;
        expected_events[1]++;
      end else if (sf && ber_last <= SF_CLEAR) begin
        sf = 0;
        expected_events[2]++;
      end
      if (!sd && ber_last >= SD_SET) begin
        sd = 1;
        expected_events[3]++;
      end else if (sd && ber_last <= SD_CLEAR) begin
        sd = 0;
        expected_events[4]++;
      end
    end
    repeat (FRAME_GAP) @(negedge clk);
  endtask

  task automatic check(string name);
    @(negedge clk);
    snapshot = 1'b1;
    @(negedge clk);
    snapshot = 1'b0;
    @(negedge clk);
    if (counters.ber_last !== 32'(ber_last)) begin
      $fatal(1, "%s: BER_LAST is %0d, expected %0d", name, counters.ber_last, ber_last);
    end
    if (counters.corrected_symbols !== 32'(symbols_total % COUNT_MODULUS)) begin
      $fatal(1, "%s: corrected symbols %0d, expected %0d", name, counters.corrected_symbols,
             symbols_total % COUNT_MODULUS);
    end
    if (counters.corrected_bits !== 32'(bits_total % COUNT_MODULUS)) begin
      $fatal(1, "%s: corrected bits %0d, expected %0d", name, counters.corrected_bits,
             bits_total % COUNT_MODULUS);
    end
    if (counters.uncorrectable_cws !== 32'(uncorrectable_total % COUNT_MODULUS)) begin
      $fatal(1, "%s: uncorrectable codewords %0d, expected %0d", name, counters.uncorrectable_cws,
             uncorrectable_total % COUNT_MODULUS);
    end
    if (counters.frames_delivered !== 32'(delivered_total)) begin
      $fatal(1, "%s: frames delivered %0d, expected %0d", name, counters.frames_delivered,
             delivered_total);
    end
    if (counters.frames_discarded !== 32'(discarded_total)) begin
      $fatal(1, "%s: frames discarded %0d, expected %0d", name, counters.frames_discarded,
             discarded_total);
    end
    if ({
          counters.frames_truncated,
          counters.psync_missed,
          counters.sfc_hec_fails,
          counters.ponid_hec_fails,
          counters.sfc_jumps
        } !== '0) begin
      $fatal(1, "%s: a counter without events is not 0", name);
    end
    if (status.sf !== sf || status.sd !== sd) begin
      $fatal(1, "%s: sf/sd %b%b, expected %b%b", name, status.sf, status.sd, sf, sd);
    end
    if (seen_events != expected_events) begin
      $fatal(1, "%s: events (interval, sf set, sf clear, sd set, sd clear) %p, expected %p", name,
             seen_events, expected_events);
    end
    $display("%s: BER_LAST %0d, corrected bits %0d, sf %b sd %b", name, counters.ber_last,
             counters.corrected_bits, status.sf, status.sd);
  endtask

  // an interval of random codewords whose error count stays below limit
  task automatic random_frames(int unsigned codewords, longint unsigned limit);
    for (int unsigned frame = 0; frame < INTERVAL_FRAMES; frame++) begin
      for (int unsigned i = 0; i < codewords; i++) begin
        bit              uncorrectable;
        longint unsigned symbols;
        uncorrectable = $urandom_range(9) == 0;
        symbols = longint'($urandom_range(32'(MAX_SYMBOLS)));
        if (interval_errors + (uncorrectable ? UNCORRECTABLE_WEIGHT : symbols * BITS_PER_SYMBOL)
            < limit) begin
          send_codeword(symbols, uncorrectable);
        end
      end
      end_frame($urandom_range(3) == 0);
    end
  endtask

  initial begin
    longint unsigned worst_codewords;

    rst_n             = 1'b0;
    snapshot          = 1'b0;
    cw_stat           = '0;
    delivery_events   = '0;
    sync_events       = '0;
    psbd_events       = '0;
    ctrl              = '0;
    ctrl.ber_interval = 16'(INTERVAL_FRAMES);
    ctrl.sf_set       = 32'(SF_SET);
    ctrl.sf_clear     = 32'(SF_CLEAR);
    ctrl.sd_set       = 32'(SD_SET);
    ctrl.sd_clear     = 32'(SD_CLEAR);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    random_frames(200, SD_SET);
    check("random interval");

    // worst-case codewords past 2^32 - 1 errors, which also wraps the
    // corrected bit counter, then uncorrectable ones on the saturated count
    worst_codewords = COUNT_MODULUS / (MAX_SYMBOLS * BITS_PER_SYMBOL) + 3000;
    @(negedge clk);
    repeat_codeword(worst_codewords, MAX_SYMBOLS, 0);
    repeat_codeword(1000, 0, 1);
    if (interval_errors != COUNT_MAX) $fatal(1, "the interval did not reach saturation");
    if (bits_total < COUNT_MODULUS) $fatal(1, "the corrected bit counter did not wrap");
    end_frame(0);
    end_frame(1);
    check("saturated interval");

    random_frames(4, SD_CLEAR);
    check("interval after saturation");

    $display("PASS tb_ds_stats W=%0d", WIDTH);
    $finish;
  end

endmodule
