module tb_tod #(
    parameter int WIDTH = 64
);

  import hbl_pkg::*;

  localparam hbl_cfg_t Cfg = (WIDTH == 32) ? HBL_CFG_XGSPON_W32 : HBL_CFG_XGSPON_W64;
  localparam int W = WIDTH;
  localparam int OFFSET_LAST = 2 * W - 2;

  localparam int MARK_LATENCY = int'(psync_mark_latency(Cfg));
  localparam int CAPTURE_WINDOW = 64;
  localparam int QUIET = CAPTURE_WINDOW + 2;
  localparam int SETTLE = 12;
  localparam int RING_BITS = 10;
  localparam int RING = 1 << RING_BITS;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  typedef logic [127:0] wide_t;
  typedef logic [TOD_INCR_BITS-1:0] incr_t;
  typedef logic [SFC_BITS-1:0] sfc_t;

  localparam wide_t NS_UNIT = wide_t'(1) << TOD_FRAC_BITS;
  localparam wide_t SECOND = NS_UNIT * wide_t'(NS_PER_SECOND);
  localparam wide_t TIME_SPAN = SECOND << TOD_SEC_BITS;
  localparam incr_t INCR_MAX = '1;
  localparam sfc_t SFC_LAST = '1;
  localparam sfc_t SFC_HALF = sfc_t'(1) << (SFC_BITS - 1);

  // clock, reset, dut

  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  // the reset is asynchronous in the design and a disable condition in assertions
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  hbl_tod_ctrl_t ctrl;
  hbl_psync_mark_t psync_mark;
  hbl_frame_info_t frame_info;
  hbl_sync_status_t sync_status;
  hbl_tod_time_t now;
  logic pps;
  hbl_tod_status_t status;
  logic capture_event;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hbl_tod #(
      .Cfg(Cfg)
  ) u_tod (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctrl         (ctrl),
      .psync_mark   (psync_mark),
      .frame_info   (frame_info),
      .sync_status  (sync_status),
      .now          (now),
      .pps          (pps),
      .status       (status),
      .capture_event(capture_event)
  );

  // wide arithmetic on the time as one count of 2^-44 ns

  function automatic wide_t to_wide(hbl_tod_time_t value);
    return wide_t'(value.sec) * SECOND + wide_t'(value.ns) * NS_UNIT + wide_t'(value.frac);
  endfunction

  function automatic hbl_tod_time_t from_wide(wide_t value);
    hbl_tod_time_t result;
    wide_t rest;
    result.sec = TOD_SEC_BITS'(value / SECOND);
    rest = value % SECOND;
    result.ns = TOD_NS_BITS'(rest / NS_UNIT);
    result.frac = TOD_FRAC_BITS'(rest % NS_UNIT);
    return result;
  endfunction

  function automatic wide_t add_ns(wide_t value, logic signed [31:0] step);
    logic signed [31:0] magnitude;
    magnitude = -step;
    if (step < 0) begin
      return (value + TIME_SPAN - wide_t'(magnitude) * NS_UNIT) % TIME_SPAN;
    end
    return (value + wide_t'(step) * NS_UNIT) % TIME_SPAN;
  endfunction

  function automatic logic [RING_BITS-1:0] slot(longint count);
    return RING_BITS'(count % RING);
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic string show(hbl_tod_time_t value);
    return $sformatf("%0d s %0d ns %h", value.sec, value.ns, value.frac);
  endfunction

  // reference time, one update per edge

  longint edge_count;
  wide_t ref_time;
  logic ref_pps;
  incr_t ref_incr;
  hbl_tod_ctrl_t pending;
  wide_t time_ring[RING];
  incr_t incr_ring[RING];
  int errors;
  int count_pps;
  int count_events;
  int count_checked;

  task automatic fail(string message);
    errors++;
    $display("FAIL edge %0d: %s", edge_count, message);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  initial
    forever begin
      @(posedge clk);
      edge_count++;
      if (!rst_n) begin
        ref_time = '0;
        ref_pps  = 1'b0;
        ref_incr = tod_incr_nominal(Cfg);
        pending  = '0;
      end else begin
        wide_t previous;
        incr_t added;
        previous = ref_time;
        added = pending.cmd_rate ? pending.incr : ref_incr;
        if (pending.cmd_set) begin
          ref_time = wide_t'(pending.set_sec) * SECOND + wide_t'(pending.set_ns) * NS_UNIT;
        end else begin
          ref_time = (ref_time + wide_t'(added)) % TIME_SPAN;
          if (pending.cmd_step) begin
            ref_time = add_ns(ref_time, pending.step);
          end
        end
        ref_incr = added;
        ref_pps  = !pending.cmd_set && from_wide(ref_time).sec == from_wide(previous).sec + 1'b1;
        pending  = ctrl;
      end
      time_ring[slot(edge_count)] = ref_time;
      incr_ring[slot(edge_count)] = pending.cmd_rate ? pending.incr : ref_incr;
    end

  initial
    forever begin
      @(negedge clk);
      if (rst_n) begin
        count_checked++;
        if (now !== from_wide(ref_time)) begin
          fail($sformatf("now %s, expected %s", show(now), show(from_wide(ref_time))));
        end
        if (pps !== ref_pps) begin
          fail($sformatf("pps %b, expected %b at %s", pps, ref_pps, show(now)));
        end
        count_pps += int'(pps);
        count_events += int'(capture_event);
      end
    end

  logic unused_pending;
  assign unused_pending = ^{pending.capture_sfc, pending.cmd_arm, pending.cmd_disarm};

  // planned marks and frame results, keyed by the edge that samples them

  hbl_psync_mark_t mark_plan[longint];
  hbl_frame_info_t info_plan[longint];

  always @(negedge clk) begin
    longint next_edge;
    next_edge = edge_count + 1;
    psync_mark <= '0;
    frame_info <= '0;
    if (mark_plan.exists(next_edge)) begin
      psync_mark <= mark_plan[next_edge];
      mark_plan.delete(next_edge);
    end
    if (info_plan.exists(next_edge)) begin
      frame_info <= info_plan[next_edge];
      info_plan.delete(next_edge);
    end
  end

  // capture model, taken at the edges that sample the inputs

  logic model_armed;
  logic model_done;
  logic model_missed;
  sfc_t model_target;
  hbl_tod_time_t model_captured;
  int model_events;
  int model_commits;
  logic was_in_sync;
  longint psync_edge[4];
  int psync_offset[4];

  // The rings hold the time after each edge, so t(e) and the increment
  // added at edge e are found at e - 1. The arrival is t(e) + floor(d x
  // increment / W).
  function automatic hbl_tod_time_t arrival(logic [FRAME_TAG_BITS-1:0] tag);
    longint previous_edge;
    wide_t  value;
    previous_edge = psync_edge[tag] - 1;
    value = time_ring[slot(previous_edge)];
    value += wide_t'(psync_offset[tag]) * wide_t'(incr_ring[slot(previous_edge)]) / wide_t'(W);
    return from_wide(value % TIME_SPAN);
  endfunction

  initial
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        model_armed    = 1'b0;
        model_done     = 1'b0;
        model_missed   = 1'b0;
        model_target   = '0;
        model_captured = '0;
        model_events   = 0;
        was_in_sync    = 1'b0;
      end else begin
        if (model_armed && frame_info.valid && frame_info.sfc_ok) begin
          sfc_t distance;
          distance = frame_info.sfc - model_target;
          if (distance == '0) begin
            model_captured = arrival(frame_info.frame_tag);
            model_done = 1'b1;
            model_armed = 1'b0;
            model_events++;
            model_commits++;
          end else if (distance <= SFC_HALF) begin
            model_missed = 1'b1;
            model_armed  = 1'b0;
            model_events++;
          end
        end
        if (model_armed && was_in_sync && sync_status.state != HBL_SYNC_SYNC) begin
          model_missed = 1'b1;
          model_armed  = 1'b0;
          model_events++;
        end
        was_in_sync = sync_status.state == HBL_SYNC_SYNC;
        if (ctrl.cmd_arm) begin
          model_armed  = 1'b1;
          model_done   = 1'b0;
          model_missed = 1'b0;
          model_target = ctrl.capture_sfc;
        end
        if (ctrl.cmd_disarm) begin
          model_armed = 1'b0;
        end
      end
    end

  // stimulus

  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic incr_t random_incr();
    incr_t value;
    value = TOD_INCR_BITS'(random64());
    case ($urandom_range(
        5, 0
    ))
      0: return tod_incr_nominal(Cfg);
      1: return INCR_MAX;
      2: return incr_t'($urandom_range(3, 0));
      3: return tod_incr_nominal(Cfg) + incr_t'($urandom_range(1 << 20, 0)) - incr_t'(1 << 19);
      default: return value;
    endcase
  endfunction

  function automatic logic signed [31:0] random_step();
    int magnitude;
    case ($urandom_range(
        3, 0
    ))
      0: magnitude = TOD_STEP_LIMIT;
      1: magnitude = int'($urandom_range(100, 0));
      default: magnitude = int'($urandom_range(TOD_STEP_LIMIT, 0));
    endcase
    return $urandom_range(1, 0) != 0 ? magnitude : -magnitude;
  endfunction

  // staged values change between commands, as register writes can
  task automatic scramble_staged();
    ctrl.incr = random_incr();
    ctrl.set_sec = TOD_SEC_BITS'(random64());
    ctrl.set_ns = TOD_NS_BITS'($urandom_range(NS_PER_SECOND - 1, 0));
    ctrl.step = random_step();
    ctrl.capture_sfc = SFC_BITS'(random64());
  endtask

  task automatic pulse(logic set, logic step, logic rate, logic arm, logic disarm);
    ctrl.cmd_set = set;
    ctrl.cmd_step = step;
    ctrl.cmd_rate = rate;
    ctrl.cmd_arm = arm;
    ctrl.cmd_disarm = disarm;
    cycles(1);
    ctrl.cmd_set = 1'b0;
    ctrl.cmd_step = 1'b0;
    ctrl.cmd_rate = 1'b0;
    ctrl.cmd_arm = 1'b0;
    ctrl.cmd_disarm = 1'b0;
  endtask

  task automatic set_time(logic [TOD_SEC_BITS-1:0] sec, int ns);
    if (ns < 0 || ns >= NS_PER_SECOND) begin
      fail($sformatf("set value %0d ns out of range", ns));
    end
    ctrl.set_sec = sec;
    ctrl.set_ns  = TOD_NS_BITS'(ns);
    pulse(1'b1, 1'b0, 1'b0, 1'b0, 1'b0);
    scramble_staged();
  endtask

  task automatic set_rate(incr_t incr);
    ctrl.incr = incr;
    pulse(1'b0, 1'b0, 1'b1, 1'b0, 1'b0);
    scramble_staged();
  endtask

  task automatic step_time(logic signed [31:0] step);
    ctrl.step = step;
    pulse(1'b0, 1'b1, 1'b0, 1'b0, 1'b0);
    scramble_staged();
  endtask

  task automatic arm(sfc_t target);
    ctrl.capture_sfc = target;
    pulse(1'b0, 1'b0, 1'b0, 1'b1, 1'b0);
    scramble_staged();
  endtask

  task automatic disarm();
    pulse(1'b0, 1'b0, 1'b0, 1'b0, 1'b1);
  endtask

  // nanoseconds of the increment in force, at least 1
  function automatic int incr_ns();
    int value;
    value = int'(ref_incr >> TOD_FRAC_BITS);
    return value == 0 ? 1 : value;
  endfunction

  // The PSync's first bit is sampled at edge e, lead edges from now. Its mark
  // comes from a flop loaded at e + MARK_LATENCY, so it is sampled at the edge
  // after, and the frame result is sampled gap edges after the mark.
  logic [FRAME_TAG_BITS-1:0] next_tag;

  task automatic frame(sfc_t sfc, logic sfc_ok, int offset, int gap, int lead);
    longint psync_at;
    longint mark_at;
    longint info_at;
    logic [FRAME_TAG_BITS-1:0] tag;
    hbl_psync_mark_t mark;
    hbl_frame_info_t info;
    tag = next_tag;
    next_tag = next_tag + 1'b1;
    psync_at = edge_count + longint'(lead);
    mark_at = psync_at + longint'(MARK_LATENCY) + 1;
    info_at = mark_at + longint'(gap);
    psync_edge[tag] = psync_at;
    psync_offset[tag] = offset;
    mark.valid = 1'b1;
    mark.frame_tag = tag;
    mark.arrival_offset = ARRIVAL_OFFSET_BITS'(offset);
    mark_plan[mark_at] = mark;
    info.valid = 1'b1;
    info.frame_tag = tag;
    info.sfc = sfc;
    info.sfc_ok = sfc_ok;
    info.ponid = PONID_BITS'(random64());
    info.ponid_ok = 1'b1;
    info_plan[info_at] = info;
    while (edge_count < info_at + longint'(SETTLE)) begin
      cycles(1);
    end
  endtask

  task automatic random_frame(sfc_t sfc, logic sfc_ok);
    int gap;
    int offset;
    gap = int'($urandom_range(CAPTURE_WINDOW - MARK_LATENCY - 1, 1));
    case ($urandom_range(
        5, 0
    ))
      0: offset = 0;
      1: offset = W - 1;
      2: offset = W;
      3: offset = OFFSET_LAST;
      default: offset = int'($urandom_range(OFFSET_LAST, 0));
    endcase
    frame(sfc, sfc_ok, offset, gap, QUIET);
  endtask

  task automatic check_capture(string what);
    cycles(SETTLE);
    if (status.armed !== model_armed || status.done !== model_done ||
        status.missed !== model_missed) begin
      fail($sformatf(
           "%s: armed %b done %b missed %b, expected %b %b %b",
           what,
           status.armed,
           status.done,
           status.missed,
           model_armed,
           model_done,
           model_missed
           ));
    end
    if (model_done && status.captured !== model_captured) begin
      fail($sformatf(
           "%s: captured %s, expected %s", what, show(status.captured), show(model_captured)));
    end
    if (count_events != model_events) begin
      fail($sformatf("%s: %0d capture events, expected %0d", what, count_events, model_events));
    end
  endtask

  // tests

  task automatic test_boundaries();
    int seconds;
    seconds = 0;
    for (int i = 0; i < 300; i++) begin
      logic [TOD_SEC_BITS-1:0] sec;
      int previous;
      if (i % 3 == 0) begin
        set_rate(random_incr());
      end
      sec = (i % 10 == 0) ? '1 : TOD_SEC_BITS'(random64());
      set_time(sec, NS_PER_SECOND - 1 - int'($urandom_range(30 * incr_ns(), 0)));
      previous = count_pps;
      cycles(int'($urandom_range(45, 35)));
      if (count_pps > previous) begin
        seconds++;
      end
    end
    if (seconds < 150) begin
      fail($sformatf("only %0d of 300 runs crossed a second", seconds));
    end

    // nominal rate across consecutive seconds from a set
    set_rate(tod_incr_nominal(Cfg));
    for (int i = 0; i < 20; i++) begin
      set_time(TOD_SEC_BITS'(random64()), NS_PER_SECOND - 40 * incr_ns());
      cycles(60);
    end
    $display("boundaries: %0d of 300 runs crossed a second, %0d pps", seconds, count_pps);
  endtask

  task automatic test_steps();
    int previous;
    previous = count_pps;
    for (int i = 0; i < 200; i++) begin
      int ns;
      int step;
      if (i % 4 == 0) begin
        set_rate(random_incr());
      end
      case (i % 4)
        // forward across the boundary
        0: begin
          ns   = NS_PER_SECOND - 1 - int'($urandom_range(1000, 0));
          step = int'($urandom_range(TOD_STEP_LIMIT, NS_PER_SECOND - ns));
        end
        // back across the boundary
        1: begin
          ns   = int'($urandom_range(1000, 0));
          step = -int'($urandom_range(TOD_STEP_LIMIT, ns + 17));
        end
        // forward and back within the second
        2: begin
          ns   = int'($urandom_range(NS_PER_SECOND / 2, NS_PER_SECOND / 4));
          step = int'($urandom_range(NS_PER_SECOND / 5, 0)) - NS_PER_SECOND / 10;
        end
        default: begin
          ns   = int'($urandom_range(NS_PER_SECOND - 1, 0));
          step = random_step();
        end
      endcase
      set_time(TOD_SEC_BITS'(random64()), ns);
      cycles(int'($urandom_range(3, 0)));
      step_time(step);
      cycles(int'($urandom_range(8, 1)));
    end

    // the extremes and the seconds wrap
    set_time('1, NS_PER_SECOND - 1);
    step_time(TOD_STEP_LIMIT);
    cycles(3);
    set_time('0, 0);
    step_time(-TOD_STEP_LIMIT);
    cycles(3);
    set_time('0, NS_PER_SECOND - 1);
    step_time(-TOD_STEP_LIMIT);
    cycles(3);
    $display("steps: 200 steps around the boundary, %0d pps", count_pps - previous);
  endtask

  // every command mix, at any spacing
  task automatic test_command_mix();
    for (int i = 0; i < 4000; i++) begin
      logic [4:0] pick;
      pick = 5'($urandom());
      if (pick[4]) begin
        ctrl.set_ns = TOD_NS_BITS'(NS_PER_SECOND - 1 - int'($urandom_range(60, 0)));
      end
      pulse($urandom_range(7, 0) == 0, pick[0] && pick[1], pick[2] && pick[3], 1'b0, 1'b0);
      scramble_staged();
      cycles(int'($urandom_range(2, 0)));
    end
    $display("command mix: 4000 random command edges");
  endtask

  task automatic test_capture_values();
    sfc_t target;
    for (int i = 0; i < 40; i++) begin
      set_rate(i % 5 == 0 ? tod_incr_nominal(Cfg) : random_incr());
      target = SFC_BITS'(random64());
      arm(target);
      random_frame(target - 2, 1'b1);
      random_frame(target - 1, 1'b1);
      check_capture("before the target");

      // a second boundary a few edges from the PSync in most runs
      if (i % 4 != 3) begin
        int edges;
        edges = QUIET + 1 + int'($urandom_range(MARK_LATENCY + 8, 0)) - 4;
        set_time(TOD_SEC_BITS'(random64()), NS_PER_SECOND - edges * incr_ns() - int'($urandom_range(
                 incr_ns(), 0)));
      end
      random_frame(target, 1'b1);
      check_capture("target");
      random_frame(target + 1, 1'b1);
      check_capture("after the commit");
    end

    // earliest frame result and every arrival offset
    for (int offset = 0; offset <= OFFSET_LAST; offset++) begin
      target = SFC_BITS'(random64());
      arm(target);
      frame(target, 1'b1, offset, 1, QUIET);
      check_capture("earliest result");
    end

    // commands just outside the window keep the capture exact
    for (int i = 0; i < 10; i++) begin
      target = SFC_BITS'(random64());
      arm(target);
      cycles(QUIET);
      ctrl.incr   = random_incr();
      ctrl.set_ns = TOD_NS_BITS'(NS_PER_SECOND - 1 - int'($urandom_range(100, 0)));
      pulse(1'b1, 1'b0, 1'b1, 1'b0, 1'b0);
      scramble_staged();
      frame(target, 1'b1, int'($urandom_range(OFFSET_LAST, 0)), 1, CAPTURE_WINDOW + 1);
      check_capture("set and rate 65 edges before");
    end
    $display("capture values: %0d captures committed", model_commits);
  endtask

  task automatic test_capture_sfc();
    // wraparound to and through zero
    arm(SFC_LAST);
    random_frame(SFC_LAST - 1, 1'b1);
    random_frame(SFC_LAST, 1'b1);
    check_capture("target 2^51 - 1");
    arm('0);
    random_frame(SFC_LAST - 1, 1'b1);
    random_frame(SFC_LAST, 1'b1);
    check_capture("before target 0");
    random_frame('0, 1'b1);
    check_capture("target 0");
    arm(sfc_t'(1));
    random_frame(SFC_LAST, 1'b1);
    random_frame(sfc_t'(2), 1'b1);
    check_capture("jump across zero past the target");

    // jumps around the target
    for (int i = 0; i < 10; i++) begin
      sfc_t target;
      target = SFC_BITS'(random64());
      arm(target);
      random_frame(target - sfc_t'($urandom_range(1000, 2)), 1'b1);
      random_frame(target + sfc_t'($urandom_range(1000, 1)), 1'b1);
      check_capture("jump past the target");
      arm(target);
      random_frame(target + SFC_HALF + 1, 1'b1);
      random_frame(target - 1, 1'b1);
      check_capture("far ahead reads as before");
      random_frame(target + SFC_HALF, 1'b1);
      check_capture("2^50 past the target");
      arm(target);
      random_frame(target - SFC_HALF, 1'b1);
      check_capture("2^50 before the target");
      random_frame(target, 1'b1);
      check_capture("target after a jump back");
    end

    // HEC failure on the target frame
    for (int i = 0; i < 5; i++) begin
      sfc_t target;
      target = SFC_BITS'(random64());
      arm(target);
      random_frame(target - 1, 1'b1);
      random_frame(target, 1'b0);
      check_capture("target failed HEC");
      random_frame(target + 1, 1'b1);
      check_capture("missed after HEC failure");
    end
    $display("capture SFC: wraparound, jumps and HEC failures");
  endtask

  task automatic test_capture_control();
    sfc_t target;
    target = SFC_BITS'(random64());

    // loss of sync while armed, and while not armed
    arm(target);
    random_frame(target - 1, 1'b1);
    sync_status.state = HBL_SYNC_HUNT;
    check_capture("loss of sync while armed");
    sync_status.state = HBL_SYNC_SYNC;
    cycles(5);
    sync_status.state = HBL_SYNC_PRESYNC;
    check_capture("loss of sync while disarmed");

    // arm while out of sync, then regain it
    arm(target);
    check_capture("armed out of sync");
    sync_status.state = HBL_SYNC_SYNC;
    random_frame(target, 1'b1);
    check_capture("target after resync");

    // disarm, and a rearm clears done and missed
    arm(target);
    check_capture("rearm clears done");
    disarm();
    random_frame(target, 1'b1);
    check_capture("disarmed target");
    arm(target);
    random_frame(target + 1, 1'b1);
    check_capture("missed");
    arm(target);
    check_capture("rearm clears missed");
    sync_status.state = HBL_SYNC_HUNT;
    check_capture("loss after a rearm");
    sync_status.state = HBL_SYNC_SYNC;
    cycles(5);
    $display("capture control: loss of sync, disarm and rearm");
  endtask

  initial begin
    rst_n = 1'b0;
    edge_count = 0;
    errors = 0;
    count_pps = 0;
    count_events = 0;
    count_checked = 0;
    next_tag = '0;
    model_commits = 0;
    ctrl = '0;
    scramble_staged();
    sync_status = '0;
    sync_status.state = HBL_SYNC_SYNC;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    cycles(2000);
    test_boundaries();
    test_steps();
    test_command_mix();
    test_capture_values();
    test_capture_sfc();
    test_capture_control();

    // reset returns to time 0 and the nominal rate, disarmed
    arm(SFC_BITS'(random64()));
    @(negedge clk);
    rst_n = 1'b0;
    cycles(3);
    rst_n = 1'b1;
    count_events = 0;
    cycles(1000);
    check_capture("after reset");

    if (errors != 0) begin
      $fatal(1, "FAIL tb_tod W=%0d: %0d errors", W, errors);
    end
    $display("PASS tb_tod W=%0d (%0d edges checked)", W, count_checked);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL tb_tod: watchdog");
  end

endmodule
