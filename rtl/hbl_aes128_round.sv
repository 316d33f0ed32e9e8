module hbl_aes128_round #(
    parameter bit MIX_COLUMNS = 1'b1,
    localparam int unsigned BLOCK_BITS = hbl_xgtc_pkg::AES_BLOCK_BITS
) (
    input  logic [BLOCK_BITS-1:0] state,
    input  logic [BLOCK_BITS-1:0] round_key,
    output logic [BLOCK_BITS-1:0] next_state
);

  localparam int unsigned BYTES = hbl_xgtc_pkg::AES_BLOCK_BYTES;
  localparam int unsigned BYTE_BITS = BLOCK_BITS / BYTES;
  localparam int unsigned ROWS = 4;
  localparam int unsigned COLUMNS = BYTES / ROWS;
  localparam int unsigned COLUMN_BITS = ROWS * BYTE_BITS;
  localparam logic [BYTE_BITS-1:0] AES_POLY_LOW = 8'h1b;

  typedef logic [BYTE_BITS-1:0] byte_t;
  typedef logic [COLUMN_BITS-1:0] column_t;

  // byte i of a block is at row i mod 4 of column i div 4, byte 0 in the msbs

  function automatic byte_t xtime(byte_t value);
    return {value[BYTE_BITS-2:0], 1'b0} ^ (value[BYTE_BITS-1] ? AES_POLY_LOW : '0);
  endfunction

  function automatic column_t mix_column(column_t column);
    byte_t [ROWS-1:0] bytes;
    byte_t sum;
    column_t mixed;
    sum = '0;
    for (int r = 0; r < ROWS; r++) begin
      bytes[r] = column[COLUMN_BITS-1-BYTE_BITS*r-:BYTE_BITS];
      sum ^= bytes[r];
    end
    // 2a0 + 3a1 + a2 + a3 = a0 + (a0 + a1 + a2 + a3) + 2(a0 + a1), and so on down the rows
    for (int r = 0; r < ROWS; r++) begin
      mixed[COLUMN_BITS-1-BYTE_BITS*r-:BYTE_BITS] = bytes[r] ^ sum ^
          xtime(bytes[r] ^ bytes[(r+1)%ROWS]);
    end
    return mixed;
  endfunction

  logic [BLOCK_BITS-1:0] substituted;
  logic [BLOCK_BITS-1:0] shifted;
  logic [BLOCK_BITS-1:0] mixed;

  // SubBytes
  hbl_aes128_sbox #(
      .LANES(BYTES)
  ) u_sbox (
      .in_bytes (state),
      .out_bytes(substituted)
  );

  // ShiftRows, row r rotated left by r columns
  always_comb begin
    for (int c = 0; c < COLUMNS; c++) begin
      for (int r = 0; r < ROWS; r++) begin
        shifted[BLOCK_BITS-1-BYTE_BITS*(ROWS*c+r)-:BYTE_BITS] =
            substituted[BLOCK_BITS-1-BYTE_BITS*(ROWS*((c+r)%COLUMNS)+r)-:BYTE_BITS];
      end
    end
  end

  // MixColumns, left out of the last round
  if (MIX_COLUMNS) begin : g_mix
    always_comb begin
      for (int c = 0; c < COLUMNS; c++) begin
        mixed[BLOCK_BITS-1-COLUMN_BITS*c-:COLUMN_BITS] =
            mix_column(shifted[BLOCK_BITS-1-COLUMN_BITS*c-:COLUMN_BITS]);
      end
    end
  end else begin : g_no_mix
    assign mixed = shifted;
  end

  // AddRoundKey
  assign next_state = mixed ^ round_key;

endmodule
