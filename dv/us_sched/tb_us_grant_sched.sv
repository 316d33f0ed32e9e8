module tb_us_grant_sched #(
    parameter int BUILD = 3
);

  import hbl_pkg::*;

  localparam hbl_cfg_t Cfg = build_cfg(BUILD);
  localparam int W = Cfg.width;
  localparam int R = us_bit_ratio(Cfg);
  localparam int STEP = W / R;
  localparam int FW = us_frame_words(Cfg);
  // the largest serial-number random delay, 48 us of upstream words rounded up
  localparam int MAX_DELAY_WORDS = (FW * 48 + 124) / 125;
  localparam int FRAME_EDGES = words_per_frame(Cfg);
  localparam int ENTRIES = Cfg.max_eqd_frames + 2;
  localparam int DEPTH = grant_queue_depth(Cfg);
  localparam int MAX_GRANTS = Cfg.max_grants;
  localparam int PROFILES = Cfg.profiles;
  localparam int MARK_LATENCY = int'(psync_mark_latency(Cfg));
  // the table takes a frame a few edges after its PSBd result, so a check
  // that close to a table change may see either table
  localparam int AMBIGUITY = 12;
  localparam int RESPONSE_DEFAULT = 348_365;
  localparam int ISSUE_LEAD_DEFAULT = 8192;
  localparam int RANDOM_FRAMES = 10;
  // issued grants that may lack their outcome response before issue waits
  localparam int RING = 32;
  // an outcome this many edges after its arrival takes the port from a verdict
  localparam int OUTCOME_FORCE = 9;
  localparam int FEC_LENGTHS[8] = '{1, 57, 58, 59, 116, 117, 580, 1000};
  localparam longint TIME_MOD = 64'd1 << US_TIME_BITS;
  localparam longint LINE_MOD = 64'd1 << (US_TIME_BITS + 2);
  localparam longint NEVER = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam longint WATCHDOG_EDGES = 64'd40_000_000;

  // clock, reset, dut

  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  // the reset is asynchronous in the design and a disable condition in assertions
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  hbl_us_ctrl_t ctrl;
  logic [US_TIME_BITS-1:0] now;
  logic [US_TIME_BITS+1:0] line_now;
  hbl_psync_mark_t psync_mark;
  hbl_frame_info_t frame_info;
  hbl_sync_status_t sync_status;
  logic grant_req_valid;
  logic grant_req_ready;
  hbl_grant_req_t grant_req;
  logic grant_rsp_valid;
  hbl_grant_rsp_t grant_rsp;
  hbl_us_profile_t [1:0][MAX_PROFILES-1:0] profiles;
  logic active_bank;
  logic [1:0] bank_in_use;
  logic burst_valid;
  logic burst_ready;
  hbl_us_burst_t burst;
  logic flush;
  logic outcome_valid;
  hbl_us_outcome_t outcome;
  logic snapshot;
  hbl_us_counters_t counters;
  hbl_us_status_t status;
  hbl_us_event_t events;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hbl_us_timebase #(
      .Cfg(Cfg)
  ) u_timebase (
      .clk     (clk),
      .rst_n   (rst_n),
      .now     (now),
      .line_now(line_now)
  );

  hbl_us_grant_sched #(
      .Cfg(Cfg)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl           (ctrl),
      .now            (now),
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
      .counters       (counters),
      .status         (status),
      .events         (events)
  );

  // reference arithmetic

  function automatic longint ceil_div(longint value, longint divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  function automatic longint burst_bits(int repeats, int length, bit fec_on);
    longint words;
    words = longint'(length);
    if (fec_on) begin
      words += 4 * ceil_div(longint'(length), 58);
    end
    return 64 * (longint'(repeats) + 1) + 32 * words;
  endfunction

  // first start word rejected as BAD_FRAME
  function automatic int start_limit(bit start_ref);
    return start_ref ? FW + MAX_DELAY_WORDS : FW;
  endfunction

  function automatic bit is_verdict(hbl_grant_status_e value);
    return !(value inside {HBL_GRANT_SENT, HBL_GRANT_UNDERRUN, HBL_GRANT_ABANDONED});
  endfunction

  // reference state

  typedef struct {
    longint arrival;
    longint start;
    longint info_edge;
    logic [7:0] sfc_low;
    bit ok;
  } frame_t;

  typedef struct {
    int id;
    hbl_grant_req_t req;
    longint accepted;
  } grant_t;

  typedef struct {
    hbl_grant_status_e status;
    longint u0;
    longint issue_time;
    longint deadline;
    longint end_bit;
    logic bank;
    int lead;
    int lag;
  } check_t;

  typedef struct {
    int id;
    logic [7:0] tag;
    longint end_bit;
    logic bank;
    bit abandoned;
    longint out_edge;
    hbl_us_outcome_t result;
  } held_t;

  typedef struct {
    int id;
    logic [7:0] tag;
    logic bank;
    hbl_us_outcome_t result;
    longint arrival;
  } arrived_t;

  typedef struct {
    hbl_grant_req_t req;
    int gap;
  } send_t;

  frame_t frames[$];
  longint clears[$];
  grant_t pending[$];
  grant_t flushing[$];
  held_t held[$];
  arrived_t arrived[$];
  send_t to_send[$];

  longint edge_n;
  int errors;
  int next_id;
  int accepted_count;
  int outstanding;
  longint accept_edge[int];
  hbl_grant_status_e verdict_status[int];
  longint verdict_edge[int];
  longint issued_start[int];
  logic issued_bank[int];

  bit waiting;
  bit wait_late;
  grant_t wait_grant;
  check_t wait_check;
  bit flush_wait_ref;
  logic flush_wait_bank;
  longint last_verdict;
  bit prev_valid;
  longint prev_u0;
  longint prev_end;

  longint flush_trigger;
  bit flush_armed;
  longint flush_from;
  longint flush_until;
  bit flush_mode;
  longint flush_last;
  int flush_pulses;
  int flush_expected;

  bit sync_on;
  longint next_psync;
  int frame_offset;
  longint frame_mark_edge;
  longint frame_info_edge;
  int frame_sfc_fail_percent;
  logic [SFC_BITS-1:0] sfc_next;
  int send_gap;
  bit ready_drops;
  bit outcome_hold;
  longint last_out_edge;
  longint ready_block_until;

  int count_status[hbl_grant_status_e];
  int count_mismatch;
  int event_rejected;
  int event_underrun;
  int event_mismatch;
  int ambiguous;
  int outcome_delayed;
  int outcome_forced;
  int held_late;
  int full_blocked;
  int flushed_gaps;
  int both_banks;

  task automatic fail(string message);
    errors++;
    $display("ERROR edge %0d: %s", edge_n, message);
    if (errors >= 10) begin
      $fatal(1, "too many errors");
    end
  endtask

  // table as seen at edge t, from the frames whose PSBd result came before t

  function automatic bit find_frame(logic [7:0] sfc_low, longint t, output longint start);
    longint last_clear;
    int seen;
    last_clear = -1;
    foreach (clears[i]) begin
      if (clears[i] < t) begin
        last_clear = clears[i];
      end
    end
    seen  = 0;
    start = 0;
    for (int i = frames.size() - 1; i >= 0; i--) begin
      if (frames[i].info_edge >= t) begin
        continue;
      end
      if (frames[i].info_edge <= last_clear || seen >= ENTRIES) begin
        break;
      end
      if (frames[i].ok && frames[i].sfc_low == sfc_low) begin
        start = frames[i].start;
        return 1'b1;
      end
      seen++;
    end
    return 1'b0;
  endfunction

  function automatic check_t evaluate(grant_t grant, longint check_edge, longint table_time);
    check_t result;
    longint frame_start;
    int repeats;
    result.bank = active_bank;
    result.lead = int'(ctrl.lead);
    result.lag = int'(ctrl.lag);
    result.u0 = 0;
    result.issue_time = 0;
    result.deadline = 0;
    result.end_bit = 0;
    if (!find_frame(
            grant.req.sfc_low, table_time, frame_start
        ) || int'(grant.req.start) >= start_limit(
            grant.req.start_ref
        ) || grant.req.length == 0 || int'(grant.req.length) > FW) begin
      result.status = HBL_GRANT_BAD_FRAME;
      return result;
    end
    if (4'(grant.req.profile) >= ctrl.profile_count) begin
      result.status = HBL_GRANT_BAD_PROFILE;
      return result;
    end
    repeats   = int'(profiles[result.bank][grant.req.profile].repeats);
    result.u0 = frame_start + 32 * longint'(grant.req.start);
    if (grant.req.start_ref) begin
      result.u0 -= 64 * (longint'(repeats) + 1);
    end
    result.issue_time = result.u0 - longint'(result.lead) - longint'(ctrl.issue_lead);
    result.deadline = result.u0 - longint'(result.lead) - longint'(ISSUE_LEAD_MIN);
    result.end_bit = result.u0 + burst_bits(repeats, int'(grant.req.length), grant.req.fec_on) - 1 +
        longint'(result.lag);
    if (result.issue_time < check_edge * STEP) begin
      result.status = HBL_GRANT_LATE;
    end else if (prev_valid && (result.u0 - longint'(result.lead) <= prev_end ||
                                result.u0 < prev_u0 + 8 * W)) begin
      result.status = HBL_GRANT_OVERLAP;
    end else begin
      result.status = HBL_GRANT_ISSUED;
    end
    return result;
  endfunction

  function automatic logic [1:0] referred_banks();
    logic [1:0] banks;
    banks = '0;
    if (waiting) begin
      banks[wait_check.bank] = 1'b1;
    end
    if (flush_wait_ref) begin
      banks[flush_wait_bank] = 1'b1;
    end
    foreach (held[i]) begin
      banks[held[i].bank] = 1'b1;
    end
    foreach (arrived[i]) begin
      banks[arrived[i].bank] = 1'b1;
    end
    return banks;
  endfunction

  // burst builder model, with outcomes in issue order

  function automatic longint window_end_edge(longint end_bit);
    return end_bit / longint'(STEP) + 1;
  endfunction

  task automatic add_burst(int id, check_t check);
    held_t entry;
    int roll;
    entry.id = id;
    entry.tag = 8'(id);
    entry.end_bit = check.end_bit;
    entry.bank = check.bank;
    entry.abandoned = 1'b0;
    roll = int'($urandom % 100);
    entry.result.status = (roll < 25) ? HBL_GRANT_UNDERRUN : HBL_GRANT_SENT;
    entry.result.length_mismatch = ($urandom % 100) < 20;
    entry.out_edge = window_end_edge(check.end_bit) + longint'(int'($urandom % 30));
    if (entry.out_edge <= last_out_edge) begin
      entry.out_edge = last_out_edge + 1;
    end
    if (outcome_hold) begin
      entry.out_edge = NEVER;
    end else begin
      last_out_edge = entry.out_edge;
    end
    held.push_back(entry);
  endtask

  task automatic abandon_held(longint at_edge);
    longint previous;
    previous = at_edge;
    foreach (held[i]) begin
      if (held[i].end_bit >= at_edge * STEP) begin
        held[i].abandoned = 1'b1;
        held[i].result.status = HBL_GRANT_ABANDONED;
        held[i].out_edge = at_edge + 2 + longint'(int'($urandom % 6));
      end
      if (held[i].out_edge <= previous) begin
        held[i].out_edge = previous + 1;
      end
      previous = held[i].out_edge;
    end
    last_out_edge = previous;
  endtask

  // checks and drivers, one pass per edge

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n) begin : edge_pass
        logic [1:0] banks_before;
        logic [1:0] banks_after;
        bit expect_verdict;
        bit checked_here;
        bit expect_issue;
        grant_t expect_grant;
        hbl_grant_status_e expect_status;
        check_t expect_check;
        bit rsp_verdict;
        bit handshake;
        bit expect_ready;
        bit forced;
        int active_windows;

        edge_n++;
        if (edge_n > WATCHDOG_EDGES) begin
          $fatal(1, "watchdog");
        end

        // time base
        if (longint'(line_now) != (edge_n * W) % LINE_MOD) begin
          fail($sformatf("line_now %0d, expected %0d", line_now, (edge_n * W) % LINE_MOD));
        end
        if (longint'(now) != (edge_n * STEP) % TIME_MOD) begin
          fail($sformatf("now %0d, expected %0d", now, (edge_n * STEP) % TIME_MOD));
        end

        // PSBd result of the frame in flight
        if (frame_info.valid) begin
          frame_t frame;
          frame = frames[frames.size()-1];
          frame.info_edge = edge_n;
          frame.ok = frame_info.sfc_ok;
          frame.start = ceil_div(frame.arrival + longint'(ctrl.response) + longint'(ctrl.eq_delay),
                                 longint'(R));
          frames[frames.size()-1] = frame;
        end

        // acceptance and queue level
        expect_ready = ctrl.enable && outstanding < DEPTH &&
          !(edge_n >= flush_from && edge_n <= flush_until);
        if (edge_n > 1 && grant_req_ready != expect_ready) begin
          fail($sformatf(
               "grant_req_ready %0b, expected %0b (outstanding %0d)",
               grant_req_ready,
               expect_ready,
               outstanding
               ));
        end
        if (status.active_bank || status.bank_pending) begin
          fail("status carries register-file fields");
        end
        if (edge_n > 1 && int'(status.queued) != outstanding) begin
          fail($sformatf("queued %0d, expected %0d", status.queued, outstanding));
        end
        if (grant_req_valid && !grant_req_ready && outstanding == DEPTH) begin
          full_blocked++;
        end
        if (grant_req_valid && grant_req_ready) begin
          grant_t grant;
          grant.id = accepted_count;
          grant.req = grant_req;
          grant.accepted = edge_n;
          accept_edge[accepted_count] = edge_n;
          accepted_count++;
          outstanding++;
          pending.push_back(grant);
        end

        banks_before = referred_banks();
        rsp_verdict = grant_rsp_valid && is_verdict(grant_rsp.status);
        handshake = burst_valid && burst_ready;

        // an outcome that has waited long enough owns the port at this edge
        forced = arrived.size() != 0 && arrived[0].arrival + longint'(OUTCOME_FORCE) <= edge_n;
        if (forced) begin
          outcome_forced++;
          if (!grant_rsp_valid || rsp_verdict) begin
            fail("outcome that waited 8 edges not on the port");
          end
        end

        // flush
        if (flush) begin
          flush_pulses++;
          if (!(edge_n > flush_trigger && edge_n <= flush_trigger + 8)) begin
            fail("flush pulse away from its trigger");
          end
          abandon_held(edge_n);
        end
        if (flush_armed && edge_n >= flush_from) begin
          flush_armed = 1'b0;
          flush_mode  = 1'b1;
          flushing.delete();
          if (waiting) begin
            flushing.push_back(wait_grant);
            flush_wait_ref = 1'b1;
            flush_wait_bank = wait_check.bank;
            waiting = 1'b0;
            wait_late = 1'b0;
          end
          foreach (pending[i]) begin
            flushing.push_back(pending[i]);
          end
          pending.delete();
          prev_valid = 1'b0;
          flush_last = edge_n;
        end

        // verdicts
        expect_verdict = 1'b0;
        expect_issue   = 1'b0;
        checked_here   = 1'b0;
        if (flush_mode) begin
          if (handshake) begin
            fail("burst issued during a flush");
          end
          if (rsp_verdict) begin
            if (flushing.size() == 0) begin
              fail("verdict without a grant");
            end else begin
              if (grant_rsp.status != HBL_GRANT_FLUSHED || grant_rsp.tag != 8'(flushing[0].id)) begin
                fail($sformatf(
                     "got %s tag %0d, expected FLUSHED tag %0d",
                     grant_rsp.status.name(),
                     grant_rsp.tag,
                     8'(flushing[0].id)
                     ));
              end
              if (edge_n != flush_last + 1) begin
                flushed_gaps++;
              end
              flush_last = edge_n;
              verdict_status[flushing[0].id] = grant_rsp.status;
              verdict_edge[flushing[0].id] = edge_n;
              flushing.pop_front();
              flush_wait_ref = 1'b0;
              outstanding--;
              last_verdict = edge_n;
            end
          end
          if (flushing.size() == 0) begin
            flush_mode  = 1'b0;
            flush_until = edge_n;
            if (flush_until < flush_from) begin
              flush_until = flush_from;
            end
          end
        end else begin
          if (waiting) begin
            if (forced) begin
              if (edge_n * STEP >= wait_check.deadline) begin
                wait_late = 1'b1;
              end
            end else if (!wait_late && edge_n * STEP >= wait_check.issue_time && burst_ready &&
                         held.size() + arrived.size() < RING) begin
              expect_verdict = 1'b1;
              expect_issue   = 1'b1;
              expect_grant   = wait_grant;
              expect_status  = HBL_GRANT_ISSUED;
              expect_check   = wait_check;
            end else if (wait_late || edge_n * STEP >= wait_check.deadline) begin
              expect_verdict = 1'b1;
              expect_grant   = wait_grant;
              expect_status  = HBL_GRANT_LATE;
              expect_check   = wait_check;
              waiting        = 1'b0;
              wait_late      = 1'b0;
              held_late++;
            end
          end else if (pending.size() != 0 && edge_n >= pending[0].accepted + longint'(CHECK_LATENCY) &&
                     edge_n > last_verdict && !forced) begin
            check_t fresh;
            check_t stale;
            check_t chosen;
            grant_t grant;
            grant = pending.pop_front();
            checked_here = 1'b1;
            fresh = evaluate(grant, edge_n, edge_n);
            stale = evaluate(grant, edge_n, edge_n - longint'(AMBIGUITY));
            chosen = fresh;
            if (fresh.status != stale.status || fresh.u0 != stale.u0) begin
              ambiguous++;
              if (rsp_verdict && grant_rsp.status == stale.status) begin
                chosen = stale;
              end else if (!rsp_verdict && stale.status == HBL_GRANT_ISSUED) begin
                chosen = stale;
              end
            end
            if (chosen.status == HBL_GRANT_ISSUED) begin
              waiting = 1'b1;
              wait_late = 1'b0;
              wait_grant = grant;
              wait_check = chosen;
              if (edge_n * STEP >= chosen.issue_time && burst_ready &&
                  held.size() + arrived.size() < RING) begin
                expect_verdict = 1'b1;
                expect_issue   = 1'b1;
                expect_grant   = grant;
                expect_status  = HBL_GRANT_ISSUED;
                expect_check   = chosen;
              end else if (edge_n * STEP >= chosen.deadline) begin
                expect_verdict = 1'b1;
                expect_grant   = grant;
                expect_status  = HBL_GRANT_LATE;
                expect_check   = chosen;
                waiting        = 1'b0;
                held_late++;
              end
            end else begin
              expect_verdict = 1'b1;
              expect_grant   = grant;
              expect_status  = chosen.status;
              expect_check   = chosen;
            end
          end

          if (expect_verdict) begin
            if (!rsp_verdict || grant_rsp.status != expect_status ||
              grant_rsp.tag != 8'(expect_grant.id)) begin
              fail($sformatf(
                   "expected %s tag %0d, got valid %0b %s tag %0d",
                   expect_status.name(),
                   8'(expect_grant.id),
                   grant_rsp_valid,
                   grant_rsp.status.name(),
                   grant_rsp.tag
                   ));
            end
            verdict_status[expect_grant.id] = expect_status;
            verdict_edge[expect_grant.id]   = edge_n;
            outstanding--;
            last_verdict = edge_n;
          end else if (rsp_verdict) begin
            fail($sformatf("unexpected verdict %s tag %0d", grant_rsp.status.name(), grant_rsp.tag
                 ));
          end

          if (expect_issue) begin
            if (!handshake) begin
              fail("ISSUED without the burst handshake");
            end else begin
              if (longint'(burst.start) != expect_check.u0 % TIME_MOD ||
                burst.tag != 8'(expect_grant.id) || burst.length != expect_grant.req.length ||
                burst.profile != expect_grant.req.profile || burst.bank != expect_check.bank ||
                burst.fec_on != expect_grant.req.fec_on || burst.seed != expect_grant.req.seed ||
                int'(burst.lead) != expect_check.lead || int'(burst.lag) != expect_check.lag) begin
                fail($sformatf(
                     "burst fields: start %0d expected %0d", burst.start, expect_check.u0 % TIME_MOD
                     ));
              end
            end
            issued_start[expect_grant.id] = longint'(burst.start);
            issued_bank[expect_grant.id] = burst.bank;
            waiting = 1'b0;
            prev_valid = 1'b1;
            prev_u0 = expect_check.u0;
            prev_end = expect_check.end_bit;
            add_burst(expect_grant.id, expect_check);
          end else if (handshake) begin
            fail("burst handshake without an ISSUED verdict");
          end
        end

        if (grant_rsp_valid && is_verdict(grant_rsp.status) && grant_rsp.length_mismatch) begin
          fail("length_mismatch set on a verdict");
        end
        if (grant_rsp_valid) begin
          count_status[grant_rsp.status]++;
        end

        // outcomes
        // a check edge carries no outcome, whatever the check gave
        if (checked_here && grant_rsp_valid && !rsp_verdict) begin
          fail("outcome at the check edge of a grant");
        end
        if (arrived.size() != 0 && arrived[0].arrival < edge_n) begin
          if (!grant_rsp_valid && !checked_here) begin
            fail("outcome held back at an idle edge");
          end else if (rsp_verdict || checked_here) begin
            outcome_delayed++;
          end
        end
        if (grant_rsp_valid && !rsp_verdict) begin
          if (arrived.size() == 0 || arrived[0].arrival >= edge_n) begin
            fail("outcome response without a builder outcome");
          end else begin
            if (grant_rsp.tag != arrived[0].tag || grant_rsp.status != arrived[0].result.status ||
              grant_rsp.length_mismatch != arrived[0].result.length_mismatch) begin
              fail($sformatf(
                   "outcome %s tag %0d, expected %s tag %0d",
                   grant_rsp.status.name(),
                   grant_rsp.tag,
                   arrived[0].result.status.name(),
                   arrived[0].tag
                   ));
            end
            count_mismatch += int'(grant_rsp.length_mismatch);
            void'(arrived.pop_front());
          end
        end
        banks_after = referred_banks();

        if (bank_in_use == 2'b11) begin
          both_banks++;
        end
        if ((bank_in_use & ~(banks_before | banks_after)) != 0 ||
          (banks_after & ~bank_in_use) != 0) begin
          fail($sformatf(
               "bank_in_use %b, expected %b or %b",
               bank_in_use,
               banks_after,
               banks_before | banks_after
               ));
        end

        // inputs of the next cycle
        active_windows = 0;
        foreach (held[i]) begin
          if (!held[i].abandoned && held[i].end_bit >= (edge_n + 1) * STEP) begin
            active_windows++;
          end
        end
        burst_ready <= active_windows < BUILDER_BURSTS && !(ready_drops && $urandom % 5 == 0) &&
            edge_n + 1 >= ready_block_until;

        if (held.size() != 0 && held[0].out_edge <= edge_n + 1) begin
          arrived_t entry;
          entry.id = held[0].id;
          entry.tag = held[0].tag;
          entry.bank = held[0].bank;
          entry.result = held[0].result;
          entry.arrival = edge_n + 1;
          arrived.push_back(entry);
          outcome_valid <= 1'b1;
          outcome <= held[0].result;
          void'(held.pop_front());
        end else begin
          outcome_valid <= 1'b0;
        end

        if (grant_req_valid && grant_req_ready) begin
          void'(to_send.pop_front());
          send_gap = (to_send.size() != 0) ? to_send[0].gap : 0;
        end else if (!grant_req_valid && send_gap > 0) begin
          send_gap--;
        end
        if (to_send.size() != 0 && send_gap == 0) begin
          grant_req_valid <= 1'b1;
          grant_req <= to_send[0].req;
        end else begin
          grant_req_valid <= 1'b0;
        end

        psync_mark <= '0;
        frame_info <= '0;
        if (sync_on && edge_n + 1 == next_psync) begin
          frame_t frame;
          frame.arrival = (edge_n + 1) * W + longint'(frame_offset);
          frame.start = 0;
          frame.info_edge = NEVER;
          frame.sfc_low = sfc_next[7:0];
          frame.ok = 1'b0;
          frames.push_back(frame);
          // the mark flop is loaded MARK_LATENCY edges after the PSync word, and
          // the scheduler samples it at the edge after
          frame_mark_edge = edge_n + 2 + longint'(MARK_LATENCY);
          frame_info_edge = frame_mark_edge + 1 + longint'(int'($urandom % (63 - MARK_LATENCY)));
          next_psync += longint'(FRAME_EDGES);
        end
        if (edge_n + 1 == frame_mark_edge) begin
          psync_mark.valid <= 1'b1;
          psync_mark.frame_tag <= FRAME_TAG_BITS'(frames.size() - 1);
          psync_mark.arrival_offset <= ARRIVAL_OFFSET_BITS'(frame_offset);
        end
        if (edge_n + 1 == frame_info_edge) begin
          frame_info.valid <= 1'b1;
          frame_info.frame_tag <= FRAME_TAG_BITS'(frames.size() - 1);
          frame_info.sfc <= sfc_next;
          frame_info.sfc_ok <= int'($urandom % 100) >= frame_sfc_fail_percent;
          frame_info.ponid_ok <= 1'b1;
          sfc_next <= sfc_next + 1'b1;
        end
      end else if (grant_req_ready || grant_rsp_valid || burst_valid || flush) begin
        fail("handshake outputs active in reset");
      end
    end
  end

  // event pulses
  initial begin
    forever begin
      @(posedge clk);
      if (rst_n) begin
        event_rejected += int'(events.rejected);
        event_underrun += int'(events.underrun);
        event_mismatch += int'(events.length_mismatch);
      end
    end
  end

  // stimulus helpers

  task automatic wait_edges(int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic int submit(hbl_grant_req_t req, int gap);
    send_t item;
    item.req = req;
    item.req.tag = 8'(next_id);
    item.gap = gap;
    if (to_send.size() == 0 && !grant_req_valid) begin
      send_gap = gap;
    end
    to_send.push_back(item);
    next_id++;
    return next_id - 1;
  endfunction

  task automatic wait_accepted(int id);
    while (accepted_count <= id) begin
      @(negedge clk);
    end
  endtask

  task automatic wait_verdict(int id);
    while (!verdict_status.exists(
        id
    )) begin
      @(negedge clk);
    end
  endtask

  task automatic wait_idle();
    while (outstanding != 0 || to_send.size() != 0 || held.size() != 0 ||
           arrived.size() != 0 || flush_mode || flush_armed || grant_req_valid) begin
      @(negedge clk);
    end
    wait_edges(4);
  endtask

  task automatic wait_frame();
    int count;
    count = frames.size();
    while (frames.size() == count || frames[frames.size()-1].info_edge > edge_n) begin
      @(negedge clk);
    end
    wait_edges(4);
  endtask

  task automatic trigger_flush(bit by_sync);
    flush_trigger = edge_n;
    flush_from = edge_n + 2;
    flush_until = NEVER;
    flush_armed = 1'b1;
    flush_expected++;
    if (by_sync) begin
      sync_status.state = HBL_SYNC_HUNT;
      sync_on = 1'b0;
      frame_mark_edge = NEVER;
      frame_info_edge = NEVER;
      clears.push_back(edge_n + 1);
    end else begin
      ctrl.enable = 1'b0;
    end
  endtask

  task automatic start_sync();
    sync_status.state = HBL_SYNC_SYNC;
    frame_offset = int'($urandom % W);
    next_psync = edge_n + 20;
    sync_on = 1'b1;
  endtask

  function automatic int newest_frame();
    for (int i = frames.size() - 1; i >= 0; i--) begin
      if (frames[i].ok && frames[i].info_edge <= edge_n) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic hbl_grant_req_t plain_grant(int frame, int start, int length);
    hbl_grant_req_t req;
    if (start < 0 || start > 65_535 || length < 0 || length > 65_535) begin
      $fatal(1, "grant field out of range: start %0d, length %0d", start, length);
    end
    req = '0;
    req.sfc_low = frames[frame].sfc_low;
    req.start = 16'(start);
    req.length = 16'(length);
    req.profile = '0;
    req.fec_on = 1'b0;
    req.seed = SCRAMBLER_BITS'({$urandom, $urandom});
    return req;
  endfunction

  // first start word of a frame whose burst passes the issue deadline
  function automatic int early_start(int frame, longint margin);
    longint target;
    target = (edge_n + 40) * STEP + longint'(ctrl.lead) + longint'(ctrl.issue_lead) + margin;
    if (target <= frames[frame].start) begin
      return 0;
    end
    return int'(ceil_div(target - frames[frame].start, 32));
  endfunction

  function automatic longint burst_span(logic [PROFILE_BITS-1:0] profile,
                                        logic [GRANT_WORD_BITS-1:0] length, logic fec_on);
    int repeats;
    repeats = int'(profiles[active_bank][profile].repeats);
    return burst_bits(
        repeats, int'(length), fec_on
    ) + longint'(ctrl.lead) + longint'(ctrl.lag) + 8 * W;
  endfunction

  task automatic check_status(int id, hbl_grant_status_e want, string what);
    wait_verdict(id);
    if (verdict_status[id] != want) begin
      fail($sformatf("%s: %s, expected %s", what, verdict_status[id].name(), want.name()));
    end
  endtask

  // a frame's worth of grants in start order, some of them broken
  task automatic frame_grants(int count, int junk_percent, int gap_max);
    int frame;
    int start;
    frame = newest_frame();
    start = early_start(frame, 2000);
    for (int i = 0; i < count; i++) begin
      hbl_grant_req_t req;
      int room;
      room = (FW - start) / (count - i + 1);
      if (room < 8) begin
        break;
      end
      req = plain_grant(frame, start, 1 + int'($urandom % (room / 3 + 1)));
      req.profile = PROFILE_BITS'($urandom % PROFILES);
      req.fec_on = 1'($urandom % 2);
      if (int'($urandom % 100) < junk_percent) begin
        case ($urandom % 6)
          0: req.sfc_low = req.sfc_low + 8'd100;
          1: req.start = 16'(FW + int'($urandom % 100));
          2: req.length = '0;
          3: req.profile = PROFILE_BITS'(ctrl.profile_count);
          4: req.start = 16'($urandom % FW);
          default: begin
            int back;
            back = frames.size() - 1 - int'($urandom % 4);
            req.sfc_low = frames[back].sfc_low;
          end
        endcase
      end
      void'(submit(req, (gap_max == 0) ? 0 : int'($urandom % (gap_max + 1))));
      start += int'(ceil_div(
          burst_span(req.profile, req.length, req.fec_on), 32
      )) + int'($urandom % (room / 2 + 1));
      if (start >= FW) begin
        break;
      end
    end
  endtask

  // LATE boundary, with I - tau(c) of -1, 0 and +1 bit
  task automatic late_boundary(int delta);
    hbl_grant_req_t req;
    int frame;
    int id;
    longint check_edge;
    longint u0;
    longint issue_lead;
    wait_idle();
    frame = newest_frame();
    req = plain_grant(frame, early_start(frame, 12_000), 4);
    id = submit(req, 0);
    wait_accepted(id);
    check_edge = accept_edge[id] + longint'(CHECK_LATENCY);
    u0 = frames[frame].start + 32 * longint'(req.start);
    issue_lead = u0 - longint'(ctrl.lead) - check_edge * STEP - longint'(delta);
    if (issue_lead < longint'(ISSUE_LEAD_MIN) || issue_lead >= (longint'(1) << ISSUE_LEAD_BITS)) begin
      fail($sformatf("late boundary set-up: issue lead %0d", issue_lead));
    end
    ctrl.issue_lead = ISSUE_LEAD_BITS'(issue_lead);
    wait_verdict(id);
    if (delta < 0) begin
      check_status(id, HBL_GRANT_LATE, "late boundary -1");
    end else begin
      check_status(id, HBL_GRANT_ISSUED, "late boundary");
    end
    if (verdict_edge[id] != check_edge + ((delta > 0) ? 1 : 0)) begin
      fail($sformatf(
           "late boundary %0d: verdict at %0d, c(k) %0d", delta, verdict_edge[id], check_edge));
    end
    wait_idle();
    ctrl.issue_lead = ISSUE_LEAD_BITS'(ISSUE_LEAD_DEFAULT);
  endtask

  // OVERLAP boundary between a window start and the previous window end
  task automatic gap_boundary(int delta, int length, bit fec_on);
    hbl_grant_req_t first;
    hbl_grant_req_t second;
    int frame;
    int id_first;
    int id_second;
    int step_words;
    longint bits;
    longint u1;
    longint lag;
    wait_idle();
    frame = newest_frame();
    first = plain_grant(frame, early_start(frame, 20_000), length);
    first.fec_on = fec_on;
    bits = burst_bits(int'(profiles[active_bank][0].repeats), length, fec_on);
    u1 = frames[frame].start + 32 * longint'(first.start) + bits - 1;
    step_words = int'(ceil_div(bits + longint'(ctrl.lead) + 300, 32));
    if (step_words * 32 < 8 * W + 32) begin
      step_words = 8 * W / 32 + 1;
    end
    second = plain_grant(frame, int'(first.start) + step_words, 2);
    lag = frames[frame].start + 32 * longint'(second.start) - longint'(ctrl.lead) - u1 - longint'(delta);
    if (lag < 0 || lag >= (longint'(1) << LASER_BITS)) begin
      fail($sformatf("gap boundary set-up: lag %0d", lag));
    end
    ctrl.lag = LASER_BITS'(lag);
    wait_edges(4);
    id_first  = submit(first, 0);
    id_second = submit(second, 0);
    check_status(id_first, HBL_GRANT_ISSUED, "gap boundary, first");
    check_status(id_second, (delta <= 0) ? HBL_GRANT_OVERLAP : HBL_GRANT_ISSUED, $sformatf(
                 "gap boundary %0d after %0d words, FEC %0b", delta, length, fec_on));
    wait_idle();
    ctrl.lag = 64;
  endtask

  // OVERLAP boundary at the 8W spacing, across two frames whose starts differ
  // by a chosen remainder
  task automatic spacing_boundary(int delta);
    hbl_grant_req_t first;
    hbl_grant_req_t second;
    int frame;
    int id_first;
    int id_second;
    longint arrival;
    longint previous;
    longint start_next;
    longint words;
    int extra;
    wait_idle();
    ctrl.lead = 0;
    ctrl.lag  = 0;
    wait_frame();
    frame = newest_frame();
    previous = frames[frame].start;
    arrival = next_psync * W + longint'(frame_offset);
    extra = -1;
    for (int x = 0; x < 128 && extra < 0; x++) begin
      start_next = ceil_div(arrival + longint'(RESPONSE_DEFAULT) + longint'(x) +
                            longint'(ctrl.eq_delay), longint'(R));
      if ((((start_next - previous) % 32) + 32) % 32 == longint'(int'((delta + 32) % 32))) begin
        extra = x;
      end
    end
    ctrl.response = RESPONSE_BITS'(RESPONSE_DEFAULT + extra);
    wait_frame();
    ctrl.response = RESPONSE_BITS'(RESPONSE_DEFAULT);
    if (newest_frame() != frame + 1) begin
      fail("spacing boundary: frame sequence broken");
    end
    start_next = frames[frame+1].start;
    first = plain_grant(frame, FW - 1, 1);
    words = (previous + 32 * longint'(int'(FW - 1)) + longint'(int'(8 * W + delta)) - start_next) / 32;
    second = plain_grant(frame + 1, int'(words), 1);
    if (start_next + 32 * words != previous + 32 * longint'(int'(FW - 1)) + longint'(int'(8 * W + delta)) || words < 0) begin
      fail("spacing boundary set-up");
    end
    id_first  = submit(first, 0);
    id_second = submit(second, 0);
    check_status(id_first, HBL_GRANT_ISSUED, "spacing boundary, first");
    check_status(id_second, (delta < 0) ? HBL_GRANT_OVERLAP : HBL_GRANT_ISSUED, $sformatf(
                 "spacing boundary %0d", delta));
    wait_idle();
    ctrl.lead = 64;
    ctrl.lag  = 64;
  endtask

  // BAD_FRAME and BAD_PROFILE limits, checked back to back
  task automatic static_boundaries();
    hbl_grant_req_t req;
    int frame;
    int ids[$];
    hbl_grant_status_e wants[$];
    int id;
    int bad_profile;
    wait_idle();
    bad_profile = PROFILES - 1;
    ctrl.profile_count = 4'(bad_profile);
    wait_edges(4);
    frame = newest_frame();

    // ranges, with a bad profile so that a good range stops at BAD_PROFILE
    req = plain_grant(frame, FW - 1, 1);
    req.profile = PROFILE_BITS'(bad_profile);
    id = submit(req, 0);
    ids.push_back(id);
    wants.push_back(HBL_GRANT_BAD_PROFILE);
    req.start = 16'(FW);
    id = submit(req, 0);
    ids.push_back(id);
    wants.push_back(HBL_GRANT_BAD_FRAME);
    req.start = 16'd0;
    req.length = 16'(FW);
    id = submit(req, 0);
    ids.push_back(id);
    wants.push_back(HBL_GRANT_BAD_PROFILE);
    req.length = 16'(FW + 1);
    id = submit(req, 0);
    ids.push_back(id);
    wants.push_back(HBL_GRANT_BAD_FRAME);
    req.length = 16'd0;
    id = submit(req, 0);
    ids.push_back(id);
    wants.push_back(HBL_GRANT_BAD_FRAME);
    req.length = 16'd1;
    id = submit(req, 0);
    ids.push_back(id);
    wants.push_back(HBL_GRANT_BAD_PROFILE);

    // the oldest entry and the one just dropped
    req = plain_grant(frame - (ENTRIES - 1), 0, 1);
    id  = submit(req, 0);
    ids.push_back(id);
    wants.push_back(HBL_GRANT_LATE);
    req = plain_grant(frame - ENTRIES, 0, 1);
    id  = submit(req, 0);
    ids.push_back(id);
    wants.push_back(HBL_GRANT_BAD_FRAME);
    req.sfc_low = req.sfc_low - 8'd50;
    id = submit(req, 0);
    ids.push_back(id);
    wants.push_back(HBL_GRANT_BAD_FRAME);

    // profile limit, on a frame long gone by so that a good profile is late
    req = plain_grant(frame - 1, 0, 1);
    req.profile = PROFILE_BITS'(bad_profile - 1);
    id = submit(req, 0);
    ids.push_back(id);
    wants.push_back(HBL_GRANT_LATE);
    req.profile = PROFILE_BITS'(bad_profile);
    id = submit(req, 0);
    ids.push_back(id);
    wants.push_back(HBL_GRANT_BAD_PROFILE);

    foreach (ids[i]) begin
      check_status(ids[i], wants[i], $sformatf("static limit %0d", i));
    end
    for (int i = 1; i < ids.size(); i++) begin
      longint check_edge;
      check_edge = accept_edge[ids[i]] + longint'(CHECK_LATENCY);
      if (check_edge <= verdict_edge[ids[i-1]]) begin
        check_edge = verdict_edge[ids[i-1]] + 1;
      end
      if (verdict_edge[ids[i]] != check_edge) begin
        fail("rejection away from its check edge");
      end
    end
    wait_idle();
    ctrl.profile_count = 4'(PROFILES);
  endtask

  // max_grants back to back for each of max_eqd_frames + 1 frames, then more
  task automatic queue_fill();
    int first_id;
    int id;
    int blocked_before;
    wait_idle();
    ctrl.eq_delay = EQD_BITS'(max_eq_delay(Cfg));
    wait_frame();
    for (int round = 0; round <= Cfg.max_eqd_frames; round++) begin
      wait_frame();
      first_id = next_id;
      for (int i = 0; i < MAX_GRANTS; i++) begin
        hbl_grant_req_t req;
        int frame;
        int spacing;
        frame = newest_frame();
        spacing = FW / MAX_GRANTS;
        req = plain_grant(frame, i * spacing, 1 + int'($urandom % (spacing / 4)));
        req.fec_on = 1'($urandom % 2);
        id = submit(req, 0);
      end
      wait_accepted(id);
      if (accept_edge[id] - accept_edge[first_id] != longint'(int'(MAX_GRANTS - 1))) begin
        fail($sformatf(
             "round %0d: %0d grants took %0d edges",
             round,
             MAX_GRANTS,
             accept_edge[id] - accept_edge[first_id] + 1
             ));
      end
    end
    if (outstanding != DEPTH) begin
      fail($sformatf("queue holds %0d, expected %0d", outstanding, DEPTH));
    end
    blocked_before = full_blocked;
    for (int i = 0; i < 3; i++) begin
      hbl_grant_req_t req;
      req = plain_grant(newest_frame(), 0, 1);
      req.sfc_low = req.sfc_low + 8'd77;
      id = submit(req, 0);
    end
    wait_accepted(id);
    if (full_blocked - blocked_before < 100) begin
      fail("full queue did not hold the request back");
    end
    wait_idle();
    ctrl.eq_delay = '0;
    wait_frame();
  endtask

  // flush with a burst in flight, one grant waiting and more queued
  task automatic flush_test(bit by_sync);
    int frame;
    int old_frame;
    int id0;
    int id;
    int first_id;
    longint u0;
    hbl_grant_req_t req;
    wait_idle();
    wait_frame();
    frame = newest_frame();
    ctrl.issue_lead = ISSUE_LEAD_BITS'(40_000);
    req = plain_grant(frame, early_start(frame, 10_000), 200);
    u0 = frames[frame].start + 32 * longint'(req.start);
    id0 = submit(req, 0);
    check_status(id0, HBL_GRANT_ISSUED, "flush, burst before");
    ctrl.issue_lead = ISSUE_LEAD_BITS'(ISSUE_LEAD_MIN);
    first_id = next_id;
    for (int i = 0; i < ((DEPTH < 12) ? DEPTH : 12); i++) begin
      req = plain_grant(frame, early_start(frame, 200_000) + 100 * i, 4);
      if (int'(req.start) >= FW) begin
        req.start = 16'(FW - 1);
      end
      id = submit(req, 0);
    end
    wait_accepted(id);
    wait_edges(3);
    old_frame = newest_frame();
    trigger_flush(by_sync);
    for (int i = first_id; i <= id; i++) begin
      check_status(i, HBL_GRANT_FLUSHED, "flushed grant");
    end
    wait_idle();
    if (by_sync) begin
      start_sync();
      wait_frame();

      // the table starts empty after a loss of sync
      req = plain_grant(old_frame, 0, 1);
      id  = submit(req, 0);
      check_status(id, HBL_GRANT_BAD_FRAME, "frame from before the loss of sync");
      wait_frame();
      frame = newest_frame();
    end else begin
      ctrl.enable = 1'b1;
    end
    wait_edges(8);

    // the burst before the flush no longer counts as the previous one
    if (!by_sync) begin
      req = plain_grant(frame, int'(ceil_div(u0 + 32 - frames[frame].start, 32)), 2);
      id  = submit(req, 0);
      check_status(id, HBL_GRANT_ISSUED, "first grant after a flush");
    end
    wait_idle();
    ctrl.issue_lead = ISSUE_LEAD_BITS'(ISSUE_LEAD_DEFAULT);
  endtask

  // an outcome due at the edge of a verdict waits behind it
  task automatic collision_test();
    hbl_grant_req_t req;
    int frame;
    int id;
    longint target;
    int delayed_before;
    wait_idle();
    frame = newest_frame();
    req = plain_grant(frame, early_start(frame, 1000), 2);
    id = submit(req, 0);
    check_status(id, HBL_GRANT_ISSUED, "collision, burst");
    if (held.size() != 1) begin
      fail("collision set-up");
    end
    target = held[0].out_edge + 20;
    held[0].out_edge = target;
    last_out_edge = target;
    while (edge_n < target - 9) begin
      @(negedge clk);
    end
    delayed_before = outcome_delayed;
    for (int i = 0; i < 3; i++) begin
      req = plain_grant(frame, 0, 0);
      id  = submit(req, 0);
    end
    wait_idle();
    if (verdict_edge[id-2] != target + 1) begin
      fail($sformatf("collision: verdict at %0d, outcome due at %0d", verdict_edge[id-2], target + 1
           ));
    end
    if (outcome_delayed - delayed_before != 3) begin
      fail("collision: outcome not held behind the verdicts");
    end

    // the same against an ISSUED verdict, placed by the issue lead
    req = plain_grant(frame, early_start(frame, 1000), 2);
    id  = submit(req, 0);
    check_status(id, HBL_GRANT_ISSUED, "collision, second burst");
    target = held[0].out_edge + 20;
    held[0].out_edge = target;
    last_out_edge = target;
    frame = newest_frame();
    req = plain_grant(frame, early_start(frame, 12_000 + 40 * STEP), 2);
    id = submit(req, 0);
    wait_accepted(id);
    begin
      longint u0;
      longint issue_lead;
      u0 = frames[frame].start + 32 * longint'(req.start);
      issue_lead = u0 - longint'(ctrl.lead) - (target + 1) * STEP;
      if (issue_lead < longint'(ISSUE_LEAD_MIN) || issue_lead >= (longint'(1) << ISSUE_LEAD_BITS)) begin
        fail($sformatf("collision set-up: issue lead %0d", issue_lead));
      end
      ctrl.issue_lead = ISSUE_LEAD_BITS'(issue_lead);
    end
    delayed_before = outcome_delayed;
    check_status(id, HBL_GRANT_ISSUED, "collision, issued");
    if (verdict_edge[id] != target + 1 || outcome_delayed - delayed_before != 1) begin
      fail($sformatf("collision: ISSUED at %0d, outcome due at %0d", verdict_edge[id], target + 1));
    end
    wait_idle();
    ctrl.issue_lead = ISSUE_LEAD_BITS'(ISSUE_LEAD_DEFAULT);
  endtask

  // a commit while bursts of the old bank are still out, then a grant on the new one
  task automatic bank_change();
    hbl_grant_req_t req;
    int frame;
    int id;
    longint target;
    while (outstanding != 0 || to_send.size() != 0 || grant_req_valid) begin
      @(negedge clk);
    end
    wait_edges(4);
    active_bank = ~active_bank;
    wait_edges(4);
    frame  = newest_frame();
    target = (edge_n + 40) * STEP + longint'(ctrl.lead) + longint'(ctrl.issue_lead) + 2000;
    if (prev_valid && prev_end + longint'(ctrl.lead) + 8 * W > target) begin
      target = prev_end + longint'(ctrl.lead) + 8 * W;
    end
    if (target > frames[frame].start + 32 * longint'(int'(FW - 100))) begin
      return;
    end
    req = plain_grant(
        frame,
        (target <= frames[frame].start) ? 0 : int'(ceil_div(
            target - frames[frame].start, 32
        )),
        8
    );
    id = submit(req, 0);
    check_status(id, HBL_GRANT_ISSUED, "grant after a bank change");
  endtask

  // outcomes held back until RING grants are unanswered, so that the next
  // issue waits for the first outcome response
  task automatic ring_fill(bit past_deadline);
    hbl_grant_req_t req;
    int frame;
    int start;
    int first_id;
    int step_words;
    longint span;
    longint release_edge;
    longint deadline;
    wait_idle();
    ctrl.issue_lead = ISSUE_LEAD_BITS'(20_000);
    wait_frame();
    frame = newest_frame();
    start = early_start(frame, 4000);
    // spread the bursts so that the builder never holds all its windows
    span = burst_bits(0, 1, 1'b0) + longint'(ctrl.lead) + longint'(ctrl.lag) +
        longint'(ctrl.issue_lead);
    step_words = int'(ceil_div(span / longint'(int'(BUILDER_BURSTS / 2)) + 8 * W, 32));
    if (start + (RING + 2) * step_words >= FW) begin
      fail("ring fill set-up");
      ctrl.issue_lead = ISSUE_LEAD_BITS'(ISSUE_LEAD_DEFAULT);
      return;
    end
    outcome_hold = 1'b1;
    first_id = next_id;
    for (int i = 0; i < RING + 2; i++) begin
      req = plain_grant(frame, start + i * step_words, 1);
      void'(submit(req, 0));
    end
    while (held.size() < RING) begin
      @(negedge clk);
    end
    wait_edges(200);
    if (held.size() != RING || verdict_status.exists(first_id + RING)) begin
      fail("issue went on with every ring entry unanswered");
    end
    if (past_deadline) begin
      deadline = frames[frame].start + 32 * longint'(int'(start + RING * step_words)) -
          longint'(ctrl.lead) - longint'(ISSUE_LEAD_MIN);
      while (edge_n * STEP < deadline + 4 * STEP) begin
        @(negedge clk);
      end
    end
    outcome_hold = 1'b0;
    release_edge = edge_n + 2;
    foreach (held[i]) begin
      held[i].out_edge = release_edge + longint'(i);
    end
    last_out_edge = release_edge + longint'(held.size());
    if (past_deadline) begin
      check_status(first_id + RING, HBL_GRANT_LATE,
                   "grant held by the full ring past its deadline");
      if (verdict_edge[first_id+RING] != ceil_div(deadline, longint'(STEP))) begin
        fail("held grant not answered LATE at its last issue edge");
      end
    end else begin
      check_status(first_id + RING, HBL_GRANT_ISSUED, "grant held by the full ring");
      if (verdict_edge[first_id+RING] <= release_edge) begin
        fail("grant issued before the first outcome response");
      end
    end
    wait_idle();
    ctrl.issue_lead = ISSUE_LEAD_BITS'(ISSUE_LEAD_DEFAULT);
  endtask

  // a passed grant the builder cannot take by u0 - lead - 4,096 is LATE at
  // that edge, and ISSUED if room comes exactly then
  task automatic deadline_test(int release_offset);
    hbl_grant_req_t req;
    int frame;
    int id;
    longint u0;
    longint deadline_edge;
    hbl_grant_status_e want;
    wait_idle();
    frame = newest_frame();
    req = plain_grant(frame, early_start(frame, 2000), 2);
    u0 = frames[frame].start + 32 * longint'(req.start);
    deadline_edge = ceil_div(u0 - longint'(ctrl.lead) - longint'(ISSUE_LEAD_MIN), longint'(STEP));
    ready_block_until = deadline_edge + longint'(release_offset);
    id = submit(req, 0);
    wait_verdict(id);
    want = (release_offset <= 0) ? HBL_GRANT_ISSUED : HBL_GRANT_LATE;
    check_status(id, want, $sformatf("held issue, room from %0d", release_offset));
    if (verdict_edge[id] != deadline_edge && !(want == HBL_GRANT_ISSUED && release_offset < 0)) begin
      fail($sformatf(
           "held issue: verdict at %0d, last issue edge %0d", verdict_edge[id], deadline_edge));
    end
    ready_block_until = 0;
    wait_idle();
  endtask

  // a frame whose SFC failed HEC takes a slot, and the newest frame wins
  // an sfc_low shared with an older one
  task automatic frame_slot_test();
    hbl_grant_req_t req;
    int failed;
    int id;
    int alias_frame;
    logic [SFC_BITS-1:0] resume;
    wait_idle();
    frame_sfc_fail_percent = 100;
    wait_frame();
    frame_sfc_fail_percent = 0;
    failed = frames.size() - 1;
    if (frames[failed].ok) begin
      fail("frame slot set-up");
    end
    req = plain_grant(failed - ENTRIES, 0, 1);
    id  = submit(req, 0);
    req = plain_grant(failed - (ENTRIES - 1), 0, 1);
    void'(submit(req, 0));
    req = plain_grant(failed, 0, 1);
    void'(submit(req, 0));
    check_status(id, HBL_GRANT_BAD_FRAME, "frame pushed out by a failed-HEC frame");
    check_status(id + 1, HBL_GRANT_LATE, "oldest frame beside a failed-HEC frame");
    check_status(id + 2, HBL_GRANT_BAD_FRAME, "failed-HEC frame");

    alias_frame = frames.size() - 2;
    resume = sfc_next + 1'b1;
    sfc_next = {sfc_next[SFC_BITS-1:SFC_LOW_BITS], frames[alias_frame].sfc_low};
    wait_frame();
    sfc_next = resume;
    if (frames[frames.size()-1].sfc_low != frames[alias_frame].sfc_low) begin
      fail("alias set-up");
    end
    req = plain_grant(frames.size() - 1, early_start(frames.size() - 1, 2000), 2);
    id  = submit(req, 0);
    check_status(id, HBL_GRANT_ISSUED, "newest of two frames with one sfc_low");
    wait_idle();
  endtask

  // back-to-back verdicts with an outcome arriving among them
  task automatic forced_outcome_test();
    hbl_grant_req_t req;
    int frame;
    int id;
    int first_id;
    int forced_before;
    longint target;
    // a queue shorter than a run of nine verdicts never keeps an outcome waiting
    if (DEPTH < 30) begin
      return;
    end
    wait_idle();
    frame = newest_frame();
    req = plain_grant(frame, early_start(frame, 1000), 2);
    id = submit(req, 0);
    check_status(id, HBL_GRANT_ISSUED, "forced outcome, burst");
    held[0].out_edge = NEVER;
    first_id = next_id;
    for (int i = 0; i < 30; i++) begin
      req = plain_grant(frame, 0, 0);
      id  = submit(req, 0);
    end
    wait_accepted(first_id);
    target = accept_edge[first_id] + 12;
    held[0].out_edge = target;
    last_out_edge = target;
    forced_before = outcome_forced;
    wait_idle();
    if (outcome_forced - forced_before != 1) begin
      fail("forced outcome: outcome not forced onto the port");
    end
    for (int i = first_id; i <= id; i++) begin
      if (verdict_edge[i] == target + longint'(OUTCOME_FORCE)) begin
        fail("forced outcome: verdict at the outcome edge");
      end
    end
    if (verdict_edge[id] != accept_edge[first_id] + longint'(CHECK_LATENCY) + 30) begin
      fail($sformatf(
           "forced outcome: last verdict at %0d, expected %0d",
           verdict_edge[id],
           accept_edge[first_id] + longint'(CHECK_LATENCY) + 30
           ));
    end
  endtask

  // after half the time base has gone by, the last burst no longer counts
  task automatic idle_wrap_test();
    hbl_grant_req_t req;
    int frame;
    int id;
    int start;
    wait_idle();
    if (!prev_valid) begin
      fail("idle wrap set-up");
    end
    while (edge_n * STEP < prev_end + (longint'(1) << (US_TIME_BITS - 1)) - 8192) begin
      @(negedge clk);
    end
    frame = newest_frame();
    start = early_start(frame, 2000);
    while (start >= FW - 10) begin
      wait_frame();
      frame = newest_frame();
      start = early_start(frame, 2000);
    end
    req = plain_grant(frame, start, 2);
    id  = submit(req, 0);
    check_status(id, HBL_GRANT_ISSUED, "grant half the time base after the last burst");
    wait_idle();
  endtask

  task automatic random_traffic(int frame_count);
    ready_drops = 1'b1;
    frame_sfc_fail_percent = 10;
    for (int f = 0; f < frame_count; f++) begin
      wait_frame();
      wait_edges(int'($urandom % 400));
      frame_grants(1 + int'($urandom % MAX_GRANTS), 25, (f % 2 == 0) ? 0 : 6);
      if (f % 3 == 1) begin
        bank_change();
      end
      if (f % 3 == 2) begin
        wait_idle();
        profiles[~active_bank][1+$urandom%(PROFILES-1)].repeats = REPEAT_BITS'($urandom % 8);
        ctrl.lead = LASER_BITS'(32 + $urandom % 200);
        ctrl.lag = LASER_BITS'(32 + $urandom % 200);
        ctrl.profile_count = 4'(1 + $urandom % PROFILES);
        ctrl.eq_delay = EQD_BITS'($urandom % (max_eq_delay(Cfg) / 4 + 1));
      end
    end
    wait_idle();
    ready_drops = 1'b0;
    frame_sfc_fail_percent = 0;
    ctrl.lead = 64;
    ctrl.lag = 64;
    ctrl.profile_count = 4'(PROFILES);
    ctrl.eq_delay = '0;
  endtask

  // start reference

  function automatic longint preamble_span(int repeats);
    return 64 * (longint'(repeats) + 1);
  endfunction

  function automatic hbl_grant_req_t reference_grant(int frame, int start, int length,
                                                     logic [PROFILE_BITS-1:0] profile);
    hbl_grant_req_t req;
    req = plain_grant(frame, start, length);
    req.start_ref = 1'b1;
    req.profile = profile;
    return req;
  endfunction

  task automatic check_start(int id, longint u0, logic bank, string what);
    if (!issued_start.exists(id)) begin
      fail($sformatf("%s: not issued", what));
    end else if (issued_start[id] != u0 % TIME_MOD || issued_bank[id] != bank) begin
      fail($sformatf(
           "%s: start %0d bank %0b, expected %0d bank %0b",
           what,
           issued_start[id],
           issued_bank[id],
           u0 % TIME_MOD,
           bank
           ));
    end
  endtask

  // repeat counts loaded into the shadow bank, which is then committed, once
  // no grant is queued and no burst refers to the shadow bank
  task automatic commit_repeats(int counts[$]);
    logic [1:0] banks;
    banks = referred_banks();
    while (outstanding != 0 || to_send.size() != 0 || grant_req_valid || banks[~active_bank]) begin
      @(negedge clk);
      banks = referred_banks();
    end
    for (int p = 0; p < PROFILES; p++) begin
      if (p < counts.size()) begin
        profiles[~active_bank][p].repeats = REPEAT_BITS'(counts[p]);
      end else begin
        profiles[~active_bank][p].repeats = profiles[active_bank][p].repeats;
      end
    end
    wait_edges(4);
    active_bank = ~active_bank;
    wait_edges(4);
  endtask

  // profile 0 without repeats and profile 1 with the given count
  task automatic commit_profile_one(int repeats);
    int counts[$];
    counts.push_back(0);
    counts.push_back(repeats);
    commit_repeats(counts);
  endtask

  // LATE boundary on the moved u0, with I - tau(c) of -1, 0 and +1 bit
  task automatic late_boundary_reference(int delta, int repeats);
    hbl_grant_req_t req;
    int frame;
    int id;
    longint check_edge;
    longint u0;
    longint issue_lead;
    wait_idle();
    commit_profile_one(repeats);
    frame = newest_frame();
    req = reference_grant(frame, early_start(frame, 12_000 + preamble_span(repeats)), 4, 1);
    id = submit(req, 0);
    wait_accepted(id);
    check_edge = accept_edge[id] + longint'(CHECK_LATENCY);
    u0 = frames[frame].start + 32 * longint'(req.start) - preamble_span(repeats);
    issue_lead = u0 - longint'(ctrl.lead) - check_edge * STEP - longint'(delta);
    if (issue_lead < longint'(ISSUE_LEAD_MIN) || issue_lead >= (longint'(1) << ISSUE_LEAD_BITS)) begin
      fail($sformatf("reference late boundary set-up: issue lead %0d", issue_lead));
    end
    ctrl.issue_lead = ISSUE_LEAD_BITS'(issue_lead);
    check_status(id, (delta < 0) ? HBL_GRANT_LATE : HBL_GRANT_ISSUED, $sformatf(
                 "reference late boundary %0d, %0d repeats", delta, repeats));
    if (verdict_edge[id] != check_edge + ((delta > 0) ? 1 : 0)) begin
      fail($sformatf(
           "reference late boundary %0d: verdict at %0d, c(k) %0d",
           delta,
           verdict_edge[id],
           check_edge
           ));
    end
    wait_idle();
    ctrl.issue_lead = ISSUE_LEAD_BITS'(ISSUE_LEAD_DEFAULT);
  endtask

  // OVERLAP boundary between the previous window end and a moved window start
  task automatic gap_boundary_reference(int delta, int repeats);
    hbl_grant_req_t first;
    hbl_grant_req_t second;
    int frame;
    int id_first;
    int id_second;
    int step_words;
    longint bits;
    longint u1;
    longint lag;
    longint span;
    wait_idle();
    commit_profile_one(repeats);
    frame = newest_frame();
    span = preamble_span(repeats);
    first = plain_grant(frame, early_start(frame, 20_000), 3);
    bits = burst_bits(0, 3, 1'b0);
    u1 = frames[frame].start + 32 * longint'(first.start) + bits - 1;
    step_words = int'(ceil_div(bits + longint'(ctrl.lead) + 300 + span, 32));
    if (step_words * 32 - span < 8 * W + 32) begin
      step_words = int'(ceil_div(8 * W + 32 + span, 32));
    end
    second = reference_grant(frame, int'(first.start) + step_words, 2, 1);
    lag = frames[frame].start + 32 * longint'(second.start) - span - longint'(ctrl.lead) - u1 -
        longint'(delta);
    if (lag < 0 || lag >= (longint'(1) << LASER_BITS)) begin
      fail($sformatf("reference gap boundary set-up: lag %0d", lag));
    end
    ctrl.lag = LASER_BITS'(lag);
    wait_edges(4);
    id_first  = submit(first, 0);
    id_second = submit(second, 0);
    check_status(id_first, HBL_GRANT_ISSUED, "reference gap boundary, first");
    check_status(id_second, (delta <= 0) ? HBL_GRANT_OVERLAP : HBL_GRANT_ISSUED, $sformatf(
                 "reference gap boundary %0d, %0d repeats", delta, repeats));
    wait_idle();
    ctrl.lag = 64;
  endtask

  // OVERLAP at the 8W spacing, the moved start one word short of it or on it
  task automatic spacing_reference(int delta_words, int repeats);
    hbl_grant_req_t first;
    hbl_grant_req_t second;
    int frame;
    int id_first;
    int id_second;
    longint span;
    wait_idle();
    commit_profile_one(repeats);
    ctrl.lead = 0;
    ctrl.lag  = 0;
    wait_edges(4);
    frame = newest_frame();
    span = preamble_span(repeats);
    first = plain_grant(frame, early_start(frame, 20_000), 1);
    second =
        reference_grant(frame, int'(first.start) + int'((8 * W + span) / 32) + delta_words, 1, 1);
    id_first = submit(first, 0);
    id_second = submit(second, 0);
    check_status(id_first, HBL_GRANT_ISSUED, "reference spacing, first");
    check_status(id_second, (delta_words < 0) ? HBL_GRANT_OVERLAP : HBL_GRANT_ISSUED, $sformatf(
                 "reference spacing %0d words, %0d repeats", delta_words, repeats));
    wait_idle();
    ctrl.lead = 64;
    ctrl.lag  = 64;
  endtask

  // idle, profile 1 at 255 repeats, and two contiguous frames in the table
  task automatic reference_frames(string what, output int frame, output longint span);
    wait_idle();
    commit_profile_one(255);
    wait_frame();
    frame = newest_frame();
    span  = preamble_span(255);
    if (frames[frame].start != frames[frame-1].start + 32 * longint'(FW)) begin
      fail({what, " set-up: frames not contiguous"});
    end
  endtask

  // The last word of one frame with 255 repeats, then the first words of
  // the next frame: inside its window, a word short of its end and just
  // past it. A moved start before the previous burst follows, which is LATE
  // because its issue time lies before the previous one. The first word of
  // a later frame is issued before that frame's upstream frame start.
  task automatic frame_edge_reference();
    hbl_grant_req_t req;
    int frame;
    int ids[$];
    longint span;
    longint last_u0;
    longint last_end;
    int next_words;
    reference_frames("reference frame edge", frame, span);

    req = reference_grant(frame - 1, FW - 1, 1, 1);
    ids.push_back(submit(req, 0));
    last_u0 = frames[frame-1].start + 32 * (longint'(FW) - 1) - span;
    last_end = last_u0 + burst_bits(255, 1, 1'b0) - 1 + longint'(ctrl.lag);
    req = plain_grant(frame, 0, 1);
    ids.push_back(submit(req, 0));
    next_words =
        int'(ceil_div(last_end + longint'(ctrl.lead) + 1 + span - frames[frame].start, 32));
    req = reference_grant(frame, next_words - 1, 1, 1);
    ids.push_back(submit(req, 0));
    req = reference_grant(frame, next_words, 1, 1);
    ids.push_back(submit(req, 0));
    req = reference_grant(frame, 0, 1, 1);
    ids.push_back(submit(req, 0));

    check_status(ids[0], HBL_GRANT_ISSUED, "reference at the last word of a frame");
    check_start(ids[0], last_u0, active_bank, "reference at the last word of a frame");
    check_status(ids[1], HBL_GRANT_OVERLAP, "first word inside the previous window");
    check_status(ids[2], HBL_GRANT_OVERLAP, "reference a word short of the previous window end");
    check_status(ids[3], HBL_GRANT_ISSUED, "reference just past the previous window end");
    check_start(ids[3], frames[frame].start + 32 * longint'(next_words) - span, active_bank,
                "reference just past the previous window end");
    check_status(ids[4], HBL_GRANT_LATE, "reference start before the previous burst");
    wait_idle();

    wait_frame();
    frame = newest_frame();
    req   = reference_grant(frame, 0, 1, 1);
    ids.push_back(submit(req, 0));
    check_status(ids[5], HBL_GRANT_ISSUED, "reference first word of a frame");
    check_start(ids[5], frames[frame].start - span, active_bank, "reference first word of a frame");
    wait_idle();
  endtask

  // Starts around both limits, back to back with a bad profile, so that a
  // start within its limit stops at BAD_PROFILE. With start_ref at 1 the
  // limit lies past the frame end by the largest random delay.
  task automatic start_limits();
    hbl_grant_req_t req;
    int frame;
    int bad_profile;
    int starts[$];
    int ids[$];
    hbl_grant_status_e wants[$];
    wait_idle();
    bad_profile = PROFILES - 1;
    ctrl.profile_count = 4'(bad_profile);
    wait_edges(4);
    frame = newest_frame();
    starts = '{FW - 1, FW, FW + MAX_DELAY_WORDS - 1, FW + MAX_DELAY_WORDS, 65_535};
    wants = '{
        HBL_GRANT_BAD_PROFILE,
        HBL_GRANT_BAD_FRAME,
        HBL_GRANT_BAD_FRAME,
        HBL_GRANT_BAD_FRAME,
        HBL_GRANT_BAD_FRAME,
        HBL_GRANT_BAD_PROFILE,
        HBL_GRANT_BAD_PROFILE,
        HBL_GRANT_BAD_PROFILE,
        HBL_GRANT_BAD_FRAME,
        HBL_GRANT_BAD_FRAME
    };
    for (int reference = 0; reference < 2; reference++) begin
      foreach (starts[i]) begin
        req = plain_grant(frame, starts[i], 1);
        req.start_ref = 1'(reference);
        req.profile = PROFILE_BITS'(bad_profile);
        ids.push_back(submit(req, 0));
      end
    end
    foreach (ids[i]) begin
      check_status(ids[i], wants[i], $sformatf(
                   "start %0d, start_ref %0d", starts[i%starts.size()], i / starts.size()));
    end
    wait_idle();
    ctrl.profile_count = 4'(PROFILES);
  endtask

  // A burst of the previous frame placed past that frame's end by a random
  // delay, timed from the previous frame's start, then grants of the newest
  // frame around it. The one on the same line bit is LATE, because its issue
  // time went by while the first waited. Those inside the first window are
  // OVERLAP, and the first word past the window is issued.
  task automatic past_end_reference(int delay_words);
    hbl_grant_req_t req;
    int frame;
    int ids[$];
    longint span;
    longint first_u0;
    longint first_end;
    int next_words;
    reference_frames("past the frame end", frame, span);

    req = reference_grant(frame - 1, FW + delay_words, 4, 1);
    ids.push_back(submit(req, 0));
    first_u0 = frames[frame-1].start + 32 * (longint'(FW) + longint'(delay_words)) - span;
    first_end = first_u0 + burst_bits(255, 4, 1'b0) - 1 + longint'(ctrl.lag);
    req = reference_grant(frame, delay_words, 1, 1);
    ids.push_back(submit(req, 0));
    req = reference_grant(frame, delay_words + 64, 1, 1);
    ids.push_back(submit(req, 0));
    next_words =
        int'(ceil_div(first_end + longint'(ctrl.lead) + 1 + span - frames[frame].start, 32));
    req = reference_grant(frame, next_words - 1, 1, 1);
    ids.push_back(submit(req, 0));
    req = reference_grant(frame, next_words, 1, 1);
    ids.push_back(submit(req, 0));

    check_status(ids[0], HBL_GRANT_ISSUED, $sformatf("%0d words past the frame end", delay_words));
    check_start(ids[0], first_u0, active_bank, $sformatf("%0d words past the frame end", delay_words
                ));
    check_status(ids[1], HBL_GRANT_LATE, "next frame on the same line bit");
    check_status(ids[2], HBL_GRANT_OVERLAP, "next frame inside the window past the frame end");
    check_status(ids[3], HBL_GRANT_OVERLAP, "next frame a word short of the window end");
    check_status(ids[4], HBL_GRANT_ISSUED, "next frame just past the window end");
    check_start(ids[4], frames[frame].start + 32 * longint'(next_words) - span, active_bank,
                "next frame just past the window end");
    wait_idle();
  endtask

  // A commit between a grant's acceptance and its check moves its start by
  // the new bank's preamble, also while the grant waits behind a held one.
  // A commit after the check does not.
  task automatic bank_switch_reference();
    hbl_grant_req_t req;
    hbl_grant_req_t next_req;
    int frame;
    int id;
    int next_id_held;
    logic bank;
    int repeats;
    wait_idle();
    commit_profile_one(3);
    profiles[~active_bank][1].repeats = REPEAT_BITS'(200);
    wait_edges(4);
    frame = newest_frame();
    req = reference_grant(frame, early_start(frame, 4000 + preamble_span(255)), 4, 1);
    id = submit(req, 0);
    wait_accepted(id);
    wait_edges(2);
    active_bank = ~active_bank;
    check_status(id, HBL_GRANT_ISSUED, "reference with a commit before the check");
    check_start(id, frames[frame].start + 32 * longint'(req.start) - preamble_span(200),
                active_bank, "reference with a commit before the check");
    wait_idle();

    // the second grant sits in the check stage while the first is held
    frame = newest_frame();
    bank = active_bank;
    req = reference_grant(frame, early_start(frame, 20_000 + preamble_span(255)), 4, 1);
    next_req = reference_grant(frame, int'(req.start) + 1000, 4, 1);
    id = submit(req, 0);
    next_id_held = submit(next_req, 0);
    wait_accepted(next_id_held);
    while (edge_n < accept_edge[next_id_held] + longint'(CHECK_LATENCY) + 2) begin
      @(negedge clk);
    end
    if (verdict_status.exists(
            id
        ) || verdict_status.exists(
            next_id_held
        ) || !waiting || wait_grant.id != id) begin
      fail("reference commit behind a held grant set-up");
    end
    active_bank = ~active_bank;
    check_status(id, HBL_GRANT_ISSUED, "reference held across a commit");
    check_start(id, frames[frame].start + 32 * longint'(req.start) - preamble_span(200), bank,
                "reference held across a commit");
    check_status(next_id_held, HBL_GRANT_ISSUED, "reference checked behind a held grant");
    check_start(next_id_held, frames[frame].start + 32 * longint'(next_req.start) - preamble_span(3
                ), ~bank, "reference checked behind a held grant");
    wait_idle();

    frame = newest_frame();
    bank = active_bank;
    repeats = int'(profiles[bank][1].repeats);
    req = reference_grant(frame, early_start(frame, 20_000 + preamble_span(255)), 4, 1);
    id = submit(req, 0);
    wait_accepted(id);
    while (edge_n < accept_edge[id] + longint'(CHECK_LATENCY) + 2) begin
      @(negedge clk);
    end
    if (verdict_status.exists(id) || !waiting) begin
      fail("reference held grant set-up");
    end
    active_bank = ~active_bank;
    check_status(id, HBL_GRANT_ISSUED, "reference with a commit while held");
    check_start(id, frames[frame].start + 32 * longint'(req.start) - preamble_span(repeats), bank,
                "reference with a commit while held");
    wait_idle();
  endtask

  // Every repeat count with start_ref 1 and every fifteenth with start_ref 0,
  // as many counts at a time as there are profiles, one grant each, placed
  // back to back from the next free time.
  task automatic repeat_sweep();
    int counts[$];
    bit references[$];
    int next;
    int swept;
    for (int repeats = 0; repeats < 256; repeats++) begin
      counts.push_back(repeats);
      references.push_back(1'b1);
      if (repeats % 15 == 0) begin
        counts.push_back(repeats);
        references.push_back(1'b0);
      end
    end
    next  = 0;
    swept = 0;
    while (next < counts.size()) begin
      int chunk[$];
      int ids[$];
      int frame;
      longint target;
      chunk.delete();
      ids.delete();
      for (int p = 0; p < PROFILES && next + p < counts.size(); p++) begin
        chunk.push_back(counts[next+p]);
      end
      commit_repeats(chunk);
      target = (edge_n + 40) * STEP + longint'(ctrl.lead) + longint'(ctrl.issue_lead) + 2000;
      if (prev_valid && prev_end + longint'(ctrl.lead) + 8 * W > target) begin
        target = prev_end + longint'(ctrl.lead) + 8 * W;
      end
      for (int p = 0; p < PROFILES && next < counts.size(); p++) begin
        hbl_grant_req_t req;
        longint span;
        longint start_words;
        longint u0;
        span = references[next] ? preamble_span(counts[next]) : 0;
        frame = newest_frame();
        start_words = ceil_div(target + span - frames[frame].start, 32);
        if (start_words < 0) begin
          start_words = 0;
        end
        if (start_words >= longint'(FW)) begin
          break;
        end
        req = plain_grant(frame, int'(start_words), 1 + int'($urandom % 4));
        req.start_ref = references[next];
        req.profile = PROFILE_BITS'(p);
        ids.push_back(submit(req, 0));
        u0 = frames[frame].start + 32 * start_words - span;
        // room for a check delayed by outcomes on the port
        target = u0 + burst_bits(counts[next], int'(req.length), 1'b0) + longint'(ctrl.lag) +
            longint'(ctrl.lead) + 16 * STEP;
        if (target < u0 + 8 * W + 16 * STEP) begin
          target = u0 + 8 * W + 16 * STEP;
        end
        next++;
      end
      foreach (ids[i]) begin
        check_status(ids[i], HBL_GRANT_ISSUED, $sformatf("repeat sweep, grant %0d", swept + i));
      end
      swept += ids.size();
      if (ids.size() == 0) begin
        wait_frame();
      end
    end
    wait_idle();
  endtask

  // run

  initial begin
    // a falling edge, so that the asynchronous reset acts whatever the start value
    rst_n = 1'b1;
    edge_n = -1;
    errors = 0;
    next_id = 0;
    accepted_count = 0;
    outstanding = 0;
    waiting = 0;
    flush_wait_ref = 0;
    last_verdict = -100;
    prev_valid = 0;
    flush_trigger = NEVER;
    flush_armed = 0;
    flush_from = NEVER;
    flush_until = NEVER;
    flush_mode = 0;
    flush_last = 0;
    flush_pulses = 0;
    flush_expected = 0;
    sync_on = 0;
    next_psync = NEVER;
    frame_offset = 0;
    frame_mark_edge = NEVER;
    frame_info_edge = NEVER;
    frame_sfc_fail_percent = 0;
    sfc_next = 51'h1_2345_6789_ABC0;
    send_gap = 0;
    ready_drops = 0;
    outcome_hold = 0;
    last_out_edge = 0;
    ready_block_until = 0;
    wait_late = 0;
    outcome_forced = 0;
    held_late = 0;
    count_mismatch = 0;
    event_rejected = 0;
    event_underrun = 0;
    event_mismatch = 0;
    ambiguous = 0;
    outcome_delayed = 0;
    full_blocked = 0;
    flushed_gaps = 0;
    both_banks = 0;
    #1 rst_n = 1'b0;
    ctrl = '0;
    ctrl.response = RESPONSE_BITS'(RESPONSE_DEFAULT);
    ctrl.lead = 64;
    ctrl.lag = 64;
    ctrl.issue_lead = ISSUE_LEAD_BITS'(ISSUE_LEAD_DEFAULT);
    ctrl.profile_count = 4'(PROFILES);
    sync_status = '0;
    sync_status.state = HBL_SYNC_HUNT;
    profiles = '0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int p = 1; p < PROFILES; p++) begin
        profiles[bank][p].repeats   = REPEAT_BITS'(1 + $urandom % 6);
        profiles[bank][p].preamble  = {$urandom, $urandom};
        profiles[bank][p].delimiter = {$urandom, $urandom};
      end
    end
    active_bank = 1'b0;
    grant_req_valid = 1'b0;
    grant_req = '0;
    burst_ready = 1'b1;
    outcome_valid = 1'b0;
    outcome = '{status: HBL_GRANT_SENT, length_mismatch: 1'b0};
    snapshot = 1'b0;
    psync_mark = '0;
    frame_info = '0;

    if (max_random_delay_words(Cfg) != MAX_DELAY_WORDS) begin
      $fatal(1, "largest random delay %0d words, expected %0d", max_random_delay_words(Cfg),
             MAX_DELAY_WORDS);
    end

    // codeword count by multiply and shift, against a plain ceiling
    for (int length = 1; length <= 65_535; length++) begin
      if (((length + 57) * 18_079) >>> 20 != (length + 57) / 58) begin
        $fatal(1, "codeword count wrong for length %0d", length);
      end
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait_edges(10);
    ctrl.enable = 1'b1;
    start_sync();
    for (int i = 0; i < ENTRIES + 2; i++) begin
      wait_frame();
    end

    static_boundaries();
    for (int delta = -1; delta <= 1; delta++) begin
      late_boundary(delta);
      gap_boundary(delta, 3, 1'b0);
      spacing_boundary(delta);
    end
    foreach (FEC_LENGTHS[i]) begin
      gap_boundary(0, FEC_LENGTHS[i], 1'b1);
      gap_boundary(1, FEC_LENGTHS[i], 1'b1);
    end
    collision_test();
    forced_outcome_test();
    for (int offset = -1; offset <= 1; offset++) begin
      deadline_test(offset);
    end
    frame_slot_test();
    idle_wrap_test();
    ring_fill(1'b0);
    ring_fill(1'b1);
    queue_fill();
    random_traffic(RANDOM_FRAMES);
    flush_test(1'b0);
    flush_test(1'b1);
    for (int i = 0; i < ENTRIES + 1; i++) begin
      wait_frame();
    end
    static_boundaries();
    random_traffic(3);
    wait_idle();

    for (int delta = -1; delta <= 1; delta++) begin
      late_boundary_reference(delta, 255);
      late_boundary_reference(delta, 0);
      gap_boundary_reference(delta, 255);
      gap_boundary_reference(delta, 0);
    end
    spacing_reference(-1, 255);
    spacing_reference(0, 255);
    frame_edge_reference();
    start_limits();
    past_end_reference(0);
    past_end_reference(MAX_DELAY_WORDS - 1);
    bank_switch_reference();
    repeat_sweep();

    // counters and events against the responses seen
    snapshot = 1'b1;
    wait_edges(1);
    snapshot = 1'b0;
    wait_edges(4);
    if (int'(counters.sent) != count_status[HBL_GRANT_SENT] ||
        int'(counters.underrun) != count_status[HBL_GRANT_UNDERRUN] ||
        int'(counters.abandoned) != count_status[HBL_GRANT_ABANDONED] ||
        int'(counters.late) != count_status[HBL_GRANT_LATE] ||
        int'(counters.overlap) != count_status[HBL_GRANT_OVERLAP] ||
        int'(counters.bad_frame) != count_status[HBL_GRANT_BAD_FRAME] ||
        int'(counters.bad_profile) != count_status[HBL_GRANT_BAD_PROFILE] ||
        int'(counters.flushed) != count_status[HBL_GRANT_FLUSHED] ||
        int'(counters.length_mismatch) != count_mismatch) begin
      fail("counters differ from the responses");
    end
    if (event_rejected != count_status[HBL_GRANT_LATE] + count_status[HBL_GRANT_OVERLAP] +
        count_status[HBL_GRANT_BAD_FRAME] + count_status[HBL_GRANT_BAD_PROFILE] ||
        event_underrun != count_status[HBL_GRANT_UNDERRUN] || event_mismatch != count_mismatch) begin
      fail("events differ from the responses");
    end
    if (flush_pulses != flush_expected) begin
      fail($sformatf("%0d flush pulses for %0d flushes", flush_pulses, flush_expected));
    end
    if (outcome_delayed == 0) begin
      fail("no outcome met a verdict at the same edge");
    end
    if ((DEPTH >= 30 && outcome_forced == 0) || held_late == 0) begin
      fail("no forced outcome or no held grant answered LATE");
    end
    if (full_blocked == 0) begin
      fail("the queue never filled");
    end
    if (both_banks == 0) begin
      fail("no grant of the new bank while the old one was in use");
    end

    $display(
        "us_sched build %0d: %0d grants, %0d issued, %0d sent, %0d late, %0d overlap, %0d bad frame, %0d bad profile, %0d flushed, %0d abandoned",
        BUILD, accepted_count, count_status[HBL_GRANT_ISSUED], count_status[HBL_GRANT_SENT],
        count_status[HBL_GRANT_LATE], count_status[HBL_GRANT_OVERLAP],
        count_status[HBL_GRANT_BAD_FRAME], count_status[HBL_GRANT_BAD_PROFILE],
        count_status[HBL_GRANT_FLUSHED], count_status[HBL_GRANT_ABANDONED]);
    $display(
        "us_sched build %0d: %0d edges, %0d ambiguous table checks, %0d delayed outcomes, %0d forced outcomes, %0d held grants LATE, %0d flush gaps, %0d edges with both banks in use",
        BUILD, edge_n, ambiguous, outcome_delayed, outcome_forced, held_late, flushed_gaps,
        both_banks);
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("PASS tb_us_grant_sched");
    $finish;
  end

endmodule
