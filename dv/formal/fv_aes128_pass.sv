// Stands in for the cipher in the decryption proofs. The block XORed with its
// key comes out after the cipher's latency, so every keystream block names
// the counter block and the key that it was launched with.
module hbl_aes128 #(
    localparam int unsigned BLOCK_BITS = hbl_xgtc_pkg::AES_BLOCK_BITS,
    localparam int unsigned KEY_BITS   = hbl_xgtc_pkg::AES_KEY_BITS
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    input  logic [BLOCK_BITS-1:0] in_block,
    input  logic [  KEY_BITS-1:0] in_key,
    output logic                  out_valid,
    output logic [BLOCK_BITS-1:0] out_block
);

  localparam int unsigned LATENCY = hbl_xgtc_pkg::AES_LATENCY;

  logic [LATENCY-1:0] valid_q;
  logic [LATENCY-1:0][BLOCK_BITS-1:0] block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    block_q <= {block_q[LATENCY-2:0], in_block ^ in_key};
  end

  assign out_valid = valid_q[LATENCY-1];
  assign out_block = block_q[LATENCY-1];

endmodule
