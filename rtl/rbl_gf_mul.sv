// =============================================================================
// rbl_gf_mul.sv : general GF(2^8) multiplier
// =============================================================================

module rbl_gf_mul
  import rbl_gf_pkg::*;
#(
  parameter gf_poly_t FIELD_POLY = 9'h11D
) (
  input  gf_t i_a,
  input  gf_t i_b,
  output gf_t o_product
);

  assign o_product = gf_mul(i_a, i_b, FIELD_POLY);

endmodule
