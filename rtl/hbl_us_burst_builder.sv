module hbl_us_burst_builder #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    localparam int unsigned W = Cfg.width,
    localparam int unsigned LANES = 2 * W / hbl_pkg::US_WORD_BITS
) (
    input logic clk,
    // rst_n also disables the checks at the end of the module
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [hbl_pkg::US_TIME_BITS-1:0] now,
    input logic tx_strobe,
    input logic burst_valid,
    output logic burst_ready,
    input hbl_pkg::hbl_us_burst_t burst,
    input logic flush,
    input hbl_pkg::hbl_us_profile_t [1:0][hbl_pkg::MAX_PROFILES-1:0] profiles,
    input logic s_axis_tvalid,
    output logic s_axis_tready,
    input logic [2*W-1:0] s_axis_tdata,
    input logic [LANES-1:0] s_axis_tkeep,
    input logic s_axis_tlast,
    output logic [W-1:0] tx_data,
    output logic [W-1:0] tx_en,
    output logic outcome_valid,
    output hbl_pkg::hbl_us_outcome_t outcome
);

  import hbl_pkg::*;

  // outcomes can wait for their packet's TLAST after the window, so more
  // bursts are tracked than are held
  localparam int unsigned RECORDS = 32;
  localparam int unsigned RECORD_BITS = $clog2(RECORDS);
  // burst counts carry two spare bits so that every distance compares signed
  localparam int unsigned PTR_BITS = RECORD_BITS + 2;
  localparam int unsigned SLOTS = BUILDER_BURSTS;
  localparam int unsigned SLOT_BITS = $clog2(SLOTS);
  localparam int unsigned ADDR_BITS = 7;
  localparam int unsigned UNIT_BITS = GRANT_WORD_BITS + 1;
  localparam int unsigned SHIFT_BITS = $clog2(W);
  localparam int unsigned CW_COUNT_BITS = 11;
  // ceil(L / 58) = ((L + 57) * 18079) >> 20 for every 16-bit L
  localparam int unsigned CW_RECIPROCAL = 18079;
  localparam int unsigned CW_RECIPROCAL_SHIFT = 20;
  localparam int unsigned CW_PRODUCT_BITS = 32;

  typedef logic [PTR_BITS-1:0] ptr_t;
  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [US_TIME_BITS-1:0] time_t;

  // slots and records are selected by the low bits of a burst count
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_t slot_of(ptr_t index);
    return slot_t'(index);
  endfunction

  function automatic logic [RECORD_BITS-1:0] record_of(ptr_t index);
    return RECORD_BITS'(index);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // issue

  ptr_t                        issue_q;
  ptr_t                        ended_q;
  ptr_t                        outcome_q;
  logic                        issue;
  logic                        window_taken;
  logic                        next_taken;
  ptr_t                        held;
  ptr_t                        held_q;
  ptr_t                        tracked_q;
  ptr_t                        held_next;
  ptr_t                        tracked_next;
  logic                        room_q;
  logic                        outcome_ready;
  hbl_us_burst_t   [SLOTS-1:0] desc_q;
  hbl_us_profile_t [SLOTS-1:0] profile_q;

  // The distances from the burst counts are kept in registers of their own,
  // and so is the room they leave at the next edge, so that burst_ready is a
  // short path into the scheduler's checks.
  assign held         = held_q - ptr_t'(window_taken);
  assign held_next    = flush ? '0 : held + ptr_t'(issue);
  assign tracked_next = tracked_q + ptr_t'(issue) - ptr_t'(outcome_ready);
  assign burst_ready  = !flush && room_q;
  assign issue        = burst_valid && burst_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q    <= '0;
      tracked_q <= '0;
      room_q    <= 1'b1;
    end else begin
      held_q    <= held_next;
      tracked_q <= tracked_next;
      room_q    <= held_next - ptr_t'(next_taken) < ptr_t'(SLOTS) &&
          tracked_next < ptr_t'(RECORDS);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_q    <= '0;
      profile_q <= '0;
    end else if (issue) begin
      desc_q[slot_of(issue_q)]    <= burst;
      profile_q[slot_of(issue_q)] <= profiles[burst.bank][burst.profile];
    end
  end

  // burst window: u0 - lead to u1 + lag

  logic                        calc_valid_q;
  slot_t                       calc_slot_q;
  time_t                       calc_start_q;
  logic  [GRANT_WORD_BITS-1:0] calc_length_q;
  logic                        calc_fec_q;
  logic  [     LASER_BITS-1:0] calc_lead_q;
  logic  [     LASER_BITS-1:0] calc_lag_q;
  logic  [    REPEAT_BITS-1:0] calc_repeats_q;
  logic  [CW_PRODUCT_BITS-1:0] calc_product_q;
  logic                        span_valid_q;
  slot_t                       span_slot_q;
  time_t                       span_first_q;
  time_t                       span_last_q;
  logic  [     LASER_BITS-1:0] span_lag_q;
  logic                        window_valid_q;
  slot_t                       window_slot_q;
  time_t                       window_first_q;
  time_t                       window_last_q;
  logic  [  CW_COUNT_BITS-1:0] codewords;
  time_t                       burst_bits;

  assign codewords = calc_fec_q ? CW_COUNT_BITS'(calc_product_q >> CW_RECIPROCAL_SHIFT) : '0;
  assign burst_bits = time_t'(calc_repeats_q) * time_t'(PATTERN_BITS) + time_t'(PATTERN_BITS) +
      time_t'(calc_length_q) * time_t'(US_WORD_BITS) +
      time_t'(codewords) * time_t'(US_WORD_BITS * US_CW_PARITY_WORDS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_valid_q   <= 1'b0;
      calc_slot_q    <= '0;
      calc_start_q   <= '0;
      calc_length_q  <= '0;
      calc_fec_q     <= 1'b0;
      calc_lead_q    <= '0;
      calc_lag_q     <= '0;
      calc_repeats_q <= '0;
      calc_product_q <= '0;
      span_valid_q   <= 1'b0;
      span_slot_q    <= '0;
      span_first_q   <= '0;
      span_last_q    <= '0;
      span_lag_q     <= '0;
      window_valid_q <= 1'b0;
      window_slot_q  <= '0;
      window_first_q <= '0;
      window_last_q  <= '0;
    end else begin
      calc_valid_q <= issue;
      calc_slot_q <= slot_of(issue_q);
      calc_start_q <= burst.start;
      calc_length_q <= burst.length;
      calc_fec_q <= burst.fec_on;
      calc_lead_q <= burst.lead;
      calc_lag_q <= burst.lag;
      calc_repeats_q <= profiles[burst.bank][burst.profile].repeats;
      calc_product_q <= CW_PRODUCT_BITS'((32'(burst.length) + 32'(US_CW_DATA_WORDS - 1)) *
                                         32'(CW_RECIPROCAL));

      span_valid_q <= calc_valid_q && !flush;
      span_slot_q <= calc_slot_q;
      span_first_q <= calc_start_q - time_t'(calc_lead_q);
      span_last_q <= calc_start_q + burst_bits - 1'b1;
      span_lag_q <= calc_lag_q;

      window_valid_q <= span_valid_q && !flush;
      window_slot_q <= span_slot_q;
      window_first_q <= span_first_q;
      window_last_q <= span_last_q + time_t'(span_lag_q);
    end
  end

  // burst records, by issue order

  logic [RECORDS-1:0] underrun_q;
  logic [RECORDS-1:0] abandoned_q;
  logic [RECORDS-1:0] packet_done_q;
  logic [RECORDS-1:0] mismatch_q;
  logic [  SLOTS-1:0] abandon;
  ptr_t               abandon_base;
  logic               gen_done;
  ptr_t               gen_done_index;
  logic               gen_underrun;
  logic               packet_done;
  ptr_t               packet_index;
  logic               packet_mismatch;
  ptr_t               taken_count;

  assign taken_count = ended_q + ptr_t'(window_taken);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q       <= '0;
      ended_q       <= '0;
      underrun_q    <= '0;
      abandoned_q   <= '0;
      packet_done_q <= '0;
      mismatch_q    <= '0;
    end else begin
      if (issue) begin
        issue_q                           <= issue_q + 1'b1;
        underrun_q[record_of(issue_q)]    <= 1'b0;
        abandoned_q[record_of(issue_q)]   <= 1'b0;
        packet_done_q[record_of(issue_q)] <= 1'b0;
        mismatch_q[record_of(issue_q)]    <= 1'b0;
      end
      if (gen_done && gen_underrun) begin
        underrun_q[record_of(gen_done_index)] <= 1'b1;
      end
      if (packet_done) begin
        packet_done_q[record_of(packet_index)] <= 1'b1;
        mismatch_q[record_of(packet_index)]    <= packet_mismatch;
      end
      for (int i = 0; i < SLOTS; i++) begin
        if (abandon[i]) begin
          abandoned_q[record_of(abandon_base+ptr_t'(i))] <= 1'b1;
        end
      end
      if (flush) begin
        ended_q <= issue_q;
        for (int i = 0; i < SLOTS; i++) begin
          if ($signed(issue_q - (taken_count + ptr_t'(i))) > 0) begin
            abandoned_q[record_of(taken_count+ptr_t'(i))] <= 1'b1;
          end
        end
      end else begin
        ended_q <= taken_count;
      end
    end
  end

  // outcomes, in issue order

  assign outcome_ready = outcome_q != ended_q && packet_done_q[record_of(outcome_q)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outcome_q     <= '0;
      outcome_valid <= 1'b0;
      outcome       <= '0;
    end else begin
      outcome_valid <= outcome_ready;
      if (outcome_ready) begin
        outcome_q               <= outcome_q + 1'b1;
        outcome.length_mismatch <= mismatch_q[record_of(outcome_q)];
        if (abandoned_q[record_of(outcome_q)]) begin
          outcome.status <= HBL_GRANT_ABANDONED;
        end else if (underrun_q[record_of(outcome_q)]) begin
          outcome.status <= HBL_GRANT_UNDERRUN;
        end else begin
          outcome.status <= HBL_GRANT_SENT;
        end
      end
    end
  end

  // units

  logic                                 advance;
  ptr_t                                 started_count;
  ptr_t                                 close_count;
  ptr_t                                 release_count;
  ptr_t                                 query_packet;
  logic [UNIT_BITS-1:0]                 query_units;
  logic [ADDR_BITS-1:0]                 query_base;
  logic                                 rd_en;
  ptr_t                                 rd_packet;
  logic [ADDR_BITS-1:0]                 rd_addr;
  logic [      2*W-1:0]                 rd_data;
  logic [          1:0]                 lane_valid;
  logic [          1:0]                 lane_start;
  logic [          1:0][SHIFT_BITS-1:0] lane_shift;
  logic [          1:0][ SLOT_BITS-1:0] lane_slot;
  logic [          1:0][         W-1:0] lane_word;

  hbl_us_payload #(
      .Cfg        (Cfg),
      .RECORD_BITS(RECORD_BITS),
      .PTR_BITS   (PTR_BITS),
      .ADDR_BITS  (ADDR_BITS),
      .UNIT_BITS  (UNIT_BITS)
  ) u_payload (
      .clk            (clk),
      .rst_n          (rst_n),
      .issue_valid    (issue),
      .issue_count    (issue_q),
      .issue_length   (burst.length),
      .close_count    (close_count),
      .release_count  (release_count),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tkeep   (s_axis_tkeep),
      .s_axis_tlast   (s_axis_tlast),
      .packet_done    (packet_done),
      .packet_index   (packet_index),
      .packet_mismatch(packet_mismatch),
      .query_packet   (query_packet),
      .query_units    (query_units),
      .query_base     (query_base),
      .rd_en          (rd_en),
      .rd_packet      (rd_packet),
      .rd_addr        (rd_addr),
      .rd_data        (rd_data)
  );

  hbl_us_burst_gen #(
      .Cfg      (Cfg),
      .PTR_BITS (PTR_BITS),
      .ADDR_BITS(ADDR_BITS),
      .UNIT_BITS(UNIT_BITS)
  ) u_gen (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .advance      (advance),
      .now          (now),
      .desc         (desc_q),
      .desc_profile (profile_q),
      .issue_count  (issue_q),
      .issue_valid  (issue),
      .issue_start  (burst.start),
      .started_count(started_count),
      .close_count  (close_count),
      .release_count(release_count),
      .query_packet (query_packet),
      .query_units  (query_units),
      .query_base   (query_base),
      .rd_en        (rd_en),
      .rd_packet    (rd_packet),
      .rd_addr      (rd_addr),
      .rd_data      (rd_data),
      .done_valid   (gen_done),
      .done_index   (gen_done_index),
      .done_underrun(gen_underrun),
      .lane_valid   (lane_valid),
      .lane_start   (lane_start),
      .lane_shift   (lane_shift),
      .lane_slot    (lane_slot),
      .lane_word    (lane_word)
  );

  hbl_us_tx_output #(
      .Cfg     (Cfg),
      .PTR_BITS(PTR_BITS)
  ) u_output (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .now          (now),
      .tx_strobe    (tx_strobe),
      .advance      (advance),
      .issue_count  (issue_q),
      .started_count(started_count),
      .window_push  (window_valid_q),
      .window_slot  (window_slot_q),
      .window_first (window_first_q),
      .window_last  (window_last_q),
      .lane_valid   (lane_valid),
      .lane_start   (lane_start),
      .lane_shift   (lane_shift),
      .lane_slot    (lane_slot),
      .lane_word    (lane_word),
      .tx_data      (tx_data),
      .tx_en        (tx_en),
      .window_taken (window_taken),
      .next_taken   (next_taken),
      .abandon      (abandon),
      .abandon_base (abandon_base)
  );

`ifndef SYNTHESIS
  // the scheduler can withdraw an offered burst that turned late, but never
  // change one it keeps offering
  ap_burst_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_valid && !burst_ready && !flush ##1 burst_valid |-> $stable(burst))
  else $error("offered burst changed before it was taken");

  ap_distances :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_q == issue_q - ended_q && tracked_q == issue_q - outcome_q)
  else $error("burst distances out of step with the burst counts");

  ap_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      room_q == (held < ptr_t'(SLOTS) && tracked_q < ptr_t'(RECORDS)))
  else $error("burst room out of step with the burst distances");

  ap_held_limit :
  assert property (@(posedge clk) disable iff (!rst_n) (issue_q - ended_q) <= ptr_t'(SLOTS))
  else $error("more bursts held than the builder has room for");

  ap_outcomes_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(issue_q - outcome_q) >= 0)
  else $error("more outcomes than issued bursts");

  ap_outcomes_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(ended_q - outcome_q) >= 0)
  else $error("outcome before the burst window ended");

  ap_gen_done_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) gen_done |-> $signed(
      gen_done_index - ended_q
  ) >= 0)
  else $error("burst built after its window ended");
`endif

endmodule
