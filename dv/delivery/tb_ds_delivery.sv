module tb_ds_delivery #(
    parameter int unsigned WIDTH = 64
);

  import hbl_pkg::*;

  localparam hbl_cfg_t CFG = (WIDTH == 32) ? HBL_CFG_XGSPON_W32 : HBL_CFG_XGSPON_W64;
  localparam int W = int'(CFG.width);
  localparam int P = int'(cw_words(CFG));
  localparam int DATA_WORDS = int'(cw_data_words(CFG));
  localparam int PSBD_WORDS = int'(psbd_words(CFG));
  localparam int FULL_FRAME_CWS = int'(CW_PER_FRAME);
  localparam int TAGS = 2 ** FRAME_TAG_BITS;
  localparam int DRAIN_CYCLES = 120;
  localparam int MAX_LEAD = 400;
  localparam int MIN_LEAD = 3 * P + 10;
  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;
  localparam int unsigned UNCORRECTABLE_WEIGHT = 128;

  typedef struct packed {
    logic [W-1:0]   data;
    hbl_ds_side_t   side;
    hbl_cw_status_t status;
  } word_t;

  typedef struct packed {
    logic [W-1:0]  data;
    logic          last;
    hbl_ds_tuser_t user;
  } beat_t;

  typedef struct packed {
    logic [31:0]       ber;
    hbl_stats_event_t  events;
    hbl_stats_status_t status;
  } interval_t;

  // clock, reset and watchdog

  logic        clk;
  logic        rst_n;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      end
    end
  end

  // device under test

  logic                [W-1:0] in_data;
  hbl_ds_side_t                in_side;
  hbl_cw_status_t              in_status;
  hbl_cw_stat_t                in_cw_stat;
  hbl_frame_info_t             frame_info;
  hbl_ds_loss_t                loss;
  logic                        m_axis_tvalid;
  logic                [W-1:0] m_axis_tdata;
  logic                        m_axis_tlast;
  hbl_ds_tuser_t               m_axis_tuser;
  hbl_cw_stat_t                delivered_cw_stat;
  hbl_delivery_event_t         delivery_events;
  hbl_stats_ctrl_t             ctrl;
  logic                        snapshot;
  hbl_sync_event_t             sync_events;
  hbl_psbd_event_t             psbd_events;
  hbl_stats_counters_t         counters;
  hbl_stats_status_t           stats_status;
  hbl_stats_event_t            stats_events;

  hbl_ds_delivery #(
      .Cfg(CFG)
  ) u_delivery (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_data      (in_data),
      .in_side      (in_side),
      .in_status    (in_status),
      .in_cw_stat   (in_cw_stat),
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
      .Cfg(CFG)
  ) u_stats (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl           (ctrl),
      .snapshot       (snapshot),
      .cw_stat        (delivered_cw_stat),
      .delivery_events(delivery_events),
      .sync_events    (sync_events),
      .psbd_events    (psbd_events),
      .counters       (counters),
      .status         (stats_status),
      .events         (stats_events)
  );

  // stimulus timeline of one phase, indexed by cycle

  word_t           wave           [   $];
  hbl_frame_info_t info_at        [int];
  hbl_ds_loss_t    loss_at        [int];
  hbl_cw_stat_t    stat_at        [int];
  hbl_sync_event_t sync_at        [int];
  hbl_psbd_event_t psbd_at        [int];
  int              last_info_time;
  int              resync_time;
  int              tag_free_time  [TAGS];
  int              tag;

  // expected results

  beat_t           expected       [   $];
  interval_t       intervals      [   $];

  int unsigned exp_symbols, exp_bits, exp_uncorrectable;
  int unsigned exp_delivered, exp_discarded, exp_truncated;
  int unsigned exp_psync_missed, exp_sfc_hec_fails, exp_ponid_hec_fails, exp_sfc_jumps;
  int unsigned exp_ber_last;
  int unsigned ber_frames, ber_count;
  bit model_sf, model_sd;

  int unsigned seen_delivered, seen_truncated, seen_discarded, seen_uncorrectable, seen_beats;
  int unsigned seen_intervals;
  int unsigned cover_sf_set, cover_sf_clear, cover_sd_set, cover_sd_clear;
  int unsigned cover_sf_set_equal, cover_sf_clear_equal, cover_sd_set_equal, cover_sd_clear_equal;
  int unsigned cover_stale, cover_early_stat, cover_late_info;
  int unsigned cover_lost_word[P];

  bit snap_main, snap_ber, snap_sampled, ber_check, checking;
  logic [31:0] ber_pending;
  hbl_stats_counters_t copies;

  assign snapshot = snap_main || snap_ber;

  initial begin
    forever begin
      @(posedge clk);
      snap_sampled <= snapshot;
    end
  end

  // stimulus helpers

  function automatic word_t idle_word();
    word_t word;
    word = '0;
    word.data = W'({$urandom, $urandom});
    return word;
  endfunction

  function automatic void pick_errors(input int level, output int symbols, output int bits,
                                      output bit uncorrectable);
    uncorrectable = 1'b0;
    symbols = 0;
    case (level)
      0: symbols = ($urandom_range(0, 9) == 0) ? int'($urandom_range(1, 2)) : 0;
      1: begin
        uncorrectable = $urandom_range(0, 29) == 0;
        symbols = uncorrectable ? 0 : int'($urandom_range(0, 16));
      end
      2: begin
        uncorrectable = $urandom_range(0, 1) == 0;
        symbols = uncorrectable ? 0 : int'($urandom_range(0, 16));
      end
      default: symbols = 1;
    endcase
    if (level > 2) begin
      bits = symbols;
    end else begin
      bits = (symbols == 0) ? 0 : int'($urandom_range(symbols, 8 * symbols));
    end
  endfunction

  function automatic void ber_frame(input int unsigned errors);
    longint unsigned sum;
    interval_t interval;
    if (ctrl.ber_interval == 0) begin
      ber_frames = 0;
      ber_count  = 0;
      return;
    end
    sum = longint'(ber_count) + longint'(errors);
    ber_count = (sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(sum);
    if (ber_frames + 1 < ctrl.ber_interval) begin
      ber_frames++;
      return;
    end
    interval = '0;
    interval.ber = ber_count;
    interval.events.interval_done = 1'b1;
    if (!model_sf && ber_count >= ctrl.sf_set) begin
      model_sf = 1'b1;
      interval.events.sf_set = 1'b1;
      if (ber_count == ctrl.sf_set) cover_sf_set_equal++;
    end else if (model_sf && ber_count <= ctrl.sf_clear) begin
      model_sf = 1'b0;
      interval.events.sf_clear = 1'b1;
      if (ber_count == ctrl.sf_clear) cover_sf_clear_equal++;
    end
    if (!model_sd && ber_count >= ctrl.sd_set) begin
      model_sd = 1'b1;
      interval.events.sd_set = 1'b1;
      if (ber_count == ctrl.sd_set) cover_sd_set_equal++;
    end else if (model_sd && ber_count <= ctrl.sd_clear) begin
      model_sd = 1'b0;
      interval.events.sd_clear = 1'b1;
      if (ber_count == ctrl.sd_clear) cover_sd_clear_equal++;
    end
    interval.status.sf = model_sf;
    interval.status.sd = model_sd;
    intervals.push_back(interval);
    exp_ber_last = ber_count;
    ber_frames = 0;
    ber_count = 0;
  endfunction

  // a report may come up to three cycles before its codeword, or anywhere in it
  function automatic void place_stat(input int cw_begin, input logic [CORRECTED_BITS-1:0] symbols,
                                     input logic [7:0] bits, input bit uncorrectable);
    hbl_cw_stat_t stat;
    int time_slot;
    stat = '0;
    stat.valid = 1'b1;
    stat.symbols = symbols;
    stat.bits = bits;
    stat.uncorrectable = uncorrectable;
    time_slot = cw_begin + int'($urandom_range(0, P + 2)) - 3;
    if (time_slot < 0 || stat_at.exists(time_slot)) begin
      time_slot = cw_begin + int'($urandom_range(0, P - 1));
    end
    if (time_slot < cw_begin) cover_early_stat++;
    stat_at[time_slot] = stat;
  endfunction

  // timing 0 draws from the decoder's latency range, 1 takes its earliest
  // time and 2 the cycle of the word that must carry TLAST
  // cover points: the word of its codeword at which a delivered frame loses
  // the signal, numbered from 0 at W = 64 and from 100 at W = 32

  int cover_loss_word;

  covergroup cg_ds_loss_words;
    cp_word: coverpoint cover_loss_word {
      bins w64_word[] = {[0 : 30]};
      bins w32_word[] = {[100 : 161]};
    }
  endgroup

  cg_ds_loss_words loss_words = new;

  function automatic int place_loss(input int start, input int floor_time, input int lost_cw,
                                    input int lost_word, input int timing);
    hbl_ds_loss_t lost;
    int first_lost, deadline, earliest, latest, time_slot;
    first_lost = start + lost_cw * P + lost_word;
    earliest = first_lost - 3 * P;
    latest = first_lost - 2 * P + 5;
    deadline = (lost_cw > 0) ? start + (lost_cw - 1) * P + DATA_WORDS - 1 : latest;
    if (latest > deadline) latest = deadline;
    if (earliest <= floor_time) earliest = floor_time + 1;
    if (latest < earliest) latest = earliest;
    case (timing)
      0: time_slot = int'($urandom_range(earliest, latest));
      1: time_slot = earliest;
      default: time_slot = deadline;
    endcase
    while (loss_at.exists(time_slot) && time_slot > floor_time + 1) time_slot--;
    if (loss_at.exists(time_slot)) $fatal(1, "no free cycle for a loss pulse");
    lost = '0;
    lost.valid = 1'b1;
    lost.frame_tag = FRAME_TAG_BITS'(tag);
    lost.complete_cws = CW_INDEX_BITS'(lost_cw);
    loss_at[time_slot] = lost;
    return time_slot;
  endfunction

  function automatic void plan_frame(
      input int cws, input bit discard, input bit lost, input int lost_cw, input int lost_word,
      input int timing, input int gap, input int lead, input bit stale, input int level);
    int start, info_time, earliest_info, complete, frame_errors, loss_time;
    bit info_late;
    logic [SFC_BITS-1:0] sfc;
    hbl_frame_info_t info;

    start = wave.size() + gap;
    if (start < resync_time) start = resync_time;
    earliest_info = last_info_time + 1;
    if (tag_free_time[tag] > earliest_info) earliest_info = tag_free_time[tag];
    if (start - lead < earliest_info) start = earliest_info + lead;
    info_time = start - lead;
    while (wave.size() < start) wave.push_back(idle_word());

    sfc = SFC_BITS'({$urandom, $urandom});
    info = '0;
    info.valid = 1'b1;
    info.frame_tag = FRAME_TAG_BITS'(tag);
    info.sfc = sfc;
    info.sfc_ok = !discard;
    info.ponid = PONID_BITS'({$urandom, $urandom});
    info.ponid_ok = 1'b1;
    info_at[info_time] = info;
    last_info_time = info_time;

    complete = lost ? lost_cw : cws;
    frame_errors = 0;
    for (int c = 0; c < cws; c++) begin
      int words, cw_begin, symbols, bits;
      bit uncorrectable, kept;
      if (lost && c > lost_cw) break;
      words = (lost && c == lost_cw) ? lost_word : P;
      cw_begin = wave.size();
      kept = !discard && c < complete;
      pick_errors(level, symbols, bits, uncorrectable);
      if (words < P) begin
        symbols = 0;
        bits = 0;
        uncorrectable = 1'b1;
      end
      for (int w = 0; w < words; w++) begin
        word_t word;
        beat_t beat;
        word = '0;
        word.data = W'({$urandom, $urandom});
        word.side.valid = 1'b1;
        word.side.cw_start = w == 0;
        word.side.cw_end = w == P - 1;
        word.side.parity = w >= DATA_WORDS;
        word.side.first_cw = c == 0;
        word.side.last_cw = c == cws - 1;
        word.side.discard = discard;
        word.side.frame_tag = FRAME_TAG_BITS'(tag);
        word.status.corrected = CORRECTED_BITS'(symbols);
        word.status.uncorrectable = uncorrectable;
        wave.push_back(word);
        if (kept && w < DATA_WORDS) begin
          beat = '0;
          beat.data = word.data;
          beat.user.sof = c == 0 && w == 0;
          beat.user.sfc = beat.user.sof ? sfc : '0;
          beat.user.cw_index = CW_INDEX_BITS'(c);
          beat.user.corrected = CORRECTED_BITS'(symbols);
          beat.user.uncorrectable = uncorrectable;
          expected.push_back(beat);
        end
      end
      if (words == P) place_stat(cw_begin, CORRECTED_BITS'(symbols), 8'(bits), uncorrectable);
      if (kept) begin
        exp_symbols += symbols;
        exp_bits += bits;
        exp_uncorrectable += uncorrectable;
        frame_errors += bits + (uncorrectable ? UNCORRECTABLE_WEIGHT : 0);
      end
    end

    if (!discard && complete > 0) begin
      expected[expected.size()-1].last = 1'b1;
      expected[expected.size()-1].user.truncated = lost;
      exp_delivered++;
      if (lost) exp_truncated++;
      ber_frame(frame_errors);
    end
    if (discard && !(lost && lost_cw == 0 && lost_word == 0)) begin
      exp_discarded++;
      ber_frame(0);
    end
    // a loss in the first words of codeword 0 can beat the frame's own info
    info_late = lost && lost_cw == 0 && $urandom_range(0, 1) == 0;
    if (lost) begin
      loss_time =
          place_loss(start, info_late ? earliest_info : info_time, lost_cw, lost_word, timing);
      if (!discard && lost_cw > 0) begin
        cover_lost_word[lost_word]++;
        cover_loss_word = W == 32 ? 100 + lost_word : lost_word;
        loss_words.sample();
      end
      if (info_late && loss_time + 1 < start - 1) begin
        info_at.delete(info_time);
        info_time = loss_time + 1 + int'($urandom_range(0, 4));
        if (info_time > start - 1) info_time = start - 1;
        info_at[info_time] = info;
        last_info_time = info_time;
        cover_late_info++;
      end
      resync_time = wave.size() + 3 * P + 1;
    end

    // a loss naming a frame that has already left must change nothing
    tag_free_time[tag] = wave.size() + 10;
    if (stale && !loss_at.exists(wave.size())) begin
      hbl_ds_loss_t late;
      late = '0;
      late.valid = 1'b1;
      late.frame_tag = FRAME_TAG_BITS'(tag);
      late.complete_cws = CW_INDEX_BITS'($urandom_range(0, cws - 1));
      loss_at[wave.size()] = late;
      resync_time = wave.size() + 3 * P + 1;
      cover_stale++;
    end
    tag = (tag + 1) % TAGS;
  endfunction

  function automatic void plan_random_frame(input int max_cws, input int level);
    int cws, lost_cw;
    bit discard, lost;
    cws = int'($urandom_range(1, max_cws));
    discard = $urandom_range(0, 6) == 0;
    lost = $urandom_range(0, 3) == 0;
    lost_cw = int'($urandom_range(0, cws - 1));
    plan_frame(cws, discard, lost, lost_cw, int'($urandom_range(0, P - 1)), int'($urandom_range(0, 2
               )), ($urandom_range(0, 1) == 0) ? PSBD_WORDS : PSBD_WORDS + int'($urandom_range(
               0, 300)), int'($urandom_range(MIN_LEAD, MAX_LEAD)), $urandom_range(0, 6) == 0,
               level);
  endfunction

  function automatic void plan_side_events();
    for (int t = 0; t < wave.size(); t++) begin
      if ($urandom_range(0, 199) == 0) begin
        hbl_sync_event_t sync_event;
        hbl_psbd_event_t psbd_event;
        sync_event = 4'($urandom);
        psbd_event = 4'($urandom);
        sync_at[t] = sync_event;
        psbd_at[t] = psbd_event;
        exp_psync_missed += sync_event.psync_missed;
        exp_sfc_hec_fails += psbd_event.sfc_hec_fail;
        exp_ponid_hec_fails += psbd_event.ponid_hec_fail;
        exp_sfc_jumps += psbd_event.sfc_jump;
      end
    end
  endfunction

  // drivers

  task automatic drive_idle();
    in_data = W'({$urandom, $urandom});
    in_side = '0;
    in_status = '0;
    in_cw_stat = '0;
    frame_info = '0;
    loss = '0;
    sync_events = '0;
    psbd_events = '0;
  endtask

  task automatic run_phase(input string name);
    int total;
    plan_side_events();
    total = wave.size() + DRAIN_CYCLES;
    foreach (loss_at[t]) if (t >= total) $fatal(1, "%s: loss planned past the phase", name);
    for (int t = 0; t < total; t++) begin
      @(negedge clk);
      drive_idle();
      if (t < wave.size()) begin
        in_data   = wave[t].data;
        in_side   = wave[t].side;
        in_status = wave[t].status;
      end
      if (info_at.exists(t)) frame_info = info_at[t];
      if (loss_at.exists(t)) loss = loss_at[t];
      if (stat_at.exists(t)) in_cw_stat = stat_at[t];
      if (sync_at.exists(t)) sync_events = sync_at[t];
      if (psbd_at.exists(t)) psbd_events = psbd_at[t];
    end
    @(negedge clk);
    drive_idle();
    if (expected.size() != 0) begin
      $fatal(1, "%s: %0d expected beats never delivered", name, expected.size());
    end
    if (intervals.size() != 0) begin
      $fatal(1, "%s: %0d expected intervals never ended", name, intervals.size());
    end
    wave.delete();
    info_at.delete();
    loss_at.delete();
    stat_at.delete();
    sync_at.delete();
    psbd_at.delete();
    last_info_time = -1;
    resync_time = 0;
    foreach (tag_free_time[i]) tag_free_time[i] = 0;
    $display("phase %s done at cycle %0d: %0d beats, %0d intervals so far", name, cycle,
             seen_beats, seen_intervals);
  endtask

  task automatic set_ctrl(input int unsigned interval, input logic [31:0] sf_set,
                          input logic [31:0] sf_clear, input logic [31:0] sd_set,
                          input logic [31:0] sd_clear);
    @(negedge clk);
    ctrl.ber_interval = 16'(interval);
    ctrl.sf_set = sf_set;
    ctrl.sf_clear = sf_clear;
    ctrl.sd_set = sd_set;
    ctrl.sd_clear = sd_clear;
    if (interval == 0) begin
      ber_frames = 0;
      ber_count  = 0;
    end
    @(negedge clk);
  endtask

  task automatic check_counters(input string name);
    @(negedge clk);
    snap_main = 1'b1;
    @(negedge clk);
    snap_main = 1'b0;
    check_value(name, "corrected_symbols", counters.corrected_symbols, exp_symbols);
    check_value(name, "corrected_bits", counters.corrected_bits, exp_bits);
    check_value(name, "uncorrectable_cws", counters.uncorrectable_cws, exp_uncorrectable);
    check_value(name, "frames_delivered", counters.frames_delivered, exp_delivered);
    check_value(name, "frames_discarded", counters.frames_discarded, exp_discarded);
    check_value(name, "frames_truncated", counters.frames_truncated, exp_truncated);
    check_value(name, "psync_missed", counters.psync_missed, exp_psync_missed);
    check_value(name, "sfc_hec_fails", counters.sfc_hec_fails, exp_sfc_hec_fails);
    check_value(name, "ponid_hec_fails", counters.ponid_hec_fails, exp_ponid_hec_fails);
    check_value(name, "sfc_jumps", counters.sfc_jumps, exp_sfc_jumps);
    check_value(name, "ber_last", counters.ber_last, exp_ber_last);
    if (stats_status.sf != model_sf || stats_status.sd != model_sd) begin
      $fatal(1, "%s: sf/sd %b%b, expected %b%b", name, stats_status.sf, stats_status.sd, model_sf,
             model_sd);
    end
    if (seen_delivered != exp_delivered || seen_truncated != exp_truncated ||
        seen_discarded != exp_discarded || seen_uncorrectable != exp_uncorrectable) begin
      $fatal(
          1,
          "%s: events delivered %0d/%0d truncated %0d/%0d discarded %0d/%0d uncorrectable %0d/%0d",
          name, seen_delivered, exp_delivered, seen_truncated, exp_truncated, seen_discarded,
          exp_discarded, seen_uncorrectable, exp_uncorrectable);
    end
  endtask

  task automatic check_value(input string name, input string field, input logic [31:0] actual,
                             input logic [31:0] wanted);
    if (actual !== wanted) begin
      $fatal(1, "%s: counter %s is %0d, expected %0d", name, field, actual, wanted);
    end
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    checking = 1'b0;
    drive_idle();
    snap_main = 1'b0;
    snap_ber  = 1'b0;
    ber_check = 1'b0;
    repeat (3) @(negedge clk);
    if (m_axis_tvalid !== 1'b0 || counters !== '0 || stats_status !== '0 || stats_events !== '0 ||
        delivery_events !== '0) begin
      $fatal(1, "outputs not at their reset values");
    end
    exp_symbols = 0;
    exp_bits = 0;
    exp_uncorrectable = 0;
    exp_delivered = 0;
    exp_discarded = 0;
    exp_truncated = 0;
    exp_psync_missed = 0;
    exp_sfc_hec_fails = 0;
    exp_ponid_hec_fails = 0;
    exp_sfc_jumps = 0;
    exp_ber_last = 0;
    ber_frames = 0;
    ber_count = 0;
    model_sf = 1'b0;
    model_sd = 1'b0;
    seen_delivered = 0;
    seen_truncated = 0;
    seen_discarded = 0;
    seen_uncorrectable = 0;
    copies = '0;
    last_info_time = -1;
    resync_time = 0;
    foreach (tag_free_time[i]) tag_free_time[i] = 0;
    tag = int'($urandom_range(0, TAGS - 1));
    rst_n = 1'b1;
    checking = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  // checker, sampling between clock edges

  task automatic check_cycle();
    if (m_axis_tvalid) begin
      beat_t beat;
      if (expected.size() == 0) $fatal(1, "unexpected beat at cycle %0d", cycle);
      beat = expected.pop_front();
      if (m_axis_tdata !== beat.data || m_axis_tlast !== beat.last ||
          m_axis_tuser !== beat.user) begin
        $fatal(
            1,
            "beat %0d at cycle %0d: got data %h last %b cw %0d sof %b sfc %h corr %0d unc %b trunc %b, expected data %h last %b cw %0d sof %b sfc %h corr %0d unc %b trunc %b",
            seen_beats, cycle, m_axis_tdata, m_axis_tlast, m_axis_tuser.cw_index, m_axis_tuser.sof,
            m_axis_tuser.sfc, m_axis_tuser.corrected, m_axis_tuser.uncorrectable,
            m_axis_tuser.truncated, beat.data, beat.last, beat.user.cw_index, beat.user.sof,
            beat.user.sfc, beat.user.corrected, beat.user.uncorrectable, beat.user.truncated);
      end
      seen_beats++;
    end
    if (delivery_events.frame_delivered !== (m_axis_tvalid && m_axis_tlast)) begin
      $fatal(1, "frame delivered event apart from TLAST at cycle %0d", cycle);
    end
    if (delivery_events.frame_truncated !==
        (m_axis_tvalid && m_axis_tlast && m_axis_tuser.truncated)) begin
      $fatal(1, "frame truncated event apart from a truncated TLAST at cycle %0d", cycle);
    end
    seen_delivered += delivery_events.frame_delivered;
    seen_truncated += delivery_events.frame_truncated;
    seen_discarded += delivery_events.frame_discarded;
    seen_uncorrectable += delivery_events.uncorrectable;

    // copies move only on a snapshot
    if (snap_sampled) begin
      copies = counters;
    end else if (counters !== copies) begin
      $fatal(1, "counter copies changed without a snapshot at cycle %0d", cycle);
    end

    if (ber_check) begin
      if (counters.ber_last !== ber_pending) begin
        $fatal(1, "BER_LAST %0d, expected %0d at cycle %0d", counters.ber_last, ber_pending, cycle);
      end
      ber_check = 1'b0;
      snap_ber  = 1'b0;
    end

    if (stats_events !== '0) begin
      interval_t interval;
      if (intervals.size() == 0) $fatal(1, "unexpected statistics event at cycle %0d", cycle);
      interval = intervals.pop_front();
      if (stats_events !== interval.events || stats_status !== interval.status) begin
        $fatal(1, "interval %0d: events %b status %b, expected %b %b (count %0d)", seen_intervals,
               stats_events, stats_status, interval.events, interval.status, interval.ber);
      end
      seen_intervals++;
      cover_sf_set += stats_events.sf_set;
      cover_sf_clear += stats_events.sf_clear;
      cover_sd_set += stats_events.sd_set;
      cover_sd_clear += stats_events.sd_clear;
      ber_pending = interval.ber;
      ber_check = 1'b1;
      snap_ber = 1'b1;
    end
  endtask

  initial begin
    forever begin
      @(negedge clk);
      if (checking) check_cycle();
    end
  end

  // test sequence

  initial begin
    rst_n = 1'b0;
    checking = 1'b0;
    snap_main = 1'b0;
    snap_ber = 1'b0;
    ber_check = 1'b0;
    ctrl = '0;
    drive_idle();
    set_ctrl(1, '1, '0, '1, '0);
    apply_reset();

    // full frames (one clean, one cut late, one discarded and cut early), then a short one
    plan_frame(FULL_FRAME_CWS, 1'b0, 1'b0, 0, 0, 0, PSBD_WORDS, MAX_LEAD, 1'b0, 1);
    plan_frame(FULL_FRAME_CWS, 1'b0, 1'b1, int'($urandom_range(600, FULL_FRAME_CWS - 1)),
               int'($urandom_range(0, P - 1)), 0, PSBD_WORDS, MAX_LEAD, 1'b0, 1);
    plan_frame(FULL_FRAME_CWS, 1'b1, 1'b1, 5, 3, 0, 200, MIN_LEAD, 1'b0, 1);
    plan_frame(4, 1'b0, 1'b0, 0, 0, 0, 200, MIN_LEAD, 1'b1, 1);
    run_phase("full");
    check_counters("full");

    // loss at every word of a codeword, at three arrival times
    set_ctrl(3, 2500, 400, 600, 100);
    for (int j = 0; j < P; j++) begin
      int cws;
      cws = int'($urandom_range(2, 5));
      plan_frame(cws, 1'b0, 1'b1, int'($urandom_range(1, cws - 1)), j, j % 3,
                 PSBD_WORDS + int'($urandom_range(0, 40)), int'($urandom_range(MIN_LEAD, MAX_LEAD)),
                 j % 5 == 0, int'($urandom_range(0, 2)));
      if (j % 4 == 0) plan_random_frame(4, int'($urandom_range(0, 2)));
      if (j % 7 == 0) begin
        plan_frame(3, 1'b0, 1'b1, 0, j, j % 3, PSBD_WORDS, MIN_LEAD, 1'b0, 1);
      end
      if (j % 9 == 0) begin
        plan_frame(3, 1'b1, 1'b1, 1, j, j % 3, PSBD_WORDS, MAX_LEAD, 1'b0, 1);
      end
    end
    run_phase("sweep");
    check_counters("sweep");

    // random mix after a reset
    apply_reset();
    set_ctrl(2, 1200, 150, 300, 40);
    for (int f = 0; f < 150; f++) begin
      plan_random_frame(8, (f / 3) % 3);
    end
    run_phase("mixed");
    check_counters("mixed");

    // interval off, then resized in the middle of an interval
    set_ctrl(0, 1200, 150, 300, 40);
    for (int f = 0; f < 8; f++) plan_random_frame(4, 2);
    run_phase("disabled");
    check_counters("disabled");
    set_ctrl(5, 1200, 150, 300, 40);
    for (int f = 0; f < 3; f++) plan_frame(3, 1'b0, 1'b0, 0, 0, 0, PSBD_WORDS, MIN_LEAD, 1'b0, 2);
    run_phase("resize_a");
    set_ctrl(2, 1200, 150, 300, 40);
    for (int f = 0; f < 3; f++) plan_frame(3, 1'b0, 1'b0, 0, 0, 0, PSBD_WORDS, MIN_LEAD, 1'b0, 2);
    run_phase("resize_b");
    check_counters("resize");

    // thresholds met exactly: one corrected bit per codeword, so a frame of
    // n codewords counts n
    set_ctrl(1, 4, 2, 3, 2);
    plan_frame(4, 1'b0, 1'b0, 0, 0, 0, PSBD_WORDS, MIN_LEAD, 1'b0, 3);
    plan_frame(3, 1'b0, 1'b0, 0, 0, 0, PSBD_WORDS, MIN_LEAD, 1'b0, 3);
    plan_frame(2, 1'b0, 1'b0, 0, 0, 0, PSBD_WORDS, MIN_LEAD, 1'b0, 3);
    plan_frame(5, 1'b0, 1'b1, 4, 7, 0, PSBD_WORDS, MIN_LEAD, 1'b0, 3);
    plan_frame(1, 1'b0, 1'b0, 0, 0, 0, PSBD_WORDS, MIN_LEAD, 1'b0, 3);
    plan_frame(3, 1'b0, 1'b0, 0, 0, 0, PSBD_WORDS, MIN_LEAD, 1'b0, 3);
    plan_frame(2, 1'b0, 1'b0, 0, 0, 0, PSBD_WORDS, MIN_LEAD, 1'b0, 3);
    run_phase("edges");
    check_counters("edges");

    // extreme thresholds: degrade sets and clears at every interval
    set_ctrl(1, '1, '0, '0, '1);
    for (int f = 0; f < 3; f++) plan_random_frame(3, 1);
    run_phase("extremes");
    check_counters("extremes");

    // the run must have reached every case it claims to check
    for (int j = 0; j < P; j++) begin
      if (cover_lost_word[j] == 0) $fatal(1, "no truncation with the loss at word %0d", j);
    end
    if (cover_sf_set == 0 || cover_sf_clear == 0 || cover_sd_set == 0 || cover_sd_clear == 0 ||
        cover_sf_set_equal == 0 || cover_sf_clear_equal == 0 || cover_sd_set_equal == 0 ||
        cover_sd_clear_equal == 0 || cover_stale == 0 ||
        cover_early_stat == 0 || cover_late_info == 0 || exp_discarded == 0) begin
      $fatal(
          1,
          "coverage hole: sf %0d/%0d sd %0d/%0d equal %0d/%0d %0d/%0d stale %0d early %0d late %0d",
          cover_sf_set, cover_sf_clear, cover_sd_set, cover_sd_clear, cover_sf_set_equal,
          cover_sf_clear_equal, cover_sd_set_equal, cover_sd_clear_equal, cover_stale,
          cover_early_stat, cover_late_info);
    end
    $display("W=%0d: %0d beats, %0d intervals, %0d cycles", W, seen_beats, seen_intervals, cycle);
    $display("PASS tb_ds_delivery");
    $finish;
  end

endmodule
