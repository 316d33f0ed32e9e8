module tb_us_counters;

  import hbl_pkg::*;

  localparam int ROUNDS = 400;
  localparam int KINDS = 9;
  localparam int MISMATCH = 8;
  localparam int SETTLE = 4;

  logic                      clk;
  logic                      rst_n;
  logic                      snapshot;
  logic                      rsp_valid;
  hbl_grant_status_e         rsp_status;
  logic                      rsp_length_mismatch;
  hbl_us_counters_t          counters;
  hbl_us_event_t             events;

  hbl_us_counters u_counters (
      .clk                (clk),
      .rst_n              (rst_n),
      .snapshot           (snapshot),
      .rsp_valid          (rsp_valid),
      .rsp_status         (rsp_status),
      .rsp_length_mismatch(rsp_length_mismatch),
      .counters           (counters),
      .events             (events)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // reference counts: live ones, the copy of the last snapshot, and events

  int live  [KINDS];
  int copy  [KINDS];
  int rejected_sent;
  int underrun_sent;
  int mismatch_sent;
  int rejected_seen;
  int underrun_seen;
  int mismatch_seen;
  int checks;

  function automatic int kind_of(hbl_grant_status_e status);
    case (status)
      HBL_GRANT_SENT:        return 0;
      HBL_GRANT_UNDERRUN:    return 1;
      HBL_GRANT_ABANDONED:   return 2;
      HBL_GRANT_LATE:        return 3;
      HBL_GRANT_OVERLAP:     return 4;
      HBL_GRANT_BAD_FRAME:   return 5;
      HBL_GRANT_BAD_PROFILE: return 6;
      HBL_GRANT_FLUSHED:     return 7;
      default:               return -1;
    endcase
  endfunction

  function automatic logic [31:0] read_count(int kind);
    case (kind)
      0: return counters.sent;
      1: return counters.underrun;
      2: return counters.abandoned;
      3: return counters.late;
      4: return counters.overlap;
      5: return counters.bad_frame;
      6: return counters.bad_profile;
      7: return counters.flushed;
      default: return counters.length_mismatch;
    endcase
  endfunction

  task automatic check_copy(string when);
    for (int kind = 0; kind < KINDS; kind++) begin
      if (read_count(kind) !== 32'(copy[kind])) begin
        $fatal(1, "%s: counter %0d reads %0d, expected %0d", when, kind, read_count(kind),
               copy[kind]);
      end
    end
    checks++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      rejected_seen <= rejected_seen + int'(events.rejected);
      underrun_seen <= underrun_seen + int'(events.underrun);
      mismatch_seen <= mismatch_seen + int'(events.length_mismatch);
    end
  end

  // one response, counted in the reference at once

  task automatic respond();
    hbl_grant_status_e status;
    int kind;
    status = hbl_grant_status_e'($urandom_range(8));
    kind = kind_of(status);
    rsp_valid = 1'b1;
    rsp_status = status;
    rsp_length_mismatch = status inside {HBL_GRANT_SENT, HBL_GRANT_UNDERRUN,
        HBL_GRANT_ABANDONED} && $urandom_range(3) == 0;
    if (kind >= 0) live[kind]++;
    if (rsp_length_mismatch) live[MISMATCH]++;
    if (status inside {HBL_GRANT_LATE, HBL_GRANT_OVERLAP, HBL_GRANT_BAD_FRAME,
        HBL_GRANT_BAD_PROFILE}) begin
      rejected_sent++;
    end
    if (status == HBL_GRANT_UNDERRUN) underrun_sent++;
    if (rsp_length_mismatch) mismatch_sent++;
  endtask

  // Each round sends a burst of responses with the counters checked at every
  // edge against the last snapshot, lets the pipeline settle, and then takes
  // a snapshot or not. The counters must hold their copy until the next
  // snapshot, whatever traffic passes meanwhile.

  initial begin
    rst_n = 1'b0;
    snapshot = 1'b0;
    rsp_valid = 1'b0;
    rsp_status = HBL_GRANT_ISSUED;
    rsp_length_mismatch = 1'b0;
    rejected_sent = 0;
    underrun_sent = 0;
    mismatch_sent = 0;
    rejected_seen = 0;
    underrun_seen = 0;
    mismatch_seen = 0;
    checks = 0;
    foreach (live[kind]) begin
      live[kind] = 0;
      copy[kind] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check_copy("after reset");

    for (int round = 0; round < ROUNDS; round++) begin
      int burst;
      burst = $urandom_range(20);
      for (int i = 0; i < burst; i++) begin
        @(negedge clk);
        check_copy($sformatf("round %0d, traffic", round));
        rsp_valid = 1'b0;
        rsp_length_mismatch = 1'b0;
        if ($urandom_range(2) != 0) respond();
      end
      @(negedge clk);
      rsp_valid = 1'b0;
      rsp_length_mismatch = 1'b0;
      repeat (SETTLE) begin
        @(negedge clk);
        check_copy($sformatf("round %0d, idle", round));
      end
      if ($urandom_range(2) == 0) begin
        snapshot = 1'b1;
        @(negedge clk);
        snapshot = 1'b0;
        copy = live;
        check_copy($sformatf("round %0d, snapshot", round));
      end
    end

    repeat (SETTLE) @(negedge clk);
    if (rejected_seen != rejected_sent || underrun_seen != underrun_sent ||
        mismatch_seen != mismatch_sent) begin
      $fatal(1, "events: rejected %0d of %0d, underrun %0d of %0d, length mismatch %0d of %0d",
             rejected_seen, rejected_sent, underrun_seen, underrun_sent, mismatch_seen,
             mismatch_sent);
    end
    $display("us counters: %0d checks, %0d sent, %0d rejected events", checks, live[0],
             rejected_sent);
    $display("PASS tb_us_counters");
    $finish;
  end

endmodule
