module hbl_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  // the released reset also disables assertions (disable iff), which lint
  // counts as a synchronous use of an asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  logic [STAGES-1:0] stage;
  /* verilator lint_on SYNCASYNCNET */

  // asserted at once with rst_n, released on the STAGES-th clock edge after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= '0;
    end else begin
      stage <= {stage[STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_n = stage[STAGES-1];

`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "a reset synchronizer needs at least two stages");
  end
`endif

endmodule
