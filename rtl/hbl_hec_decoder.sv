module hbl_hec_decoder #(
    parameter  int unsigned TAG_BITS   = 1,
    localparam int unsigned CODE_BITS  = 64,
    localparam int unsigned FIELD_BITS = hbl_pkg::SFC_BITS
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    input  logic [  TAG_BITS-1:0] in_tag,
    input  logic [ CODE_BITS-1:0] in_code,
    output logic                  out_valid,
    output logic [  TAG_BITS-1:0] out_tag,
    output logic [FIELD_BITS-1:0] out_field,
    output logic                  out_ok
);

  // GF(2^6) with p(x) = x^6 + x + 1, alpha = x

  localparam int unsigned M = 6;
  localparam int unsigned N = 63;
  localparam int unsigned CHECK_BITS = CODE_BITS - 1 - FIELD_BITS;
  localparam int unsigned LATENCY = 4;

  typedef logic [M-1:0] gf64_t;
  typedef gf64_t [N-1:0] power_table_t;
  typedef gf64_t [2**M-1:0] map_table_t;
  typedef logic [2**M-1:0] flag_table_t;

  localparam logic [M:0] GF64_POLY = 7'h43;

  function automatic gf64_t gf64_xtime(gf64_t a);
    return {a[M-2:0], 1'b0} ^ (a[M-1] ? GF64_POLY[M-1:0] : '0);
  endfunction

  function automatic gf64_t gf64_mul(gf64_t a, gf64_t b);
    gf64_t product;
    gf64_t shifted;
    product = '0;
    shifted = a;
    for (int i = 0; i < M; i++) begin
      if (b[i]) begin
        product ^= shifted;
      end
      shifted = gf64_xtime(shifted);
    end
    return product;
  endfunction

  // constant tables

  // run at elaboration only
  /* verilator coverage_off */
  function automatic power_table_t power_table(int unsigned step);
    power_table_t table_value;
    gf64_t value;
    value = gf64_t'(1);
    for (int unsigned j = 0; j < N; j++) begin
      table_value[j] = value;
      for (int unsigned s = 0; s < step; s++) begin
        value = gf64_xtime(value);
      end
    end
    return table_value;
  endfunction

  // 1 / a^3, with 0 for a = 0
  function automatic map_table_t inverse_cube_table();
    map_table_t table_value;
    table_value = '0;
    for (int unsigned a = 1; a < 2 ** M; a++) begin
      for (int unsigned b = 1; b < 2 ** M; b++) begin
        if (gf64_mul(gf64_mul(gf64_t'(a), gf64_t'(a)), gf64_mul(gf64_t'(a), gf64_t'(b))) == 1) begin
          table_value[a] = gf64_t'(b);
        end
      end
    end
    return table_value;
  endfunction

  // one root y of y^2 + y = k, where it exists
  function automatic map_table_t quadratic_root_table();
    map_table_t table_value;
    table_value = '0;
    for (int unsigned y = 0; y < 2 ** M; y++) begin
      table_value[gf64_mul(gf64_t'(y), gf64_t'(y))^gf64_t'(y)] = gf64_t'(y);
    end
    return table_value;
  endfunction

  function automatic flag_table_t quadratic_solvable_table();
    flag_table_t table_value;
    table_value = '0;
    for (int unsigned y = 0; y < 2 ** M; y++) begin
      table_value[gf64_mul(gf64_t'(y), gf64_t'(y))^gf64_t'(y)] = 1'b1;
    end
    return table_value;
  endfunction
  /* verilator coverage_on */

  localparam power_table_t ALPHA_POW = power_table(1);
  localparam power_table_t ALPHA_POW3 = power_table(3);
  localparam map_table_t INVERSE_CUBE = inverse_cube_table();
  localparam map_table_t QUADRATIC_ROOT = quadratic_root_table();
  localparam flag_table_t QUADRATIC_SOLVABLE = quadratic_solvable_table();

  logic [LATENCY-1:0] valid_q;
  logic [LATENCY-1:0][TAG_BITS-1:0] tag_q;

  // syndromes and overall parity

  gf64_t syndrome1;
  gf64_t syndrome3;
  gf64_t syndrome1_q;
  gf64_t syndrome3_q;
  logic odd_q;
  logic [FIELD_BITS-1:0] field1_q;

  // code bit j + 1 is the coefficient of x^j
  always_comb begin
    syndrome1 = '0;
    syndrome3 = '0;
    for (int unsigned j = 0; j < N; j++) begin
      if (in_code[j+1]) begin
        syndrome1 ^= ALPHA_POW[j];
        syndrome3 ^= ALPHA_POW3[j];
      end
    end
  end

  always_ff @(posedge clk) begin
    syndrome1_q <= syndrome1;
    syndrome3_q <= syndrome3;
    odd_q <= ^in_code;
    field1_q <= in_code[CODE_BITS-1-:FIELD_BITS];
  end

  // single-error test and the normalized quadratic

  gf64_t cube;
  gf64_t syndrome1_2q;
  gf64_t quadratic_q;
  logic clean_q;
  logic single_q;
  logic odd_2q;
  logic [FIELD_BITS-1:0] field2_q;

  assign cube = gf64_mul(gf64_mul(syndrome1_q, syndrome1_q), syndrome1_q);

  // x^2 + S1 x + (S1^2 + S3 / S1) = 0 becomes y^2 + y = 1 + S3 / S1^3 with x = S1 y
  always_ff @(posedge clk) begin
    syndrome1_2q <= syndrome1_q;
    quadratic_q <= gf64_mul(syndrome3_q, INVERSE_CUBE[syndrome1_q]) ^ gf64_t'(1);
    clean_q <= (syndrome1_q == '0) && (syndrome3_q == '0);
    single_q <= (syndrome1_q != '0) && (cube == syndrome3_q);
    odd_2q <= odd_q;
    field2_q <= field1_q;
  end

  // error locators

  gf64_t root;
  gf64_t locator;
  gf64_t locator1_q;
  gf64_t locator2_q;
  logic double_error;
  logic correct1_q;
  logic correct2_q;
  logic ok3_q;
  logic [FIELD_BITS-1:0] field3_q;

  assign root = QUADRATIC_ROOT[quadratic_q];
  assign locator = gf64_mul(syndrome1_2q, root);

  // an odd weight with S3 != S1^3 is three errors, and an even weight
  // needs two distinct roots, which a solvable y^2 + y = k with k != 0 gives
  assign double_error = !odd_2q && !clean_q && !single_q && (syndrome1_2q != '0) &&
      QUADRATIC_SOLVABLE[quadratic_q];

  always_ff @(posedge clk) begin
    locator1_q <= single_q ? syndrome1_2q : locator;
    locator2_q <= locator ^ syndrome1_2q;
    correct1_q <= single_q || double_error;
    correct2_q <= double_error;
    ok3_q <= clean_q || single_q || double_error;
    field3_q <= field2_q;
  end

  // correction

  logic [FIELD_BITS-1:0] flip;

  always_comb begin
    for (int unsigned b = 0; b < FIELD_BITS; b++) begin
      flip[b] = (correct1_q && (locator1_q == ALPHA_POW[CHECK_BITS+b])) ||
          (correct2_q && (locator2_q == ALPHA_POW[CHECK_BITS+b]));
    end
  end

  always_ff @(posedge clk) begin
    out_field <= field3_q ^ flip;
    out_ok <= ok3_q;
  end

  // valid and tag

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      tag_q   <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
      tag_q   <= {tag_q[LATENCY-2:0], in_tag};
    end
  end

  assign out_valid = valid_q[LATENCY-1];
  assign out_tag   = tag_q[LATENCY-1];

`ifndef SYNTHESIS
  ap_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_valid)
  else $error("decode result missing after the pipeline latency");

  ap_locators_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[LATENCY-2] && correct2_q |-> locator1_q != locator2_q)
  else $error("double correction with one locator");

  ap_locators_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[LATENCY-2] && correct1_q |-> (locator1_q != '0) && (!correct2_q || locator2_q != '0))
  else $error("error locator of zero");

  ap_ok_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_ok))
  else $error("decode outcome unknown");
`endif

endmodule
