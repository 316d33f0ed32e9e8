module eq_rs_encoder_w64 (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         in_valid,
    input  logic [ 63:0] in_data,
    input  logic         in_first,
    input  logic         in_last,
    input  logic         in_half,
    output logic         out_valid,
    output logic [127:0] out_parity
);
  hbl_rs_encoder #(
      .Cfg(hbl_pkg::HBL_CFG_XGSPON_W64)
  ) u_encoder (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_data   (in_data),
      .in_first  (in_first),
      .in_last   (in_last),
      .in_half   (in_half),
      .out_valid (out_valid),
      .out_parity(out_parity)
  );
endmodule
