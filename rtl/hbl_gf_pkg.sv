package hbl_gf_pkg;

  // GF(2^8) with p(x) = x^8 + x^4 + x^3 + x^2 + 1, alpha = x

  typedef logic [7:0] gf_t;

  localparam logic [8:0] GF_POLY = 9'h11D;

  function automatic gf_t gf_xtime(gf_t a);
    return {a[6:0], 1'b0} ^ (a[7] ? GF_POLY[7:0] : 8'h00);
  endfunction

  function automatic gf_t gf_mul(gf_t a, gf_t b);
    gf_t product;
    gf_t shifted;
    product = '0;
    shifted = a;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) begin
        product ^= shifted;
      end
      shifted = gf_xtime(shifted);
    end
    return product;
  endfunction

  function automatic gf_t gf_alpha_pow(int unsigned exponent);
    gf_t value;
    value = 8'h01;
    for (int unsigned i = 0; i < exponent % 255; i++) begin
      value = gf_xtime(value);
    end
    return value;
  endfunction

  // square-and-multiply, a^254 = a^-1; only for constants at elaboration
  function automatic gf_t gf_pow(gf_t a, int unsigned exponent);
    gf_t result;
    gf_t base;
    int unsigned e;
    result = 8'h01;
    base = a;
    e = exponent;
    while (e != 0) begin
      if (e[0]) begin
        result = gf_mul(result, base);
      end
      base = gf_mul(base, base);
      e = e >> 1;
    end
    return result;
  endfunction

  function automatic gf_t gf_inv(gf_t a);
    return gf_pow(a, 254);
  endfunction

  // multiply by a constant as an 8x8 bit matrix: column j is c * x^j
  function automatic logic [7:0][7:0] gf_const_matrix(gf_t c);
    logic [7:0][7:0] columns;
    gf_t term;
    term = c;
    for (int j = 0; j < 8; j++) begin
      columns[j] = term;
      term = gf_xtime(term);
    end
    return columns;
  endfunction

  function automatic gf_t gf_mul_const(gf_t a, gf_t c);
    logic [7:0][7:0] columns;
    gf_t product;
    columns = gf_const_matrix(c);
    product = '0;
    for (int j = 0; j < 8; j++) begin
      if (a[j]) begin
        product ^= columns[j];
      end
    end
    return product;
  endfunction

endpackage
