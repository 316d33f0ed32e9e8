module tb_us_frame_table;

  import hbl_pkg::*;

  localparam hbl_cfg_t Cfg = HBL_CFG_XGPON_W32;
  localparam int ENTRIES = Cfg.max_eqd_frames + 2;
  localparam int FRAMES = 3000;
  localparam int SETTLE = 6;
  localparam int MIN_DROPPED = 200;
  localparam int W = Cfg.width;
  localparam int MARK_LATENCY = int'(psync_mark_latency(Cfg));
  localparam int RATIO = int'(us_bit_ratio(Cfg));
  localparam int OFFSET_LAST = 2 * W - 2;
  localparam int LINE_TIME_BITS = US_TIME_BITS + 2;
  // the line time wraps during the run
  localparam longint LINE_START = (longint'(1) << LINE_TIME_BITS) - longint'(W) * 30_000;

  logic                                                 clk;
  logic                                                 rst_n;
  hbl_us_ctrl_t                                         ctrl;
  hbl_frame_info_t                                      frame_info;
  logic            [US_TIME_BITS+1:0]                   line_now;
  hbl_psync_mark_t                                      psync_mark;
  logic                                                 clear;
  logic            [     ENTRIES-1:0]                   valid;
  logic            [     ENTRIES-1:0][SFC_LOW_BITS-1:0] sfc_low;
  logic            [     ENTRIES-1:0][US_TIME_BITS-1:0] start;
  logic                                                 insert;
  logic                                                 insert_timed;
  logic            [SFC_LOW_BITS-1:0]                   insert_sfc_low;
  logic            [     ENTRIES-1:0][US_TIME_BITS-1:0] start_next;

  hbl_us_frame_table #(
      .Cfg(Cfg)
  ) u_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl          (ctrl),
      .frame_info    (frame_info),
      .line_now      (line_now),
      .psync_mark    (psync_mark),
      .clear         (clear),
      .valid         (valid),
      .sfc_low       (sfc_low),
      .start         (start),
      .insert        (insert),
      .insert_timed  (insert_timed),
      .insert_sfc_low(insert_sfc_low),
      .start_next    (start_next)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) line_now <= LINE_TIME_BITS'(LINE_START);
    else line_now <= line_now + LINE_TIME_BITS'(W);
  end

  // reference table, newest first

  typedef struct {
    bit                      valid;
    logic [SFC_LOW_BITS-1:0] sfc_low;
    logic [US_TIME_BITS-1:0] start;
  } entry_t;

  entry_t table_model[ENTRIES];
  int inserted;
  int dropped;
  int checks;
  int insert_seen;
  int timed_offsets[OFFSET_LAST+1];

  always @(posedge clk) begin
    if (rst_n && insert) insert_seen <= insert_seen + 1;
  end

  function automatic void model_clear();
    foreach (table_model[i]) table_model[i].valid = 0;
  endfunction

  function automatic void model_insert(logic [SFC_LOW_BITS-1:0] sfc, bit timed,
                                       logic [US_TIME_BITS-1:0] frame_start);
    for (int i = ENTRIES - 1; i > 0; i--) begin
      table_model[i] = table_model[i-1];
      if (timed && table_model[i].sfc_low == sfc) table_model[i].valid = 0;
    end
    table_model[0].valid   = timed;
    table_model[0].sfc_low = sfc;
    table_model[0].start   = frame_start;
    inserted++;
  endfunction

  // F = ceil((T + RESPONSE_TIME + EQ_DELAY) / R) with T = eW + d. The line
  // time is counted modulo 2^28, a multiple of R, so F is exact modulo 2^26.
  function automatic logic [US_TIME_BITS-1:0] upstream_start(longint psync_line, int offset,
                                                             hbl_us_ctrl_t values);
    longint line_bit;
    line_bit = psync_line + longint'(offset) + longint'(values.response) +
        longint'(values.eq_delay);
    return US_TIME_BITS'((line_bit + longint'(RATIO) - 1) / longint'(RATIO));
  endfunction

  function automatic int random_offset();
    case ($urandom_range(
        5
    ))
      0: return 0;
      1: return W - 1;
      2: return W;
      3: return OFFSET_LAST;
      default: return int'($urandom_range(OFFSET_LAST));
    endcase
  endfunction

  task automatic check_table(string when);
    for (int i = 0; i < ENTRIES; i++) begin
      if (valid[i] !== table_model[i].valid ||
          (table_model[i].valid && sfc_low[i] !== table_model[i].sfc_low)) begin
        $fatal(1, "%s: entry %0d is valid %b SFC %0d, expected valid %b SFC %0d", when, i,
               valid[i], sfc_low[i], table_model[i].valid, table_model[i].sfc_low);
      end
      if (table_model[i].valid && start[i] !== table_model[i].start) begin
        $fatal(1, "%s: entry %0d starts at %0d, expected %0d", when, i, start[i],
               table_model[i].start);
      end
    end
    checks++;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      psync_mark = '0;
      frame_info = '0;
      clear      = 1'b0;
    end
  endtask

  // One frame: the edge that samples its PSync, its mark MARK_LATENCY + 1
  // edges later, its PSBd result a few edges after that, and in some frames
  // a clear. A clear between the mark and the result must keep the
  // frame out of the table, as must a result whose tag was marked only before
  // the last clear. A clear after the frame has settled empties the table.

  task automatic frame(logic [FRAME_TAG_BITS-1:0] tag, logic [SFC_BITS-1:0] sfc, bit ok,
                       int clear_at);
    int gap;
    int offset;
    longint psync_line;
    gap = $urandom_range(1, 4);
    offset = random_offset();
    if (clear_at == 0) begin
      @(negedge clk);
      clear = 1'b1;
      model_clear();
    end
    @(negedge clk);
    clear = 1'b0;
    psync_line = longint'(line_now);
    idle(MARK_LATENCY);
    @(negedge clk);
    psync_mark.valid          = 1'b1;
    psync_mark.frame_tag      = tag;
    psync_mark.arrival_offset = ARRIVAL_OFFSET_BITS'(offset);
    idle(gap);
    if (clear_at == 1) begin
      clear = 1'b1;
      model_clear();
      @(negedge clk);
      clear = 1'b0;
    end
    frame_info.valid     = 1'b1;
    frame_info.frame_tag = tag;
    frame_info.sfc       = sfc;
    frame_info.sfc_ok    = ok;
    if (clear_at == 1) begin
      dropped++;
    end else begin
      model_insert(sfc[SFC_LOW_BITS-1:0], ok, upstream_start(psync_line, offset, ctrl));
      if (ok) timed_offsets[offset]++;
    end
    idle(SETTLE);
    check_table($sformatf("frame of SFC %0d", sfc));
    if (clear_at == 2) begin
      clear = 1'b1;
      model_clear();
      idle(SETTLE);
      check_table($sformatf("clear after SFC %0d", sfc));
    end
  endtask

  // a tag marked before a clear and given its result after it, with no new mark

  task automatic stale_result(logic [FRAME_TAG_BITS-1:0] tag, logic [SFC_BITS-1:0] sfc);
    @(negedge clk);
    psync_mark.valid     = 1'b1;
    psync_mark.frame_tag = tag;
    @(negedge clk);
    psync_mark = '0;
    clear      = 1'b1;
    model_clear();
    idle(SETTLE);
    frame_info.valid     = 1'b1;
    frame_info.frame_tag = tag;
    frame_info.sfc       = sfc;
    frame_info.sfc_ok    = 1'b1;
    dropped++;
    idle(SETTLE);
    check_table($sformatf("stale result of SFC %0d", sfc));
  endtask

  initial begin
    logic [SFC_BITS-1:0] sfc;
    rst_n       = 1'b0;
    ctrl        = '0;
    psync_mark  = '0;
    frame_info  = '0;
    clear       = 1'b0;
    inserted    = 0;
    dropped     = 0;
    checks      = 0;
    insert_seen = 0;
    foreach (table_model[i]) begin
      table_model[i].valid   = 0;
      table_model[i].sfc_low = '0;
      table_model[i].start   = '0;
    end
    foreach (timed_offsets[i]) timed_offsets[i] = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle(2);
    check_table("after reset");

    sfc = SFC_BITS'($urandom());
    for (int n = 0; n < FRAMES; n++) begin
      int choice;
      choice = $urandom_range(15);
      ctrl.response = RESPONSE_BITS'($urandom_range(1000));
      ctrl.eq_delay = EQD_BITS'($urandom_range(1 << 16));
      if ($urandom_range(7) == 0) begin
        ctrl.response = RESPONSE_BITS'($urandom());
        ctrl.eq_delay = EQD_BITS'($urandom());
      end
      // mostly consecutive SFCs, sometimes a repeat or a jump
      if (choice == 0) sfc = SFC_BITS'($urandom());
      else if (choice != 1) sfc = sfc + 1'b1;
      if (choice == 2) stale_result(FRAME_TAG_BITS'(n), sfc);
      else
        frame(FRAME_TAG_BITS'(n), sfc, $urandom_range(7) != 0,
              choice == 3 ? 0 : choice == 4 ? 1 : choice == 5 ? 2 : -1);
    end

    if (insert_seen != inserted) $fatal(1, "%0d inserts, expected %0d", insert_seen, inserted);
    if (dropped < MIN_DROPPED) $fatal(1, "only %0d results dropped by a clear", dropped);
    if (line_now >= LINE_TIME_BITS'(LINE_START)) $fatal(1, "the line time did not wrap");
    if (timed_offsets[0] == 0 || timed_offsets[W-1] == 0 || timed_offsets[W] == 0 ||
        timed_offsets[OFFSET_LAST] == 0) begin
      $fatal(1, "no timed frame at one of the arrival offsets 0, W - 1, W and 2W - 2");
    end
    $display("us frame table: %0d frames inserted, %0d dropped by a clear, %0d checks", inserted,
             dropped, checks);
    $display(
        "us frame table: timed frames at arrival offsets 0, W - 1, W and 2W - 2: %0d %0d %0d %0d",
        timed_offsets[0], timed_offsets[W-1], timed_offsets[W], timed_offsets[OFFSET_LAST]);
    $display("PASS tb_us_frame_table");
    $finish;
  end

endmodule
