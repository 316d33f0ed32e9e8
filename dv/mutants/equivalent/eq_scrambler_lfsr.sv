module eq_scrambler_lfsr (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        load,
    input  logic [57:0] seed,
    input  logic        advance,
    output logic [31:0] keystream_w32,
    output logic [63:0] keystream_w64
);
  hbl_scrambler_lfsr #(
      .WIDTH(32)
  ) u_lfsr_w32 (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (load),
      .seed     (seed),
      .advance  (advance),
      .keystream(keystream_w32)
  );

  hbl_scrambler_lfsr #(
      .WIDTH(64)
  ) u_lfsr_w64 (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (load),
      .seed     (seed),
      .advance  (advance),
      .keystream(keystream_w64)
  );
endmodule
