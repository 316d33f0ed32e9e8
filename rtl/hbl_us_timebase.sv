module hbl_us_timebase #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64
) (
    input  logic                             clk,
    // rst_n also disables the checks at the end of the module
    /* verilator lint_off SYNCASYNCNET */
    input  logic                             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    output logic [hbl_pkg::US_TIME_BITS-1:0] now,
    output logic [hbl_pkg::US_TIME_BITS+1:0] line_now
);

  import hbl_pkg::*;

  localparam int unsigned LINE_TIME_BITS = US_TIME_BITS + 2;
  localparam int unsigned RATIO_SHIFT = $clog2(us_bit_ratio(Cfg));
  localparam int unsigned STEP = Cfg.width / us_bit_ratio(Cfg);

  // the upstream time is the line time over R, and it stays exact modulo
  // 2^26 because the line counter wraps at 2^28
  logic [LINE_TIME_BITS-1:0] line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q <= '0;
    end else begin
      line_q <= line_q + LINE_TIME_BITS'(Cfg.width);
    end
  end

  assign line_now = line_q;
  assign now      = US_TIME_BITS'(line_q >> RATIO_SHIFT);

`ifndef SYNTHESIS
  logic                      started_q;
  logic [LINE_TIME_BITS-1:0] line_prev_q;
  logic [  US_TIME_BITS-1:0] now_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    line_prev_q <= line_now;
    now_prev_q  <= now;
  end

  ap_line_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !started_q || line_now == line_prev_q + LINE_TIME_BITS'(Cfg.width))
  else $error("line time skipped");

  ap_now_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !started_q || now == now_prev_q + US_TIME_BITS'(STEP))
  else $error("upstream time skipped");
`endif

endmodule
