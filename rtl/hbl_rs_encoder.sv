module hbl_rs_encoder #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    localparam int unsigned W = Cfg.width,
    localparam int unsigned PARITY = hbl_pkg::US_RS_PARITY
) (
    input  logic                clk,
    // rst_n also disables the checks at the end of the module
    /* verilator lint_off SYNCASYNCNET */
    input  logic                rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                in_valid,
    input  logic [       W-1:0] in_data,
    input  logic                in_first,
    input  logic                in_last,
    // ignored at W = 32
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                in_half,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                out_valid,
    output logic [8*PARITY-1:0] out_parity
);

  import hbl_gf_pkg::*;

  localparam int unsigned LATENCY = 1;
  localparam int unsigned SYMBOLS = hbl_pkg::symbols_per_word(Cfg);
  localparam int unsigned HALF_SYMBOLS = 4;

  typedef gf_t [PARITY-1:0] remainder_t;
  typedef remainder_t [SYMBOLS-1:0] fold_table_t;

  // run at elaboration only
  /* verilator coverage_off */
  // g(x) = (x - alpha^0) ... (x - alpha^15), monic, lower coefficients only
  function automatic remainder_t generator_low();
    gf_t [PARITY:0] product;
    product = '0;
    product[0] = 8'h01;
    for (int i = 0; i < PARITY; i++) begin
      for (int k = PARITY; k > 0; k--) begin
        product[k] = product[k-1] ^ gf_mul(product[k], gf_alpha_pow(i));
      end
      product[0] = gf_mul(product[0], gf_alpha_pow(i));
    end
    return product[PARITY-1:0];
  endfunction

  // entry j is x^(PARITY+j) mod g(x)
  function automatic fold_table_t fold_table();
    fold_table_t table_value;
    remainder_t  generator;
    remainder_t  term;
    generator = generator_low();
    term = generator;
    for (int j = 0; j < SYMBOLS; j++) begin
      table_value[j] = term;
      term = {term[PARITY-2:0], 8'h00};
      for (int i = 0; i < PARITY; i++) begin
        term[i] ^= gf_mul(table_value[j][PARITY-1], generator[i]);
      end
    end
    return table_value;
  endfunction
  /* verilator coverage_on */

  localparam fold_table_t FOLD = fold_table();

  remainder_t remainder_q;
  remainder_t remainder_held;
  remainder_t remainder_full;
  remainder_t remainder_next;
  gf_t [SYMBOLS-1:0] feedback;

  // Restart on the first word. The zero prefix of a shortened codeword would
  // leave the remainder at zero, so the codeword length is not needed.
  assign remainder_held = in_first ? '0 : remainder_q;

  // feedback, first symbol against the top remainder symbol
  always_comb begin
    for (int j = 0; j < SYMBOLS; j++) begin
      feedback[j] = remainder_held[PARITY-1-j] ^ in_data[W-1-8*j-:8];
    end
  end

  // step over a full word
  always_comb begin
    remainder_full = '0;
    for (int i = SYMBOLS; i < PARITY; i++) begin
      remainder_full[i] = remainder_held[i-SYMBOLS];
    end
    for (int j = 0; j < SYMBOLS; j++) begin
      for (int i = 0; i < PARITY; i++) begin
        remainder_full[i] ^= gf_mul_const(feedback[j], FOLD[SYMBOLS-1-j][i]);
      end
    end
  end

  // step over the upper half of the last word
  if (SYMBOLS > HALF_SYMBOLS) begin : g_half
    remainder_t remainder_half;

    always_comb begin
      remainder_half = '0;
      for (int i = HALF_SYMBOLS; i < PARITY; i++) begin
        remainder_half[i] = remainder_held[i-HALF_SYMBOLS];
      end
      for (int j = 0; j < HALF_SYMBOLS; j++) begin
        for (int i = 0; i < PARITY; i++) begin
          remainder_half[i] ^= gf_mul_const(feedback[j], FOLD[HALF_SYMBOLS-1-j][i]);
        end
      end
    end

    assign remainder_next = (in_last && in_half) ? remainder_half : remainder_full;
  end else begin : g_whole
    assign remainder_next = remainder_full;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      remainder_q <= remainder_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid && in_last;
    end
  end

  assign out_parity = remainder_q;

`ifndef SYNTHESIS
  // codeword tracking for the assertions
  logic codeword_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      codeword_open_q <= 1'b0;
    end else if (in_valid) begin
      codeword_open_q <= !in_last;
    end
  end

  ap_first_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_first |-> !codeword_open_q)
  else $error("codeword start while the previous codeword is open");

  ap_word_in_codeword :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> codeword_open_q || in_first)
  else $error("data word or codeword end outside a codeword");

  ap_parity_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_last |-> ##LATENCY out_valid)
  else $error("parity missing %0d cycles after the last word", LATENCY);

  ap_parity_cause :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(
      in_valid && in_last, LATENCY
  ))
  else $error("parity without a last word %0d cycles before", LATENCY);

  if (SYMBOLS > HALF_SYMBOLS) begin : g_half_check
    ap_half_with_last :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_half |-> in_last)
    else $error("half word before the end of a codeword");
  end
`endif

endmodule
