module hbl_aes128_key_step #(
    localparam int unsigned BYTE_BITS = 8,
    parameter logic [BYTE_BITS-1:0] ROUND_CONSTANT = 8'h01,
    localparam int unsigned KEY_BITS = hbl_xgtc_pkg::AES_KEY_BITS
) (
    input  logic [KEY_BITS-1:0] key,
    output logic [KEY_BITS-1:0] next_key
);

  localparam int unsigned WORD_BYTES = 4;
  localparam int unsigned WORD_BITS = WORD_BYTES * BYTE_BITS;
  localparam int unsigned WORDS = KEY_BITS / WORD_BITS;

  typedef logic [WORD_BITS-1:0] word_t;

  word_t rotated;
  word_t substituted;
  word_t carry;

  // RotWord of the last word
  assign rotated = {key[WORD_BITS-BYTE_BITS-1:0], key[WORD_BITS-1-:BYTE_BITS]};

  // SubWord
  hbl_aes128_sbox #(
      .LANES(WORD_BYTES)
  ) u_sbox (
      .in_bytes (rotated),
      .out_bytes(substituted)
  );

  // each new word is the old one plus the new word before it
  always_comb begin
    carry = substituted ^ {ROUND_CONSTANT, (WORD_BITS - BYTE_BITS)'(0)};
    for (int w = 0; w < WORDS; w++) begin
      carry ^= key[KEY_BITS-1-WORD_BITS*w-:WORD_BITS];
      next_key[KEY_BITS-1-WORD_BITS*w-:WORD_BITS] = carry;
    end
  end

endmodule
