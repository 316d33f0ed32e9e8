module hbl_us_counters (
    input  logic                       clk,
    // rst_n also disables the checks at the end of the module
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                       snapshot,
    input  logic                       rsp_valid,
    input  hbl_pkg::hbl_grant_status_e rsp_status,
    input  logic                       rsp_length_mismatch,
    output hbl_pkg::hbl_us_counters_t  counters,
    output hbl_pkg::hbl_us_event_t     events
);

  import hbl_pkg::*;

  localparam int unsigned COUNT_BITS = 32;

  localparam int unsigned CNT_SENT = 0;
  localparam int unsigned CNT_UNDERRUN = 1;
  localparam int unsigned CNT_ABANDONED = 2;
  localparam int unsigned CNT_LATE = 3;
  localparam int unsigned CNT_OVERLAP = 4;
  localparam int unsigned CNT_BAD_FRAME = 5;
  localparam int unsigned CNT_BAD_PROFILE = 6;
  localparam int unsigned CNT_FLUSHED = 7;
  localparam int unsigned CNT_LENGTH_MISMATCH = 8;
  localparam int unsigned COUNTERS = 9;

  typedef logic [COUNT_BITS-1:0] count_t;

  // stage 1: register the response

  logic              valid_q;
  hbl_grant_status_e status_q;
  logic              mismatch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q    <= 1'b0;
      status_q   <= HBL_GRANT_ISSUED;
      mismatch_q <= 1'b0;
    end else begin
      valid_q    <= rsp_valid;
      status_q   <= rsp_status;
      mismatch_q <= rsp_valid && rsp_length_mismatch;
    end
  end

  logic [COUNTERS-1:0] step;

  always_comb begin
    step                      = '0;
    step[CNT_SENT]            = valid_q && status_q == HBL_GRANT_SENT;
    step[CNT_UNDERRUN]        = valid_q && status_q == HBL_GRANT_UNDERRUN;
    step[CNT_ABANDONED]       = valid_q && status_q == HBL_GRANT_ABANDONED;
    step[CNT_LATE]            = valid_q && status_q == HBL_GRANT_LATE;
    step[CNT_OVERLAP]         = valid_q && status_q == HBL_GRANT_OVERLAP;
    step[CNT_BAD_FRAME]       = valid_q && status_q == HBL_GRANT_BAD_FRAME;
    step[CNT_BAD_PROFILE]     = valid_q && status_q == HBL_GRANT_BAD_PROFILE;
    step[CNT_FLUSHED]         = valid_q && status_q == HBL_GRANT_FLUSHED;
    step[CNT_LENGTH_MISMATCH] = mismatch_q;
  end

  // stage 2: live counters, their snapshot copies and the events

  count_t [COUNTERS-1:0] live_q;
  count_t [COUNTERS-1:0] copy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      for (int i = 0; i < COUNTERS; i++) begin
        live_q[i] <= live_q[i] + count_t'(step[i]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_q <= '0;
    end else if (snapshot) begin
      copy_q <= live_q;
    end
  end

  assign counters.sent            = copy_q[CNT_SENT];
  assign counters.underrun        = copy_q[CNT_UNDERRUN];
  assign counters.abandoned       = copy_q[CNT_ABANDONED];
  assign counters.late            = copy_q[CNT_LATE];
  assign counters.overlap         = copy_q[CNT_OVERLAP];
  assign counters.bad_frame       = copy_q[CNT_BAD_FRAME];
  assign counters.bad_profile     = copy_q[CNT_BAD_PROFILE];
  assign counters.flushed         = copy_q[CNT_FLUSHED];
  assign counters.length_mismatch = copy_q[CNT_LENGTH_MISMATCH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events.rejected <= step[CNT_LATE] || step[CNT_OVERLAP] || step[CNT_BAD_FRAME] ||
          step[CNT_BAD_PROFILE];
      events.underrun <= step[CNT_UNDERRUN];
      events.length_mismatch <= step[CNT_LENGTH_MISMATCH];
    end
  end

`ifndef SYNTHESIS
  ap_mismatch_on_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rsp_valid && rsp_length_mismatch) ||
      rsp_status inside {HBL_GRANT_SENT, HBL_GRANT_UNDERRUN, HBL_GRANT_ABANDONED})
  else $error("length mismatch on a verdict");

  ap_rejected_event :
  assert property (@(posedge clk) disable iff (!rst_n) events.rejected == $past(
      rsp_valid && rsp_status inside {HBL_GRANT_LATE, HBL_GRANT_OVERLAP, HBL_GRANT_BAD_FRAME,
          HBL_GRANT_BAD_PROFILE},
      2
  ))
  else $error("rejected event without a rejection, or a rejection without the event");

  ap_underrun_event :
  assert property (@(posedge clk) disable iff (!rst_n) events.underrun == $past(
      rsp_valid && rsp_status == HBL_GRANT_UNDERRUN, 2
  ))
  else $error("underrun event and underrun outcome differ");
`endif

endmodule
