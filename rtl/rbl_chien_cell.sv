// =============================================================================
// rbl_chien_cell.sv : constant-multiplier Chien search term
// =============================================================================

module rbl_chien_cell
  import rbl_gf_pkg::*;
#(
  parameter int       WIDTH      = GF_W,
  parameter gf_poly_t FIELD_POLY = 9'h11D,
  parameter gf_t      MULT       = 8'h02
) (
  input  logic             i_clk,
  input  logic             i_load,
  input  logic [WIDTH-1:0] i_coef,
  input  logic             i_advance,
  output logic [WIDTH-1:0] o_term
);

  typedef logic [WIDTH-1:0] term_t;

  term_t term_r;
  term_t term_nxt;

  always_comb begin
    term_nxt = term_r;
    if (i_load) begin
      term_nxt = i_coef;
    end else if (i_advance) begin
      term_nxt = term_t'(gfw_mul(gf_t'(term_r), MULT, FIELD_POLY, WIDTH));
    end
  end

  // datapath register, loaded before use
  always_ff @(posedge i_clk) begin
    term_r <= term_nxt;
  end

  assign o_term = term_r;

endmodule
