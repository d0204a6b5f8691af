// =============================================================================
// rbl_bch_select.sv : BCH test-vector selection and low code bits
// =============================================================================

module rbl_bch_select
  import rbl_bch_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input  logic i_start,
  output logic o_done,

  input gf6_t i_phi     [   NPAR],
  input logic i_hard_low[   NPAR],
  input e_t   i_cand_e  [ETA_MAX],

  input  logic       i_vec_valid,
  output logic       o_vec_ready,
  input  vec_t       i_vec_index,
  input  logic       i_vec_last,
  input  gf6_t       i_vec_q0    [Q_COEFS],
  input  gf6_t       i_vec_q1    [Q_COEFS],
  input  logic       i_vec_differ,
  input  cand_mask_t i_vec_sf,
  input  gf6_t       i_vec_p_low [   NPAR],

  output logic       o_selected,
  output vec_t       o_sel_vec,
  output gf6_t       o_sel_q0    [Q_COEFS],
  output gf6_t       o_sel_q1    [Q_COEFS],
  output cand_mask_t o_sel_sf,
  output logic       o_sel_c_low [   NPAR],
  output e_t         o_sel_cand_e[ETA_MAX]
);

  // cycles from taking the last vector to o_done
  localparam int TAIL = 3;

  // g_RS'(x) = x^2 + g_1
  function automatic gf6_t grs_der_at(input int e);
    return gf6_alpha_pow(2 * e) ^ GRS_COEF[1];
  endfunction

  // q(alpha^e) with constant multipliers
  function automatic gf6_t eval_low(input gf6_t q[Q_COEFS], input int e);
    gf6_t acc;
    acc = '0;
    for (int j = 0; j < Q_COEFS; j++) acc = acc ^ gf6_mul(q[j], gf6_alpha_pow(e * j));
    return acc;
  endfunction

  // q'(alpha^e), the odd coefficients at the even powers
  function automatic gf6_t der_low(input gf6_t q[Q_COEFS], input int e);
    gf6_t acc;
    acc = '0;
    for (int k = 0; 2 * k + 1 < Q_COEFS; k++) begin
      acc = acc ^ gf6_mul(q[2*k+1], gf6_alpha_pow(2 * e * k));
    end
    return acc;
  endfunction

  // ---------------------------------------------------------------------------
  // Codeblock inputs and vector intake
  // ---------------------------------------------------------------------------
  logic            active_r;
  logic [TAIL-1:0] tail_r;
  gf6_t            phi_r     [   NPAR];
  logic            hard_low_r[   NPAR];
  e_t              cand_e_r  [ETA_MAX];
  logic            take;
  logic            qualifies;

  assign o_vec_ready = active_r;
  assign take        = i_vec_valid && active_r;
  assign qualifies   = i_vec_differ && i_vec_q1[0] != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      tail_r   <= '0;
    end else begin
      if (i_start) active_r <= 1'b1;
      else if (take && i_vec_last) active_r <= 1'b0;
      tail_r <= {tail_r[TAIL-2:0], take && i_vec_last && !i_start};
    end
  end

  assign o_done = tail_r[TAIL-1];

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      phi_r      <= i_phi;
      hard_low_r <= i_hard_low;
      cand_e_r   <= i_cand_e;
    end
  end

  assign o_sel_cand_e = cand_e_r;

  // ---------------------------------------------------------------------------
  // First qualifying vector
  // ---------------------------------------------------------------------------
  logic       selected_r;
  vec_t       sel_vec_r;
  gf6_t       sel_q0_r   [Q_COEFS];
  gf6_t       sel_q1_r   [Q_COEFS];
  cand_mask_t sel_sf_r;
  gf6_t       sel_p_low_r[   NPAR];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) selected_r <= 1'b0;
    else if (i_start) selected_r <= 1'b0;
    else if (take && qualifies) selected_r <= 1'b1;
  end

  // vector 0 and zero polynomials until one qualifies
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      sel_vec_r   <= '0;
      sel_q0_r    <= '{default: '0};
      sel_q1_r    <= '{default: '0};
      sel_sf_r    <= '0;
      sel_p_low_r <= '{default: '0};
    end else if (take && qualifies && !selected_r) begin
      sel_vec_r   <= i_vec_index;
      sel_q0_r    <= i_vec_q0;
      sel_q1_r    <= i_vec_q1;
      sel_sf_r    <= i_vec_sf;
      sel_p_low_r <= i_vec_p_low;
    end
  end

  assign o_selected = selected_r;
  assign o_sel_vec  = sel_vec_r;
  assign o_sel_q0   = sel_q0_r;
  assign o_sel_q1   = sel_q1_r;
  assign o_sel_sf   = sel_sf_r;

  // ---------------------------------------------------------------------------
  // Low code bits c_0 .. c_2
  // ---------------------------------------------------------------------------
  // Where q1(alpha^e) is nonzero the vector bit stands. Elsewhere c_e is 1
  // exactly when q0'(alpha^e) + phi_e Y_e is nonzero, with
  // Y_e = g_RS'(alpha^e) q1'(alpha^e) P_e. The product q1' P_e is registered
  // between the two general multipliers.
  logic vec_bit   [NPAR];
  gf6_t q1_der_p  [NPAR];
  gf6_t test      [NPAR];

  logic q1_root_r [NPAR];
  gf6_t q1_der_p_r[NPAR];
  gf6_t q0_der_r  [NPAR];
  logic vec_bit_r [NPAR];
  logic c_low_r   [NPAR];

  always_comb begin
    vec_t gray;
    gray = sel_vec_r ^ (sel_vec_r >> 1);
    for (int e = 0; e < NPAR; e++) begin
      vec_bit[e] = hard_low_r[e];
      for (int b = 0; b < ETA_MAX; b++) begin
        if (gray[b] && cand_e_r[b] == e_t'(e)) vec_bit[e] = !hard_low_r[e];
      end
      q1_der_p[e] = gf6_mul(der_low(sel_q1_r, e), sel_p_low_r[e]);
      test[e]     = q0_der_r[e] ^ gf6_mul(phi_r[e], gf6_mul(q1_der_p_r[e], grs_der_at(e)));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NPAR; e++) begin
      q1_root_r[e]  <= eval_low(sel_q1_r, e) == '0;
      q1_der_p_r[e] <= q1_der_p[e];
      q0_der_r[e]   <= der_low(sel_q0_r, e);
      vec_bit_r[e]  <= vec_bit[e];
      c_low_r[e]    <= q1_root_r[e] ? test[e] != '0 : vec_bit_r[e];
    end
  end

  assign o_sel_c_low = c_low_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int OUT_BITS = 2 * Q_COEFS * BCH_GF_W + NPAR + 1 + VEC_W + ETA_MAX;

  vec_t                next_index_r;
  logic                done_seen_r;
  logic [OUT_BITS-1:0] out_bits;

  always_ff @(posedge i_clk) begin
    if (i_start) next_index_r <= '0;
    else if (take) next_index_r <= next_index_r + vec_t'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) done_seen_r <= 1'b0;
    else if (o_done) done_seen_r <= 1'b1;
  end

  always_comb begin
    out_bits = OUT_BITS'({o_selected, o_sel_vec, o_sel_sf});
    for (int e = 0; e < NPAR; e++) out_bits = {out_bits[OUT_BITS-2:0], o_sel_c_low[e]};
    for (int j = 0; j < Q_COEFS; j++) begin
      out_bits = {out_bits[OUT_BITS-2*BCH_GF_W-1:0], o_sel_q1[j], o_sel_q0[j]};
    end
  end

  default disable iff (!i_rst_n);
  default clocking @(posedge i_clk);
  endclocking

  a_start_idle :
  assert property (i_start |-> !active_r && tail_r == '0);

  a_valid_active :
  assert property (i_vec_valid |-> active_r);

  a_index_order :
  assert property (take |-> i_vec_index == next_index_r);

  a_done_pulse :
  assert property (o_done |=> !o_done);

  a_done_delay :
  assert property (take && i_vec_last |-> ##TAIL o_done);

  a_stable_after_done :
  assert property ((o_done || done_seen_r) && !i_start |=> $stable(out_bits));
`endif

endmodule
