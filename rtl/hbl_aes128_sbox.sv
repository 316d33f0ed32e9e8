module hbl_aes128_sbox #(
    localparam int unsigned BYTE_BITS = 8
) (
    input  logic [BYTE_BITS-1:0] in_byte,
    output logic [BYTE_BITS-1:0] out_byte
);

  localparam int unsigned HALF_BITS = BYTE_BITS / 2;
  localparam int unsigned PRODUCT_BITS = 2 * HALF_BITS - 1;

  typedef logic [HALF_BITS-1:0] gf16_t;
  typedef logic [BYTE_BITS-1:0] gf256_t;
  typedef gf256_t [BYTE_BITS-1:0] bit_matrix_t;

  // GF(2^8) as GF(2^4)[x] / (x^2 + x + LAMBDA), GF(2^4) with y^4 + y + 1
  localparam logic [HALF_BITS:0] GF16_POLY = 5'h13;
  localparam gf16_t LAMBDA = 4'hc;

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
  localparam gf256_t AFFINE_CONSTANT = 8'h63;

  function automatic gf256_t map_bits(bit_matrix_t rows, gf256_t value);
    gf256_t result;
    for (int i = 0; i < BYTE_BITS; i++) begin
      result[i] = ^(rows[i] & value);
    end
    return result;
  endfunction

  function automatic gf16_t gf16_mul(gf16_t a, gf16_t b);
    logic [PRODUCT_BITS-1:0] product;
    product = '0;
    for (int i = 0; i < HALF_BITS; i++) begin
      product ^= {PRODUCT_BITS{b[i]}} & (PRODUCT_BITS'(a) << i);
    end
    for (int i = PRODUCT_BITS - 1; i >= HALF_BITS; i--) begin
      product ^= {PRODUCT_BITS{product[i]}} & (PRODUCT_BITS'(GF16_POLY) << (i - HALF_BITS));
    end
    return product[HALF_BITS-1:0];
  endfunction

  // zero maps to zero
  function automatic gf16_t gf16_inv(gf16_t a);
    gf16_t inverse;
    case (a)
      4'h0: inverse = 4'h0;
      4'h1: inverse = 4'h1;
      4'h2: inverse = 4'h9;
      4'h3: inverse = 4'he;
      4'h4: inverse = 4'hd;
      4'h5: inverse = 4'hb;
      4'h6: inverse = 4'h7;
      4'h7: inverse = 4'h6;
      4'h8: inverse = 4'hf;
      4'h9: inverse = 4'h2;
      4'ha: inverse = 4'hc;
      4'hb: inverse = 4'h5;
      4'hc: inverse = 4'ha;
      4'hd: inverse = 4'h4;
      4'he: inverse = 4'h3;
      default: inverse = 4'h8;
    endcase
    return inverse;
  endfunction

  gf16_t  high;
  gf16_t  low;
  gf16_t  norm;
  gf16_t  norm_inverse;
  gf256_t inverse;

  // into the tower field
  assign {high, low} = map_bits(TO_TOWER, in_byte);

  // (high x + low)^-1 = (high x + high + low) / (LAMBDA high^2 + high low + low^2)
  assign norm = gf16_mul(gf16_mul(high, high), LAMBDA) ^ gf16_mul(high, low) ^ gf16_mul(low, low);
  assign norm_inverse = gf16_inv(norm);
  assign inverse = {gf16_mul(high, norm_inverse), gf16_mul(high ^ low, norm_inverse)};

  // back, with the affine map
  assign out_byte = map_bits(FROM_TOWER, inverse) ^ AFFINE_CONSTANT;

endmodule
