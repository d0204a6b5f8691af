// =============================================================================
// rbl_gf_inv.sv : pipelined composite-field GF(2^8) inverter
// =============================================================================

module rbl_gf_inv
  import rbl_gf_pkg::*;
#(
  parameter gf_poly_t FIELD_POLY = 9'h11D
) (
  input  logic i_clk,
  input  gf_t  i_a,
  output gf_t  o_inv
);

  // ---------------------------------------------------------------------------
  // Elaboration constants
  // ---------------------------------------------------------------------------
  localparam int GF16_SIZE = 1 << GF16_W;

  typedef logic [GF16_SIZE-1:0][GF16_W-1:0] gf16_table_t;

  function automatic gf16_table_t gf16_inv_table();
    gf16_table_t table_value;
    for (int index = 0; index < GF16_SIZE; index++) begin
      table_value[index] = gf16_inv_const(gf16_t'(index));
    end
    return table_value;
  endfunction

  localparam gf16_t LAMBDA = gf_comp_lambda();
  localparam gf_matrix_t TO_COMP = gf_comp_matrix(FIELD_POLY);
  localparam gf_matrix_t FROM_COMP = gf_matrix_invert(TO_COMP);
  localparam gf16_table_t INV_TABLE = gf16_inv_table();

  if (GF_INV_STAGES != 4) begin : g_bad_stages
    $error("rbl_gf_inv has four register stages");
  end

  // ---------------------------------------------------------------------------
  // Stage 1: basis change and norm
  // ---------------------------------------------------------------------------
  gf_t   comp_in;
  gf16_t comp_high;
  gf16_t comp_low;
  gf16_t norm;

  gf16_t norm_r;
  gf16_t high_r;
  gf16_t low_sum_r;

  always_comb begin
    comp_in   = gf_matrix_apply(TO_COMP, i_a);
    comp_high = comp_in[GF16_W+:GF16_W];
    comp_low  = comp_in[0+:GF16_W];
    norm      = gf16_mul(comp_high, comp_high);
    norm      = gf16_mul(norm, LAMBDA) ^ gf16_mul(comp_low, comp_low ^ comp_high);
  end

  always_ff @(posedge i_clk) begin
    norm_r    <= norm;
    high_r    <= comp_high;
    low_sum_r <= comp_high ^ comp_low;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: GF(16) inverse
  // ---------------------------------------------------------------------------
  gf16_t norm_inv_r;
  gf16_t high_d_r;
  gf16_t low_sum_d_r;

  always_ff @(posedge i_clk) begin
    norm_inv_r  <= INV_TABLE[norm_r];
    high_d_r    <= high_r;
    low_sum_d_r <= low_sum_r;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: composite inverse
  // ---------------------------------------------------------------------------
  gf_t comp_inv_r;

  always_ff @(posedge i_clk) begin
    comp_inv_r <= {gf16_mul(norm_inv_r, high_d_r), gf16_mul(norm_inv_r, low_sum_d_r)};
  end

  // ---------------------------------------------------------------------------
  // Stage 4: basis change back
  // ---------------------------------------------------------------------------
  gf_t inv_r;

  always_ff @(posedge i_clk) begin
    inv_r <= gf_matrix_apply(FROM_COMP, comp_inv_r);
  end

  assign o_inv = inv_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  a_inverse : assert property (@(posedge i_clk)
    ##GF_INV_STAGES ($past(i_a, GF_INV_STAGES) == '0 ? o_inv == '0
                     : gf_mul($past(i_a, GF_INV_STAGES), o_inv, FIELD_POLY) == 8'h01));
`endif
  // verilog_format: on

endmodule
