module tb_fv_grant_sched #(
    parameter int unsigned BUILD = hbl_pkg::HBL_BUILD_RANGE_MIN,
    parameter int unsigned EQD_FRAMES = hbl_pkg::build_cfg(BUILD).max_eqd_frames,
    // the last runs watch a grant at a start limit
    parameter int unsigned LIMIT_RUNS = 16,
    parameter int unsigned RUNS = 40 + LIMIT_RUNS,
    parameter int unsigned RUN_EDGES = 4000
);

  import hbl_pkg::*;

  localparam hbl_cfg_t Cfg = build_cfg(BUILD);
  localparam int unsigned ENTRIES = EQD_FRAMES + 2;
  localparam int unsigned W = Cfg.width;
  localparam int unsigned R = us_bit_ratio(Cfg);
  localparam int unsigned LINE_BITS = US_TIME_BITS + 2;
  localparam int unsigned DEPTH = Cfg.max_grants * (EQD_FRAMES + 1);
  // frames come far more often than on a line, so that grants find fresh entries
  localparam int unsigned FRAME_EDGES = 400;
  localparam int unsigned HOLD_BURSTS = 8;
  localparam int unsigned FRAME_WORDS = us_frame_words(Cfg);
  localparam int unsigned MAX_DELAY_WORDS = max_random_delay_words(Cfg);
  localparam int unsigned LIMIT_STARTS = 4;

  // clock, reset, wrapper

  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  hbl_us_ctrl_t ctrl;
  hbl_sync_status_t sync_status;
  hbl_us_profile_t [1:0][MAX_PROFILES-1:0] profiles;
  logic [US_TIME_BITS-1:0] now;
  logic [LINE_BITS-1:0] line_now;
  hbl_psync_mark_t psync_mark;
  hbl_frame_info_t frame_info;
  logic grant_req_valid;
  hbl_grant_req_t grant_req;
  logic active_bank;
  logic burst_ready;
  logic outcome_valid;
  hbl_us_outcome_t outcome;
  logic snapshot;
  logic [GRANT_TAG_BITS-1:0] watch_tag;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  fv_grant_sched #(
      .BUILD     (BUILD),
      .EQD_FRAMES(EQD_FRAMES)
  ) u_fv (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl           (ctrl),
      .sync_status    (sync_status),
      .profiles       (profiles),
      .now            (now),
      .line_now       (line_now),
      .psync_mark     (psync_mark),
      .frame_info     (frame_info),
      .grant_req_valid(grant_req_valid),
      .grant_req      (grant_req),
      .active_bank    (active_bank),
      .burst_ready    (burst_ready),
      .outcome_valid  (outcome_valid),
      .outcome        (outcome),
      .snapshot       (snapshot),
      .watch_tag      (watch_tag)
  );

  // time base

  logic [LINE_BITS-1:0] line_q;

  initial begin
    line_q = LINE_BITS'($urandom());
    forever begin
      @(posedge clk);
      line_q <= line_q + LINE_BITS'(W);
    end
  end

  assign line_now = line_q;
  assign now = US_TIME_BITS'(line_q >> $clog2(R));

  function automatic bit chance(int unsigned one_in);
    return $urandom_range(one_in - 1, 0) == 0;
  endfunction

  // run plan

  int unsigned edge_count;
  logic accepted;
  int unsigned watch_index;
  int unsigned requests;
  int unsigned frame_requests;
  int unsigned stall_left;
  int unsigned loss_at;
  int unsigned loss_left;
  int unsigned disable_at;
  int unsigned disable_left;
  int unsigned run_index;
  int unsigned limit_at;
  logic limit_sent;
  logic limit_watched;
  logic limit_ref;
  logic [GRANT_WORD_BITS-1:0] limit_start;
  logic [SFC_BITS-1:0] sfc_next;
  logic [FRAME_TAG_BITS-1:0] tag_next;
  logic [SFC_LOW_BITS-1:0] recent_sfc[ENTRIES];

  // bursts held by the builder, answered in order after a random time
  int unsigned held_done[$];

  // counted over every run
  /* verilator lint_off PROCASSINIT */
  int unsigned issued = 0;
  int unsigned rejected = 0;
  int unsigned flushed = 0;
  int unsigned outcomes = 0;
  int unsigned deadline_late = 0;
  int unsigned queue_full = 0;
  int unsigned watched_outcomes = 0;
  int unsigned watched_verdicts = 0;
  int unsigned delay_changes = 0;
  int unsigned oldest_checked = 0;
  int unsigned limit_rejected = 0;
  int unsigned past_end_passed = 0;
  /* verilator lint_on PROCASSINIT */

  function automatic bit covered();
    return issued != 0 && rejected != 0 && flushed != 0 && outcomes != 0 && deadline_late != 0
        && queue_full != 0 && watched_outcomes != 0 && watched_verdicts != 0
        && limit_rejected != 0 && past_end_passed != 0
        && (EQD_FRAMES == 0 || (delay_changes != 0 && oldest_checked != 0));
  endfunction

  task automatic plan_run();
    ctrl = '0;
    ctrl.enable = 1'b1;
    ctrl.lead = LASER_BITS'($urandom_range(64, 0));
    ctrl.lag = LASER_BITS'($urandom_range(64, 0));
    ctrl.issue_lead = ISSUE_LEAD_BITS'($urandom_range(8192, ISSUE_LEAD_MIN));
    ctrl.profile_count = 4'($urandom_range(Cfg.profiles, 1));
    // the frame start lies a little past the issue lead and the longest
    // preamble of a grant with start_ref set, so grants wait some hundred
    // edges for their issue time
    ctrl.response = RESPONSE_BITS'(R * (32'(ctrl.issue_lead) + 32'(ctrl.lead) + 256 +
        $urandom_range(3000, 500)));
    ctrl.eq_delay = '0;
    for (int b = 0; b < 2; b++) begin
      for (int p = 0; p < MAX_PROFILES; p++) begin
        profiles[b][p].preamble  = {$urandom(), $urandom()};
        profiles[b][p].repeats   = REPEAT_BITS'($urandom_range(3, 0));
        profiles[b][p].delimiter = {$urandom(), $urandom()};
      end
    end
    watch_tag   = GRANT_TAG_BITS'($urandom());
    watch_index = $urandom_range(30, 0);
    // One grant late in every run starts at F - 1, F, F + max - 1 or F + max,
    // with either reference. A grant that passes from there waits past the
    // end of the run.
    case (run_index % LIMIT_STARTS)
      0: limit_start = GRANT_WORD_BITS'(FRAME_WORDS - 1);
      1: limit_start = GRANT_WORD_BITS'(FRAME_WORDS);
      2: limit_start = GRANT_WORD_BITS'(FRAME_WORDS + MAX_DELAY_WORDS - 1);
      default: limit_start = GRANT_WORD_BITS'(FRAME_WORDS + MAX_DELAY_WORDS);
    endcase
    limit_ref = 1'((run_index / LIMIT_STARTS) % 2);
    limit_watched = run_index + LIMIT_RUNS >= RUNS;
    if (limit_watched) begin
      watch_index = '1;
    end
    limit_at = $urandom_range(RUN_EDGES - 300, RUN_EDGES - 600);
    limit_sent = 1'b0;
    loss_at = chance(2) ? $urandom_range(RUN_EDGES - 200, 200) : RUN_EDGES;
    disable_at = chance(3) ? $urandom_range(RUN_EDGES - 200, 200) : RUN_EDGES;
    requests = 0;
    frame_requests = 0;
    stall_left = 0;
    loss_left = 0;
    disable_left = 0;
    held_done.delete();
  endtask

  task automatic new_request();
    logic [GRANT_WORD_BITS-1:0] start;
    grant_req = '0;
    grant_req.tag = GRANT_TAG_BITS'($urandom());
    if (requests == watch_index) begin
      grant_req.tag = watch_tag;
    end else if (grant_req.tag == watch_tag) begin
      grant_req.tag = watch_tag + 1'b1;
    end
    grant_req.sfc_low = chance(8) ? SFC_LOW_BITS'($urandom()) :
        recent_sfc[chance(4)?$urandom_range(ENTRIES-1, 1) : 0];
    // starts mostly rise in steps wider than a burst with its preamble moved
    // ahead of the start, so that many pass
    start = GRANT_WORD_BITS'($urandom());
    if (!chance(16)) begin
      start = GRANT_WORD_BITS'(33 * (frame_requests % 4) + $urandom_range(4, 0));
    end
    grant_req.start  = start;
    grant_req.length = GRANT_WORD_BITS'(chance(16) ? 0 : $urandom_range(10, 1));
    frame_requests++;
    grant_req.profile = PROFILE_BITS'($urandom_range(Cfg.profiles, 0));
    grant_req.fec_on = 1'($urandom());
    grant_req.seed = SCRAMBLER_BITS'({$urandom(), $urandom()});
    grant_req.start_ref = 1'($urandom());
    requests++;
  endtask

  task automatic limit_request();
    new_request();
    grant_req.sfc_low = recent_sfc[0];
    grant_req.start = limit_start;
    grant_req.start_ref = limit_ref;
    grant_req.length = GRANT_WORD_BITS'(1);
    grant_req.profile = '0;
    if (limit_watched) begin
      grant_req.tag = watch_tag;
    end
    limit_sent = 1'b1;
  endtask

  // one edge of stimulus, driven after the falling edge

  task automatic drive_edge();
    // request port, held until accepted
    if (!grant_req_valid || accepted) begin
      if (!limit_sent && edge_count >= limit_at) begin
        grant_req_valid = 1'b1;
        limit_request();
      end else begin
        grant_req_valid = chance(3);
        if (grant_req_valid) begin
          new_request();
        end
      end
    end

    // frames in sync
    psync_mark = '0;
    frame_info = '0;
    if (sync_status.state == HBL_SYNC_SYNC && edge_count % FRAME_EDGES == 0) begin
      psync_mark.valid = 1'b1;
      psync_mark.frame_tag = tag_next;
      psync_mark.arrival_offset = ARRIVAL_OFFSET_BITS'($urandom_range(W - 1, 0));
    end
    if (sync_status.state == HBL_SYNC_SYNC && edge_count % FRAME_EDGES == 20) begin
      frame_info.valid = 1'b1;
      frame_info.frame_tag = tag_next;
      frame_info.sfc = sfc_next;
      frame_info.sfc_ok = !chance(10);
      for (int i = ENTRIES - 1; i > 0; i--) begin
        recent_sfc[i] = recent_sfc[i-1];
      end
      recent_sfc[0]  = sfc_next[SFC_LOW_BITS-1:0];
      frame_requests = 0;
      sfc_next++;
      tag_next++;
    end

    // equalization delay, changed now and then with grants pending, so that
    // the table holds frames timed with different delays
    if (EQD_FRAMES != 0 && chance(300)) begin
      ctrl.eq_delay = EQD_BITS'(R * $urandom_range(2000, 0));
    end

    // loss of sync and enable low start flushes
    if (edge_count == loss_at) begin
      loss_left = $urandom_range(80, 2);
    end
    if (loss_left != 0) begin
      loss_left--;
    end
    sync_status.state = (loss_left != 0) ? HBL_SYNC_HUNT : HBL_SYNC_SYNC;
    if (edge_count == disable_at) begin
      disable_left = $urandom_range(40, 1);
    end
    if (disable_left != 0) begin
      disable_left--;
    end
    ctrl.enable = disable_left == 0;

    // builder: long stalls now and then, so that held grants meet their
    // last issue time
    if (stall_left != 0) begin
      stall_left--;
    end else if (chance(400)) begin
      stall_left = $urandom_range(900, 100);
    end else if (chance(20)) begin
      stall_left = $urandom_range(8, 1);
    end
    burst_ready = stall_left == 0 && held_done.size() < HOLD_BURSTS;

    outcome_valid = 1'b0;
    outcome = '0;
    if (held_done.size() != 0 && held_done[0] <= edge_count) begin
      void'(held_done.pop_front());
      outcome_valid = 1'b1;
      case ($urandom_range(
          2, 0
      ))
        0: outcome.status = HBL_GRANT_SENT;
        1: outcome.status = HBL_GRANT_UNDERRUN;
        default: outcome.status = HBL_GRANT_ABANDONED;
      endcase
      outcome.length_mismatch = chance(4);
    end

    // commits now and then, so that a grant can be checked on the other bank
    if (chance(500)) begin
      active_bank = !active_bank;
    end
    snapshot = chance(50);
  endtask

  // builder side and counts, sampled at the rising edge

  logic [EQD_BITS-1:0] eq_delay_q;

  always @(posedge clk) begin
    eq_delay_q <= ctrl.eq_delay;
  end

  always @(posedge clk) begin
    accepted <= u_fv.accept;
    if (rst_n) begin
      if (u_fv.handover) begin
        held_done.push_back(edge_count + $urandom_range(chance(10) ? 60 : 12, 2));
      end
      issued <= issued + 32'(u_fv.rsp_issued);
      rejected <= rejected + 32'(u_fv.rsp_verdict && !u_fv.rsp_issued
          && u_fv.grant_rsp.status != HBL_GRANT_FLUSHED);
      flushed <= flushed + 32'(u_fv.rsp_verdict && u_fv.grant_rsp.status == HBL_GRANT_FLUSHED);
      outcomes <= outcomes + 32'(u_fv.rsp_outcome);
      deadline_late <= deadline_late + 32'(u_fv.u_sched.u_check.late_fire);
      queue_full <= queue_full + 32'(32'(u_fv.pending_q) == DEPTH);
      watched_outcomes <= watched_outcomes + 32'(u_fv.rsp_outcome && u_fv.rsp_watched);
      watched_verdicts <= watched_verdicts + 32'(u_fv.rsp_verdict && u_fv.rsp_watched);
      delay_changes <= delay_changes + 32'(ctrl.eq_delay != eq_delay_q && u_fv.pending_q != '0);
      oldest_checked <= oldest_checked + 32'(u_fv.u_sched.norm_take && u_fv.u_sched.u_check.present
          && 32'(u_fv.u_sched.s2_q.match.age) == ENTRIES - 1);
      limit_rejected <= limit_rejected + 32'(u_fv.rsp_verdict && u_fv.rsp_watched
          && u_fv.watch_bad && u_fv.grant_rsp.status == HBL_GRANT_BAD_FRAME);
      past_end_passed <= past_end_passed + 32'(u_fv.u_sched.u_check.passed
          && 32'(u_fv.u_sched.s2_q.entry.grant.start) >= FRAME_WORDS);
    end
  end

  // stimulus

  initial begin
    sfc_next = SFC_BITS'($urandom());
    tag_next = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      recent_sfc[i] = '0;
    end
    grant_req_valid = 1'b0;
    grant_req = '0;
    sync_status = '0;
    psync_mark = '0;
    frame_info = '0;
    burst_ready = 1'b0;
    outcome_valid = 1'b0;
    outcome = '0;
    active_bank = 1'b0;
    snapshot = 1'b0;

    for (int run = 0; run < RUNS; run++) begin
      rst_n = 1'b0;
      grant_req_valid = 1'b0;
      edge_count = 0;
      run_index = run;
      plan_run();
      repeat (3) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
      for (edge_count = 0; edge_count < RUN_EDGES; edge_count++) begin
        drive_edge();
        @(negedge clk);
      end
    end

    $display(
        "tb_fv_grant_sched: %0d runs, %0d issued, %0d rejected, %0d flushed, %0d outcomes, %0d late at the last issue time, %0d edges full, watched %0d verdicts and %0d outcomes, %0d delay changes with grants queued, %0d checked against the oldest entry, %0d watched grants past a start limit rejected, %0d grants past the frame end passed",
        RUNS, issued, rejected, flushed, outcomes, deadline_late, queue_full, watched_verdicts,
        watched_outcomes, delay_changes, oldest_checked, limit_rejected, past_end_passed);
    if (!covered()) begin
      $fatal(1, "the runs did not reach every kind of response");
    end
    $display("PASS tb_fv_grant_sched");
    $finish;
  end

endmodule
