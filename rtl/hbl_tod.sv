module hbl_tod #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64
) (
    input  logic                      clk,
    // rst_n also disables the checks at the end of the module
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  hbl_pkg::hbl_tod_ctrl_t    ctrl,
    input  hbl_pkg::hbl_psync_mark_t  psync_mark,
    input  hbl_pkg::hbl_frame_info_t  frame_info,
    input  hbl_pkg::hbl_sync_status_t sync_status,
    output hbl_pkg::hbl_tod_time_t    now,
    output logic                      pps,
    output hbl_pkg::hbl_tod_status_t  status,
    output logic                      capture_event
);

  import hbl_pkg::*;

  localparam int unsigned MARK_LATENCY = psync_mark_latency(Cfg);

  localparam int unsigned INCR_NS_BITS = TOD_INCR_BITS - TOD_FRAC_BITS;
  localparam int unsigned NS_SUM_BITS = 33;
  localparam int unsigned NS_LOW_BITS = 16;
  localparam int unsigned OFFSET_BITS = offset_bits(Cfg);
  localparam int unsigned ARRIVAL_BITS = OFFSET_BITS + 1;

  // The mark_valid_q flop first sees the mark at edge e + MARK_LATENCY + 1
  // and arrival stage 3 samples the time two edges later, at t(e + BACK_EDGES).
  localparam int unsigned BACK_EDGES = MARK_LATENCY + 3;
  localparam int unsigned BACK_BITS = $clog2(BACK_EDGES + 1);
  localparam int unsigned BACK_INCR_BITS = TOD_INCR_BITS + BACK_BITS;
  localparam int unsigned DELTA_BITS = BACK_INCR_BITS + 1;
  localparam int unsigned ADJUST_BITS = DELTA_BITS - TOD_FRAC_BITS;

  // long carry chains are cut in two halves
  localparam int unsigned FRAC_LOW_BITS = TOD_FRAC_BITS / 2;
  localparam int unsigned BACK_LOW_BITS = TOD_INCR_BITS / 2;
  localparam int unsigned BACK_HIGH_BITS = BACK_INCR_BITS - BACK_LOW_BITS;
  localparam int unsigned ELAPSED_BITS = DELTA_BITS + OFFSET_BITS;
  localparam int unsigned PRODUCT_ROWS = ARRIVAL_BITS + 1;
  localparam int unsigned EARLY_ROWS = (PRODUCT_ROWS + 1) / 2;
  localparam int unsigned SPLIT_BITS = 20;
  localparam int unsigned DISTANCE_LOW_BITS = SFC_BITS / 2;
  localparam int unsigned DISTANCE_HIGH_BITS = SFC_BITS - DISTANCE_LOW_BITS;

  // a frame verdict waits until the arrival of a mark one edge earlier is stored
  localparam int unsigned VERDICT_DELAY = 3;
  localparam int unsigned CAPTURE_WINDOW = 64;

  // nanosecond sums one second up, level and one second down
  localparam int unsigned WRAPS = 3;
  localparam int unsigned WRAP_UP = 0;
  localparam int unsigned WRAP_LEVEL = 1;
  localparam int unsigned WRAP_DOWN = 2;

  typedef logic [TOD_SEC_BITS-1:0] sec_t;
  typedef logic [TOD_NS_BITS-1:0] ns_t;
  typedef logic [TOD_FRAC_BITS-1:0] frac_t;
  typedef logic [TOD_INCR_BITS-1:0] incr_t;
  typedef logic [INCR_NS_BITS-1:0] incr_ns_t;
  typedef logic signed [NS_SUM_BITS-1:0] ns_sum_t;
  typedef ns_sum_t [WRAPS-1:0] ns_sums_t;
  typedef logic [SFC_BITS-1:0] sfc_t;
  typedef logic [ELAPSED_BITS-1:0] elapsed_t;

  typedef struct packed {
    ns_t  ns;
    logic up;
    logic down;
  } ns_wrap_t;

  typedef struct packed {
    elapsed_t sum;
    elapsed_t carry;
  } carry_save_t;

  typedef struct packed {
    logic                      frame;
    logic [FRAME_TAG_BITS-1:0] tag;
    logic                      equal;
    logic                      past;
    logic                      lost;
  } verdict_t;

  typedef struct packed {
    logic                          frame;
    logic [FRAME_TAG_BITS-1:0]     tag;
    logic                          equal;
    logic [DISTANCE_LOW_BITS:0]    distance_low;
    logic [DISTANCE_HIGH_BITS-1:0] distance_high;
    logic                          lost;
  } distance_t;

  localparam ns_sum_t BILLION = ns_sum_t'(NS_PER_SECOND);
  localparam ns_sum_t MINUS_BILLION = -BILLION;
  localparam incr_t INCR_RESET = tod_incr_nominal(Cfg);
  localparam ns_sum_t ADDEND_RESET = ns_sum_t'(INCR_RESET[TOD_INCR_BITS-1:TOD_FRAC_BITS]);

  // nanoseconds from a sum and its copies one second lower and higher
  function automatic ns_wrap_t settle(ns_sums_t sums);
    ns_wrap_t result;
    result.up   = !sums[WRAP_UP][NS_SUM_BITS-1];
    result.down = sums[WRAP_LEVEL][NS_SUM_BITS-1] && !result.up;
    if (result.up) begin
      result.ns = sums[WRAP_UP][TOD_NS_BITS-1:0];
    end else if (!result.down) begin
      result.ns = sums[WRAP_LEVEL][TOD_NS_BITS-1:0];
    end else begin
      result.ns = sums[WRAP_DOWN][TOD_NS_BITS-1:0];
    end
    return result;
  endfunction

  // one 3:2 compressor level
  function automatic carry_save_t compress(carry_save_t value, elapsed_t row);
    carry_save_t result;
    result.sum   = value.sum ^ value.carry ^ row;
    result.carry = ((value.sum & value.carry) | (value.sum & row) | (value.carry & row)) << 1;
    return result;
  endfunction

  // stage 1: commands, fraction and nanosecond addends

  // The fraction and the nanosecond addends run one edge ahead of the time,
  // so the fraction carry reaches the nanoseconds as a registered carry-in.
  // The low bits of 10^9 are zero, so the addends one second apart are
  // concatenations of the increment's nanoseconds. The register file limits
  // a step to 999,999,000 ns, so the sum carries or borrows one second at most.
  incr_t    incr_q;
  incr_t    incr_next;
  incr_ns_t incr_ns;
  ns_sum_t  step_ns;
  frac_t    frac_base;
  frac_t    frac_next;
  logic     frac_carry;
  frac_t    frac_ahead_q;
  logic     carry_q;
  ns_sum_t  addend_q;
  ns_sum_t  addend_up_q;
  ns_sum_t  addend_down_q;
  logic     set_q;
  sec_t     set_sec_q;
  ns_t      set_ns_q;

  assign incr_next = ctrl.cmd_rate ? ctrl.incr : incr_q;
  assign incr_ns   = incr_next[TOD_INCR_BITS-1:TOD_FRAC_BITS];
  assign step_ns   = ctrl.cmd_step && !ctrl.cmd_set ? ns_sum_t'(signed'(ctrl.step)) : '0;
  assign frac_base = set_q ? '0 : frac_ahead_q;

  hbl_carry_select_adder #(
      .WIDTH    (TOD_FRAC_BITS),
      .LOW_WIDTH(FRAC_LOW_BITS)
  ) u_frac_adder (
      .augend   (frac_base),
      .addend   (incr_next[TOD_FRAC_BITS-1:0]),
      .carry_in (1'b0),
      .sum      (frac_next),
      .carry_out(frac_carry)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      incr_q        <= INCR_RESET;
      frac_ahead_q  <= INCR_RESET[TOD_FRAC_BITS-1:0];
      carry_q       <= 1'b0;
      addend_q      <= ADDEND_RESET;
      addend_up_q   <= ADDEND_RESET + MINUS_BILLION;
      addend_down_q <= ADDEND_RESET + BILLION;
      set_q         <= 1'b0;
      set_sec_q     <= '0;
      set_ns_q      <= '0;
    end else begin
      incr_q        <= incr_next;
      frac_ahead_q  <= frac_next;
      carry_q       <= frac_carry;
      addend_q      <= step_ns + ns_sum_t'(incr_ns);
      addend_up_q   <= step_ns + {MINUS_BILLION[NS_SUM_BITS-1:INCR_NS_BITS], incr_ns};
      addend_down_q <= step_ns + {BILLION[NS_SUM_BITS-1:INCR_NS_BITS], incr_ns};
      set_q         <= ctrl.cmd_set;
      if (ctrl.cmd_set) begin
        set_sec_q <= ctrl.set_sec;
        set_ns_q  <= ctrl.set_ns;
      end
    end
  end

  // stage 2: time and pps

  ns_sums_t             time_addend;
  ns_sums_t             time_sum;
  logic     [WRAPS-1:0] time_carry_unused;
  ns_wrap_t             time_wrap;
  ns_t                  ns_next;
  sec_t                 sec_next;

  assign time_addend[WRAP_UP] = addend_up_q;
  assign time_addend[WRAP_LEVEL] = addend_q;
  assign time_addend[WRAP_DOWN] = addend_down_q;

  // the update closes on itself in one edge
  for (genvar i = 0; i < WRAPS; i++) begin : g_time_ns
    hbl_carry_select_adder #(
        .WIDTH    (NS_SUM_BITS),
        .LOW_WIDTH(NS_LOW_BITS)
    ) u_adder (
        .augend   (ns_sum_t'(now.ns)),
        .addend   (time_addend[i]),
        .carry_in (carry_q),
        .sum      (time_sum[i]),
        .carry_out(time_carry_unused[i])
    );
  end

  assign time_wrap = settle(time_sum);
  assign ns_next   = time_wrap.ns;

  always_comb begin
    sec_next = now.sec;
    if (time_wrap.up) begin
      sec_next = now.sec + 1'b1;
    end else if (time_wrap.down) begin
      sec_next = now.sec - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
      pps <= 1'b0;
    end else if (set_q) begin
      now.sec  <= set_sec_q;
      now.ns   <= set_ns_q;
      now.frac <= '0;
      pps      <= 1'b0;
    end else begin
      now.sec  <= sec_next;
      now.ns   <= ns_next;
      now.frac <= frac_ahead_q;
      pps      <= time_wrap.up;
    end
  end

  // arrival stage 1: offset times increment, less the edges since the mark

  // The delta is d * incr / W - back_incr_q. Stage 1 forms W times it as a
  // sum and a carry word and adds their low SPLIT_BITS, and stage 2 adds the
  // rest, so that no carry runs the full width in one edge.
  logic [ARRIVAL_BITS-1:0] offset;
  elapsed_t [PRODUCT_ROWS-1:0] product_rows;
  carry_save_t early;
  carry_save_t late;
  carry_save_t product;
  elapsed_t elapsed_sum;
  elapsed_t elapsed_carry;
  logic [SPLIT_BITS+1:0] elapsed_low;
  logic [SPLIT_BITS+1:0] elapsed_low_q;
  logic [ELAPSED_BITS-1:SPLIT_BITS] elapsed_sum_q;
  logic [ELAPSED_BITS-1:SPLIT_BITS] elapsed_carry_q;
  logic [BACK_LOW_BITS+BACK_BITS-1:0] back_low_q;
  logic [BACK_HIGH_BITS-1:0] back_high_q;
  logic [BACK_INCR_BITS-1:0] back_incr_q;
  logic mark_valid_q;
  logic [FRAME_TAG_BITS-1:0] mark_tag_q;

  assign offset = psync_mark.arrival_offset[ARRIVAL_BITS-1:0];

  // The negated edge product enters as its complement, and its +1 as the
  // constant added to the low part. The rows are reduced in two chains that
  // are merged at the end, so that the seven or eight rows take four
  // compressor levels.
  always_comb begin
    product_rows[0] = ~(elapsed_t'(back_incr_q) << OFFSET_BITS);
    for (int j = 0; j < ARRIVAL_BITS; j++) begin
      product_rows[j+1] = offset[j] ? elapsed_t'(incr_q) << j : '0;
    end
    early = '{sum: product_rows[0], carry: product_rows[1]};
    for (int j = 2; j < EARLY_ROWS; j++) begin
      early = compress(early, product_rows[j]);
    end
    late = '{sum: product_rows[EARLY_ROWS], carry: product_rows[EARLY_ROWS+1]};
    for (int j = EARLY_ROWS + 2; j < PRODUCT_ROWS; j++) begin
      late = compress(late, product_rows[j]);
    end
    product = compress(compress(early, late.sum), late.carry);
  end

  assign elapsed_sum = product.sum;
  assign elapsed_carry = product.carry;

  assign elapsed_low = (SPLIT_BITS + 2)'(elapsed_sum[SPLIT_BITS-1:0]) +
      (SPLIT_BITS + 2)'(elapsed_carry[SPLIT_BITS-1:0]) + (SPLIT_BITS + 2)'(1);

  // The product of the increment and the edge count takes two edges, one for
  // each half of the increment, so the mark meets the increment of two edges
  // before. The capture tolerates that because its result is exact only when
  // no command comes within 64 edges of the mark.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed_low_q   <= '0;
      elapsed_sum_q   <= '0;
      elapsed_carry_q <= '0;
      back_low_q      <= '0;
      back_high_q     <= '0;
      back_incr_q     <= '0;
      mark_valid_q    <= 1'b0;
      mark_tag_q      <= '0;
    end else begin
      back_low_q <= incr_q[BACK_LOW_BITS-1:0] * BACK_BITS'(BACK_EDGES);
      back_high_q <= incr_q[TOD_INCR_BITS-1:BACK_LOW_BITS] * BACK_BITS'(BACK_EDGES);
      back_incr_q <= {
        back_high_q + BACK_HIGH_BITS'(back_low_q[BACK_LOW_BITS+BACK_BITS-1:BACK_LOW_BITS]),
        back_low_q[BACK_LOW_BITS-1:0]
      };
      mark_valid_q <= psync_mark.valid;
      if (psync_mark.valid) begin
        elapsed_low_q   <= elapsed_low;
        elapsed_sum_q   <= elapsed_sum[ELAPSED_BITS-1:SPLIT_BITS];
        elapsed_carry_q <= elapsed_carry[ELAPSED_BITS-1:SPLIT_BITS];
        mark_tag_q      <= psync_mark.frame_tag;
      end
    end
  end

  // arrival stage 2: distance from the current time

  logic [ELAPSED_BITS-1:SPLIT_BITS] elapsed_high;
  logic [ELAPSED_BITS-1:0] elapsed;
  logic [TOD_FRAC_BITS-1:0] delta_frac_q;
  logic [ADJUST_BITS-1:0] delta_high_q;
  logic delta_valid_q;
  logic [FRAME_TAG_BITS-1:0] delta_tag_q;

  assign elapsed_high = elapsed_sum_q + elapsed_carry_q +
      (ELAPSED_BITS - SPLIT_BITS)'(elapsed_low_q[SPLIT_BITS+1:SPLIT_BITS]);
  assign elapsed = {elapsed_high, elapsed_low_q[SPLIT_BITS-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_frac_q  <= '0;
      delta_high_q  <= '0;
      delta_valid_q <= 1'b0;
      delta_tag_q   <= '0;
    end else begin
      delta_valid_q <= mark_valid_q;
      if (mark_valid_q) begin
        delta_frac_q <= elapsed[TOD_FRAC_BITS+OFFSET_BITS-1:OFFSET_BITS];
        delta_high_q <= elapsed[ELAPSED_BITS-1:TOD_FRAC_BITS+OFFSET_BITS];
        delta_tag_q  <= mark_tag_q;
      end
    end
  end

  // arrival stage 3: fraction and nanosecond addends

  logic signed [ADJUST_BITS-1:0] adjust;
  logic [TOD_FRAC_BITS:0] base_frac_sum;
  sec_t base_sec_q;
  sec_t base_sec_up_q;
  sec_t base_sec_down_q;
  ns_t base_ns_q;
  frac_t base_frac_q;
  logic base_carry_q;
  ns_sum_t adjust_q;
  ns_sum_t adjust_up_q;
  ns_sum_t adjust_down_q;
  logic base_valid_q;
  logic [FRAME_TAG_BITS-1:0] base_tag_q;

  assign adjust = delta_high_q;
  assign base_frac_sum = {1'b0, now.frac} + {1'b0, delta_frac_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_sec_q      <= '0;
      base_sec_up_q   <= '0;
      base_sec_down_q <= '0;
      base_ns_q       <= '0;
      base_frac_q     <= '0;
      base_carry_q    <= 1'b0;
      adjust_q        <= '0;
      adjust_up_q     <= '0;
      adjust_down_q   <= '0;
      base_valid_q    <= 1'b0;
      base_tag_q      <= '0;
    end else begin
      base_valid_q <= delta_valid_q;
      if (delta_valid_q) begin
        base_sec_q      <= now.sec;
        base_sec_up_q   <= now.sec + 1'b1;
        base_sec_down_q <= now.sec - 1'b1;
        base_ns_q       <= now.ns;
        base_frac_q     <= base_frac_sum[TOD_FRAC_BITS-1:0];
        base_carry_q    <= base_frac_sum[TOD_FRAC_BITS];
        adjust_q        <= ns_sum_t'(adjust);
        adjust_up_q     <= ns_sum_t'(adjust) + MINUS_BILLION;
        adjust_down_q   <= ns_sum_t'(adjust) + BILLION;
        base_tag_q      <= delta_tag_q;
      end
    end
  end

  // arrival stage 4: nanoseconds and seconds

  ns_sums_t arrival_addend;
  ns_sums_t arrival_sum;
  logic [WRAPS-1:0] arrival_carry_unused;
  ns_wrap_t arrival_wrap;
  sec_t arrival_sec;
  hbl_tod_time_t arrival_q;
  logic arrival_valid_q;
  logic [FRAME_TAG_BITS-1:0] arrival_tag_q;

  assign arrival_addend[WRAP_UP] = adjust_up_q;
  assign arrival_addend[WRAP_LEVEL] = adjust_q;
  assign arrival_addend[WRAP_DOWN] = adjust_down_q;

  for (genvar i = 0; i < WRAPS; i++) begin : g_arrival_ns
    hbl_carry_select_adder #(
        .WIDTH    (NS_SUM_BITS),
        .LOW_WIDTH(NS_LOW_BITS)
    ) u_adder (
        .augend   (ns_sum_t'(base_ns_q)),
        .addend   (arrival_addend[i]),
        .carry_in (base_carry_q),
        .sum      (arrival_sum[i]),
        .carry_out(arrival_carry_unused[i])
    );
  end

  assign arrival_wrap = settle(arrival_sum);

  always_comb begin
    arrival_sec = base_sec_q;
    if (arrival_wrap.up) begin
      arrival_sec = base_sec_up_q;
    end else if (arrival_wrap.down) begin
      arrival_sec = base_sec_down_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_q       <= '0;
      arrival_valid_q <= 1'b0;
      arrival_tag_q   <= '0;
    end else if (base_valid_q) begin
      arrival_q.sec   <= arrival_sec;
      arrival_q.ns    <= arrival_wrap.ns;
      arrival_q.frac  <= base_frac_q;
      arrival_valid_q <= 1'b1;
      arrival_tag_q   <= base_tag_q;
    end
  end

  // frame verdicts

  // An arm drops the verdicts in flight, because they were compared with the
  // previous target and belong to frames received before the arm.
  logic in_sync;
  logic in_sync_q;
  distance_t distance_in;
  distance_t distance_q;
  logic [DISTANCE_HIGH_BITS-1:0] distance_high;
  logic distance_rest_zero;
  verdict_t verdict_in;
  verdict_t [VERDICT_DELAY-2:0] verdict_q;
  sfc_t target_q;

  assign in_sync = sync_status.state == HBL_SYNC_SYNC;

  // The distance to the target is subtracted in two halves at the first
  // verdict edge, and the borrow between them is taken at the second.
  assign distance_in.frame = frame_info.valid && frame_info.sfc_ok;
  assign distance_in.tag = frame_info.frame_tag;
  assign distance_in.equal = frame_info.sfc == target_q;
  assign distance_in.distance_low = {1'b0, frame_info.sfc[DISTANCE_LOW_BITS-1:0]} -
      {1'b0, target_q[DISTANCE_LOW_BITS-1:0]};
  assign distance_in.distance_high = frame_info.sfc[SFC_BITS-1:DISTANCE_LOW_BITS] -
      target_q[SFC_BITS-1:DISTANCE_LOW_BITS];
  assign distance_in.lost = in_sync_q && !in_sync;

  // past is a distance from 1 to half the count range
  assign distance_high = distance_q.distance_high -
      DISTANCE_HIGH_BITS'(distance_q.distance_low[DISTANCE_LOW_BITS]);
  assign distance_rest_zero = distance_q.distance_low[DISTANCE_LOW_BITS-1:0] == '0 &&
      distance_high[DISTANCE_HIGH_BITS-2:0] == '0;
  assign verdict_in.frame = distance_q.frame;
  assign verdict_in.tag = distance_q.tag;
  assign verdict_in.equal = distance_q.equal;
  assign verdict_in.past = !distance_q.equal &&
      (!distance_high[DISTANCE_HIGH_BITS-1] || distance_rest_zero);
  assign verdict_in.lost = distance_q.lost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sync_q  <= 1'b0;
      distance_q <= '0;
      verdict_q  <= '0;
    end else begin
      in_sync_q <= in_sync;
      if (ctrl.cmd_arm) begin
        distance_q <= '0;
        verdict_q  <= '0;
      end else begin
        distance_q <= distance_in;
        verdict_q  <= {verdict_q[VERDICT_DELAY-3:0], verdict_in};
      end
    end
  end

  // capture state

  verdict_t verdict;
  logic command;
  logic hit;
  logic commit;
  logic give_up;

  assign verdict = verdict_q[VERDICT_DELAY-2];
  assign command = ctrl.cmd_arm || ctrl.cmd_disarm;
  assign hit = verdict.frame && verdict.equal && arrival_valid_q && arrival_tag_q == verdict.tag;
  assign commit = status.armed && !command && hit;
  assign give_up = status.armed && !command && !hit &&
      (verdict.frame && verdict.past || verdict.lost);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status        <= '0;
      target_q      <= '0;
      capture_event <= 1'b0;
    end else begin
      if (command) begin
        status.armed <= ctrl.cmd_arm && !ctrl.cmd_disarm;
      end else if (commit || give_up) begin
        status.armed <= 1'b0;
      end
      if (ctrl.cmd_arm) begin
        status.done   <= 1'b0;
        status.missed <= 1'b0;
        target_q      <= ctrl.capture_sfc;
      end else if (commit) begin
        status.done     <= 1'b1;
        status.captured <= arrival_q;
      end else if (give_up) begin
        status.missed <= 1'b1;
      end
      capture_event <= commit || give_up;
    end
  end

`ifndef SYNTHESIS
  logic unused_inputs;
  assign unused_inputs = ^{
    psync_mark.arrival_offset,
    elapsed[OFFSET_BITS-1:0],
    frame_info.ponid,
    frame_info.ponid_ok,
    sync_status.los,
    sync_status.bit_offset,
    time_carry_unused,
    arrival_carry_unused
  };

  initial begin
    assert (BILLION[INCR_NS_BITS-1:0] == '0)
    else $fatal(1, "10^9 has set bits below the increment's nanoseconds");
    assert (BACK_EDGES + VERDICT_DELAY < CAPTURE_WINDOW)
    else $fatal(1, "mark latency too long for the capture window");
    assert (TOD_INCR_BITS + ARRIVAL_BITS < ELAPSED_BITS)
    else $fatal(1, "offset product too wide for the elapsed sum");
  end

  // time order

  // the seconds advance modulo 2^48, by one at most
  logic step_back_q;
  hbl_tod_time_t previous_q;
  sec_t sec_advance;
  logic forward;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_back_q <= 1'b0;
      previous_q  <= '0;
    end else begin
      step_back_q <= step_ns[NS_SUM_BITS-1];
      previous_q  <= now;
    end
  end

  assign sec_advance = now.sec - previous_q.sec;
  assign forward = sec_advance == sec_t'(1) ||
      sec_advance == '0 && {now.ns, now.frac} >= {previous_q.ns, previous_q.frac};

  localparam int STEP_LIMIT = int'(TOD_STEP_LIMIT);

  ap_step_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ctrl.cmd_step || (signed'(ctrl.step) <= STEP_LIMIT && signed'(ctrl.step) >= -STEP_LIMIT))
  else $error("time step beyond 999,999,000 ns");

  ap_time_forward :
  assert property (@(posedge clk) disable iff (!rst_n) !set_q && !step_back_q |=> forward)
  else $error("time ran backwards without a set or negative step");

  ap_ns_range :
  assert property (@(posedge clk) disable iff (!rst_n) now.ns < ns_t'(NS_PER_SECOND))
  else $error("nanoseconds reached 10^9");

  ap_pps_second :
  assert property (@(posedge clk) disable iff (!rst_n) pps |-> now.sec == $past(now.sec) + 1'b1)
  else $error("pps without a seconds increment");

  // capture

  logic committed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_q <= 1'b0;
    end else if (ctrl.cmd_arm) begin
      committed_q <= 1'b0;
    end else if (commit) begin
      committed_q <= 1'b1;
    end
  end

  ap_commit_once :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !committed_q)
  else $error("second commit for one arm");

  ap_event_edges :
  assert property (@(posedge clk) disable iff (!rst_n) capture_event == ($rose(
      status.done
  ) || $rose(
      status.missed
  )))
  else $error("capture event without done or missed rising");

  ap_arrival_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      status.armed && verdict.frame && verdict.equal |-> arrival_valid_q &&
      arrival_tag_q == verdict.tag)
  else $error("target frame without the arrival of its PSync");
`endif

endmodule
