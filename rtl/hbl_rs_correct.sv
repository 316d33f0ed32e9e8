module hbl_rs_correct #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    parameter int unsigned TAG_BITS = 3,
    localparam int unsigned W = Cfg.width,
    localparam int unsigned T = hbl_pkg::DS_RS_T,
    localparam int unsigned LENGTH_BITS = $clog2(hbl_pkg::DS_RS_PARITY + 1),
    localparam int unsigned CORRECTED_BITS = hbl_pkg::CORRECTED_BITS
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       keq_valid,
    input  logic                  [      TAG_BITS-1:0] keq_tag,
    input  hbl_gf_pkg::gf_t       [               T:0] lambda,
    input  hbl_gf_pkg::gf_t       [             T-1:0] omega,
    input  logic                  [   LENGTH_BITS-1:0] register_length,
    output logic                                       verdict_valid,
    output logic                  [      TAG_BITS-1:0] verdict_tag,
    output logic                                       verdict_correctable,
    output logic                  [CORRECTED_BITS-1:0] verdict_symbols,
    output logic                                       err_valid,
    output logic                                       err_first,
    output logic                                       err_last,
    output logic                  [      TAG_BITS-1:0] err_tag,
    output logic                  [             W-1:0] err_word,
    output hbl_pkg::hbl_cw_stat_t                      cw_stat
);

  import hbl_gf_pkg::*;

  localparam int unsigned P = hbl_pkg::cw_words(Cfg);
  localparam int unsigned SYMBOLS = hbl_pkg::symbols_per_word(Cfg);
  localparam int unsigned COUNT_BITS = $clog2(P);
  localparam int unsigned ROOT_BITS = $clog2(hbl_pkg::DS_RS_N + 1);
  localparam int unsigned DEGREE_BITS = $clog2(T + 1);
  localparam int unsigned BIT_COUNT_BITS = 8;
  localparam int unsigned WORD_BIT_BITS = $clog2(W + 1);

  // the shortened code starts at x^247, whose root is alpha^(255-247)
  localparam int unsigned FIRST_EXPONENT = 255 - (hbl_pkg::DS_RS_N - 1);

  // omega from the solver carries a factor x^-2t that the evaluation undoes
  localparam int unsigned OMEGA_SHIFT = hbl_pkg::DS_RS_PARITY;

  typedef logic [T:0][7:0] lambda_table_t;
  typedef logic [T-1:0][7:0] omega_table_t;
  typedef logic [SYMBOLS-1:0][T:0][7:0] lambda_lane_table_t;
  typedef logic [SYMBOLS-1:0][T-1:0][7:0] omega_lane_table_t;

  // run at elaboration only
  /* verilator coverage_off */
  function automatic lambda_table_t lambda_powers(int unsigned scale);
    lambda_table_t table_value;
    for (int k = 0; k <= T; k++) begin
      table_value[k] = gf_alpha_pow(k * scale);
    end
    return table_value;
  endfunction

  function automatic omega_table_t omega_powers(int unsigned scale);
    omega_table_t table_value;
    for (int k = 0; k < T; k++) begin
      table_value[k] = gf_alpha_pow((k + OMEGA_SHIFT) * scale);
    end
    return table_value;
  endfunction

  function automatic lambda_lane_table_t lambda_lanes();
    lambda_lane_table_t table_value;
    for (int j = 0; j < SYMBOLS; j++) begin
      table_value[j] = lambda_powers(j);
    end
    return table_value;
  endfunction

  function automatic omega_lane_table_t omega_lanes();
    omega_lane_table_t table_value;
    for (int j = 0; j < SYMBOLS; j++) begin
      table_value[j] = omega_powers(j);
    end
    return table_value;
  endfunction
  /* verilator coverage_on */

  localparam lambda_table_t LAMBDA_FIRST = lambda_powers(FIRST_EXPONENT);
  localparam lambda_table_t LAMBDA_STEP = lambda_powers(SYMBOLS);
  localparam lambda_lane_table_t LAMBDA_LANE = lambda_lanes();
  localparam omega_table_t OMEGA_FIRST = omega_powers(FIRST_EXPONENT);
  localparam omega_table_t OMEGA_STEP = omega_powers(SYMBOLS);
  localparam omega_lane_table_t OMEGA_LANE = omega_lanes();

  // solver result held for both passes

  gf_t  [            T:0] hold_lambda_q;
  gf_t  [          T-1:0] hold_omega_q;
  logic [LENGTH_BITS-1:0] hold_length_q;
  logic [   TAG_BITS-1:0] hold_tag_q;
  logic [DEGREE_BITS-1:0] hold_degree;

  always_ff @(posedge clk) begin
    if (keq_valid) begin
      hold_lambda_q <= lambda;
      hold_omega_q  <= omega;
      hold_length_q <= register_length;
      hold_tag_q    <= keq_tag;
    end
  end

  always_comb begin
    hold_degree = '0;
    for (int k = 1; k <= T; k++) begin
      if (hold_lambda_q[k] != '0) begin
        hold_degree = DEGREE_BITS'(k);
      end
    end
  end

  // pass one: count roots over the real positions

  gf_t  [           T:0] search_term_q;
  logic                  search_active_q;
  logic [COUNT_BITS-1:0] search_count_q;
  logic                  search_last;
  logic [   SYMBOLS-1:0] search_root;

  assign search_last = search_active_q && (search_count_q == COUNT_BITS'(P - 1));

  always_comb begin
    for (int j = 0; j < SYMBOLS; j++) begin
      gf_t value;
      value = '0;
      for (int k = 0; k <= T; k++) begin
        value ^= gf_mul_const(search_term_q[k], LAMBDA_LANE[j][k]);
      end
      search_root[j] = (value == '0);
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k <= T; k++) begin
      if (keq_valid) begin
        search_term_q[k] <= gf_mul_const(lambda[k], LAMBDA_FIRST[k]);
      end else if (search_active_q) begin
        search_term_q[k] <= gf_mul_const(search_term_q[k], LAMBDA_STEP[k]);
      end
    end
  end

  logic [  SYMBOLS-1:0] root_flags_q;
  logic                 root_flags_valid_q;
  logic                 root_flags_first_q;
  logic                 root_flags_last_q;
  logic [ROOT_BITS-1:0] root_count_q;
  logic                 root_count_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_active_q    <= 1'b0;
      search_count_q     <= '0;
      root_flags_q       <= '0;
      root_flags_valid_q <= 1'b0;
      root_flags_first_q <= 1'b0;
      root_flags_last_q  <= 1'b0;
      root_count_q       <= '0;
      root_count_done_q  <= 1'b0;
    end else begin
      if (keq_valid) begin
        search_active_q <= 1'b1;
        search_count_q  <= '0;
      end else if (search_active_q) begin
        search_active_q <= !search_last;
        search_count_q  <= search_count_q + 1'b1;
      end

      root_flags_q       <= search_active_q ? search_root : '0;
      root_flags_valid_q <= search_active_q;
      root_flags_first_q <= search_active_q && (search_count_q == '0);
      root_flags_last_q  <= search_last;

      if (root_flags_valid_q) begin
        root_count_q <= (root_flags_first_q ? '0 : root_count_q) +
            ROOT_BITS'($countones(root_flags_q));
      end
      root_count_done_q <= root_flags_last_q;
    end
  end

  // pass two starts as pass one ends and follows the codeword out

  gf_t  [            T:0] eval_lambda_q;
  gf_t  [          T-1:0] eval_omega_q;
  logic                   eval_active_q;
  logic [ COUNT_BITS-1:0] eval_count_q;
  logic [   TAG_BITS-1:0] eval_tag_q;
  logic [DEGREE_BITS-1:0] eval_degree_q;
  logic [LENGTH_BITS-1:0] eval_length_q;

  always_ff @(posedge clk) begin
    for (int k = 0; k <= T; k++) begin
      if (search_last) begin
        eval_lambda_q[k] <= gf_mul_const(hold_lambda_q[k], LAMBDA_FIRST[k]);
      end else if (eval_active_q) begin
        eval_lambda_q[k] <= gf_mul_const(eval_lambda_q[k], LAMBDA_STEP[k]);
      end
    end
    for (int k = 0; k < T; k++) begin
      if (search_last) begin
        eval_omega_q[k] <= gf_mul_const(hold_omega_q[k], OMEGA_FIRST[k]);
      end else if (eval_active_q) begin
        eval_omega_q[k] <= gf_mul_const(eval_omega_q[k], OMEGA_STEP[k]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_active_q <= 1'b0;
      eval_count_q  <= '0;
      eval_tag_q    <= '0;
      eval_degree_q <= '0;
      eval_length_q <= '0;
    end else begin
      if (search_last) begin
        eval_active_q <= 1'b1;
        eval_count_q  <= '0;
        eval_tag_q    <= hold_tag_q;
        eval_degree_q <= hold_degree;
        eval_length_q <= hold_length_q;
      end else if (eval_active_q) begin
        eval_active_q <= (eval_count_q != COUNT_BITS'(P - 1));
        eval_count_q  <= eval_count_q + 1'b1;
      end
    end
  end

  // verdict, one cycle after the last root count

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_valid       <= 1'b0;
      verdict_tag         <= '0;
      verdict_correctable <= 1'b0;
      verdict_symbols     <= '0;
    end else begin
      verdict_valid <= root_count_done_q;
      if (root_count_done_q) begin
        verdict_tag <= eval_tag_q;
        verdict_correctable <= (root_count_q == ROOT_BITS'(eval_degree_q))
            && (LENGTH_BITS'(eval_degree_q) == eval_length_q)
            && (eval_length_q <= LENGTH_BITS'(T));
        verdict_symbols <= CORRECTED_BITS'(eval_degree_q);
      end
    end
  end

  // stage a: lane sums of the even and odd parts of lambda and of omega

  gf_t  [SYMBOLS-1:0] even_q;
  gf_t  [SYMBOLS-1:0] odd_q;
  gf_t  [SYMBOLS-1:0] value_q;
  logic               lanes_valid_q;
  logic               lanes_first_q;
  logic               lanes_last_q;

  gf_t  [SYMBOLS-1:0] lane_even;
  gf_t  [SYMBOLS-1:0] lane_odd;
  gf_t  [SYMBOLS-1:0] lane_value;

  always_comb begin
    for (int j = 0; j < SYMBOLS; j++) begin
      lane_even[j]  = '0;
      lane_odd[j]   = '0;
      lane_value[j] = '0;
      for (int k = 0; k <= T; k++) begin
        if (k % 2 == 0) begin
          lane_even[j] ^= gf_mul_const(eval_lambda_q[k], LAMBDA_LANE[j][k]);
        end else begin
          lane_odd[j] ^= gf_mul_const(eval_lambda_q[k], LAMBDA_LANE[j][k]);
        end
      end
      for (int k = 0; k < T; k++) begin
        lane_value[j] ^= gf_mul_const(eval_omega_q[k], OMEGA_LANE[j][k]);
      end
    end
  end

  always_ff @(posedge clk) begin
    even_q  <= lane_even;
    odd_q   <= lane_odd;
    value_q <= lane_value;
  end

  // stage b: root test and inverse of the odd part

  gf_t  [SYMBOLS-1:0] odd_inverse;
  gf_t  [SYMBOLS-1:0] inverse_q;
  gf_t  [SYMBOLS-1:0] numerator_q;
  logic [SYMBOLS-1:0] located_q;
  logic               located_valid_q;
  logic               located_first_q;
  logic               located_last_q;

  for (genvar j = 0; j < SYMBOLS; j++) begin : g_inverse
    hbl_gf_inv_rom u_inv_rom (
        .value  (odd_q[j]),
        .inverse(odd_inverse[j])
    );
  end

  always_ff @(posedge clk) begin
    inverse_q   <= odd_inverse;
    numerator_q <= value_q;
    for (int j = 0; j < SYMBOLS; j++) begin
      located_q[j] <= (even_q[j] == odd_q[j]);
    end
  end

  // stage c: error value, applied only to a correctable codeword

  logic correctable_q;
  logic apply;
  gf_t [SYMBOLS-1:0] error_value;

  assign apply = located_first_q ? verdict_correctable : correctable_q;

  always_comb begin
    for (int j = 0; j < SYMBOLS; j++) begin
      error_value[j] = (located_q[j] && apply) ? gf_mul(inverse_q[j], numerator_q[j]) : '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < SYMBOLS; j++) begin
      err_word[W-1-8*j-:8] <= error_value[j];
    end
  end

  logic [CORRECTED_BITS-1:0] stat_symbols_q;
  logic                      stat_uncorrectable_q;
  logic [BIT_COUNT_BITS-1:0] bit_count_q;
  logic [BIT_COUNT_BITS-1:0] bit_count_sum;
  logic [ WORD_BIT_BITS-1:0] word_bits;

  assign word_bits = WORD_BIT_BITS'($countones(err_word));
  assign bit_count_sum = (err_first ? '0 : bit_count_q) + BIT_COUNT_BITS'(word_bits);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_valid_q        <= 1'b0;
      lanes_first_q        <= 1'b0;
      lanes_last_q         <= 1'b0;
      located_valid_q      <= 1'b0;
      located_first_q      <= 1'b0;
      located_last_q       <= 1'b0;
      correctable_q        <= 1'b0;
      err_valid            <= 1'b0;
      err_first            <= 1'b0;
      err_last             <= 1'b0;
      err_tag              <= '0;
      stat_symbols_q       <= '0;
      stat_uncorrectable_q <= 1'b0;
      bit_count_q          <= '0;
      cw_stat              <= '0;
    end else begin
      lanes_valid_q   <= eval_active_q;
      lanes_first_q   <= eval_active_q && (eval_count_q == '0);
      lanes_last_q    <= eval_active_q && (eval_count_q == COUNT_BITS'(P - 1));
      located_valid_q <= lanes_valid_q;
      located_first_q <= lanes_first_q;
      located_last_q  <= lanes_last_q;

      err_valid <= located_valid_q;
      err_first <= located_first_q;
      err_last  <= located_last_q;
      if (located_first_q) begin
        correctable_q        <= verdict_correctable;
        err_tag              <= verdict_tag;
        stat_symbols_q       <= verdict_correctable ? verdict_symbols : '0;
        stat_uncorrectable_q <= !verdict_correctable;
      end

      if (err_valid) begin
        bit_count_q <= bit_count_sum;
      end

      cw_stat <= '0;
      if (err_valid && err_last) begin
        cw_stat.valid         <= 1'b1;
        cw_stat.symbols       <= stat_symbols_q;
        cw_stat.bits          <= bit_count_sum;
        cw_stat.uncorrectable <= stat_uncorrectable_q;
      end
    end
  end

`ifndef SYNTHESIS
  function automatic int unsigned nonzero_symbols(logic [W-1:0] word);
    int unsigned count;
    count = 0;
    for (int j = 0; j < SYMBOLS; j++) begin
      if (word[8*j+:8] != '0) begin
        count++;
      end
    end
    return count;
  endfunction

  // nonzero error values, counted to check them against the root count
  logic [ROOT_BITS-1:0] applied_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_count_q <= '0;
    end else if (err_valid) begin
      applied_count_q <= (err_first ? '0 : applied_count_q) + ROOT_BITS'(nonzero_symbols(err_word));
    end
  end

  ap_search_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) keq_valid |-> !search_active_q || search_last)
  else $error("solver result arrived during the root search");

  ap_eval_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_last |-> !eval_active_q || (eval_count_q == COUNT_BITS'(P - 1)))
  else $error("evaluation pass started over a running one");

  ap_verdict_before_errors :
  assert property (@(posedge clk) disable iff (!rst_n) located_first_q |-> verdict_valid)
  else $error("first error word formed without a fresh verdict");

  ap_corrected_roots_match :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      err_valid && err_last && !stat_uncorrectable_q
  ) |-> 32'(applied_count_q) == 32'(cw_stat.symbols))
  else $error("corrected symbols differ from the located roots");

  ap_uncorrectable_untouched :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_valid && !correctable_q |-> err_word == '0)
  else $error("error word on an uncorrectable codeword");

  ap_stat_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) cw_stat.valid |-> $past(err_last))
  else $error("codeword statistics out of place");
`endif

endmodule
