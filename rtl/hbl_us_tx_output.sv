module hbl_us_tx_output #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    parameter int unsigned PTR_BITS = 7,
    localparam int unsigned W = Cfg.width,
    localparam int unsigned SLOTS = hbl_pkg::BUILDER_BURSTS,
    localparam int unsigned SLOT_BITS = $clog2(SLOTS),
    localparam int unsigned SHIFT_BITS = $clog2(W)
) (
    input  logic                                             clk,
    // rst_n also disables the checks at the end of the module
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                             flush,
    input  logic [hbl_pkg::US_TIME_BITS-1:0]                 now,
    input  logic                                             tx_strobe,
    output logic                                             advance,
    input  logic [             PTR_BITS-1:0]                 issue_count,
    input  logic [             PTR_BITS-1:0]                 started_count,
    input  logic                                             window_push,
    input  logic [            SLOT_BITS-1:0]                 window_slot,
    input  logic [hbl_pkg::US_TIME_BITS-1:0]                 window_first,
    input  logic [hbl_pkg::US_TIME_BITS-1:0]                 window_last,
    input  logic [                      1:0]                 lane_valid,
    input  logic [                      1:0]                 lane_start,
    input  logic [                      1:0][SHIFT_BITS-1:0] lane_shift,
    input  logic [                      1:0][ SLOT_BITS-1:0] lane_slot,
    input  logic [                      1:0][         W-1:0] lane_word,
    output logic [                    W-1:0]                 tx_data,
    output logic [                    W-1:0]                 tx_en,
    output logic                                             window_taken,
    output logic                                             next_taken,
    output logic [                SLOTS-1:0]                 abandon,
    output logic [             PTR_BITS-1:0]                 abandon_base
);

  import hbl_pkg::*;

  localparam int unsigned R = us_bit_ratio(Cfg);
  localparam int unsigned STEP = W / R;
  localparam int unsigned BLANK_STROBES = 4;
  localparam int unsigned BLANK_BITS = $clog2(BLANK_STROBES);
  localparam int unsigned PHASE_BITS = 3;

  typedef logic [PTR_BITS-1:0] ptr_t;
  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [US_TIME_BITS-1:0] time_t;
  typedef logic [W-1:0] word_t;

  typedef struct packed {
    logic                  first_open;
    logic                  first_beyond;
    logic [SHIFT_BITS-1:0] first_shift;
    logic                  last_before;
    logic                  last_beyond;
    logic [SHIFT_BITS-1:0] last_shift;
    logic                  ends;
    logic                  meets;
  } edges_t;

  // transmit word slots

  logic load;
  logic phase_change;
  logic expected;
  logic expected_next;

  if (R == 1) begin : g_every_edge
    assign advance       = 1'b1;
    assign load          = 1'b1;
    assign phase_change  = 1'b0;
    assign expected      = 1'b1;
    assign expected_next = 1'b1;

    logic unused_strobe;
    assign unused_strobe = tx_strobe;
  end else begin : g_strobe
    logic                  strobe_q;
    logic                  known_q;
    logic [PHASE_BITS-1:0] phase_q;
    logic [PHASE_BITS-1:0] phase_next;

    // the first strobe after reset counts as a change of phase
    assign load          = tx_strobe;
    assign phase_change  = tx_strobe && !expected;
    assign advance       = strobe_q;
    assign expected      = known_q && phase_q == PHASE_BITS'(R - 1);
    assign expected_next = (known_q || tx_strobe) && phase_next == PHASE_BITS'(R - 1);

    always_comb begin
      if (tx_strobe) begin
        phase_next = '0;
      end else if (phase_q != '1) begin
        phase_next = phase_q + 1'b1;
      end else begin
        phase_next = phase_q;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        strobe_q <= 1'b0;
        known_q  <= 1'b0;
        phase_q  <= '0;
      end else begin
        strobe_q <= tx_strobe;
        if (tx_strobe) begin
          known_q <= 1'b1;
          phase_q <= '0;
        end else if (phase_q != '1) begin
          phase_q <= phase_q + 1'b1;
        end
      end
    end
  end

  logic [BLANK_BITS-1:0] blank_q;
  logic                  blank;

  assign blank = phase_change || blank_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blank_q <= '0;
    end else if (phase_change) begin
      blank_q <= BLANK_BITS'(BLANK_STROBES - 1);
    end else if (load && blank_q != '0) begin
      blank_q <= blank_q - 1'b1;
    end
  end

  // time of the word loaded at the coming edge

  // word_time_ahead_q is the time of the word after it, which holds because
  // now advances by STEP at every edge
  time_t word_time_q;
  time_t word_time_ahead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_time_q       <= '0;
      word_time_ahead_q <= '0;
    end else begin
      word_time_q       <= now + time_t'(W + STEP);
      word_time_ahead_q <= now + time_t'(W + 2 * STEP);
    end
  end

  // tx_en windows, by issue slot

  time_t [SLOTS-1:0] first_q;
  time_t [SLOTS-1:0] last_q;
  logic  [SLOTS-1:0] valid_q;
  logic  [SLOTS-1:0] cut_q;
  ptr_t              head_q;
  logic              ended;
  logic  [      1:0] pending_q;
  word_t             enable;

  // where a window starts and ends against the word that starts at word_time
  function automatic edges_t edges_of(time_t first, time_t last, time_t word_time);
    edges_t result;
    time_t  to_first;
    time_t  to_last;
    time_t  blank_last;
    to_first            = first - word_time;
    to_last             = last - word_time;
    blank_last          = word_time + time_t'(BLANK_STROBES * W - 1);
    result.first_open   = to_first[US_TIME_BITS-1] || to_first == '0;
    result.first_beyond = to_first >= time_t'(W);
    result.first_shift  = to_first[SHIFT_BITS-1:0];
    result.last_before  = to_last[US_TIME_BITS-1];
    result.last_beyond  = to_last >= time_t'(W - 1);
    result.last_shift   = to_last[SHIFT_BITS-1:0];
    result.ends         = $signed(to_last) < $signed(time_t'(W));
    result.meets        = $signed(to_last) >= 0 && $signed(first - blank_last) <= 0;
    return result;
  endfunction

  // the mask reads the edges only, not the end and blank flags
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic word_t window_mask(edges_t edges);
    word_t from_first;
    word_t up_to_last;
    if (edges.first_open) begin
      from_first = '1;
    end else if (edges.first_beyond) begin
      from_first = '0;
    end else begin
      from_first = word_t'('1) >> edges.first_shift;
    end
    if (edges.last_before) begin
      up_to_last = '0;
    end else if (edges.last_beyond) begin
      up_to_last = '1;
    end else begin
      up_to_last = ~(word_t'('1) >> (edges.last_shift + 1'b1));
    end
    return from_first & up_to_last;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // slots and records are selected by the low bits of a burst count
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_t slot_of(ptr_t index);
    return slot_t'(index);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic is_older(ptr_t a, ptr_t b);
    ptr_t diff;
    diff = a - b;
    return diff[PTR_BITS-1];
  endfunction

  // The window edges of every slot are found one edge ahead, from the window
  // that the slot will hold and the time of the next word, so that the
  // transmit word only selects them. They are wrong for the first edge after
  // reset, when no window is held.
  edges_t [SLOTS-1:0] edges_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_q <= {SLOTS{edges_of('0, '0, '0)}};
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (window_push && window_slot == slot_t'(s)) begin
          edges_q[s] <= edges_of(window_first, window_last, word_time_ahead_q);
        end else begin
          edges_q[s] <= edges_of(first_q[s], last_q[s], word_time_ahead_q);
        end
      end
    end
  end

  always_comb begin
    enable = '0;
    for (int i = 0; i < 2; i++) begin
      if (valid_q[slot_of(head_q+ptr_t'(i))] && !cut_q[slot_of(head_q+ptr_t'(i))]) begin
        enable |= window_mask(edges_q[slot_of(head_q+ptr_t'(i))]);
      end
    end
    ended = valid_q[slot_of(head_q)] && edges_q[slot_of(head_q)].ends;
  end

  // Bursts lost to a change of phase are counted from the oldest held burst,
  // head_q less pending_q, which has a register of its own to keep that
  // subtraction off the abandon path.
  ptr_t phase_base_q;
  logic [SLOTS-1:0] phase_cut;

  // a burst whose window meets the blanked words is abandoned, and so is every
  // burst already started, because its words were placed for the old phase
  always_comb begin
    ptr_t  index;
    slot_t slot;
    logic  issued;
    logic  pushed;
    logic  started;
    phase_cut = '0;
    for (int i = 0; i < SLOTS; i++) begin
      index = phase_base_q + ptr_t'(i);
      slot = slot_of(index);
      issued = is_older(index, issue_count);
      pushed = is_older(index, head_q) || valid_q[slot];
      started = is_older(index, started_count) && !is_older(index, head_q);
      phase_cut[i] = phase_change && issued && ((pushed && edges_q[slot].meets) || started);
    end
  end

  assign abandon      = flush ? '0 : phase_cut;
  assign abandon_base = phase_base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q      <= '0;
      last_q       <= '0;
      valid_q      <= '0;
      cut_q        <= '0;
      head_q       <= '0;
      pending_q    <= '0;
      phase_base_q <= '0;
    end else begin
      if (window_push) begin
        first_q[window_slot] <= window_first;
        last_q[window_slot]  <= window_last;
        valid_q[window_slot] <= 1'b1;
        cut_q[window_slot]   <= 1'b0;
      end
      if (flush) begin
        valid_q   <= '0;
        head_q    <= issue_count;
        pending_q <= '0;
        phase_base_q <= issue_count;
      end else begin
        pending_q <= pending_q + 2'(load && ended) - 2'(window_taken);
        phase_base_q <= phase_base_q + ptr_t'(window_taken);
        if (load) begin
          if (ended) begin
            valid_q[slot_of(head_q)] <= 1'b0;
            head_q                   <= head_q + 1'b1;
          end
        end
        for (int i = 0; i < SLOTS; i++) begin
          if (phase_cut[i]) begin
            cut_q[slot_of(phase_base_q+ptr_t'(i))] <= 1'b1;
          end
        end
      end
    end
  end

  // the window's last word is taken at the strobe after the one that loaded
  // it; the strobe is predicted, so that burst_ready has no path from tx_strobe
  assign window_taken = pending_q != '0 && expected;

  // the same for the next edge, which the burst builder registers
  logic [1:0] pending_next;

  assign pending_next = flush ? '0 : pending_q + 2'(load && ended) - 2'(window_taken);
  assign next_taken   = pending_next != '0 && expected_next;

  // burst words shifted to their bit position, one lane per burst parity

  word_t [1:0]                 current;
  word_t [1:0]                 previous_q;
  logic  [1:0][SHIFT_BITS-1:0] shift;
  logic  [1:0][SHIFT_BITS-1:0] shift_q;
  slot_t [1:0]                 slot;
  slot_t [1:0]                 slot_q;
  word_t [1:0]                 placed;
  word_t                       data;

  always_comb begin
    data = '0;
    for (int l = 0; l < 2; l++) begin
      current[l] = lane_valid[l] ? lane_word[l] : '0;
      shift[l]   = lane_start[l] ? lane_shift[l] : shift_q[l];
      slot[l]    = lane_start[l] ? lane_slot[l] : slot_q[l];
      placed[l]  = word_t'({previous_q[l], current[l]} >> shift[l]);
      if (!cut_q[slot[l]]) begin
        data |= placed[l];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_q <= '0;
      shift_q    <= '0;
      slot_q     <= '0;
    end else if (flush) begin
      previous_q <= '0;
    end else if (load) begin
      previous_q <= current;
      shift_q    <= shift;
      slot_q     <= slot;
    end
  end

  // transmit outputs

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_data <= '0;
      tx_en   <= '0;
    end else if (load) begin
      tx_data <= (blank || flush) ? '0 : data;
      tx_en   <= (blank || flush) ? '0 : enable;
    end
  end

`ifndef SYNTHESIS
  slot_t head_slot;

  assign head_slot = slot_of(head_q);

  ap_edges :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q[head_slot] |->
      edges_q[head_slot] == edges_of(
      first_q[head_slot], last_q[head_slot], word_time_q
  ))
  else $error("window edges out of step with the held window");

  ap_phase_base :
  assert property (@(posedge clk) disable iff (!rst_n) phase_base_q == head_q - ptr_t'(pending_q))
  else $error("oldest held burst out of step with the window head");

  ap_data_inside_enable :
  assert property (@(posedge clk) disable iff (!rst_n) (tx_data & ~tx_en) == '0)
  else $error("transmit data outside tx_en");

  ap_enable_inside_window :
  assert property (@(posedge clk) disable iff (!rst_n) load && !blank && !flush && enable != '0 |->
      valid_q[slot_of(
      head_q
  )])
  else $error("tx_en outside every held burst's window");

  ap_windows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(issue_count - head_q) >= 0)
  else $error("window ended before its burst was issued");

  ap_one_window_ends :
  assert property (@(posedge clk) disable iff (!rst_n) load && ended |-> !(valid_q[slot_of(
      head_q+1'b1
  )] && $signed(
      last_q[slot_of(head_q+1'b1)] - word_time_q
  ) < $signed(
      time_t'(W)
  )))
  else $error("two burst windows end in one transmit word");

  ap_window_order :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q[slot_of(
      head_q
  )] && valid_q[slot_of(
      head_q+1'b1
  )] |-> $signed(
      first_q[slot_of(head_q+1'b1)] - last_q[slot_of(head_q)]
  ) > 0)
  else $error("burst windows overlap");
`endif

endmodule
