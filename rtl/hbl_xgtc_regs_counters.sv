module hbl_xgtc_regs_counters #(
    parameter  int unsigned COUNT      = hbl_xgtc_regs_pkg::COUNTERS,
    parameter  int unsigned STEP_BITS  = 1,
    localparam int unsigned INDEX_BITS = (COUNT > 1) ? $clog2(COUNT) : 1
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    // amount added to each count this cycle
    input  logic                     [     COUNT-1:0][STEP_BITS-1:0] events,
    input  logic                                                     snapshot,
    input  logic                     [INDEX_BITS-1:0]                index,
    output hbl_xgtc_regs_pkg::data_t                                 rdata
);

  import hbl_xgtc_regs_pkg::*;

  // running counts

  data_t [COUNT-1:0] counts;
  data_t [COUNT-1:0] shadow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counts <= '0;
    end else begin
      for (int unsigned counter = 0; counter < COUNT; counter++) begin
        if (events[counter] != '0) begin
          counts[counter] <= counts[counter] + DATA_BITS'(events[counter]);
        end
      end
    end
  end

  // snapshot

  // the shadows take the counts as they stand before this cycle's events,
  // so an event is in exactly one snapshot interval
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow <= '0;
    end else if (snapshot) begin
      shadow <= counts;
    end
  end

  assign rdata = (32'(index) < COUNT) ? shadow[index] : '0;

endmodule
