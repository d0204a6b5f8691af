// =============================================================================
// rbl_gf_pkg.sv : GF(2^8) arithmetic and elaboration-time tables
// =============================================================================

package rbl_gf_pkg;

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
  // Multiplication
  // ---------------------------------------------------------------------------
  // Shift-and-add product reduced by the field polynomial. With a constant
  // polynomial and one constant operand this folds to a constant multiplier.
  function automatic gf_t gf_mul(input gf_t a, input gf_t b, input gf_poly_t poly);
    gf_t acc;
    gf_t shifted;
    acc     = '0;
    shifted = a;
    for (int bit_index = 0; bit_index < GF_W; bit_index++) begin
      if (b[bit_index]) acc = acc ^ shifted;
      shifted = shifted[GF_W-1] ? ((shifted << 1) ^ poly[GF_W-1:0]) : (shifted << 1);
    end
    return acc;
  endfunction

  function automatic gf_t gf_mul_alpha(input gf_t a, input gf_poly_t poly);
    return a[GF_W-1] ? ((a << 1) ^ poly[GF_W-1:0]) : gf_t'(a << 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Constant functions for elaboration
  // ---------------------------------------------------------------------------
  // alpha^exponent for any integer exponent, negative included
  function automatic gf_t gf_alpha_pow(input int exponent, input gf_poly_t poly);
    int  reduced;
    gf_t value;
    reduced = exponent % GF_ORDER;
    if (reduced < 0) reduced = reduced + GF_ORDER;
    value = 8'h01;
    for (int step = 0; step < reduced; step++) value = gf_mul_alpha(value, poly);
    return value;
  endfunction

  function automatic gf_t gf_pow(input gf_t a, input int exponent, input gf_poly_t poly);
    gf_t value;
    value = 8'h01;
    for (int step = 0; step < exponent; step++) value = gf_mul(value, a, poly);
    return value;
  endfunction

  // a^254, zero maps to zero
  function automatic gf_t gf_inv_const(input gf_t a, input gf_poly_t poly);
    return gf_pow(a, GF_ORDER - 1, poly);
  endfunction

  // discrete log of a nonzero element, -1 for zero
  function automatic int gf_log_const(input gf_t a, input gf_poly_t poly);
    gf_t value;
    value = 8'h01;
    for (int exponent = 0; exponent < GF_ORDER; exponent++) begin
      if (value == a) return exponent;
      value = gf_mul_alpha(value, poly);
    end
    return -1;
  endfunction

  // The residue x generates all 255 units exactly when the polynomial is
  // primitive, so an order check is enough.
  function automatic bit gf_is_primitive(input gf_poly_t poly);
    gf_t value;
    if (!poly[GF_W] || !poly[0]) return 1'b0;
    value = 8'h01;
    for (int exponent = 1; exponent <= GF_ORDER; exponent++) begin
      value = gf_mul_alpha(value, poly);
      if (value == 8'h01) return (exponent == GF_ORDER);
    end
    return 1'b0;
  endfunction

endpackage
