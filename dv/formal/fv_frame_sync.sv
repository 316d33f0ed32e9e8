module fv_frame_sync #(
    parameter int unsigned BUILD = hbl_pkg::HBL_BUILD_XGSPON_W32,
    // matches only at the watched offset and phase, on a line without loss of signal
    parameter bit SINGLE_PSYNC = 1'b0,
    localparam hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::build_cfg(BUILD),
    localparam int unsigned W = Cfg.width,
    localparam int unsigned OFFSET_BITS = hbl_pkg::offset_bits(Cfg),
    localparam int unsigned PICKS = hbl_pkg::SYNC_CANDIDATES,
    localparam int unsigned FRAME_WORDS = hbl_pkg::words_per_frame(Cfg),
    localparam int unsigned POSITION_BITS = $clog2(FRAME_WORDS)
) (
    input logic                                                         clk,
    /* verilator lint_off SYNCASYNCNET */
    input logic                                                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input hbl_pkg::hbl_sync_ctrl_t                                      ctrl,
    input logic                    [            W-1:0]                  match,
    input logic                    [        PICKS-1:0]                  pick_valid,
    input logic                    [        PICKS-1:0][OFFSET_BITS-1:0] pick_offset,
    input logic                                                         next_sd,
    input logic                                                         next_flat,
    input logic                    [            W-1:0]                  word,
    input logic                    [  OFFSET_BITS-1:0]                  slip_offset,
    // one offset and frame phase, held for the whole run
    input logic                    [  OFFSET_BITS-1:0]                  watch_offset,
    input logic                    [POSITION_BITS-1:0]                  watch_phase
);

  import hbl_pkg::*;

  localparam int unsigned CONFIRM_BITS = 3;
  localparam int unsigned MISSED_BITS = 4;
  localparam int unsigned RUN_BITS = 4;
  localparam int unsigned CANDIDATES = 4;
  localparam int unsigned ARRIVAL_BITS = OFFSET_BITS + 1;
  // next_sd and next_flat are for the line word LOSS_AHEAD words past the
  // decision word, and a PSync reaches PSYNC_REACH words past it at offset 0
  localparam int unsigned PSYNC_BITS = 64;
  localparam int unsigned LOSS_AHEAD = (W + PSYNC_BITS - 1 + W - 1) / W;
  localparam int unsigned PSYNC_REACH = PSYNC_BITS / W;

  typedef logic [POSITION_BITS-1:0] position_t;

  // mode register, as the aligner keeps it

  logic compat;
  logic hunting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compat <= 1'b0;
    end else if (hunting) begin
      compat <= ctrl.compat;
    end
  end

  // synchronizer

  logic [OFFSET_BITS-1:0] sel_offset;
  // the frame words, the bit offset and the arrival offset are not checked here
  logic slip_load;
  logic [OFFSET_BITS-1:0] slip_count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [W-1:0] out_data;
  hbl_ds_side_t out_side;
  hbl_ds_loss_t loss;
  hbl_sync_status_t status;
  logic [ARRIVAL_BITS-1:0] arrival_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  hbl_sync_event_t events;

  hbl_frame_sync #(
      .Cfg(Cfg)
  ) u_sync (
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

  // counts in effect, taken in hunt and in the word where sync is lost

  logic [CONFIRM_BITS-1:0] confirm_held;
  logic [ MISSED_BITS-1:0] loss_held;
  logic [CONFIRM_BITS-1:0] confirm_taken;
  logic [ MISSED_BITS-1:0] loss_taken;
  logic [CONFIRM_BITS-1:0] confirm_now;
  logic [ MISSED_BITS-1:0] loss_now;
  logic [CONFIRM_BITS-1:0] confirm_count_q;
  logic [ MISSED_BITS-1:0] loss_count_q;

  always_comb begin
    confirm_taken = (confirm_count_q == '0) ? CONFIRM_BITS'(1) : confirm_count_q;
    loss_taken = (loss_count_q == '0) ? MISSED_BITS'(1) : loss_count_q;
    confirm_now = events.frame_lost ? confirm_taken : confirm_held;
    loss_now = events.frame_lost ? loss_taken : loss_held;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      confirm_count_q <= '0;
      loss_count_q <= '0;
      confirm_held <= CONFIRM_BITS'(1);
      loss_held <= MISSED_BITS'(1);
    end else begin
      confirm_count_q <= ctrl.confirm_count;
      loss_count_q <= ctrl.loss_count;
      if (status.state == HBL_SYNC_HUNT) begin
        confirm_held <= (ctrl.confirm_count == '0) ? CONFIRM_BITS'(1) : ctrl.confirm_count;
        loss_held <= (ctrl.loss_count == '0) ? MISSED_BITS'(1) : ctrl.loss_count;
      end else begin
        confirm_held <= confirm_now;
        loss_held <= loss_now;
      end
    end
  end

  // free-running frame phase and the run of PSyncs at the watched phase

  position_t frame_word;
  logic [RUN_BITS-1:0] run;
  logic watch_due;
  logic watch_match;

  assign watch_due   = frame_word == watch_phase;
  assign watch_match = watch_due && match[watch_offset];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_word <= '0;
      run <= '0;
    end else begin
      frame_word <= (frame_word == position_t'(FRAME_WORDS - 1)) ? '0 : frame_word + 1'b1;
      if (watch_due) begin
        run <= !match[watch_offset] ? '0 : run + RUN_BITS'(run != '1);
      end
    end
  end

  // Frame phase of the next PSync of a compatibility-mode candidate. Its slips
  // start from slip_offset at the load, and a count that passes W - 1 brings
  // the PSync one word later in the received words.

  logic load_wrap;
  position_t load_word;
  position_t due_phase_q;
  position_t due_phase;
  logic gain_due_q;

  always_comb begin
    load_wrap = 32'(slip_offset) + 32'(slip_count) >= W;
    load_word = (frame_word == '0) ? position_t'(FRAME_WORDS - 1) : frame_word - 1'b1;
    due_phase = !slip_load ? due_phase_q : load_wrap ? frame_word : load_word;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_phase_q <= '0;
      gain_due_q  <= 1'b0;
    end else begin
      due_phase_q <= due_phase;
      gain_due_q  <= frame_word == due_phase;
    end
  end

  // frame position and missing PSyncs expected in sync

  hbl_sync_state_e state_q;
  logic in_sync;
  logic entering;
  position_t sync_word_q;
  position_t sync_word;
  logic [MISSED_BITS-1:0] missed_q;
  logic [MISSED_BITS-1:0] missed;
  logic psync_due;
  logic psync_cut;
  logic psync_judged;
  logic psync_missing;
  logic miss_limit;

  always_comb begin
    in_sync = status.state == HBL_SYNC_SYNC;
    entering = in_sync && state_q != HBL_SYNC_SYNC;
    sync_word = entering ? position_t'(1) : sync_word_q;
    missed = entering ? '0 : missed_q;
    psync_due = in_sync && sync_word == '0;
    // a PSync with a lost word is not judged, from the loss flags the
    // synchronizer carries for the words ahead
    psync_cut = psync_due && ((|u_sync.lost_q[PSYNC_REACH-1:0])
        || (sel_offset != '0 && u_sync.lost_q[PSYNC_REACH]));
    psync_judged = psync_due && !psync_cut;
    psync_missing = psync_judged && !match[sel_offset];
    miss_limit = psync_missing && (missed >= loss_now - 1'b1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= HBL_SYNC_HUNT;
      sync_word_q <= '0;
      missed_q <= '0;
    end else begin
      state_q <= status.state;
      sync_word_q <= (sync_word == position_t'(FRAME_WORDS - 1)) ? '0 : sync_word + 1'b1;
      if (psync_judged) begin
        missed_q <= psync_missing ? missed + MISSED_BITS'(missed != '1) : '0;
      end else begin
        missed_q <= missed;
      end
    end
  end

  // a correct PSync since sync or since the last miss

  logic cleared_q;
  logic cleared;

  assign cleared = entering || cleared_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_q <= 1'b0;
    end else if (psync_judged) begin
      cleared_q <= !psync_missing;
    end else begin
      cleared_q <= cleared;
    end
  end

  // word lost to loss of signal, known one word late

  logic los_q;
  logic offset_zero_q;
  logic word_lost_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      los_q <= 1'b0;
      offset_zero_q <= 1'b0;
    end else begin
      los_q <= status.los;
      offset_zero_q <= in_sync && sel_offset == '0;
    end
  end

  // with offset 0 the shifted word takes no bit from the line word ahead
  assign word_lost_late = los_q || (!offset_zero_q && status.los);

  // loss inputs of the last LOSS_AHEAD words, the latest in bit 0

  logic [LOSS_AHEAD-1:0] sd_low_q;
  logic [LOSS_AHEAD-1:0] transition_q;
  logic [LOSS_AHEAD-1:0] flat_ignored_q;
  logic psync_sd_low;
  logic psync_sd_low_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sd_low_q <= '0;
      transition_q <= '0;
      flat_ignored_q <= '0;
      psync_sd_low_q <= 1'b0;
    end else begin
      sd_low_q <= {sd_low_q[LOSS_AHEAD-2:0], !next_sd};
      transition_q <= {transition_q[LOSS_AHEAD-2:0], next_sd && !next_flat};
      flat_ignored_q <= {flat_ignored_q[LOSS_AHEAD-2:0], ctrl.los_run == '0};
      psync_sd_low_q <= psync_sd_low;
    end
  end

  // rx_sd low in a word of the expected PSync, bit LOSS_AHEAD-1-k for word k
  assign psync_sd_low = psync_due && ((|sd_low_q[LOSS_AHEAD-1:LOSS_AHEAD-PSYNC_REACH])
      || (sel_offset != '0 && sd_low_q[LOSS_AHEAD-1-PSYNC_REACH]));

  // candidates held, slot 0 read by the proofs only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CANDIDATES-1:0] cand_seen;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      cand_seen[i] = u_sync.cand_q[i].valid;
    end
  end

`ifdef FORMAL

  // environment

  // formal runs start from this value, and the first word is in reset
  /* verilator lint_off PROCASSINIT */
  logic first = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic [OFFSET_BITS-1:0] watch_offset_q;
  position_t watch_phase_q;

  always_ff @(posedge clk) begin
    first <= 1'b0;
    watch_offset_q <= watch_offset;
    watch_phase_q <= watch_phase;
  end

  always_comb begin
    if (first) begin
      assume (!rst_n);
    end else begin
      assume (watch_offset == watch_offset_q);
      assume (watch_phase == watch_phase_q);
    end
    assume (32'(watch_phase) < FRAME_WORDS);
  end

  // the aligner picks matches in stream order
  for (genvar p = 0; p < PICKS; p++) begin : g_pick
    always_comb begin
      assume (!pick_valid[p] || match[pick_offset[p]]);
    end
    if (p > 0) begin : g_order
      always_comb begin
        assume (!pick_valid[p] || (pick_valid[p-1] && pick_offset[p] > pick_offset[p-1]));
      end
    end
  end

`ifndef FV_ANY_MODE_CHANGE
  // The mode register is written in a hunt word that starts candidates only
  // in the mode-change task, because candidates started there keep the old
  // mode's slots and offsets.
  always_comb begin
    assume (!hunting || ctrl.compat == compat || pick_valid == '0);
  end
`endif

  // a single PSync position on a clean line
  always_comb begin
    if (SINGLE_PSYNC) begin
      assume (match == (W'(watch_match) << watch_offset));
      assume (pick_valid == PICKS'(watch_match));
      assume (pick_offset[0] == watch_offset);
      assume (next_sd && !next_flat);
      assume (!compat || watch_offset == '0);
    end
  end

  // expectations for the next word

  logic gain_at_watch_q;
  logic run_enough_q;
  logic run_exact_q;
  logic miss_limit_q;
  logic psync_missing_q;
  logic keep_after_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_at_watch_q <= 1'b0;
      run_enough_q <= 1'b0;
      run_exact_q <= 1'b0;
      miss_limit_q <= 1'b0;
      psync_missing_q <= 1'b0;
      keep_after_clear_q <= 1'b0;
    end else begin
      gain_at_watch_q <= watch_match;
      // the creating PSync is not at offset 0 in compatibility mode
      run_enough_q <= 32'(run) + (compat ? 32'd1 : 32'd0) >= 32'(confirm_now);
      run_exact_q <= !in_sync && watch_match && 32'(run) == 32'(confirm_now);
      miss_limit_q <= miss_limit;
      psync_missing_q <= psync_missing;
      keep_after_clear_q <= psync_missing && cleared && loss_now > MISSED_BITS'(1);
    end
  end

  logic left_sync;

  assign left_sync = state_q == HBL_SYNC_SYNC && !in_sync;

  // properties

  always_comb begin
    if (rst_n && !first) begin
      p_gain_from_presync : assert (!entering || state_q == HBL_SYNC_PRESYNC);
      p_gain_after_run :
      assert (!(entering && gain_at_watch_q && sel_offset == watch_offset) || run_enough_q);
      p_compat_one_candidate : assert (!compat || cand_seen[CANDIDATES-1:1] == '0);
      p_compat_due : assert (!(entering && compat) || gain_due_q);
      p_gain_event : assert (events.sync_gained == entering);
      p_leave_by_miss_or_los :
      assert (state_q != HBL_SYNC_SYNC || left_sync == (miss_limit_q || word_lost_late));
      p_frame_lost_event :
      assert (events.frame_lost == (state_q == HBL_SYNC_SYNC && miss_limit_q && !word_lost_late));
      p_signal_lost_event : assert (events.signal_lost == (status.los && !los_q));
      p_psync_missed_event :
      assert (events.psync_missed == (state_q == HBL_SYNC_SYNC && psync_missing_q && !word_lost_late));
      p_clear_keeps_sync : assert (!(keep_after_clear_q && !word_lost_late) || in_sync);
      p_los_hunt : assert (!los_q || status.state == HBL_SYNC_HUNT);
      p_los_hunt_at_once : assert (!status.los || offset_zero_q || status.state == HBL_SYNC_HUNT);
      p_sd_low_los : assert (!sd_low_q[LOSS_AHEAD-1] || status.los);
      p_transition_clears_los : assert (!transition_q[LOSS_AHEAD-1] || !status.los);
      p_flat_ignored :
      assert (!(flat_ignored_q[LOSS_AHEAD-1] && !sd_low_q[LOSS_AHEAD-1])
          || status.los == (los_q && !transition_q[LOSS_AHEAD-1]));
      p_psync_loss_not_missed :
      assert (!psync_sd_low_q || !(events.psync_missed || events.frame_lost));
      if (SINGLE_PSYNC) begin
        p_gain_exact : assert (entering == run_exact_q);
      end
    end
  end

  // induction helpers on the synchronizer's state

  position_t until_watch;
  position_t until_due_phase;

  always_comb begin
    until_watch = (watch_phase >= frame_word) ? watch_phase - frame_word
        : position_t'(32'(watch_phase) + FRAME_WORDS - 32'(frame_word));
    until_due_phase = (due_phase >= frame_word) ? due_phase - frame_word
        : position_t'(32'(due_phase) + FRAME_WORDS - 32'(frame_word));
  end

  always_comb begin
    if (rst_n && !first) begin
      h_state : assert (status.state != hbl_sync_state_e'(2'd3));
      h_counts_nonzero : assert (confirm_held != '0 && loss_held != '0);
      h_confirm : assert (u_sync.confirm_q == confirm_now);
      h_loss : assert (u_sync.loss_limit_q == loss_now);
      h_position : assert (32'(u_sync.position_q) < FRAME_WORDS);
      h_frame_word : assert (32'(frame_word) < FRAME_WORDS);
      h_sync_word : assert (32'(sync_word_q) < FRAME_WORDS);
      h_due_phase : assert (32'(due_phase_q) < FRAME_WORDS);
      h_sync_position : assert (!in_sync || sync_word == u_sync.position_q);
      h_sync_missed : assert (!in_sync || missed == u_sync.missed_q);
      h_cleared : assert (!(in_sync && cleared) || missed == '0);
      h_missed_below : assert (!in_sync || missed < loss_now);
      h_no_candidate_in_sync : assert (!in_sync || cand_seen == '0);
      h_presync : assert ((status.state == HBL_SYNC_PRESYNC) == (|cand_seen));
      h_slip_load :
      assert (!slip_load || (compat && cand_seen == CANDIDATES'(1) && u_sync.cand_q[0].hits == '0));
      if (SINGLE_PSYNC) begin
        h_single_load : assert (!slip_load || slip_count == watch_offset);
        h_single_no_loss : assert (u_sync.lost_q == '0);
        h_single_found : assert (in_sync || run == '0 || cand_seen[0]);
        h_single_sync :
        assert (!in_sync || (sel_offset == watch_offset
            && (sync_word == '0 ? '0 : position_t'(FRAME_WORDS - 32'(sync_word))) == until_watch));
      end
    end
  end

  // loss flags of the words ahead, stage k holding word LOSS_AHEAD-1-k
  for (genvar k = 0; k < LOSS_AHEAD - 1; k++) begin : g_loss_ahead
    always_comb begin
      if (rst_n && !first) begin
        h_sd_low : assert (!sd_low_q[k] || u_sync.lost_q[LOSS_AHEAD-1-k]);
        h_transition : assert (!transition_q[k] || !u_sync.lost_q[LOSS_AHEAD-1-k]);
        h_flat_ignored :
        assert (!(flat_ignored_q[k] && !sd_low_q[k]) || u_sync.lost_q[LOSS_AHEAD-1-k]
            == (u_sync.lost_q[LOSS_AHEAD-2-k] && !transition_q[k]));
      end
    end
  end

  for (genvar i = 0; i < CANDIDATES; i++) begin : g_candidate
    position_t until_due;

    always_comb begin
      until_due = (u_sync.cand_q[i].position >= u_sync.position_q)
          ? u_sync.cand_q[i].position - u_sync.position_q
          : position_t'(32'(u_sync.cand_q[i].position) + FRAME_WORDS - 32'(u_sync.position_q));
      if (rst_n && !first) begin
        h_empty : assert (u_sync.cand_q[i].valid || u_sync.cand_q[i] == '0);
        h_cand_position : assert (32'(u_sync.cand_q[i].position) < FRAME_WORDS);
        h_hits : assert (!u_sync.cand_q[i].valid || u_sync.cand_q[i].hits < confirm_now);
        // the frame count holds in the word of a load whose slips pass W - 1
        if (i == 0) begin : g_due
          h_compat_due :
          assert (!(compat && u_sync.cand_q[0].valid) || until_due_phase == (!(load_wrap && slip_load)
              ? until_due : (32'(until_due) == FRAME_WORDS - 1) ? '0 : until_due + 1'b1));
        end
        h_run :
        assert (!(u_sync.cand_q[i].valid && u_sync.cand_q[i].offset == watch_offset
            && until_due == until_watch)
            || 32'(run) + (compat ? 32'd1 : 32'd0) >= 32'(u_sync.cand_q[i].hits) + 1);
        if (SINGLE_PSYNC) begin
          h_single_slot : assert (i == 0 || !u_sync.cand_q[i].valid);
          h_single_place :
          assert (!u_sync.cand_q[i].valid || (u_sync.cand_q[i].offset == watch_offset
              && until_due == until_watch && 32'(run) == 32'(u_sync.cand_q[i].hits) + 1));
        end
      end
    end
  end

`else

  // the same properties for the simulator

  a_gain_from_presync :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_sync && status.state != HBL_SYNC_PRESYNC |=> !in_sync);

  a_gain_after_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      watch_match && 32'(run) + 32'(compat) < 32'(confirm_now)
      |=> !(entering && sel_offset == watch_offset));

  a_compat_one_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) compat |-> cand_seen[CANDIDATES-1:1] == '0);

  a_compat_due :
  assert property (@(posedge clk) disable iff (!rst_n) entering && compat |-> gain_due_q);

  a_gain_event :
  assert property (@(posedge clk) disable iff (!rst_n) events.sync_gained == entering);

  a_leave_by_miss :
  assert property (@(posedge clk) disable iff (!rst_n) in_sync && miss_limit |=> !in_sync);

  a_leave_by_los_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_sync && !miss_limit |=> in_sync == !word_lost_late);

  a_frame_lost_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_sync && miss_limit |=> events.frame_lost == !word_lost_late);

  a_frame_lost_on_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(in_sync && miss_limit) |=> !events.frame_lost);

  a_signal_lost_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      events.signal_lost == (status.los && !los_q));

  a_psync_missed_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      psync_missing |=> events.psync_missed == !word_lost_late);

  a_psync_missed_on_miss :
  assert property (@(posedge clk) disable iff (!rst_n) !psync_missing |=> !events.psync_missed);

  a_clear_keeps_sync :
  assert property (@(posedge clk) disable iff (!rst_n)
      psync_missing && cleared && loss_now > MISSED_BITS'(1) |=> in_sync || word_lost_late);

  a_los_hunt :
  assert property (@(posedge clk) disable iff (!rst_n)
      status.los |=> status.state == HBL_SYNC_HUNT);

  a_los_hunt_at_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      status.los && !offset_zero_q |-> status.state == HBL_SYNC_HUNT);

  a_sd_low_los :
  assert property (@(posedge clk) disable iff (!rst_n) !next_sd |-> ##LOSS_AHEAD status.los);

  a_transition_clears_los :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_sd && !next_flat |-> ##LOSS_AHEAD !status.los);

  a_flat_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl.los_run == '0 && next_sd ##(LOSS_AHEAD - 1) !status.los |=> !status.los);

  a_flat_holds_los :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_flat ##(LOSS_AHEAD - 1) status.los |=> status.los);

  a_psync_loss_not_missed :
  assert property (@(posedge clk) disable iff (!rst_n)
      psync_sd_low |=> !events.psync_missed && !events.frame_lost);

  if (SINGLE_PSYNC) begin : g_single
    a_gain_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        !in_sync && watch_match && 32'(run) == 32'(confirm_now) |=> entering);

    a_gain_only_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(watch_match && 32'(run) == 32'(confirm_now)) |=> !entering);
  end

`endif

endmodule
