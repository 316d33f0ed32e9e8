module hbl_us_frame_table #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    localparam int unsigned ENTRIES = Cfg.max_eqd_frames + 2
) (
    input logic clk,
    // rst_n also disables the checks at the end of the module
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // only the response time and the equalization delay are taken here
    /* verilator lint_off UNUSEDSIGNAL */
    input hbl_pkg::hbl_us_ctrl_t ctrl,
    input hbl_pkg::hbl_frame_info_t frame_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [hbl_pkg::US_TIME_BITS+1:0] line_now,
    input hbl_pkg::hbl_psync_mark_t psync_mark,
    input logic clear,
    output logic [ENTRIES-1:0] valid,
    output logic [ENTRIES-1:0][hbl_pkg::SFC_LOW_BITS-1:0] sfc_low,
    output logic [ENTRIES-1:0][hbl_pkg::US_TIME_BITS-1:0] start,
    output logic insert,
    output logic insert_timed,
    output logic [hbl_pkg::SFC_LOW_BITS-1:0] insert_sfc_low,
    output logic [ENTRIES-1:0][hbl_pkg::US_TIME_BITS-1:0] start_next
);

  import hbl_pkg::*;

  localparam int unsigned LINE_TIME_BITS = US_TIME_BITS + 2;
  localparam int unsigned RATIO = us_bit_ratio(Cfg);
  localparam int unsigned RATIO_SHIFT = $clog2(RATIO);
  localparam int unsigned TAGS = 2 ** FRAME_TAG_BITS;

  typedef logic [LINE_TIME_BITS-1:0] line_time_t;

  // the mark is taken one edge after the flop that drives it was loaded
  localparam line_time_t MARK_BACKSTEP = line_time_t'((psync_mark_latency(Cfg) + 1) * Cfg.width);

  // arrival of each frame tag

  line_time_t [TAGS-1:0] arrival_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_q <= '0;
    end else if (psync_mark.valid) begin
      arrival_q[psync_mark.frame_tag] <= line_now - MARK_BACKSTEP +
          line_time_t'(psync_mark.arrival_offset);
    end
  end

  // A frame whose PSBd is still being decoded when sync is lost must not
  // enter the table, so only tags marked since the last clear are taken.

  logic [TAGS-1:0] marked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marked_q <= '0;
    end else if (clear) begin
      marked_q <= '0;
    end else if (psync_mark.valid) begin
      marked_q[psync_mark.frame_tag] <= 1'b1;
    end
  end

  logic info_taken;

  assign info_taken = frame_info.valid && marked_q[frame_info.frame_tag] && !clear;

  // upstream frame start, rounded up to the next upstream bit

  logic                          sum_valid_q;
  logic                          sum_ok_q;
  line_time_t                    sum_q;
  logic       [    EQD_BITS-1:0] eq_delay_q;
  logic       [SFC_LOW_BITS-1:0] sum_sfc_q;
  logic                          total_valid_q;
  logic                          total_ok_q;
  line_time_t                    total_q;
  logic       [SFC_LOW_BITS-1:0] total_sfc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q   <= 1'b0;
      total_valid_q <= 1'b0;
    end else begin
      sum_valid_q   <= info_taken;
      total_valid_q <= sum_valid_q && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_info.valid) begin
      sum_q      <= arrival_q[frame_info.frame_tag] + line_time_t'(ctrl.response);
      eq_delay_q <= ctrl.eq_delay;
      sum_sfc_q  <= frame_info.sfc[SFC_LOW_BITS-1:0];
      sum_ok_q   <= frame_info.sfc_ok;
    end
    if (sum_valid_q) begin
      total_q     <= sum_q + line_time_t'(eq_delay_q) + line_time_t'(RATIO - 1);
      total_sfc_q <= sum_sfc_q;
      total_ok_q  <= sum_ok_q;
    end
  end

  logic [US_TIME_BITS-1:0] frame_start;

  assign frame_start    = US_TIME_BITS'(total_q >> RATIO_SHIFT);

  // entries, newest first

  // a frame whose SFC failed HEC still takes a slot, without timing
  assign insert         = total_valid_q && !clear;
  assign insert_timed   = total_ok_q;
  assign insert_sfc_low = total_sfc_q;

  // the data shift ignores a clear, which empties the valid bits anyway, so
  // that the start path does not wait for the sync state
  always_comb begin
    start_next = start;
    if (total_valid_q) begin
      start_next[0] = frame_start;
      for (int i = 1; i < ENTRIES; i++) begin
        start_next[i] = start[i-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else if (clear) begin
      valid <= '0;
    end else if (insert) begin
      valid[0] <= insert_timed;
      for (int i = 1; i < ENTRIES; i++) begin
        valid[i] <= valid[i-1] && !(insert_timed && sfc_low[i-1] == insert_sfc_low);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (total_valid_q) begin
      start      <= start_next;
      sfc_low[0] <= total_sfc_q;
      for (int i = 1; i < ENTRIES; i++) begin
        sfc_low[i] <= sfc_low[i-1];
      end
    end
  end

`ifndef SYNTHESIS
  ap_insert_one_stage :
  assert property (@(posedge clk) disable iff (!rst_n) !(sum_valid_q && total_valid_q))
  else $error("two frames in the start pipeline");

  ap_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> valid == '0)
  else $error("table kept an entry across a clear");
`endif

endmodule
