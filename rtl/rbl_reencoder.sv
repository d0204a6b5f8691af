// =============================================================================
// rbl_reencoder.sv : erasure re-encoder over the unreliable set
// =============================================================================

module rbl_reencoder
  import rbl_gf_pkg::*;
  import rbl_types_pkg::*;
#(
  parameter int       NSYM       = 16,
  parameter int       ETA_MAX    = 3,
  parameter int       FCR        = 0,
  parameter gf_poly_t FIELD_POLY = 9'h11D
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic i_start,
  output logic o_done,

  input gf_t         i_syndrome[NSYM],
  input rbar_entry_t i_rbar    [NSYM],

  output logic o_ram_we,
  output e_t   o_ram_addr,
  output gf_t  o_ram_wdata,

  output gf_t o_point_x   [                     NSYM],
  output gf_t o_point_beta[                     NSYM],
  output gf_t o_flip_beta [ETA_MAX > 0 ? ETA_MAX : 1],
  output gf_t o_w         [                   NSYM+1]
);

  // ---------------------------------------------------------------------------
  // Sizes and elaboration constants
  // ---------------------------------------------------------------------------
  localparam int LANES = 4;
  localparam int ROUNDS = (NSYM + LANES - 1) / LANES;
  localparam int LAST_LANES = NSYM - (ROUNDS - 1) * LANES;
  localparam int FLIP_COUNT = ETA_MAX > 0 ? ETA_MAX : 1;
  localparam int RANK_W = $clog2(ROUNDS * LANES + 1);
  localparam int UNLOAD_W = $clog2(LANES + 1);

  // start to o_done, in cycles
  localparam int LATENCY = 2 * NSYM + 1 + ROUNDS * NSYM + LAST_LANES + GF_INV_STAGES + 3;
  localparam int BUDGET = NSYM <= 16 ? 200 : 500;

  typedef logic [RANK_W-1:0] rank_t;
  typedef logic [UNLOAD_W-1:0] unload_count_t;
  typedef logic [GF_ORDER:0][GF_W-1:0] power_table_t;

  // entry e holds (alpha^step)^e
  function automatic power_table_t power_table(input int step);
    power_table_t table_value;
    gf_t          ratio;
    ratio          = gf_alpha_pow(step, FIELD_POLY);
    table_value[0] = 8'h01;
    for (int e = 1; e <= GF_ORDER; e++) begin
      table_value[e] = gf_mul(table_value[e-1], ratio, FIELD_POLY);
    end
    return table_value;
  endfunction

  localparam power_table_t X_TABLE = power_table(1);
  localparam power_table_t S_TABLE = power_table(FCR - 1);

  if (LATENCY > BUDGET) begin : g_over_budget
    $error("re-encoder latency exceeds the stage budget");
  end
  if (GF_INV_STAGES < 1) begin : g_bad_inv_stages
    $error("rbl_gf_inv must have at least one register stage");
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    S_IDLE,
    S_BUILD,
    S_EVAL,
    S_DRAIN
  } state_t;

  state_t        state_r;
  state_t        state_nxt;
  rank_t         build_count_r;
  rank_t         build_count_nxt;
  logic          build_phase_r;
  logic          build_phase_nxt;
  rank_t         step_r;
  rank_t         step_nxt;
  rank_t         round_base_r;
  rank_t         round_base_nxt;
  unload_count_t unload_count_r;
  unload_count_t unload_count_nxt;
  rank_t         unload_rank_r;
  rank_t         unload_rank_nxt;
  logic          post_valid_r;
  logic          delay_valid_r    [GF_INV_STAGES];
  logic          pending;

  logic          start_accept;
  logic          build_active;
  logic          lookup_active;
  logic          omega_active;
  logic          lambda_active;
  logic          eval_active;
  logic          round_end;
  logic          unload_active;

  assign start_accept  = i_start && (state_r == S_IDLE);
  assign build_active  = (state_r == S_BUILD);
  assign lookup_active = build_active && !build_phase_r && (build_count_r != rank_t'(NSYM));
  assign omega_active  = build_active && !build_phase_r && (build_count_r != '0);
  assign lambda_active = build_active && build_phase_r;
  assign eval_active   = (state_r == S_EVAL);
  assign round_end     = eval_active && (step_r == rank_t'(NSYM));
  assign unload_active = (unload_count_r != '0);

  always_comb begin
    pending = unload_active || post_valid_r || o_ram_we;
    for (int stage = 0; stage < GF_INV_STAGES; stage++) begin
      pending = pending || delay_valid_r[stage];
    end
  end

  always_comb begin
    state_nxt        = state_r;
    build_count_nxt  = build_count_r;
    build_phase_nxt  = build_phase_r;
    step_nxt         = step_r;
    round_base_nxt   = round_base_r;
    unload_count_nxt = unload_count_r;
    unload_rank_nxt  = unload_rank_r;

    unique case (state_r)
      S_IDLE: begin
        if (i_start) begin
          state_nxt       = S_BUILD;
          build_count_nxt = '0;
          build_phase_nxt = 1'b0;
        end
      end

      S_BUILD: begin
        build_phase_nxt = !build_phase_r;
        if (build_phase_r) build_count_nxt = build_count_r + 1'b1;
        if (build_count_r == rank_t'(NSYM)) begin
          state_nxt       = S_EVAL;
          build_phase_nxt = 1'b0;
          step_nxt        = rank_t'(1);
          round_base_nxt  = '0;
        end
      end

      S_EVAL: begin
        step_nxt = step_r + 1'b1;
        if (round_end) begin
          step_nxt       = rank_t'(1);
          round_base_nxt = round_base_r + rank_t'(LANES);
          if (round_base_r + rank_t'(LANES) >= rank_t'(NSYM)) state_nxt = S_DRAIN;
        end
      end

      S_DRAIN: begin
        if (!pending) state_nxt = S_IDLE;
      end

      default: state_nxt = S_IDLE;
    endcase

    // lane results leave one per cycle
    if (round_end) begin
      unload_rank_nxt = round_base_r;
      if (round_base_r + rank_t'(LANES) > rank_t'(NSYM)) begin
        unload_count_nxt = unload_count_t'(LAST_LANES);
      end else begin
        unload_count_nxt = unload_count_t'(LANES);
      end
    end else if (unload_active) begin
      unload_count_nxt = unload_count_r - 1'b1;
      unload_rank_nxt  = unload_rank_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= S_IDLE;
      build_count_r  <= '0;
      build_phase_r  <= 1'b0;
      step_r         <= '0;
      round_base_r   <= '0;
      unload_count_r <= '0;
      unload_rank_r  <= '0;
    end else begin
      state_r        <= state_nxt;
      build_count_r  <= build_count_nxt;
      build_phase_r  <= build_phase_nxt;
      step_r         <= step_nxt;
      round_base_r   <= round_base_nxt;
      unload_count_r <= unload_count_nxt;
      unload_rank_r  <= unload_rank_nxt;
    end
  end

  assign o_done = (state_r == S_DRAIN) && !pending;

  // ---------------------------------------------------------------------------
  // Job copy and point lookup
  // ---------------------------------------------------------------------------
  rbar_entry_t rbar_r     [NSYM];
  e_t          lookup_e;
  gf_t         lookup_x_r;
  gf_t         point_x_r  [NSYM];

  always_comb begin
    lookup_e = '0;
    for (int rank = 0; rank < NSYM; rank++) begin
      if (build_count_r == rank_t'(rank)) lookup_e = rbar_r[rank].e;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_accept) rbar_r <= i_rbar;

    if (lookup_active) begin
      lookup_x_r <= X_TABLE[lookup_e];
      for (int rank = 0; rank < NSYM; rank++) begin
        if (build_count_r == rank_t'(rank)) point_x_r[rank] <= X_TABLE[lookup_e];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lambda and Omega, two cycles per root
  // ---------------------------------------------------------------------------
  // Omega is kept as S(x) times the partial Lambda, so both finish together.
  // One multiplier bank serves both: Lambda takes the second cycle of a root
  // and Omega the first cycle of the next one.
  gf_t lambda_r    [NSYM+1];
  gf_t omega_r     [  NSYM];
  gf_t root_operand[  NSYM];
  gf_t root_product[  NSYM];

  always_comb begin
    for (int j = 0; j < NSYM; j++) begin
      root_operand[j] = build_phase_r ? lambda_r[j] : omega_r[j];
      root_product[j] = gf_mul(lookup_x_r, root_operand[j], FIELD_POLY);
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_accept) begin
      lambda_r[0] <= 8'h01;
      for (int j = 1; j <= NSYM; j++) lambda_r[j] <= '0;
      omega_r <= i_syndrome;
    end else begin
      if (lambda_active) begin
        for (int j = 1; j <= NSYM; j++) lambda_r[j] <= lambda_r[j] ^ root_product[j-1];
      end
      if (omega_active) begin
        for (int j = 1; j < NSYM; j++) omega_r[j] <= omega_r[j] ^ root_product[j-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Horner lanes
  // ---------------------------------------------------------------------------
  // beta_e is taken as Omega with its coefficients reversed, evaluated at
  // alpha^e, which equals alpha^(e(NSYM-1)) Omega(alpha^-e) without an inverse
  // point. Step t (1 .. NSYM) adds Omega_(t-1) to beta and, for odd t,
  // Lambda_t = w_(NSYM-t) to w_odd.
  gf_t beta_coef;
  gf_t odd_coef;
  gf_t lane_x       [LANES];
  gf_t lane_beta_r  [LANES];
  gf_t lane_odd_r   [LANES];
  gf_t lane_beta_nxt[LANES];
  gf_t lane_odd_nxt [LANES];

  always_comb begin
    beta_coef = '0;
    odd_coef  = '0;
    for (int j = 0; j < NSYM; j++) begin
      if (step_r == rank_t'(j + 1)) beta_coef = omega_r[j];
    end
    for (int j = 1; j <= NSYM; j += 2) begin
      if (step_r == rank_t'(j)) odd_coef = lambda_r[j];
    end

    for (int lane = 0; lane < LANES; lane++) begin
      lane_x[lane] = '0;
      for (int rank = lane; rank < NSYM; rank += LANES) begin
        if (round_base_r == rank_t'(rank - lane)) lane_x[lane] = point_x_r[rank];
      end

      if (step_r == rank_t'(1)) begin
        lane_beta_nxt[lane] = beta_coef;
        lane_odd_nxt[lane]  = odd_coef;
      end else begin
        lane_beta_nxt[lane] = gf_mul(lane_beta_r[lane], lane_x[lane], FIELD_POLY) ^ beta_coef;
        lane_odd_nxt[lane]  = gf_mul(lane_odd_r[lane], lane_x[lane], FIELD_POLY) ^ odd_coef;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (eval_active) begin
      lane_beta_r <= lane_beta_nxt;
      lane_odd_r  <= lane_odd_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Unload queue
  // ---------------------------------------------------------------------------
  gf_t unload_beta_r[LANES];
  gf_t unload_odd_r [LANES];

  always_ff @(posedge i_clk) begin
    if (round_end) begin
      unload_beta_r <= lane_beta_nxt;
      unload_odd_r  <= lane_odd_nxt;
    end else if (unload_active) begin
      for (int lane = 0; lane < LANES - 1; lane++) begin
        unload_beta_r[lane] <= unload_beta_r[lane+1];
        unload_odd_r[lane]  <= unload_odd_r[lane+1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Denominator and hard point
  // ---------------------------------------------------------------------------
  e_t  unload_e;
  gf_t unload_column;
  gf_t post_beta_r;
  gf_t post_denom_r;
  e_t  post_e_r;
  gf_t point_beta_r  [NSYM];

  always_comb begin
    unload_e = '0;
    for (int rank = 0; rank < NSYM; rank++) begin
      if (unload_rank_r == rank_t'(rank)) unload_e = rbar_r[rank].e;
    end
    unload_column = S_TABLE[unload_e];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      post_valid_r <= 1'b0;
    end else begin
      post_valid_r <= unload_active;
    end
  end

  always_ff @(posedge i_clk) begin
    if (unload_active) begin
      post_beta_r  <= unload_beta_r[0];
      post_denom_r <= gf_mul(unload_column, unload_odd_r[0], FIELD_POLY);
      post_e_r     <= unload_e;
      for (int rank = 0; rank < NSYM; rank++) begin
        if (unload_rank_r == rank_t'(rank)) point_beta_r[rank] <= unload_beta_r[0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flipped points
  // ---------------------------------------------------------------------------
  gf_t flip_beta_r[FLIP_COUNT];

  if (ETA_MAX > 0) begin : g_flip
    rank_t flip_rank_r;
    lrb_t  flip_lrb_r;
    gf_t   flip_delta;

    always_ff @(posedge i_clk) begin
      if (unload_active) begin
        flip_rank_r <= unload_rank_r;
        flip_lrb_r  <= '0;
        for (int rank = 0; rank < ETA_MAX; rank++) begin
          if (unload_rank_r == rank_t'(rank)) flip_lrb_r <= rbar_r[rank].lrb;
        end
      end
    end

    assign flip_delta = gf_t'(1) << flip_lrb_r;

    always_ff @(posedge i_clk) begin
      for (int rank = 0; rank < ETA_MAX; rank++) begin
        if (post_valid_r && flip_rank_r == rank_t'(rank)) begin
          flip_beta_r[rank] <= post_beta_r ^ gf_mul(flip_delta, post_denom_r, FIELD_POLY);
        end
      end
    end
  end else begin : g_no_flip
    assign flip_beta_r[0] = '0;
  end

  // ---------------------------------------------------------------------------
  // Erasure values
  // ---------------------------------------------------------------------------
  gf_t  denom_inv;
  gf_t  delay_beta_r[GF_INV_STAGES];
  e_t   delay_e_r   [GF_INV_STAGES];
  logic ram_we_r;
  e_t   ram_addr_r;
  gf_t  ram_wdata_r;

  rbl_gf_inv #(
    .FIELD_POLY(FIELD_POLY)
  ) u_denom_inv (
    .i_clk(i_clk),
    .i_a  (post_denom_r),
    .o_inv(denom_inv)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < GF_INV_STAGES; stage++) delay_valid_r[stage] <= 1'b0;
      ram_we_r <= 1'b0;
    end else begin
      delay_valid_r[0] <= post_valid_r;
      for (int stage = 1; stage < GF_INV_STAGES; stage++) begin
        delay_valid_r[stage] <= delay_valid_r[stage-1];
      end
      ram_we_r <= delay_valid_r[GF_INV_STAGES-1];
    end
  end

  always_ff @(posedge i_clk) begin
    delay_beta_r[0] <= post_beta_r;
    delay_e_r[0]    <= post_e_r;
    for (int stage = 1; stage < GF_INV_STAGES; stage++) begin
      delay_beta_r[stage] <= delay_beta_r[stage-1];
      delay_e_r[stage]    <= delay_e_r[stage-1];
    end

    ram_addr_r  <= delay_e_r[GF_INV_STAGES-1];
    ram_wdata_r <= gf_mul(delay_beta_r[GF_INV_STAGES-1], denom_inv, FIELD_POLY);
  end

  assign o_ram_we     = ram_we_r;
  assign o_ram_addr   = ram_addr_r;
  assign o_ram_wdata  = ram_wdata_r;

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  assign o_point_x    = point_x_r;
  assign o_point_beta = point_beta_r;
  assign o_flip_beta  = flip_beta_r;

  for (genvar j = 0; j <= NSYM; j++) begin : g_w
    assign o_w[j] = lambda_r[NSYM-j];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic                job_open_r;
  int unsigned         job_cycles_r;
  int unsigned         write_count_r;
  logic        [255:0] written_r;
  logic        [255:0] rbar_member;

  always_comb begin
    rbar_member = '0;
    for (int rank = 0; rank < NSYM; rank++) rbar_member[rbar_r[rank].e] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_open_r    <= 1'b0;
      job_cycles_r  <= 0;
      write_count_r <= 0;
      written_r     <= '0;
    end else if (i_start) begin
      job_open_r    <= 1'b1;
      job_cycles_r  <= 1;
      write_count_r <= 0;
      written_r     <= '0;
    end else begin
      if (o_done) job_open_r <= 1'b0;
      if (job_open_r) job_cycles_r <= job_cycles_r + 1;
      if (o_ram_we) begin
        write_count_r         <= write_count_r + 1;
        written_r[o_ram_addr] <= 1'b1;
      end
    end
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> state_r == S_IDLE && !job_open_r);

  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> job_open_r);

  a_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_open_r |-> job_cycles_r <= BUDGET);

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> job_cycles_r == LATENCY);

  a_write_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ram_we |-> job_open_r && write_count_r < NSYM);

  a_write_rbar :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ram_we |-> rbar_member[o_ram_addr] && !written_r[o_ram_addr]);

  a_writes_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> write_count_r == NSYM);

  a_build_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    build_active && build_count_r == rank_t'(NSYM) |-> !build_phase_r);

  a_unload_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) round_end |-> !unload_active);
`endif

endmodule
