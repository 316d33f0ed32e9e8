module hbl_aes128_sbox #(
    parameter int unsigned LANES = 1,
    localparam int unsigned BYTE_BITS = 8
) (
    input  logic [LANES*BYTE_BITS-1:0] in_bytes,
    output logic [LANES*BYTE_BITS-1:0] out_bytes
);

  localparam int unsigned HALF_BITS = BYTE_BITS / 2;

  // Lane i is the byte at bits [8i+7:8i]. The logic is bit-sliced, with one
  // vector per bit of the byte and one bit per lane, so the simulator
  // evaluates every gate once for all lanes instead of once a byte. Each
  // lane gets exactly the gates of a single S-box.
  typedef logic [LANES-1:0] lanes_t;
  typedef lanes_t [HALF_BITS-1:0] gf16_t;
  typedef lanes_t [BYTE_BITS-1:0] gf256_t;
  typedef logic [BYTE_BITS-1:0] byte_t;
  typedef byte_t [BYTE_BITS-1:0] bit_matrix_t;

  // GF(2^8) as GF(2^4)[x] / (x^2 + x + 0xc), GF(2^4) with y^4 + y + 1

  // Row i of a matrix selects the input bits whose parity is output bit i.
  // TO_TOWER sends the AES element x to 0x34, a root of the AES polynomial
  // in the tower field. FROM_TOWER is the way back with the affine map folded in.
  localparam bit_matrix_t TO_TOWER = {
    8'b10100000,
    8'b00001100,
    8'b01110010,
    8'b10101110,
    8'b11000100,
    8'b01001010,
    8'b10111100,
    8'b10010001
  };
  localparam bit_matrix_t FROM_TOWER = {
    8'b10010110,
    8'b10110000,
    8'b01001110,
    8'b00001101,
    8'b01010011,
    8'b10000111,
    8'b00100001,
    8'b00110011
  };
  localparam byte_t AFFINE_CONSTANT = 8'h63;

  function automatic gf256_t map_bits(bit_matrix_t rows, gf256_t value);
    gf256_t result;
    for (int i = 0; i < BYTE_BITS; i++) begin
      result[i] = '0;
      for (int j = 0; j < BYTE_BITS; j++) begin
        result[i] ^= {LANES{rows[i][j]}} & value[j];
      end
    end
    return result;
  endfunction

  // partial products folded with y^4 = y + 1
  function automatic gf16_t gf16_mul(gf16_t a, gf16_t b);
    lanes_t p0, p1, p2, p3, p4, p5, p6;
    p0 = a[0] & b[0];
    p1 = (a[1] & b[0]) ^ (a[0] & b[1]);
    p2 = (a[2] & b[0]) ^ (a[1] & b[1]) ^ (a[0] & b[2]);
    p3 = (a[3] & b[0]) ^ (a[2] & b[1]) ^ (a[1] & b[2]) ^ (a[0] & b[3]);
    p4 = (a[3] & b[1]) ^ (a[2] & b[2]) ^ (a[1] & b[3]);
    p5 = (a[3] & b[2]) ^ (a[2] & b[3]);
    p6 = a[3] & b[3];
    return {p3 ^ p6, p2 ^ p5 ^ p6, p1 ^ p4 ^ p5, p0 ^ p4};
  endfunction

  // zero maps to zero
  function automatic gf16_t gf16_inv(gf16_t a);
    lanes_t a01, a02, a03, a12, a13, a123;
    a01  = a[0] & a[1];
    a02  = a[0] & a[2];
    a03  = a[0] & a[3];
    a12  = a[1] & a[2];
    a13  = a[1] & a[3];
    a123 = a12 & a[3];
    return {
      a[1] ^ a[2] ^ a[3] ^ a03 ^ a13 ^ (a[2] & a[3]) ^ a123,
      a[2] ^ a[3] ^ a01 ^ a02 ^ a03 ^ (a02 & a[3]),
      a[3] ^ a01 ^ a02 ^ a12 ^ a13 ^ (a01 & a[3]),
      a[0] ^ a[1] ^ a[2] ^ a[3] ^ a02 ^ a12 ^ (a01 & a[2]) ^ a123
    };
  endfunction

  gf256_t in_bits;
  gf256_t out_bits;
  gf16_t  high;
  gf16_t  low;
  gf16_t  sum;
  gf16_t  scaled_square;
  gf16_t  norm_inverse;
  gf256_t inverse;

  // bytes to bit slices and back
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar i = 0; i < BYTE_BITS; i++) begin : g_bit
      assign in_bits[i][lane] = in_bytes[BYTE_BITS*lane+i];
      assign out_bytes[BYTE_BITS*lane+i] = out_bits[i][lane];
    end
  end

  // into the tower field
  assign {high, low} = map_bits(TO_TOWER, in_bits);

  // (high x + low)^-1 = (high x + sum) / (0xc high^2 + low sum), sum = high + low
  assign sum = high ^ low;
  assign scaled_square = {
    high[3] ^ high[0],
    high[3] ^ high[2] ^ high[1] ^ high[0],
    high[3] ^ high[2],
    high[3] ^ high[2] ^ high[1]
  };
  assign norm_inverse = gf16_inv(scaled_square ^ gf16_mul(low, sum));
  assign inverse = {gf16_mul(high, norm_inverse), gf16_mul(sum, norm_inverse)};

  // back, with the affine map
  always_comb begin
    out_bits = map_bits(FROM_TOWER, inverse);
    for (int i = 0; i < BYTE_BITS; i++) begin
      out_bits[i] ^= {LANES{AFFINE_CONSTANT[i]}};
    end
  end

endmodule
