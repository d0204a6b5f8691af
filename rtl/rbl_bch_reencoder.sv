// =============================================================================
// rbl_bch_reencoder.sv : telecommand re-encoded points and flip values
// =============================================================================

module rbl_bch_reencoder
  import rbl_bch_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input  logic i_start,
  output logic o_done,

  input cand_t i_cand    [ETA_MAX],
  input gf6_t  i_lfsr    [   NPAR],
  input logic  i_hard_low[   NPAR],

  output gf6_t o_phi      [   NPAR],
  output gf6_t o_beta     [   NPAR],
  output logic o_hard_low [   NPAR],
  output gf6_t o_cand_x   [ETA_MAX],
  output logic o_cand_in_s[ETA_MAX],
  output gf6_t o_cand_flip[ETA_MAX],
  output e_t   o_cand_e   [ETA_MAX]
);

  // ---------------------------------------------------------------------------
  // Position tables
  // ---------------------------------------------------------------------------
  localparam int TABLE_SIZE = 1 << E_W;
  localparam int STEP_W = $clog2(ETA_MAX);
  localparam int LATENCY = ETA_MAX + 1;

  typedef logic [TABLE_SIZE-1:0][BCH_GF_W-1:0] e_table_t;

  function automatic gf6_t g_rs_at(input gf6_t x);
    gf6_t value;
    value = gf6_t'(1);
    for (int degree = NPAR - 1; degree >= 0; degree--) value = gf6_mul(value, x) ^ GRS_COEF[degree];
    return value;
  endfunction

  // formal derivative, the odd-degree terms of the monic g_RS
  function automatic gf6_t g_rs_slope_at(input gf6_t x);
    gf6_t value;
    gf6_t power;
    gf6_t coef;
    value = '0;
    power = gf6_t'(1);
    for (int degree = 1; degree <= NPAR; degree++) begin
      coef = (degree == NPAR) ? gf6_t'(1) : GRS_COEF[degree];
      if (degree % 2 == 1) value = value ^ gf6_mul(coef, power);
      power = gf6_mul(power, x);
    end
    return value;
  endfunction

  function automatic e_table_t x_table();
    e_table_t entries;
    entries = '0;
    for (int e = 0; e < BCH_GF_ORDER; e++) entries[e] = gf6_alpha_pow(e);
    return entries;
  endfunction

  // R-bar positions step by g_RS'(alpha^e), S positions flip to g_RS(alpha^m)
  function automatic e_table_t flip_table();
    e_table_t entries;
    entries = '0;
    for (int e = 0; e < BCH_GF_ORDER; e++) begin
      entries[e] = (e < NPAR) ? g_rs_slope_at(gf6_alpha_pow(e)) : g_rs_at(gf6_alpha_pow(e));
    end
    return entries;
  endfunction

  localparam e_table_t X_TABLE = x_table();
  localparam e_table_t FLIP_TABLE = flip_table();

  if (LATENCY > REENC_BUDGET) begin : g_over_budget
    $error("re-encoder latency exceeds REENC_BUDGET");
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  logic              busy_r;
  logic [STEP_W-1:0] step_r;
  logic              done_r;
  logic              last_step;

  assign last_step = step_r == STEP_W'(ETA_MAX - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      step_r <= '0;
      done_r <= 1'b0;
    end else begin
      done_r <= busy_r && last_step;
      if (i_start) begin
        busy_r <= 1'b1;
        step_r <= '0;
      end else if (busy_r) begin
        busy_r <= !last_step;
        step_r <= step_r + 1'b1;
      end
    end
  end

  assign o_done = done_r;

  // ---------------------------------------------------------------------------
  // R-bar points
  // ---------------------------------------------------------------------------
  gf6_t phi_r     [NPAR];
  gf6_t beta_r    [NPAR];
  logic hard_low_r[NPAR];

  // rbar_e = r_e + phi_e, and beta_e = rbar_e g_RS'(alpha^e) by a constant
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      phi_r      <= i_lfsr;
      hard_low_r <= i_hard_low;
      for (int e = 0; e < NPAR; e++) begin
        beta_r[e] <= gf6_mul(i_lfsr[e] ^ gf6_t'(i_hard_low[e]), FLIP_TABLE[e]);
      end
    end
  end

  assign o_phi      = phi_r;
  assign o_beta     = beta_r;
  assign o_hard_low = hard_low_r;

  // ---------------------------------------------------------------------------
  // Candidates, one table lookup per cycle
  // ---------------------------------------------------------------------------
  e_t   cand_e_r   [ETA_MAX];
  logic cand_in_s_r[ETA_MAX];
  gf6_t cand_x_r   [ETA_MAX];
  gf6_t cand_flip_r[ETA_MAX];
  e_t   lookup_e;

  assign lookup_e = cand_e_r[step_r];

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      for (int rank = 0; rank < ETA_MAX; rank++) begin
        cand_e_r[rank]    <= i_cand[rank].e;
        cand_in_s_r[rank] <= i_cand[rank].e >= e_t'(NPAR);
      end
    end
    if (busy_r) begin
      cand_x_r[step_r]    <= X_TABLE[lookup_e];
      cand_flip_r[step_r] <= FLIP_TABLE[lookup_e];
    end
  end

  assign o_cand_e    = cand_e_r;
  assign o_cand_in_s = cand_in_s_r;
  assign o_cand_x    = cand_x_r;
  assign o_cand_flip = cand_flip_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int AGE_W = $clog2(REENC_BUDGET + 2);
  localparam int POINT_W = 2 * BCH_GF_W + 1;
  localparam int CAND_W = 2 * BCH_GF_W + 1 + E_W;
  localparam int RESULT_W = NPAR * POINT_W + ETA_MAX * CAND_W;

  logic [   AGE_W-1:0] check_age_r;
  logic                check_open_r;
  logic                check_hold_r;
  logic [RESULT_W-1:0] check_result;
  logic [RESULT_W-1:0] check_result_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_age_r  <= '0;
      check_open_r <= 1'b0;
      check_hold_r <= 1'b0;
    end else begin
      if (i_start) begin
        check_age_r  <= AGE_W'(1);
        check_open_r <= 1'b1;
      end else begin
        if (o_done) check_open_r <= 1'b0;
        if (check_age_r <= AGE_W'(REENC_BUDGET)) check_age_r <= check_age_r + 1'b1;
      end
      check_hold_r <= (o_done || check_hold_r) && !i_start;
    end
  end

  always_comb begin
    check_result = '0;
    for (int i = 0; i < NPAR; i++) begin
      check_result = (check_result << POINT_W) | RESULT_W'({o_phi[i], o_beta[i], o_hard_low[i]});
    end
    for (int rank = 0; rank < ETA_MAX; rank++) begin
      check_result = (check_result << CAND_W)
          | RESULT_W'({o_cand_x[rank], o_cand_in_s[rank], o_cand_flip[rank], o_cand_e[rank]});
    end
  end

  always_ff @(posedge i_clk) begin
    check_result_r <= check_result;
  end

  default disable iff (!i_rst_n);
  default clocking @(posedge i_clk);
  endclocking

  a_start_idle :
  assert property (i_start |-> !check_open_r);

  a_done_once :
  assert property (o_done |-> check_open_r);

  // The stage budget is REENC_BUDGET, but one lookup per candidate gives an
  // exact latency, which is checked instead.
  a_done_latency :
  assert property (o_done |-> check_age_r == AGE_W'(LATENCY));

  a_done_in_time :
  assert property (check_open_r |-> check_age_r <= AGE_W'(LATENCY));

  a_results_held :
  assert property (check_hold_r |-> check_result == check_result_r);

  a_done_pulse :
  assert property (o_done |=> !o_done);

  for (genvar rank = 0; rank < ETA_MAX; rank++) begin : g_cand_check
    a_cand_code_bit :
    assert property (i_start |-> i_cand[rank].e < e_t'(CODE_N));
  end
`endif

endmodule
