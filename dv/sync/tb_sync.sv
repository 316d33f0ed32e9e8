module tb_sync #(
    parameter int WIDTH = 64
);

  import hbl_pkg::*;

  localparam hbl_cfg_t Cfg = (WIDTH == 32) ? HBL_CFG_XGSPON_W32 : HBL_CFG_XGSPON_W64;
  localparam int W = WIDTH;
  localparam int OFFSET_BITS = offset_bits(Cfg);
  localparam int ARRIVAL_BITS = OFFSET_BITS + 1;
  localparam int PICKS = 4;
  localparam int WPF = words_per_frame(Cfg);
  localparam int PSBD_WORDS = psbd_words(Cfg);
  localparam int CW_WORDS = cw_words(Cfg);
  localparam int CW_DATA_WORDS = cw_data_words(Cfg);
  localparam int FRAME_BITS = WPF * W;
  localparam int PSYNC_WORDS = 64 / W;
  localparam int RING = 256;
  localparam int WATCHDOG_CYCLES = 20_000_000;

  // clock, reset, dut

  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  // the reset is asynchronous in the design and a disable condition in assertions
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  hbl_sync_ctrl_t ctrl;
  logic [W-1:0] rx_data;
  logic rx_sd;
  logic rx_slip;
  logic [W-1:0] out_data;
  hbl_ds_side_t out_side;
  hbl_ds_loss_t loss;
  hbl_sync_status_t status;
  logic [ARRIVAL_BITS-1:0] arrival_offset;
  hbl_sync_event_t events;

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

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hbl_aligner #(
      .Cfg(Cfg)
  ) u_aligner (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctrl       (ctrl),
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

  hbl_frame_sync #(
      .Cfg(Cfg)
  ) u_frame_sync (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl          (ctrl),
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
      .out_data      (out_data),
      .out_side      (out_side),
      .loss          (loss),
      .status        (status),
      .arrival_offset(arrival_offset),
      .events        (events)
  );

  // cover points: state transitions, a loss from sync split by its cause

  typedef enum int {
    HUNT_TO_PRESYNC,
    PRESYNC_TO_SYNC,
    PRESYNC_TO_HUNT,
    SYNC_TO_HUNT_LOF,
    SYNC_TO_HUNT_LOS,
    OTHER_TRANSITION
  } transition_e;

  transition_e cover_transition;
  hbl_sync_state_e cover_state;

  covergroup cg_sync_transitions;
    cp_transition: coverpoint cover_transition {
      bins hunt_to_presync = {HUNT_TO_PRESYNC};
      bins presync_to_sync = {PRESYNC_TO_SYNC};
      bins presync_to_hunt = {PRESYNC_TO_HUNT};
      bins sync_to_hunt_lof = {SYNC_TO_HUNT_LOF};
      bins sync_to_hunt_los = {SYNC_TO_HUNT_LOS};
      bins other = {OTHER_TRANSITION};
    }
  endgroup

  cg_sync_transitions sync_transitions = new;

  always @(negedge clk) begin
    if (!rst_n) begin
      cover_state <= HBL_SYNC_HUNT;
    end else if (status.state != cover_state) begin
      case ({cover_state, status.state})
        {HBL_SYNC_HUNT, HBL_SYNC_PRESYNC} : cover_transition = HUNT_TO_PRESYNC;
        {HBL_SYNC_PRESYNC, HBL_SYNC_SYNC} : cover_transition = PRESYNC_TO_SYNC;
        {HBL_SYNC_PRESYNC, HBL_SYNC_HUNT} : cover_transition = PRESYNC_TO_HUNT;
        {HBL_SYNC_SYNC, HBL_SYNC_HUNT} :
        cover_transition = events.signal_lost || status.los ? SYNC_TO_HUNT_LOS : SYNC_TO_HUNT_LOF;
        default: cover_transition = OTHER_TRANSITION;
      endcase
      sync_transitions.sample();
      cover_state <= status.state;
    end
  end

  // frame content: two frame buffers, PSync errors and decoys planned per frame

  logic [W-1:0] frame_buf[2][WPF];
  int built_frame[2];
  int psync_errors;
  int bad_first;
  int bad_last;
  int decoy_mode;
  int decoy_count;
  int decoy_base[3];
  int decoy_step[3];
  function automatic logic [W-1:0] random_word();
    logic [W-1:0] value;
    for (int i = 0; i < W; i += 32) begin
      value[i+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic void put_psync(logic frame_slot, int bit_position);
    for (int i = 0; i < 64; i++) begin
      int position;
      position = bit_position + i;
      frame_buf[frame_slot][position/W][W-1-(position%W)] = PSYNC[63-i];
    end
  endfunction

  function automatic void build_frame(int frame);
    logic slot;
    logic [63:0] psync_word;
    slot = 1'(frame % 2);
    for (int k = 0; k < WPF; k++) begin
      frame_buf[slot][k] = random_word();
    end

    psync_word = PSYNC;
    if (frame >= bad_first && frame <= bad_last) begin
      psync_word = {$urandom(), $urandom()};
    end else begin
      for (int e = 0; e < psync_errors; e++) begin
        logic [5:0] flip;
        do begin
          flip = 6'($urandom_range(63, 0));
        end while (psync_word[flip] != PSYNC[flip]);
        psync_word[flip] = ~psync_word[flip];
      end
    end
    for (int k = 0; k < PSYNC_WORDS; k++) begin
      frame_buf[slot][k] = psync_word[63-k*W-:W];
    end

    // decoys never touch the PSync and never repeat at the frame spacing
    if (decoy_mode == 1) begin
      for (int r = 0; r < 3; r++) begin
        put_psync(slot, decoy_base[r] + int'(frame) * decoy_step[r]);
      end
    end else if (decoy_mode == 2) begin
      for (int d = 0; d < decoy_count; d++) begin
        put_psync(slot, int'($urandom_range(FRAME_BITS - 65, 64)));
      end
    end
    built_frame[slot] = frame;
  endfunction

  function automatic logic [W-1:0] aligned_word(int j);
    int frame;
    frame = j / WPF;
    if (built_frame[int'(frame%2)] != frame) begin
      build_frame(frame);
    end
    return frame_buf[int'(frame%2)][int'(j%WPF)];
  endfunction

  function automatic void clear_bits(int j, logic [W-1:0] mask);
    logic [W-1:0] value;
    value = aligned_word(j);
    frame_buf[(j/WPF)%2][j%WPF] = value & ~mask;
  endfunction

  // line source: deserializer with a bit phase and slips

  bit stream_on;
  int cur_j;
  int phase;
  int line_count;
  int start_line[RING];
  int start_arrival[RING];
  bit sd_low;
  bit sd_noise;
  bit flat_line;
  int slip_delay[$];
  int slips_seen;
  int slips_applied;
  int last_slip_line;

  // loss of signal as the line sees it
  logic line_los;
  logic prev_last_bit;
  int flat_run;
  int lost_j;
  bit lost_pending;

  initial begin
    forever begin
      @(negedge clk);
      if (!stream_on) begin
        continue;
      end
      begin
        logic [W-1:0] line_word;
        logic [2*W-1:0] pair;
        bit flat;
        bit lost;

        if (rx_slip) begin
          if (line_count - last_slip_line < 32) begin
            $fatal(1, "slips %0d words apart", line_count - last_slip_line);
          end
          last_slip_line = line_count;
          slips_seen++;
          slip_delay.push_back(int'($urandom_range(16, 1)));
        end
        for (int i = 0; i < slip_delay.size(); i++) begin
          slip_delay[i]--;
        end
        // Each slip drops one bit, except the one that brings the slip count
        // back to a multiple of W, which delivers the last W - 1 bits again.
        while (slip_delay.size() > 0 && slip_delay[0] == 0) begin
          void'(slip_delay.pop_front());
          slips_applied++;
          phase++;
          if (phase == W) begin
            phase = 0;
            cur_j++;
          end
          if (slips_applied % W == 0) begin
            cur_j--;
          end
        end

        // a flat line word is written into the frames, so the data check
        // sees the zeros delivered ahead of the loss
        if (flat_line) begin
          clear_bits(cur_j, {W{1'b1}} >> phase);
          clear_bits(cur_j + 1, ~({W{1'b1}} >> phase));
        end
        pair = {aligned_word(cur_j), aligned_word(cur_j + 1)};
        line_word = pair[2*W-1-phase-:W];
        if (sd_low && sd_noise) begin
          line_word = random_word();
        end
        // arrival offset of a word start: slips modulo W plus its position
        if (phase == 0) begin
          start_line[int'(cur_j%RING)] = line_count;
          start_arrival[int'(cur_j%RING)] = slips_applied % W;
        end else begin
          start_line[int'((cur_j+1)%RING)] = line_count;
          start_arrival[int'((cur_j+1)%RING)] = slips_applied % W + W - phase;
        end
        flat = line_word == {W{prev_last_bit}};
        flat_run = flat ? flat_run + 1 : 0;
        lost = sd_low || (ctrl.los_run != 0 && flat_run >= int'(ctrl.los_run));
        if (lost && !line_los) begin
          lost_j = cur_j;
          lost_pending = 1'b1;
        end
        if (lost) begin
          line_los = 1'b1;
        end else if (!flat) begin
          line_los = 1'b0;
        end
        prev_last_bit = line_word[0];

        rx_data = line_word;
        rx_sd = !sd_low;
        cur_j++;
        line_count++;
      end
    end
  end

  // output checker

  int cycle;
  bit prev_valid;
  int expect_j;
  logic [FRAME_TAG_BITS-1:0] frame_tag;
  logic [FRAME_TAG_BITS-1:0] last_sof_tag;
  bit any_sof;
  int cw_done;
  int stop_j;
  int latency;
  int first_sof_frame;
  bit await_sof;
  bit skip_data;
  int count_gained;
  int count_frame_lost;
  int count_signal_lost;
  int count_missed;
  int count_loss;
  int count_words;
  int stop_cycle;
  int hunt_cycle;
  hbl_sync_state_e seen_state;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        continue;
      end
      begin
        if (events.sync_gained) begin
          count_gained++;
          await_sof = 1'b1;
        end
        count_frame_lost += int'(events.frame_lost);
        count_signal_lost += int'(events.signal_lost);
        count_missed += int'(events.psync_missed);

        if (out_side.valid) begin
          int k;
          if (out_side.sof) begin
            if (!prev_valid) begin
              expect_j = ((cur_j - 1) / WPF) * WPF;
              if (cur_j - expect_j > 64) begin
                $fatal(1, "sync declared away from a frame start (word %0d)", cur_j % WPF);
              end
              if (!await_sof) begin
                $fatal(1, "frame output without a sync_gained event");
              end
            end else if (expect_j % WPF != 0) begin
              $fatal(1, "sof at frame word %0d", expect_j % WPF);
            end
            if (await_sof) begin
              first_sof_frame = expect_j / WPF;
              await_sof = 1'b0;
            end
            if (any_sof && out_side.frame_tag != last_sof_tag + 1'b1) begin
              $fatal(1, "frame tag %0d after %0d", out_side.frame_tag, last_sof_tag);
            end
            any_sof = 1'b1;
            last_sof_tag = out_side.frame_tag;
            frame_tag = out_side.frame_tag;
            cw_done = 0;
            if (!skip_data && int'(arrival_offset) != start_arrival[int'(expect_j%RING)]) begin
              $fatal(1, "arrival offset %0d, expected %0d", arrival_offset,
                     start_arrival[int'(expect_j%RING)]);
            end
            if (!compat) begin
              int measured;
              measured = line_count - start_line[int'(expect_j%RING)];
              if (latency < 0) begin
                latency = measured;
              end else if (measured != latency) begin
                $fatal(1, "latency %0d, earlier %0d", measured, latency);
              end
            end
          end else if (!prev_valid) begin
            $fatal(1, "frame output starts without sof");
          end

          k = int'(expect_j % WPF);
          if (!skip_data && out_data !== aligned_word(expect_j)) begin
            $fatal(1, "data at frame word %0d: %h, expected %h", k, out_data, aligned_word(expect_j
                   ));
          end
          if (out_side.sof != (k == 0) || out_side.psbd != (k < PSBD_WORDS) ||
            out_side.frame_tag != frame_tag || out_side.discard) begin
            $fatal(1, "frame fields at word %0d", k);
          end
          if (k >= PSBD_WORDS) begin
            int cw_word;
            int cw_index;
            cw_word  = (k - PSBD_WORDS) % CW_WORDS;
            cw_index = (k - PSBD_WORDS) / CW_WORDS;
            if (out_side.cw_start != (cw_word == 0) || out_side.cw_end != (cw_word == CW_WORDS - 1) ||
              out_side.parity != (cw_word >= CW_DATA_WORDS) ||
              out_side.first_cw != (cw_index == 0) || out_side.last_cw != (cw_index == 626)) begin
              $fatal(1, "codeword fields at word %0d", k);
            end
          end else if (out_side.cw_start || out_side.cw_end || out_side.parity || out_side.first_cw ||
                     out_side.last_cw) begin
            $fatal(1, "codeword fields in the PSBd");
          end
          if (out_side.cw_end) begin
            cw_done++;
          end
          expect_j++;
          count_words++;
        end else if (out_side != '0) begin
          $fatal(1, "sideband set on an invalid word");
        end

        // a drop inside a frame carries a loss report in the same cycle
        if (prev_valid && !out_side.valid) begin
          stop_j = expect_j;
          stop_cycle = cycle;
          if (stop_j % WPF != 0) begin
            if (!loss.valid) begin
              $fatal(1, "frame cut at word %0d without a loss report", stop_j % WPF);
            end
          end else if (loss.valid) begin
            $fatal(1, "loss report after a complete frame");
          end
        end else if (loss.valid) begin
          $fatal(1, "loss report away from a frame cut");
        end
        if (loss.valid) begin
          count_loss++;
          if (int'(loss.complete_cws) != cw_done || loss.frame_tag != frame_tag) begin
            $fatal(1, "loss report %0d codewords tag %0d, expected %0d tag %0d", loss.complete_cws,
                   loss.frame_tag, cw_done, frame_tag);
          end
        end
        if (seen_state == HBL_SYNC_SYNC && status.state != HBL_SYNC_SYNC) begin
          hunt_cycle = cycle;
        end
        seen_state = status.state;
        prev_valid = out_side.valid;
      end
    end
  end

  // test steps

  task automatic set_defaults();
    ctrl.compat = 1'b0;
    ctrl.psync_dist = 3'd2;
    ctrl.confirm_count = 3'd1;
    ctrl.loss_count = 4'd3;
    ctrl.los_run = 16'd64;
    psync_errors = 0;
    bad_first = -1;
    bad_last = -1;
    decoy_mode = 0;
    decoy_count = 0;
  endtask

  // reset the dut and start the line with the frame at the given offset,
  // a little before the first PSync
  task automatic restart(int offset, int lead);
    rst_n = 1'b0;
    stream_on = 1'b0;
    built_frame[0] = -1;
    built_frame[1] = -1;
    phase = (W - offset) % W;
    cur_j = int'(WPF - lead - (offset != 0 ? 1 : 0));
    line_count = 0;
    slip_delay.delete();
    slips_seen = 0;
    slips_applied = 0;
    last_slip_line = -100;
    sd_low = 1'b0;
    sd_noise = 1'b0;
    flat_line = 1'b0;
    line_los = 1'b0;
    prev_last_bit = 1'b0;
    flat_run = 0;
    lost_pending = 1'b0;
    prev_valid = 1'b0;
    seen_state = HBL_SYNC_HUNT;
    any_sof = 1'b0;
    await_sof = 1'b0;
    skip_data = 1'b0;
    first_sof_frame = -1;
    count_gained = 0;
    count_frame_lost = 0;
    count_signal_lost = 0;
    count_missed = 0;
    count_loss = 0;
    rx_data = '0;
    rx_sd = 1'b1;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    stream_on = 1'b1;
  endtask

  task automatic run_words(int words);
    repeat (words) @(posedge clk);
    @(negedge clk);
  endtask

  task automatic run_to_frame_word(int frame, int k);
    while (cur_j < frame * WPF + k) begin
      @(negedge clk);
    end
  endtask

  task automatic check(bit condition, string what);
    if (!condition) begin
      $fatal(1, "%s", what);
    end
  endtask
  task automatic lock_at(int offset, int expected_frame,
                         int lead = 40 + int'($urandom_range(40, 0)));
    restart(offset, lead);
    run_to_frame_word(expected_frame, 200);
    check(status.state == HBL_SYNC_SYNC, $sformatf("offset %0d: no sync", offset));
    check(count_gained == 1, $sformatf("offset %0d: %0d sync events", offset, count_gained));
    check(first_sof_frame == expected_frame, $sformatf(
          "offset %0d: sync at frame %0d, expected %0d", offset, first_sof_frame, expected_frame));
    if (!compat) begin
      check(int'(status.bit_offset) == offset, $sformatf(
            "offset %0d reported as %0d", offset, status.bit_offset));
    end
  endtask

  task automatic test_offsets();
    for (int offset = 0; offset < W; offset++) begin
      set_defaults();
      lock_at(offset, 2);
    end
    $display("offsets: lock at the second PSync from all %0d offsets, latency %0d", W, latency);
  endtask

  task automatic test_compat();
    int offsets[6] = '{0, 1, W / 2, W - 1, 0, 0};
    offsets[4] = int'($urandom_range(W - 1, 1));
    offsets[5] = int'($urandom_range(W - 1, 1));
    foreach (offsets[i]) begin
      set_defaults();
      ctrl.compat = 1'b1;
      lock_at(offsets[i], 2);
      check(slips_seen == offsets[i], $sformatf(
            "compat offset %0d: %0d slips", offsets[i], slips_seen));
      check(int'(status.bit_offset) == offsets[i], $sformatf(
            "compat offset %0d reported as %0d", offsets[i], status.bit_offset));
      run_to_frame_word(3, 100);
      check(status.state == HBL_SYNC_SYNC && count_missed == 0, "compat: sync not held");
    end
    $display("compat: lock at the second PSync with slips");
  endtask

  // A compatibility-mode lock, then a line delayed by some bits, so that the
  // relock slips the deserializer again. The relock is due at the second
  // PSync whether or not its slips take the count past a multiple of W.
  task automatic test_compat_wrap();
    int firsts[4];
    int shifts[4];
    firsts[0] = int'($urandom_range(W - 1, 1));
    shifts[0] = W - firsts[0];
    firsts[1] = W - 1;
    shifts[1] = W - 1;
    firsts[2] = int'($urandom_range(W - 1, 2));
    shifts[2] = int'($urandom_range(W - 1, W - firsts[2] + 1));
    firsts[3] = int'($urandom_range(W - 2, 1));
    shifts[3] = int'($urandom_range(W - 1 - firsts[3], 1));
    foreach (firsts[i]) begin
      int total;
      total = firsts[i] + shifts[i];
      set_defaults();
      ctrl.compat = 1'b1;
      ctrl.loss_count = 4'd1;
      lock_at(firsts[i], 2);
      run_to_frame_word(2, 5000);
      skip_data = 1'b1;
      phase -= shifts[i];
      if (phase < 0) begin
        phase += W;
        cur_j--;
      end
      run_to_frame_word(3, 100);
      check(count_frame_lost == 1 && stop_j == 3 * WPF, $sformatf(
            "compat slips %0d+%0d: frame loss missing", firsts[i], shifts[i]));
      skip_data = 1'b0;
      run_to_frame_word(4, 100);
      check(count_gained == 2 && first_sof_frame == 4, $sformatf(
            "compat slips %0d+%0d: relock at frame %0d", firsts[i], shifts[i], first_sof_frame));
      check(slips_seen == total, $sformatf(
            "compat slips %0d+%0d: %0d slips", firsts[i], shifts[i], slips_seen));
      check(int'(status.bit_offset) == total % W, $sformatf(
            "compat slips %0d+%0d reported as %0d", firsts[i], shifts[i], status.bit_offset));
      run_to_frame_word(6, 100);
      check(status.state == HBL_SYNC_SYNC && count_missed == 1 && count_gained == 2, $sformatf(
            "compat slips %0d+%0d: sync not held", firsts[i], shifts[i]));
    end
    $display("compat: relock at the second PSync with the slip count past W and short of it");
  endtask

  // A compatibility-mode lock with some slips, a loss of signal in which the
  // mode changes to internal and the line moves, then an internal-mode lock.
  // The deserializer keeps the slips, so the arrival offset adds them to the
  // new bit offset, past W - 1 in some cases.
  task automatic test_mode_change();
    int slips[6];
    int offsets[6];
    int carried;
    slips[0] = W - 19;
    offsets[0] = 7;
    slips[1] = W - 1;
    offsets[1] = W - 1;
    slips[2] = int'($urandom_range(W - 1, W / 2));
    offsets[2] = int'($urandom_range(W - 1, W - slips[2]));
    slips[3] = int'($urandom_range(W - 2, 1));
    offsets[3] = int'($urandom_range(W - 1 - slips[3], 1));
    slips[4] = int'($urandom_range(W - 1, 1));
    offsets[4] = 0;
    slips[5] = 1;
    offsets[5] = W - 1;
    carried = 0;
    foreach (slips[i]) begin
      string where;
      int expected;
      where = $sformatf("mode change after %0d slips to offset %0d", slips[i], offsets[i]);
      expected = slips[i] + offsets[i];
      carried += int'(expected >= W);
      set_defaults();
      ctrl.compat = 1'b1;
      lock_at(slips[i], 2);
      check(slips_seen == slips[i] && int'(status.bit_offset) == slips[i], $sformatf(
            "%s: %0d slips, reported as %0d", where, slips_seen, status.bit_offset));
      check(int'(arrival_offset) == slips[i], $sformatf(
            "%s: compat arrival offset %0d", where, arrival_offset));

      // the mode changes while the signal is lost, and the line moves by the
      // new offset
      run_to_frame_word(2, 1000);
      sd_low = 1'b1;
      run_words(30 + int'($urandom_range(20, 0)));
      check(status.state == HBL_SYNC_HUNT && status.los, $sformatf("%s: no loss", where));
      ctrl.compat = 1'b0;
      phase -= offsets[i];
      if (phase < 0) begin
        phase += W;
        cur_j--;
      end
      run_words(10);
      sd_low = 1'b0;
      run_words(40);
      check(status.state == HBL_SYNC_HUNT && !status.los && !compat, $sformatf(
            "%s: not hunting in internal mode", where));

      run_to_frame_word(4, 200);
      check(status.state == HBL_SYNC_SYNC && count_gained == 2 && first_sof_frame == 4, $sformatf(
            "%s: relock at frame %0d", where, first_sof_frame));
      check(slips_seen == slips[i], $sformatf("%s: %0d slips", where, slips_seen));
      check(int'(status.bit_offset) == offsets[i], $sformatf(
            "%s: reported as %0d", where, status.bit_offset));
      check(int'(arrival_offset) == expected, $sformatf(
            "%s: arrival offset %0d, expected %0d", where, arrival_offset, expected));
      run_to_frame_word(6, 100);
      check(status.state == HBL_SYNC_SYNC && count_missed == 0 && int'(arrival_offset) == expected,
            $sformatf("%s: sync or arrival offset not held", where));
    end
    $display("mode change: %0d relocks in internal mode keep the slips, %0d past W - 1",
             $size(slips), carried);
  endtask

  task automatic test_distance();
    for (int distance = 0; distance <= 5; distance++) begin
      int allowed;
      allowed = (distance > 4) ? 4 : distance;
      set_defaults();
      ctrl.psync_dist = (distance > 4) ? 3'd7 : 3'(distance);
      psync_errors = allowed;
      lock_at(int'($urandom_range(W - 1, 0)), 2);

      set_defaults();
      ctrl.psync_dist = (distance > 4) ? 3'd7 : 3'(distance);
      psync_errors = allowed + 1;
      restart(int'($urandom_range(W - 1, 0)), 50);
      run_to_frame_word(2, 100);
      check(count_gained == 0 && status.state == HBL_SYNC_HUNT, $sformatf(
            "distance %0d: sync with %0d errors", distance, allowed + 1));
    end
    $display("distance: PSync errors up to the programmed distance, clipped at 4");
  endtask

  task automatic test_confirm();
    set_defaults();
    ctrl.confirm_count = 3'd0;
    lock_at(int'($urandom_range(W - 1, 0)), 2);
    set_defaults();
    ctrl.confirm_count = 3'd3;
    lock_at(int'($urandom_range(W - 1, 0)), 4);
    $display("confirm: counts 0 and 3");
  endtask

  task automatic test_decoys();
    int region;
    region = (FRAME_BITS - 192) / 3;
    for (int run = 0; run < 2; run++) begin
      set_defaults();
      decoy_mode = 1;
      for (int r = 0; r < 3; r++) begin
        decoy_step[r] = int'($urandom_range(40, 1));
        decoy_base[r] = 64 + r * region + int'($urandom_range(region / 2, 0));
      end  // start early in frame 0 so that its decoys hold three slots
      // when the first PSync arrives
      lock_at(int'($urandom_range(W - 1, 0)), 2, WPF - 20);
    end

    set_defaults();
    decoy_mode  = 2;
    decoy_count = 10;
    restart(int'($urandom_range(W - 1, 0)), 50);
    run_to_frame_word(10, 0);
    check(count_frame_lost == 0 && count_missed == 0, "dense decoys: sync on a decoy");
    $display("decoys: lock at the second PSync with three a frame, %0d lock(s) with ten",
             count_gained);
  endtask

  task automatic test_frame_loss();
    for (int limit = 0; limit <= 3; limit += 3) begin
      int needed;
      needed = (limit == 0) ? 1 : limit;
      set_defaults();
      ctrl.loss_count = 4'(limit);
      bad_first = 3;
      bad_last = 3 + needed - 2;
      lock_at(int'($urandom_range(W - 1, 0)), 2);
      run_to_frame_word(3 + needed, 100);
      check(count_frame_lost == 0 && count_missed == needed - 1 && status.state == HBL_SYNC_SYNC,
            $sformatf("loss count %0d: lost after %0d misses", limit, needed - 1));

      bad_first = 5 + needed;
      bad_last  = 5 + 2 * needed - 1;
      run_to_frame_word(5 + 2 * needed - 1, 100);
      check(
          count_frame_lost == 1 && count_missed == 2 * needed - 1 && !prev_valid &&
                stop_j == int'(bad_last) * WPF && status.state != HBL_SYNC_SYNC,
          $sformatf("loss count %0d: frame loss missing", limit));
      run_to_frame_word(5 + 2 * needed + 1, 100);
      check(count_gained == 2 && first_sof_frame == 5 + 2 * needed + 1, $sformatf(
            "loss count %0d: relock at frame %0d", limit, first_sof_frame));
    end
    // after a bit slip the PSync is found again in the word where the frame
    // was lost, so sync returns one frame later
    set_defaults();
    ctrl.loss_count = 4'd1;
    lock_at(int'($urandom_range(W - 1, 1)), 2);
    run_to_frame_word(2, 5000);
    skip_data = 1'b1;
    phase++;
    if (phase == W) begin
      phase = 0;
      cur_j++;
    end
    run_to_frame_word(3, 100);
    check(count_frame_lost == 1 && stop_j == 3 * WPF, "bit slip: frame loss missing");
    skip_data = 1'b0;
    run_to_frame_word(4, 100);
    check(count_gained == 2 && first_sof_frame == 4, $sformatf(
          "bit slip: relock at frame %0d", first_sof_frame));
    $display("frame loss: loss counts 0 and 3, relock after a bit slip");
  endtask

  task automatic lose_signal(int k, bit by_run);
    int frame;
    frame = cur_j / WPF + 1;
    run_to_frame_word(frame, k - 1);
    lost_pending = 1'b0;
    if (by_run) begin
      flat_line = 1'b1;
      run_words(int'(ctrl.los_run) + 8);
      flat_line = 1'b0;
    end else begin
      sd_low = 1'b1;
      run_words(5 + int'($urandom_range(50, 0)));
      sd_low = 1'b0;
    end
    run_words(40);
    check(lost_pending && status.state != HBL_SYNC_SYNC, $sformatf("loss at word %0d missed", k));
    check(stop_j == lost_j, $sformatf(
          "loss at word %0d: output stopped at %0d, expected %0d", k, stop_j % WPF, lost_j % WPF));
    check(!status.los, "loss of signal did not end");
  endtask

  task automatic test_signal_loss();
    int places[10] = '{
        0,
        1,
        PSBD_WORDS,
        PSBD_WORDS + 1,
        PSBD_WORDS + CW_WORDS - 1,
        PSBD_WORDS + CW_WORDS,
        PSBD_WORDS + 626 * CW_WORDS + 3,
        WPF - 1,
        0,
        0
    };
    places[8] = int'($urandom_range(WPF - 1, 0));
    places[9] = int'($urandom_range(WPF - 1, 0));
    foreach (places[i]) begin
      int offset;
      int signal_lost_before;
      offset = (i % 3 == 0) ? 0 : int'($urandom_range(W - 1, 1));
      set_defaults();
      lock_at(offset, 2);
      signal_lost_before = count_signal_lost;
      lose_signal(places[i], i == 3 || i == 7);
      check(count_signal_lost == signal_lost_before + 1, "signal lost event");
      if (i >= 8) begin
        run_to_frame_word(cur_j / WPF + 2, 100);
        check(status.state == HBL_SYNC_SYNC && count_gained == 2, "no relock after signal loss");
      end
    end

    // a disabled run never declares loss
    set_defaults();
    ctrl.los_run = 16'd0;
    lock_at(int'($urandom_range(W - 1, 0)), 2);
    run_to_frame_word(3, 1000);
    flat_line = 1'b1;
    run_words(300);
    flat_line = 1'b0;
    run_words(100);
    check(count_signal_lost == 0 && status.state == HBL_SYNC_SYNC, "loss from a disabled run");
    $display("signal loss: rx_sd and flat runs at %0d places", $size(places));
  endtask

  // Loss of signal, with noise on the line, from each line word that carries a
  // bit of the first PSync expected in sync, at offset 0 and at another offset.
  // The PSync is not judged, so nothing is counted, its frame is not started,
  // and hunt starts with the first lost word.
  task automatic test_psync_loss();
    int offsets[2];
    offsets[0] = 0;
    offsets[1] = int'($urandom_range(W - 1, 1));
    foreach (offsets[o]) begin
      int first_j;
      int words;
      first_j = 3 * WPF - (offsets[o] != 0 ? 1 : 0);
      words   = (offsets[o] + 63) / W + 1;
      for (int i = 0; i < words; i++) begin
        string where;
        int expect_stop;
        int due_cycle;
        expect_stop = (first_j + i >= 3 * WPF) ? 3 * WPF : first_j + i;
        where = $sformatf("loss in PSync word %0d of %0d at offset %0d", i, words, offsets[o]);
        set_defaults();
        lock_at(offsets[o], 2);
        sd_noise = 1'b1;
        run_to_frame_word(3, i - (offsets[o] != 0 ? 1 : 0));
        lost_pending = 1'b0;
        sd_low = 1'b1;
        run_words(5 + int'($urandom_range(50, 0)));
        sd_low = 1'b0;
        run_words(40);

        check(lost_pending && lost_j == first_j + i, $sformatf(
              "%s: line lost at word %0d, expected %0d", where, lost_j, first_j + i));
        check(count_missed == 0 && count_frame_lost == 0, $sformatf(
              "%s: %0d PSyncs missed, %0d frame losses", where, count_missed, count_frame_lost));
        check(count_signal_lost == 1 && status.state == HBL_SYNC_HUNT && !status.los, $sformatf(
              "%s: loss of signal not seen once", where));
        check(stop_j == expect_stop, $sformatf(
              "%s: output stopped at word %0d, expected %0d", where, stop_j, expect_stop));
        due_cycle = stop_cycle + lost_j - stop_j - 1;
        check(hunt_cycle == due_cycle, $sformatf(
              "%s: hunt at cycle %0d, the first lost word at %0d", where, hunt_cycle, due_cycle));

        run_to_frame_word(5, 100);
        check(status.state == HBL_SYNC_SYNC && count_gained == 2 && first_sof_frame == 5,
              $sformatf("%s: no relock at frame 5", where));
        check(count_missed == 0, $sformatf("%s: PSync missed after the relock", where));
      end
    end
    $display("psync loss: rx_sd low from each word of the PSync at offsets 0 and %0d", offsets[1]);
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    latency = -1;
    stream_on = 1'b0;
    set_defaults();
    rx_data = '0;
    rx_sd   = 1'b1;
    repeat (4) @(posedge clk);

    test_offsets();
    test_compat();
    test_compat_wrap();
    test_mode_change();
    test_distance();
    test_confirm();
    test_decoys();
    test_frame_loss();
    test_signal_loss();
    test_psync_loss();

    $display("PASS tb_sync W=%0d (%0d frame words checked)", W, count_words);
    $finish;
  end

endmodule
