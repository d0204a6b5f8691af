// =============================================================================
// rbl_gf_pkg.sv : Galois-field arithmetic and elaboration-time tables
// =============================================================================

package rbl_gf_pkg;

  // Constants and types are aligned in columns by hand. The formatter does not
  // align package items, so it leaves the package as written.
  // verilog_format: off

  // ---------------------------------------------------------------------------
  // Types and constants
  // ---------------------------------------------------------------------------
  localparam int GF_W     = 8;
  localparam int GF_ORDER = 255;

  typedef logic [GF_W-1:0] gf_t;
  typedef logic [GF_W:0]   gf_poly_t;

  // register stages of rbl_gf_inv, input to output
  localparam int GF_INV_STAGES = 4;

  // ---------------------------------------------------------------------------
  // Fields of any width up to GF_W
  // ---------------------------------------------------------------------------
  // Elements of GF(2^width) sit in the low bits of gf_t and the polynomial in
  // the low width+1 bits of gf_poly_t. With constant width and polynomial and
  // one constant operand the product folds to a constant multiplier.
  function automatic gf_t gfw_mul_alpha(input gf_t a, input gf_poly_t poly, input int width);
    gf_t mask;
    mask = gf_t'((1 << width) - 1);
    return a[width-1] ? (((a << 1) ^ poly[GF_W-1:0]) & mask) : ((a << 1) & mask);
  endfunction

  function automatic gf_t gfw_mul(input gf_t a, input gf_t b, input gf_poly_t poly,
                                  input int width);
    gf_t acc;
    gf_t shifted;
    acc     = '0;
    shifted = a;
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if (b[bit_index]) acc = acc ^ shifted;
      shifted = gfw_mul_alpha(shifted, poly, width);
    end
    return acc;
  endfunction

  // alpha^exponent for any integer exponent, negative included
  function automatic gf_t gfw_alpha_pow(input int exponent, input gf_poly_t poly, input int width);
    int  order;
    int  reduced;
    gf_t value;
    order   = (1 << width) - 1;
    reduced = exponent % order;
    if (reduced < 0) reduced = reduced + order;
    value = gf_t'(1);
    for (int step = 0; step < reduced; step++) value = gfw_mul_alpha(value, poly, width);
    return value;
  endfunction

  function automatic gf_t gfw_pow(input gf_t a, input int exponent, input gf_poly_t poly,
                                  input int width);
    gf_t value;
    value = gf_t'(1);
    for (int step = 0; step < exponent; step++) value = gfw_mul(value, a, poly, width);
    return value;
  endfunction

  // discrete log of a nonzero element, -1 for zero
  function automatic int gfw_log_const(input gf_t a, input gf_poly_t poly, input int width);
    gf_t value;
    value = gf_t'(1);
    for (int exponent = 0; exponent < (1 << width) - 1; exponent++) begin
      if (value == a) return exponent;
      value = gfw_mul_alpha(value, poly, width);
    end
    return -1;
  endfunction

  // The residue x generates all units exactly when the polynomial is
  // primitive, so an order check is enough.
  function automatic bit gfw_is_primitive(input gf_poly_t poly, input int width);
    gf_t value;
    if (!poly[width] || !poly[0]) return 1'b0;
    value = gf_t'(1);
    for (int exponent = 1; exponent < (1 << width); exponent++) begin
      value = gfw_mul_alpha(value, poly, width);
      if (value == gf_t'(1)) return (exponent == (1 << width) - 1);
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // GF(2^8)
  // ---------------------------------------------------------------------------
  function automatic gf_t gf_mul(input gf_t a, input gf_t b, input gf_poly_t poly);
    return gfw_mul(a, b, poly, GF_W);
  endfunction

  function automatic gf_t gf_mul_alpha(input gf_t a, input gf_poly_t poly);
    return gfw_mul_alpha(a, poly, GF_W);
  endfunction

  // ---------------------------------------------------------------------------
  // Constant functions for elaboration
  // ---------------------------------------------------------------------------
  function automatic gf_t gf_alpha_pow(input int exponent, input gf_poly_t poly);
    return gfw_alpha_pow(exponent, poly, GF_W);
  endfunction

  function automatic gf_t gf_pow(input gf_t a, input int exponent, input gf_poly_t poly);
    return gfw_pow(a, exponent, poly, GF_W);
  endfunction

  // a^254, zero maps to zero
  function automatic gf_t gf_inv_const(input gf_t a, input gf_poly_t poly);
    return gf_pow(a, GF_ORDER - 1, poly);
  endfunction

  function automatic int gf_log_const(input gf_t a, input gf_poly_t poly);
    return gfw_log_const(a, poly, GF_W);
  endfunction

  function automatic bit gf_is_primitive(input gf_poly_t poly);
    return gfw_is_primitive(poly, GF_W);
  endfunction

  // ---------------------------------------------------------------------------
  // Composite field
  // ---------------------------------------------------------------------------
  // GF((2^4)^2) holds a1 y + a0 as {a1, a0}. GF(16) is reduced by x^4 + x + 1
  // and the extension by y^2 + y + lambda. A basis-change matrix is held as
  // its columns, so column b is the image of bit b.
  localparam int             GF16_W    = 4;
  localparam logic [GF16_W:0] GF16_POLY = 5'h13;

  typedef logic [GF16_W-1:0]         gf16_t;
  typedef logic [GF_W-1:0][GF_W-1:0] gf_matrix_t;

  function automatic gf16_t gf16_mul(input gf16_t a, input gf16_t b);
    gf16_t acc;
    gf16_t shifted;
    acc     = '0;
    shifted = a;
    for (int bit_index = 0; bit_index < GF16_W; bit_index++) begin
      if (b[bit_index]) acc = acc ^ shifted;
      shifted = shifted[GF16_W-1] ? ((shifted << 1) ^ GF16_POLY[GF16_W-1:0]) : (shifted << 1);
    end
    return acc;
  endfunction

  // a^14, zero maps to zero
  function automatic gf16_t gf16_inv_const(input gf16_t a);
    gf16_t value;
    value = 4'h1;
    for (int step = 0; step < 14; step++) value = gf16_mul(value, a);
    return value;
  endfunction

  // smallest lambda for which y^2 + y + lambda has no root in GF(16)
  function automatic gf16_t gf_comp_lambda();
    bit has_root;
    for (int lambda = 1; lambda < 16; lambda++) begin
      has_root = 1'b0;
      for (int y = 0; y < 16; y++) begin
        if ((gf16_mul(gf16_t'(y), gf16_t'(y)) ^ gf16_t'(y) ^ gf16_t'(lambda)) == '0) begin
          has_root = 1'b1;
        end
      end
      if (!has_root) return gf16_t'(lambda);
    end
    return '0;
  endfunction

  function automatic gf_t gf_comp_mul(input gf_t a, input gf_t b, input gf16_t lambda);
    gf16_t high_product;
    gf16_t high;
    gf16_t low;
    high_product = gf16_mul(a[7:4], b[7:4]);
    high         = high_product ^ gf16_mul(a[7:4], b[3:0]) ^ gf16_mul(a[3:0], b[7:4]);
    low          = gf16_mul(a[3:0], b[3:0]) ^ gf16_mul(high_product, lambda);
    return {high, low};
  endfunction

  // first element of the composite field that is a root of poly
  function automatic gf_t gf_comp_root(input gf_poly_t poly, input gf16_t lambda);
    gf_t acc;
    for (int candidate = 2; candidate < 256; candidate++) begin
      acc = '0;
      for (int degree = GF_W; degree >= 0; degree--) begin
        acc = gf_comp_mul(acc, gf_t'(candidate), lambda) ^ gf_t'(poly[degree]);
      end
      if (acc == '0) return gf_t'(candidate);
    end
    return '0;
  endfunction

  // Column b is root^b, the composite image of alpha^b.
  function automatic gf_matrix_t gf_comp_matrix(input gf_poly_t poly);
    gf16_t      lambda;
    gf_t        root;
    gf_t        power;
    gf_matrix_t matrix;
    lambda = gf_comp_lambda();
    root   = gf_comp_root(poly, lambda);
    power  = 8'h01;
    for (int column = 0; column < GF_W; column++) begin
      matrix[column] = power;
      power          = gf_comp_mul(power, root, lambda);
    end
    return matrix;
  endfunction

  // Gauss-Jordan elimination over GF(2) on the rows of [matrix | identity].
  // Rows are built as whole words because Verilator cannot evaluate a bit
  // assignment into an array element in a constant function.
  function automatic gf_matrix_t gf_matrix_invert(input gf_matrix_t matrix);
    gf_matrix_t left;
    gf_matrix_t right;
    gf_matrix_t inverse;
    gf_t        row_value;
    gf_t        swap;
    int         pivot;
    for (int row = 0; row < GF_W; row++) begin
      row_value = '0;
      for (int column = 0; column < GF_W; column++) begin
        if (matrix[column][row]) row_value = row_value | (gf_t'(1) << column);
      end
      left[row]  = row_value;
      right[row] = gf_t'(1) << row;
    end
    for (int column = 0; column < GF_W; column++) begin
      pivot = -1;
      for (int row = GF_W - 1; row >= column; row--) begin
        if (left[row][column]) pivot = row;
      end
      if (pivot < 0) return '0;
      swap          = left[pivot];
      left[pivot]   = left[column];
      left[column]  = swap;
      swap          = right[pivot];
      right[pivot]  = right[column];
      right[column] = swap;
      for (int row = 0; row < GF_W; row++) begin
        if (row != column && left[row][column]) begin
          left[row]  = left[row] ^ left[column];
          right[row] = right[row] ^ right[column];
        end
      end
    end
    for (int column = 0; column < GF_W; column++) begin
      row_value = '0;
      for (int row = 0; row < GF_W; row++) begin
        if (right[row][column]) row_value = row_value | (gf_t'(1) << row);
      end
      inverse[column] = row_value;
    end
    return inverse;
  endfunction

  // With a constant matrix this folds to an XOR network.
  function automatic gf_t gf_matrix_apply(input gf_matrix_t matrix, input gf_t value);
    gf_t result;
    result = '0;
    for (int column = 0; column < GF_W; column++) begin
      if (value[column]) result = result ^ matrix[column];
    end
    return result;
  endfunction

  // verilog_format: on

endpackage
