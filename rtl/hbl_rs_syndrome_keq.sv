module hbl_rs_syndrome_keq #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    parameter int unsigned TAG_BITS = 3,
    localparam int unsigned W = Cfg.width,
    localparam int unsigned T = hbl_pkg::DS_RS_T,
    localparam int unsigned LENGTH_BITS = $clog2(hbl_pkg::DS_RS_PARITY + 1)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              word_valid,
    input  logic                              word_first,
    input  logic                              word_last,
    input  logic            [   TAG_BITS-1:0] word_tag,
    input  logic            [          W-1:0] word_data,
    output logic                              keq_valid,
    output logic            [   TAG_BITS-1:0] keq_tag,
    output hbl_gf_pkg::gf_t [            T:0] lambda,
    output hbl_gf_pkg::gf_t [          T-1:0] omega,
    output logic            [LENGTH_BITS-1:0] register_length
);

  localparam int unsigned SYNDROMES = hbl_pkg::DS_RS_PARITY;

  logic                            syn_valid;
  logic            [ TAG_BITS-1:0] syn_tag;
  hbl_gf_pkg::gf_t [SYNDROMES-1:0] syndromes;

  hbl_rs_syndrome #(
      .Cfg     (Cfg),
      .TAG_BITS(TAG_BITS)
  ) u_syndrome (
      .clk       (clk),
      .rst_n     (rst_n),
      .word_valid(word_valid),
      .word_first(word_first),
      .word_last (word_last),
      .word_tag  (word_tag),
      .word_data (word_data),
      .syn_valid (syn_valid),
      .syn_tag   (syn_tag),
      .syndromes (syndromes)
  );

  hbl_rs_keq #(
      .Cfg     (Cfg),
      .TAG_BITS(TAG_BITS)
  ) u_keq (
      .clk            (clk),
      .rst_n          (rst_n),
      .syn_valid      (syn_valid),
      .syn_tag        (syn_tag),
      .syndromes      (syndromes),
      .keq_valid      (keq_valid),
      .keq_tag        (keq_tag),
      .lambda         (lambda),
      .omega          (omega),
      .register_length(register_length)
  );

`ifndef SYNTHESIS
  localparam int unsigned P = hbl_pkg::cw_words(Cfg);

  ap_one_result_per_period :
  assert property (@(posedge clk) disable iff (!rst_n) keq_valid |=> !keq_valid [* (P - 1)])
  else $error("two key-equation results inside one codeword period");
`endif

endmodule
