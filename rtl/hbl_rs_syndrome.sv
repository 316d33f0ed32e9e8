module hbl_rs_syndrome #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    parameter int unsigned TAG_BITS = 3,
    localparam int unsigned W = Cfg.width,
    localparam int unsigned SYNDROMES = hbl_pkg::DS_RS_PARITY
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            word_valid,
    input  logic                            word_first,
    input  logic                            word_last,
    input  logic            [ TAG_BITS-1:0] word_tag,
    input  logic            [        W-1:0] word_data,
    output logic                            syn_valid,
    output logic            [ TAG_BITS-1:0] syn_tag,
    output hbl_gf_pkg::gf_t [SYNDROMES-1:0] syndromes
);

  import hbl_gf_pkg::*;

  localparam int unsigned SYMBOLS = hbl_pkg::symbols_per_word(Cfg);

  typedef logic [SYNDROMES-1:0][SYMBOLS:0][7:0] weight_table_t;

  // run at elaboration only
  /* verilator coverage_off */
  // column j < SYMBOLS weighs symbol j by alpha^(i*(SYMBOLS-1-j)), column
  // SYMBOLS steps the running sum by alpha^(i*SYMBOLS)
  function automatic weight_table_t weight_table();
    weight_table_t table_value;
    for (int i = 0; i < SYNDROMES; i++) begin
      for (int j = 0; j <= SYMBOLS; j++) begin
        table_value[i][j] = gf_alpha_pow(i * ((j == SYMBOLS) ? SYMBOLS : (SYMBOLS - 1 - j)));
      end
    end
    return table_value;
  endfunction
  /* verilator coverage_on */

  localparam weight_table_t WEIGHT = weight_table();

  gf_t [SYNDROMES-1:0] sum_q;
  gf_t [SYNDROMES-1:0] sum_next;

  // horner step over one word
  always_comb begin
    for (int i = 0; i < SYNDROMES; i++) begin
      sum_next[i] = word_first ? '0 : gf_mul_const(sum_q[i], WEIGHT[i][SYMBOLS]);
      for (int j = 0; j < SYMBOLS; j++) begin
        sum_next[i] ^= gf_mul_const(word_data[W-1-8*j-:8], WEIGHT[i][j]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid) begin
      sum_q <= sum_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_valid <= 1'b0;
      syn_tag   <= '0;
    end else begin
      syn_valid <= word_valid && word_last;
      if (word_valid && word_first) begin
        syn_tag <= word_tag;
      end
    end
  end

  assign syndromes = sum_q;

`ifndef SYNTHESIS
  ap_last_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n) word_last |-> word_valid)
  else $error("codeword end without a word");

  ap_first_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n) word_first |-> word_valid)
  else $error("codeword start without a word");

  ap_single_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) syn_valid |=> !syn_valid)
  else $error("syndromes ready on two cycles in a row");
`endif

endmodule
