module hbl_xgtc_regs_counters #(
    parameter  int unsigned COUNT      = hbl_xgtc_regs_pkg::COUNTERS,
    parameter  int unsigned STEP_BITS  = 1,
    // 1 when at most one count steps in a cycle, so that one adder serves all
    parameter  bit          SHARED     = 1'b0,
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

  // wide enough to hold COUNT itself
  localparam int unsigned RANGE_BITS = INDEX_BITS + 1;

  // running counts

  data_t [COUNT-1:0] counts;
  data_t [COUNT-1:0] shadow;
  logic  [COUNT-1:0] stepped;

  always_comb begin
    for (int unsigned counter = 0; counter < COUNT; counter++) begin
      stepped[counter] = (events[counter] != '0);
    end
  end

  if (!SHARED) begin : g_adders

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counts <= '0;
      end else begin
        for (int unsigned counter = 0; counter < COUNT; counter++) begin
          if (stepped[counter]) begin
            counts[counter] <= counts[counter] + DATA_BITS'(events[counter]);
          end
        end
      end
    end

  end else begin : g_shared

    logic  [STEP_BITS-1:0] step;
    data_t                 selected;

    // one-hot select of the count that steps, and its amount
    always_comb begin
      step     = '0;
      selected = '0;
      for (int unsigned counter = 0; counter < COUNT; counter++) begin
        step |= events[counter];
        selected |= stepped[counter] ? counts[counter] : '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counts <= '0;
      end else if (stepped != '0) begin
        for (int unsigned counter = 0; counter < COUNT; counter++) begin
          if (stepped[counter]) begin
            counts[counter] <= selected + DATA_BITS'(step);
          end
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

  assign rdata = (RANGE_BITS'(index) < RANGE_BITS'(COUNT)) ? shadow[index] : '0;

`ifndef SYNTHESIS
  if (SHARED) begin : g_shared_checks
    ap_one_step :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(stepped))
    else $error("two counts of a shared adder stepped in one cycle");
  end
`endif

endmodule
