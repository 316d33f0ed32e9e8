module hbl_us_responses #(
    parameter type grant_rsp_t = hbl_pkg::hbl_grant_rsp_t,
    parameter int unsigned Ring = 8
) (
    input  logic                                                     clk,
    // rst_n also disables the checks at the end of the module
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                     reject_valid,
    input  logic                       [hbl_pkg::GRANT_TAG_BITS-1:0] reject_tag,
    input  hbl_pkg::hbl_grant_status_e                               reject_status,
    input  logic                                                     issue,
    input  logic                       [hbl_pkg::GRANT_TAG_BITS-1:0] issue_tag,
    input  logic                                                     issue_bank,
    input  logic                                                     check_edge,
    input  logic                                                     outcome_valid,
    input  hbl_pkg::hbl_us_outcome_t                                 outcome,
    input  logic                                                     snapshot,
    output logic                                                     room,
    output logic                                                     outcome_forced,
    output logic                                                     outcome_forced_next,
    output logic                                                     grant_rsp_valid,
    output grant_rsp_t                                               grant_rsp,
    output logic                       [                        1:0] issued_banks,
    output hbl_pkg::hbl_us_counters_t                                counters,
    output hbl_pkg::hbl_us_event_t                                   events
);

  import hbl_pkg::*;

  localparam int unsigned RING = Ring;
  localparam int unsigned RING_BITS = $clog2(RING);
  localparam int unsigned STAMP_BITS = 4;
  localparam int unsigned PATIENCE = 8;
  localparam int unsigned AGE_MAX = PATIENCE + 1;

  typedef logic [RING_BITS-1:0] ring_ptr_t;
  typedef logic [RING_BITS:0] ring_count_t;
  typedef logic [STAMP_BITS-1:0] stamp_t;

  // issued grants until their outcome has left

  logic            [RING-1:0]                     ring_valid_q;
  logic            [RING-1:0][GRANT_TAG_BITS-1:0] ring_tag_q;
  logic            [RING-1:0]                     ring_bank_q;
  hbl_us_outcome_t [RING-1:0]                     ring_outcome_q;
  stamp_t          [RING-1:0]                     ring_stamp_q;
  stamp_t                                         stamp_q;
  logic                                           forced_q;
  ring_ptr_t                                      push_ptr_q;
  ring_ptr_t                                      outcome_ptr_q;
  ring_ptr_t                                      pop_ptr_q;
  ring_count_t                                    ring_count_q;
  ring_count_t                                    outcomes_q;
  logic                                           verdict;
  logic                                           pop;

  ring_count_t                                    ring_count_next;

  assign verdict         = reject_valid || issue;
  // the check edge of a grant that passed carries no outcome either, so
  // that the port alone tells which edge the grant was checked at
  assign pop             = forced_q || (!verdict && !check_edge && outcomes_q != '0);
  assign ring_count_next = ring_count_q + ring_count_t'(issue) - ring_count_t'(pop);

  // outcomes wait for the end of their packet, so a slow payload source can
  // leave many issued grants unanswered, and a full ring holds the next issue
  assign room            = ring_count_next < ring_count_t'(RING);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_valid_q  <= '0;
      push_ptr_q    <= '0;
      outcome_ptr_q <= '0;
      pop_ptr_q     <= '0;
      ring_count_q  <= '0;
      outcomes_q    <= '0;
      stamp_q       <= '0;
      forced_q      <= 1'b0;
    end else begin
      stamp_q  <= stamp_q + 1'b1;
      forced_q <= outcome_forced_next;
      if (issue) begin
        ring_valid_q[push_ptr_q] <= 1'b1;
        push_ptr_q               <= push_ptr_q + 1'b1;
      end
      if (outcome_valid) begin
        outcome_ptr_q <= outcome_ptr_q + 1'b1;
      end
      if (pop) begin
        ring_valid_q[pop_ptr_q] <= 1'b0;
        pop_ptr_q               <= pop_ptr_q + 1'b1;
      end
      ring_count_q <= ring_count_next;
      outcomes_q   <= outcomes_q + ring_count_t'(outcome_valid) - ring_count_t'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      ring_tag_q[push_ptr_q]  <= issue_tag;
      ring_bank_q[push_ptr_q] <= issue_bank;
    end
    if (outcome_valid) begin
      ring_outcome_q[outcome_ptr_q] <= outcome;
      ring_stamp_q[outcome_ptr_q]   <= stamp_q;
    end
  end

  // outcome priority

  // the stamps are taken modulo 16, which is safe because no outcome waits
  // more than nine edges
  ring_ptr_t second_ptr;
  stamp_t    head_age;
  stamp_t    second_age;

  assign second_ptr = pop_ptr_q + 1'b1;
  assign head_age   = stamp_q - ring_stamp_q[pop_ptr_q];
  assign second_age = stamp_q - ring_stamp_q[second_ptr];

  always_comb begin
    if (pop) begin
      outcome_forced_next = outcomes_q > ring_count_t'(1) && second_age >= stamp_t'(PATIENCE);
    end else begin
      outcome_forced_next = outcomes_q != '0 && head_age >= stamp_t'(PATIENCE);
    end
  end

  assign outcome_forced = forced_q;

  always_comb begin
    issued_banks = '0;
    for (int i = 0; i < RING; i++) begin
      if (ring_valid_q[i]) begin
        issued_banks[ring_bank_q[i]] = 1'b1;
      end
    end
  end

  // response port, verdicts first unless an outcome has waited too long

  // ISSUED goes out at the handshake edge itself, so the port follows
  // burst_ready through this multiplexer rather than from a register
  hbl_grant_status_e                      rsp_status;
  logic              [GRANT_TAG_BITS-1:0] rsp_tag;
  logic                                   rsp_mismatch;

  always_comb begin
    if (reject_valid) begin
      rsp_tag      = reject_tag;
      rsp_status   = reject_status;
      rsp_mismatch = 1'b0;
    end else if (issue) begin
      rsp_tag      = issue_tag;
      rsp_status   = HBL_GRANT_ISSUED;
      rsp_mismatch = 1'b0;
    end else begin
      rsp_tag      = ring_tag_q[pop_ptr_q];
      rsp_status   = ring_outcome_q[pop_ptr_q].status;
      rsp_mismatch = ring_outcome_q[pop_ptr_q].length_mismatch;
    end

    grant_rsp                 = '0;
    grant_rsp.tag             = rsp_tag;
    grant_rsp.status          = rsp_status;
    grant_rsp.length_mismatch = rsp_mismatch;
  end

  assign grant_rsp_valid = verdict || pop;

  // counters and events

  hbl_us_counters u_counters (
      .clk                (clk),
      .rst_n              (rst_n),
      .snapshot           (snapshot),
      .rsp_valid          (grant_rsp_valid),
      .rsp_status         (rsp_status),
      .rsp_length_mismatch(rsp_mismatch),
      .counters           (counters),
      .events             (events)
  );

`ifdef FORMAL
  `define HBL_US_RESPONSES_CHECKS
`elsif SYNTHESIS
`else
  `define HBL_US_RESPONSES_CHECKS
`endif

`ifdef HBL_US_RESPONSES_CHECKS
  // issue numbers, wider than the ring, for the outcome order
  typedef logic [RING_BITS+1:0] issue_number_t;

  issue_number_t            issued_q;
  issue_number_t            answered_q;
  issue_number_t [RING-1:0] ring_number_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q   <= '0;
      answered_q <= '0;
    end else begin
      issued_q   <= issued_q + issue_number_t'(issue);
      answered_q <= answered_q + issue_number_t'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      ring_number_q[push_ptr_q] <= issued_q;
    end
  end

  // wide stamps for the patience check, as the ring's own wrap at 16
  logic [     7:0]      check_stamp_q;
  logic [RING-1:0][7:0] ring_check_stamp_q;
  logic [     7:0]      head_wait;

  assign head_wait = check_stamp_q - ring_check_stamp_q[pop_ptr_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_stamp_q <= '0;
    end else begin
      check_stamp_q <= check_stamp_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (outcome_valid) begin
      ring_check_stamp_q[outcome_ptr_q] <= check_stamp_q;
    end
  end

  ap_one_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) !(reject_valid && issue))
  else $error("two verdicts at one edge");

  ap_forced_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(forced_q && verdict))
  else $error("verdict on the port of a forced outcome");

  ap_outcome_patience :
  assert property (@(posedge clk) disable iff (!rst_n) !pop || head_wait <= 8'(AGE_MAX))
  else $error("outcome waited more than nine edges");

  ap_outcome_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !outcome_valid || outcomes_q < ring_count_t'(RING))
  else $error("outcome FIFO overflow");

  ap_ring_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !issue || ring_count_q < ring_count_t'(RING))
  else $error("issued grants overflow the outcome ring");

  ap_verdict_before_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !outcome_valid || outcomes_q < ring_count_q)
  else $error("outcome for a grant without an ISSUED verdict");

  // each outcome belongs to the next issued grant still unanswered
  ap_outcome_order :
  assert property (@(posedge clk) disable iff (!rst_n) !pop || ring_number_q[pop_ptr_q] == answered_q)
  else $error("outcome out of issue order");
`endif
  `undef HBL_US_RESPONSES_CHECKS

endmodule
