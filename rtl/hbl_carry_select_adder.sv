module hbl_carry_select_adder #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned LOW_WIDTH = WIDTH / 2
) (
    input  logic [WIDTH-1:0] augend,
    input  logic [WIDTH-1:0] addend,
    input  logic             carry_in,
    output logic [WIDTH-1:0] sum,
    output logic             carry_out
);

  localparam int unsigned HIGH_WIDTH = WIDTH - LOW_WIDTH;

  logic [ LOW_WIDTH:0] low_sum;
  logic [HIGH_WIDTH:0] high_sum;
  logic [HIGH_WIDTH:0] high_sum_carry;

  // low half with the carry in
  assign low_sum = {1'b0, augend[LOW_WIDTH-1:0]} + {1'b0, addend[LOW_WIDTH-1:0]} +
      (LOW_WIDTH + 1)'(carry_in);

  // upper half both ways, chosen by the low carry
  assign high_sum = {1'b0, augend[WIDTH-1:LOW_WIDTH]} + {1'b0, addend[WIDTH-1:LOW_WIDTH]};
  assign high_sum_carry = {1'b0, augend[WIDTH-1:LOW_WIDTH]} +
      {1'b0, addend[WIDTH-1:LOW_WIDTH]} + (HIGH_WIDTH + 1)'(1);

  assign {carry_out, sum} = {
    low_sum[LOW_WIDTH] ? high_sum_carry : high_sum, low_sum[LOW_WIDTH-1:0]
  };

`ifndef SYNTHESIS
  initial begin
    assert (LOW_WIDTH > 0 && LOW_WIDTH < WIDTH)
    else $fatal(1, "the low half must leave both halves at least one bit wide");
  end
`endif

endmodule
