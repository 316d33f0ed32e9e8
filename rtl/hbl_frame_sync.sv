module hbl_frame_sync #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    localparam int unsigned W = Cfg.width,
    localparam int unsigned OFFSET_BITS = hbl_pkg::offset_bits(Cfg),
    localparam int unsigned ARRIVAL_BITS = OFFSET_BITS + 1,
    localparam int unsigned PICKS = hbl_pkg::SYNC_CANDIDATES
) (
    input  logic                                                          clk,
    // rst_n also disables the checks at the end of the module
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // the mode and the distance are taken by the aligner
    /* verilator lint_off UNUSEDSIGNAL */
    input  hbl_pkg::hbl_sync_ctrl_t                                       ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    // from the aligner
    input  logic                                                          compat,
    input  logic                      [           W-1:0]                  match,
    input  logic                      [       PICKS-1:0]                  pick_valid,
    input  logic                      [       PICKS-1:0][OFFSET_BITS-1:0] pick_offset,
    input  logic                                                          next_sd,
    input  logic                                                          next_flat,
    input  logic                      [           W-1:0]                  word,
    input  logic                      [ OFFSET_BITS-1:0]                  slip_offset,
    // to the aligner
    output logic                                                          hunting,
    output logic                      [ OFFSET_BITS-1:0]                  sel_offset,
    output logic                                                          slip_load,
    output logic                      [ OFFSET_BITS-1:0]                  slip_count,
    // frame words
    output logic                      [           W-1:0]                  out_data,
    output hbl_pkg::hbl_ds_side_t                                         out_side,
    output hbl_pkg::hbl_ds_loss_t                                         loss,
    output hbl_pkg::hbl_sync_status_t                                     status,
    // slip count plus locked offset, valid at every sof
    output logic                      [ARRIVAL_BITS-1:0]                  arrival_offset,
    output hbl_pkg::hbl_sync_event_t                                      events
);

  import hbl_pkg::*;

  localparam int unsigned FRAME_WORDS = words_per_frame(Cfg);
  localparam int unsigned PSBD_WORDS = psbd_words(Cfg);
  localparam int unsigned CW_WORDS = cw_words(Cfg);
  localparam int unsigned CW_DATA_WORDS = cw_data_words(Cfg);
  localparam int unsigned POSITION_BITS = $clog2(FRAME_WORDS);
  localparam int unsigned CW_WORD_BITS = $clog2(CW_WORDS);
  localparam int unsigned CANDIDATES = 4;
  localparam int unsigned CONFIRM_BITS = 3;
  localparam int unsigned MISSED_BITS = 4;
  localparam int unsigned RUN_BITS = 16;

  typedef logic [POSITION_BITS-1:0] position_t;

  typedef struct packed {
    logic                    valid;
    position_t               position;
    logic [OFFSET_BITS-1:0]  offset;
    logic [CONFIRM_BITS-1:0] hits;
  } candidate_t;

  // state

  hbl_sync_state_e state_q, state_d;
  candidate_t [CANDIDATES-1:0] cand_q, cand_d;
  position_t position_q, position_d;
  logic [OFFSET_BITS-1:0] lock_offset_q, lock_offset_d;
  logic [MISSED_BITS-1:0] missed_q, missed_d;
  logic [CW_WORD_BITS-1:0] cw_word_q, cw_word_d;
  logic [CW_INDEX_BITS-1:0] cw_index_q, cw_index_d;
  logic [FRAME_TAG_BITS-1:0] tag_q, tag_d;
  logic [CONFIRM_BITS-1:0] confirm_q;
  logic [ MISSED_BITS-1:0] loss_limit_q;

  // Loss of signal is tracked on the line word LOSS_AHEAD words past the
  // decision word and shifted down one register a word, so the loss of every
  // word an expected PSync reaches is a register at its check.
  localparam int unsigned PSYNC_BITS = 64;
  localparam int unsigned LOSS_AHEAD = (W + PSYNC_BITS - 1 + W - 1) / W;
  localparam int unsigned PSYNC_REACH = PSYNC_BITS / W;

  logic los_d;
  logic [LOSS_AHEAD-1:0] lost_q;
  logic [RUN_BITS-1:0] run_q, run_d;
  logic run_full_q;
  logic run_lost;

  always_comb begin
    run_d = next_flat ? run_q + RUN_BITS'(run_q != '1) : '0;
    run_lost = next_flat && run_full_q && (ctrl.los_run != '0);

    if (!next_sd || run_lost) begin
      los_d = 1'b1;
    end else if (!next_flat) begin
      los_d = 1'b0;
    end else begin
      los_d = lost_q[LOSS_AHEAD-1];
    end
  end

  // candidates

  logic [CANDIDATES-1:0] due;
  logic [CANDIDATES-1:0] hit;
  logic [CANDIDATES-1:0] miss;
  logic [CANDIDATES-1:0] win;
  logic [CANDIDATES-1:0] slot_free;
  logic [PICKS-1:0] fresh;
  logic win_any;
  logic [OFFSET_BITS-1:0] win_offset;

  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      due[i] = cand_q[i].valid && (cand_q[i].position == position_q);
      hit[i] = due[i] && match[cand_q[i].offset];
      miss[i] = due[i] && !match[cand_q[i].offset];
      win[i] = hit[i] && (cand_q[i].hits >= confirm_q - 1'b1);
      slot_free[i] = (!cand_q[i].valid || miss[i]) && (!compat || i == 0);
    end

    // a match at a due candidate confirms it and starts nothing new
    for (int k = 0; k < PICKS; k++) begin
      fresh[k] = pick_valid[k];
      for (int i = 0; i < CANDIDATES; i++) begin
        if (hit[i] && cand_q[i].offset == pick_offset[k]) begin
          fresh[k] = 1'b0;
        end
      end
    end

    // simultaneous winners resolve to the smaller offset
    win_any = 1'b0;
    win_offset = '0;
    for (int i = 0; i < CANDIDATES; i++) begin
      if (win[i] && (!win_any || cand_q[i].offset < win_offset)) begin
        win_any = 1'b1;
        win_offset = cand_q[i].offset;
      end
    end
  end

  // decision

  logic blocked;
  logic word_lost;
  logic psync_lost;
  logic psync_cut;
  logic frame_start;
  logic psync_found;
  logic frame_lost;
  logic gain;
  logic hunt_word;
  logic mode_change;
  logic in_frame;
  logic in_psbd;
  logic [CANDIDATES-1:0] taken;
  logic placed;
  logic slip_load_d;
  logic [OFFSET_BITS-1:0] slip_count_d;
  logic [OFFSET_BITS:0] slip_total;
  logic slip_wrap;
  hbl_ds_side_t side_d;
  hbl_ds_side_t side_q;
  hbl_ds_loss_t loss_d;

  // The deserializer delivers W - 1 bits again at the slip that brings the slip
  // count back to a multiple of W, so a candidate whose slips pass one sees its
  // next PSync a word late. The frame count holds for one word to follow it.
  assign slip_total = {1'b0, slip_offset} + {1'b0, slip_count};
  assign slip_wrap  = slip_load && slip_total[OFFSET_BITS];

  always_comb begin
    blocked = lost_q[0] || lost_q[1];
    word_lost = lost_q[0] || (lock_offset_q != '0 && lost_q[1]);
    psync_lost = (|lost_q[PSYNC_REACH-1:0]) || (lock_offset_q != '0 && lost_q[PSYNC_REACH]);
    frame_start = position_q == '0;

    // A PSync that reaches a lost word is not judged and its frame does not
    // start. Where this word itself is not lost, the next one is, and sync
    // ends there.
    psync_cut = frame_start && psync_lost;
    psync_found = match[lock_offset_q];
    in_psbd = position_q < POSITION_BITS'(PSBD_WORDS);

    frame_lost = 1'b0;
    gain = 1'b0;
    missed_d = missed_q;
    if (state_q == HBL_SYNC_SYNC) begin
      if (frame_start && !psync_cut) begin
        if (psync_found) begin
          missed_d = '0;
        end else begin
          missed_d   = missed_q + 1'b1;
          frame_lost = missed_q >= loss_limit_q - 1'b1;
        end
      end
    end else begin
      gain = win_any && !blocked;
    end

    // hunting resumes in the word where the frame was lost. The aligner takes
    // a new mode at this edge while hunting, so that word starts no candidate
    // under the old one.
    mode_change = state_q == HBL_SYNC_HUNT && ctrl.compat != compat;
    hunt_word = !blocked && !gain && !mode_change && (state_q != HBL_SYNC_SYNC || frame_lost);

    cand_d = cand_q;
    slip_load_d = 1'b0;
    slip_count_d = '0;
    if (blocked || gain || state_q == HBL_SYNC_SYNC) begin
      cand_d = '0;
    end else begin
      for (int i = 0; i < CANDIDATES; i++) begin
        if (miss[i]) begin
          cand_d[i] = '0;
        end else if (hit[i]) begin
          cand_d[i].hits = cand_q[i].hits + 1'b1;
        end
      end
    end

    taken  = '0;
    placed = 1'b0;
    if (hunt_word) begin
      for (int k = 0; k < PICKS; k++) begin
        placed = 1'b0;
        for (int i = 0; i < CANDIDATES; i++) begin
          if (fresh[k] && !placed && slot_free[i] && !taken[i]) begin
            placed = 1'b1;
            taken[i] = 1'b1;
            cand_d[i].valid = 1'b1;
            cand_d[i].position = position_q;
            cand_d[i].offset = compat ? '0 : pick_offset[k];
            cand_d[i].hits = '0;
            if (compat) begin
              slip_load_d  = 1'b1;
              slip_count_d = pick_offset[k];
            end
          end
        end
      end
    end

    if (gain || (state_q == HBL_SYNC_SYNC && !word_lost && !frame_lost)) begin
      state_d = HBL_SYNC_SYNC;
    end else if (|cand_d) begin
      state_d = HBL_SYNC_PRESYNC;
    end else begin
      state_d = HBL_SYNC_HUNT;
    end

    // the frame restarts its count at the word that declared sync
    if (gain) begin
      position_d = POSITION_BITS'(1);
    end else if (slip_wrap) begin
      position_d = position_q;
    end else if (position_q == POSITION_BITS'(FRAME_WORDS - 1)) begin
      position_d = '0;
    end else begin
      position_d = position_q + 1'b1;
    end

    if (gain || in_psbd) begin
      cw_word_d  = '0;
      cw_index_d = '0;
    end else if (cw_word_q == CW_WORD_BITS'(CW_WORDS - 1)) begin
      cw_word_d  = '0;
      cw_index_d = cw_index_q + 1'b1;
    end else begin
      cw_word_d  = cw_word_q + 1'b1;
      cw_index_d = cw_index_q;
    end

    lock_offset_d = gain ? win_offset : lock_offset_q;
    if (gain) begin
      missed_d = '0;
    end

    // frame words
    in_frame = gain || (state_q == HBL_SYNC_SYNC && !psync_cut && !word_lost && !frame_lost);
    side_d = '0;
    tag_d = tag_q;
    if (in_frame) begin
      side_d.valid = 1'b1;
      if (gain || frame_start) begin
        side_d.sof = 1'b1;
        side_d.psbd = 1'b1;
        tag_d = tag_q + 1'b1;
      end else if (in_psbd) begin
        side_d.psbd = 1'b1;
      end else begin
        side_d.cw_start = cw_word_q == '0;
        side_d.cw_end   = cw_word_q == CW_WORD_BITS'(CW_WORDS - 1);
        side_d.parity   = cw_word_q >= CW_WORD_BITS'(CW_DATA_WORDS);
        side_d.first_cw = cw_index_q == '0;
        side_d.last_cw  = cw_index_q == CW_INDEX_BITS'(CW_PER_FRAME - 1);
      end
      side_d.frame_tag = tag_d;
    end

    // a frame cut short by loss of signal
    loss_d = '0;
    if (state_q == HBL_SYNC_SYNC && word_lost && !frame_start && side_q.valid) begin
      loss_d.valid = 1'b1;
      loss_d.frame_tag = tag_q;
      loss_d.complete_cws = in_psbd ? '0 : cw_index_q;
    end
  end

  // registers

  hbl_ds_loss_t loss_q;
  logic [MAX_OFFSET_BITS-1:0] bit_offset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= HBL_SYNC_HUNT;
      cand_q <= '0;
      position_q <= '0;
      lock_offset_q <= '0;
      missed_q <= '0;
      cw_word_q <= '0;
      cw_index_q <= '0;
      tag_q <= '0;
      confirm_q <= CONFIRM_BITS'(1);
      loss_limit_q <= MISSED_BITS'(1);
      lost_q <= '0;
      run_q <= '0;
      run_full_q <= 1'b0;
      slip_load <= 1'b0;
      slip_count <= '0;
      side_q <= '0;
      loss_q <= '0;
      out_side <= '0;
      loss <= '0;
      events <= '0;
      bit_offset_q <= '0;
      arrival_offset <= '0;
    end else begin
      state_q <= state_d;
      cand_q <= cand_d;
      position_q <= position_d;
      lock_offset_q <= lock_offset_d;
      missed_q <= missed_d;
      cw_word_q <= cw_word_d;
      cw_index_q <= cw_index_d;
      tag_q <= tag_d;
      // the counts are also taken in the word where sync is lost, as a
      // candidate found there never passes through hunt
      if (state_q == HBL_SYNC_HUNT || frame_lost) begin
        confirm_q <= (ctrl.confirm_count == '0) ? CONFIRM_BITS'(1) : ctrl.confirm_count;
        loss_limit_q <= (ctrl.loss_count == '0) ? MISSED_BITS'(1) : ctrl.loss_count;
      end
      lost_q <= {los_d, lost_q[LOSS_AHEAD-1:1]};
      run_q <= run_d;
      run_full_q <= run_d >= ctrl.los_run - 1'b1;
      slip_load <= slip_load_d;
      slip_count <= slip_count_d;
      side_q <= side_d;
      loss_q <= loss_d;
      out_side <= side_q;
      loss <= loss_q;
      events.sync_gained <= gain;
      events.frame_lost <= frame_lost;
      events.signal_lost <= lost_q[1] && !lost_q[0];
      events.psync_missed <= state_q == HBL_SYNC_SYNC && frame_start && !psync_cut && !psync_found;
      bit_offset_q <= MAX_OFFSET_BITS'(compat ? slip_offset : lock_offset_d);
      // Summed from lock_offset_q to keep the adder off the candidate paths,
      // so it settles one edge after bit_offset_q, together with the first
      // out_side.sof of a sync.
      arrival_offset <= ARRIVAL_BITS'(slip_offset) + ARRIVAL_BITS'(lock_offset_q);
    end
  end

  assign hunting = state_q == HBL_SYNC_HUNT;
  assign sel_offset = lock_offset_q;
  assign out_data = word;

  assign status.state = state_q;
  assign status.los = lost_q[0];
  assign status.bit_offset = bit_offset_q;

`ifndef SYNTHESIS
  initial begin
    assert (PSBD_WORDS >= 2 && CW_DATA_WORDS < CW_WORDS)
    else $fatal(1, "frame layout out of range");
    assert (FRAME_WORDS == PSBD_WORDS + CW_PER_FRAME * CW_WORDS)
    else $fatal(1, "frame does not hold its codewords");
  end

  // sof spacing, counted on the output words
  logic [POSITION_BITS:0] since_sof;
  logic sof_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_sof <= '0;
      sof_seen  <= 1'b0;
    end else if (!out_side.valid) begin
      sof_seen <= 1'b0;
    end else if (out_side.sof) begin
      since_sof <= (POSITION_BITS + 1)'(1);
      sof_seen  <= 1'b1;
    end else begin
      since_sof <= since_sof + 1'b1;
    end
  end

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q inside {HBL_SYNC_HUNT, HBL_SYNC_PRESYNC, HBL_SYNC_SYNC});

  a_presync_holds_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q == HBL_SYNC_PRESYNC) == (|cand_q));

  a_no_candidate_in_sync :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == HBL_SYNC_SYNC |-> cand_q == '0);

  a_compat_one_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      compat |-> !cand_q[1].valid && !cand_q[2].valid && !cand_q[3].valid);

  a_valid_only_in_sync :
  assert property (@(posedge clk) disable iff (!rst_n) side_q.valid |-> state_q == HBL_SYNC_SYNC);

  a_sof_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_side.valid && out_side.sof && sof_seen |-> since_sof == (POSITION_BITS + 1)'(FRAME_WORDS));

  a_frame_words_follow_sof :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_side.valid && !out_side.sof |-> sof_seen && since_sof < (POSITION_BITS + 1)'(FRAME_WORDS));

  a_loss_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) loss.valid |-> !out_side.valid && $past(
      out_side.valid
  ) && !$past(
      out_side.last_cw && out_side.cw_end
  ));

  a_loss_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      loss.valid |-> loss.complete_cws < CW_INDEX_BITS'(CW_PER_FRAME));

  a_codeword_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_side.valid && !out_side.psbd |-> out_side.first_cw == (since_sof < (POSITION_BITS + 1)'(PSBD_WORDS + CW_WORDS)));

  a_gain_from_search :
  assert property (@(posedge clk) disable iff (!rst_n) events.sync_gained |-> $past(
      state_q != HBL_SYNC_SYNC
  ));

  a_events_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(events.sync_gained && (events.frame_lost || events.signal_lost)));

  a_arrival_at_sof :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_side.sof |-> arrival_offset == ARRIVAL_BITS'(slip_offset) + ARRIVAL_BITS'(lock_offset_q));
`endif

endmodule
