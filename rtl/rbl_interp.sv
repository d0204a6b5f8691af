// =============================================================================
// rbl_interp.sv : unified backward-forward interpolator
// =============================================================================

module rbl_interp
  import rbl_gf_pkg::*;
  import rbl_types_pkg::*;
#(
  parameter  int       NSYM       = 16,
  parameter  int       ETA_MAX    = 3,
  parameter  gf_poly_t FIELD_POLY = 9'h11D,
  localparam int       T          = NSYM / 2,
  localparam int       FLIP_N     = (ETA_MAX > 0) ? ETA_MAX : 1
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic i_start,
  input  eta_t i_eta,
  output logic o_done,

  input gf_t i_point_x   [  NSYM],
  input gf_t i_point_beta[  NSYM],
  input gf_t i_flip_beta [FLIP_N],
  input gf_t i_w         [NSYM+1],

  output logic o_vec_valid,
  input  logic i_vec_ready,
  output vec_t o_vec_index,
  output logic o_vec_last,
  output gf_t  o_vec_q0   [T+1],
  output gf_t  o_vec_q1   [T+1],

  output gf_t o_w[NSYM+1]
);

  localparam int PAIRS = NSYM / 2 + 1;
  localparam int COEFS = 2 * PAIRS;
  localparam int PAIR_W = $clog2(PAIRS + 2);
  localparam int ITER_MAX = NSYM + (1 << ETA_MAX) - 1;
  localparam int ITER_W = $clog2(ITER_MAX + 2);
  localparam int RANK_W = $clog2(NSYM);
  localparam int WEIGHT_W = $clog2(NSYM + 2) + 2;

  typedef logic [PAIR_W-1:0] pair_t;
  typedef logic [ITER_W-1:0] iter_t;
  typedef logic [RANK_W-1:0] rank_t;
  typedef logic signed [WEIGHT_W-1:0] weight_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PREP,
    ST_RUN,
    ST_HOLD,
    ST_DRAIN
  } state_t;

  if (ETA_MAX > VEC_W) begin : g_bad_eta_max
    $error("ETA_MAX exceeds the vector index width");
  end

  // Ties go to polynomial 0. An index with a zero evaluation is never chosen
  // while the other one is nonzero.
  function automatic logic pick_lower(input logic nonzero0, input logic nonzero1,
                                      input weight_t weight0, input weight_t weight1);
    return nonzero1 && (!nonzero0 || (weight1 < weight0));
  endfunction

  // number of trailing zeros, v nonzero
  function automatic rank_t trailing_zeros(input logic [VEC_W:0] v);
    for (int b = 0; b < VEC_W; b++) begin
      if (v[b]) return rank_t'(b);
    end
    return rank_t'(VEC_W);
  endfunction

  // ---------------------------------------------------------------------------
  // Control state
  // ---------------------------------------------------------------------------
  state_t  state_r;
  state_t  state_nxt;
  eta_t    eta_r;
  iter_t   iter_r;
  weight_t weight_r       [2];
  logic    decide_r;
  logic    choose_r;
  logic    done_r;

  logic    iter_end;
  logic    vec_free;
  logic    capture;
  logic    launch;
  iter_t   iter_last;
  logic    prep;

  // iteration under way
  logic    it_unified_r;
  logic    it_vec_end_r;
  logic    it_last_r;
  vec_t    it_vec_index_r;
  gf_t     it_beta_r;

  // A finished vector is copied out before the next iteration launches,
  // because that iteration starts rewriting the coefficients four cycles later.
  assign iter_last = iter_t'(NSYM - 2) + (iter_t'(1) << eta_r);
  assign vec_free  = !o_vec_valid || i_vec_ready;

  always_comb begin
    state_nxt = state_r;
    capture   = 1'b0;
    launch    = 1'b0;
    case (state_r)
      ST_IDLE: begin
        if (i_start) state_nxt = ST_PREP;
      end
      ST_PREP: begin
        launch    = 1'b1;
        state_nxt = ST_RUN;
      end
      ST_RUN: begin
        if (iter_end) begin
          if (it_vec_end_r && !vec_free) begin
            state_nxt = ST_HOLD;
          end else begin
            capture = it_vec_end_r;
            launch  = !it_last_r;
            if (it_last_r) state_nxt = ST_DRAIN;
          end
        end
      end
      ST_HOLD: begin
        if (vec_free) begin
          capture   = 1'b1;
          launch    = !it_last_r;
          state_nxt = it_last_r ? ST_DRAIN : ST_RUN;
        end
      end
      ST_DRAIN: begin
        if (o_vec_valid && i_vec_ready) state_nxt = ST_IDLE;
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= ST_IDLE;
      decide_r <= 1'b0;
      choose_r <= 1'b0;
      done_r   <= 1'b0;
    end else begin
      state_r  <= state_nxt;
      decide_r <= launch;
      choose_r <= decide_r;
      done_r   <= (state_r == ST_DRAIN) && o_vec_valid && i_vec_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      eta_r <= i_eta;
    end
  end

  assign o_done = done_r;
  assign prep   = (state_r == ST_PREP);

  // ---------------------------------------------------------------------------
  // Word inputs
  // ---------------------------------------------------------------------------
  gf_t point_x_r   [  NSYM];
  gf_t point_beta_r[  NSYM];
  gf_t flip_beta_r [FLIP_N];
  gf_t w_r         [NSYM+1];

  // The points and w are copied in ST_PREP, the cycle after i_start, which
  // keeps the boundary input i_start off their enables. The re-encoder can be
  // started again in that cycle at the earliest, so its results still hold.
  always_ff @(posedge i_clk) begin
    if (prep) begin
      point_x_r    <= i_point_x;
      point_beta_r <= i_point_beta;
      flip_beta_r  <= i_flip_beta;
      w_r          <= i_w;
    end
  end

  assign o_w = w_r;

  // ---------------------------------------------------------------------------
  // Point sequence
  // ---------------------------------------------------------------------------
  // Vector 0 adds ranks NSYM-1 .. 0. Iteration NSYM-1+v toggles candidate
  // ctz(v) and adds the point that g(v) selects.
  rank_t launch_rank;
  logic  launch_flipped;
  rank_t next_rank;
  gf_t   launch_beta;
  gf_t   launch_x;
  gf_t   next_x;

  always_comb begin
    logic [VEC_W:0] vector;
    logic [VEC_W:0] next_vector;

    vector      = (VEC_W + 1)'(iter_r - iter_t'(NSYM - 1));
    next_vector = vector + 1'b1;

    if (iter_r < iter_t'(NSYM)) begin
      launch_rank    = rank_t'(iter_t'(NSYM - 1) - iter_r);
      launch_flipped = 1'b0;
    end else begin
      launch_rank    = trailing_zeros(vector);
      launch_flipped = !vector[int'(launch_rank)+1];
    end

    if (iter_r < iter_t'(NSYM - 1)) begin
      next_rank = rank_t'(iter_t'(NSYM - 2) - iter_r);
    end else begin
      next_rank = trailing_zeros(next_vector);
    end

    launch_x    = point_x_r[launch_rank];
    next_x      = point_x_r[next_rank];
    launch_beta = point_beta_r[launch_rank];
    for (int b = 0; b < FLIP_N; b++) begin
      if (launch_flipped && launch_rank == rank_t'(b)) launch_beta = flip_beta_r[b];
    end

    // The first launch falls in the copy cycle and takes its point from the
    // ports.
    if (prep) begin
      launch_x    = i_point_x[NSYM-1];
      next_x      = i_point_x[NSYM-2];
      launch_beta = i_point_beta[NSYM-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iter_r       <= '0;
      it_unified_r <= 1'b0;
      it_vec_end_r <= 1'b0;
      it_last_r    <= 1'b0;
    end else if (i_start) begin
      iter_r <= '0;
    end else if (launch) begin
      iter_r       <= iter_r + iter_t'(1);
      it_unified_r <= (iter_r >= iter_t'(NSYM));
      it_vec_end_r <= (iter_r >= iter_t'(NSYM - 1));
      it_last_r    <= (iter_r == iter_last);
    end
  end

  always_ff @(posedge i_clk) begin
    if (launch) begin
      it_vec_index_r <= vec_t'(iter_r - iter_t'(NSYM - 1));
      it_beta_r      <= launch_beta;
    end
  end

  // ---------------------------------------------------------------------------
  // Iteration parameters
  // ---------------------------------------------------------------------------
  gf_t   iter_x_r;
  gf_t   iter_x_sq_r;
  gf_t   eval_x_r;
  gf_t   eval_x_sq_r;
  pair_t launch_pairs;

  always_comb begin
    weight_t top;
    top          = (weight_r[0] > weight_r[1]) ? weight_r[0] : weight_r[1];
    launch_pairs = pair_t'((top + weight_t'(3)) >>> 1);
  end

  always_ff @(posedge i_clk) begin
    if (launch) begin
      iter_x_r    <= launch_x;
      iter_x_sq_r <= gf_mul(launch_x, launch_x, FIELD_POLY);
      eval_x_r    <= next_x;
      eval_x_sq_r <= gf_mul(next_x, next_x, FIELD_POLY);
    end
  end

  // ---------------------------------------------------------------------------
  // Backward decision and evaluations at the new point
  // ---------------------------------------------------------------------------
  gf_t  val_q0            [2];
  gf_t  val_q1            [2];
  gf_t  der_q0            [2];
  gf_t  der_q1            [2];

  logic back_keep_r;
  gf_t  back_keep_eval_r;
  gf_t  back_other_eval_r;
  gf_t  point_eval_r      [2];
  gf_t  point_der_r       [2];
  logic back_keep;

  assign back_keep = pick_lower(val_q1[0] != 8'h00, val_q1[1] != 8'h00, weight_r[0], weight_r[1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      back_keep_r <= 1'b0;
    end else if (decide_r) begin
      back_keep_r <= it_unified_r ? back_keep : 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (decide_r) begin
      if (it_unified_r) begin
        back_keep_eval_r  <= val_q1[back_keep];
        back_other_eval_r <= val_q1[!back_keep];
      end else begin
        back_keep_eval_r  <= 8'h01;
        back_other_eval_r <= 8'h00;
      end
      for (int l = 0; l < 2; l++) begin
        point_eval_r[l] <= gf_mul(val_q1[l], it_beta_r, FIELD_POLY) ^ val_q0[l];
        point_der_r[l]  <= gf_mul(der_q1[l], it_beta_r, FIELD_POLY) ^ der_q0[l];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Forward decision and weights
  // ---------------------------------------------------------------------------
  // The divided polynomial's evaluation at the new point comes from the
  // derivatives before the division: B_b D^(o) + B_o D^(b).
  gf_t     fwd_eval           [2];
  weight_t fwd_weight         [2];
  logic    fwd_grow;

  logic    fwd_grow_r;
  logic    fwd_grow_divided_r;
  gf_t     fwd_grow_eval_r;
  gf_t     fwd_other_eval_r;

  always_comb begin
    gf_t divided_eval;
    divided_eval = gf_mul(back_keep_eval_r, point_der_r[!back_keep_r], FIELD_POLY) ^
      gf_mul(back_other_eval_r, point_der_r[back_keep_r], FIELD_POLY);
    for (int l = 0; l < 2; l++) begin
      if (it_unified_r && (l != int'(back_keep_r))) begin
        fwd_eval[l]   = divided_eval;
        fwd_weight[l] = weight_r[l] - weight_t'(1);
      end else begin
        fwd_eval[l]   = point_eval_r[l];
        fwd_weight[l] = weight_r[l];
      end
    end
    fwd_grow = pick_lower(fwd_eval[0] != 8'h00, fwd_eval[1] != 8'h00, fwd_weight[0], fwd_weight[1]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_grow_r         <= 1'b0;
      fwd_grow_divided_r <= 1'b0;
    end else if (choose_r) begin
      fwd_grow_r         <= fwd_grow;
      fwd_grow_divided_r <= (fwd_grow != back_keep_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (choose_r) begin
      fwd_grow_eval_r  <= fwd_eval[fwd_grow];
      fwd_other_eval_r <= fwd_eval[!fwd_grow];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      weight_r[0] <= weight_t'(0);
      weight_r[1] <= -weight_t'(1);
    end else if (i_start) begin
      weight_r[0] <= weight_t'(0);
      weight_r[1] <= -weight_t'(1);
    end else if (choose_r) begin
      for (int l = 0; l < 2; l++) begin
        weight_r[l] <= fwd_weight[l] + ((l == int'(fwd_grow)) ? weight_t'(1) : weight_t'(0));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Coefficient pipeline
  // ---------------------------------------------------------------------------
  gf_t  cap_q0   [COEFS];
  gf_t  cap_q1   [COEFS];
  logic cap_poly;

  assign cap_poly = weight_r[1] < weight_r[0];

  rbl_interp_stream #(
    .NSYM      (NSYM),
    .FIELD_POLY(FIELD_POLY)
  ) u_stream (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_init            (prep),
    .i_launch          (launch),
    .i_pairs           (launch_pairs),
    .o_end             (iter_end),
    .i_back_keep       (back_keep_r),
    .i_back_keep_eval  (back_keep_eval_r),
    .i_back_other_eval (back_other_eval_r),
    .i_divide          (it_unified_r),
    .i_point_x         (iter_x_r),
    .i_point_x_sq      (iter_x_sq_r),
    .i_fwd_grow        (fwd_grow_r),
    .i_fwd_grow_divided(fwd_grow_divided_r),
    .i_fwd_grow_eval   (fwd_grow_eval_r),
    .i_fwd_other_eval  (fwd_other_eval_r),
    .i_eval_x          (eval_x_r),
    .i_eval_x_sq       (eval_x_sq_r),
    .o_val_q0          (val_q0),
    .o_val_q1          (val_q1),
    .o_der_q0          (der_q0),
    .o_der_q1          (der_q1),
    .i_cap_poly        (cap_poly),
    .o_cap_q0          (cap_q0),
    .o_cap_q1          (cap_q1)
  );

  // ---------------------------------------------------------------------------
  // Vector hand-over
  // ---------------------------------------------------------------------------
  logic vec_valid_r;
  vec_t vec_index_r;
  logic vec_last_r;
  gf_t  vec_q0_r    [T+1];
  gf_t  vec_q1_r    [T+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vec_valid_r <= 1'b0;
      vec_last_r  <= 1'b0;
    end else if (capture) begin
      vec_valid_r <= 1'b1;
      vec_last_r  <= it_last_r;
    end else if (i_vec_ready) begin
      vec_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture) begin
      vec_index_r <= it_vec_index_r;
      for (int j = 0; j <= T; j++) begin
        vec_q0_r[j] <= cap_q0[j];
        vec_q1_r[j] <= cap_q1[j];
      end
    end
  end

  assign o_vec_valid = vec_valid_r;
  assign o_vec_index = vec_index_r;
  assign o_vec_last  = vec_last_r;
  assign o_vec_q0    = vec_q0_r;
  assign o_vec_q1    = vec_q1_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  logic [2*8*(T+1)-1:0] vec_flat;
  logic                 cap_excess_zero;

  always_comb begin
    for (int j = 0; j <= T; j++) begin
      vec_flat[16*j+:16] = {vec_q1_r[j], vec_q0_r[j]};
    end
    cap_excess_zero = 1'b1;
    for (int j = T; j < COEFS; j++) begin
      if (cap_q0[j] != 8'h00) cap_excess_zero = 1'b0;
      if (j > T && cap_q1[j] != 8'h00) cap_excess_zero = 1'b0;
    end
  end

  a_start_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);

  a_prep_first : assert property (@(posedge i_clk) disable iff (!i_rst_n) prep |-> launch && iter_r == '0);

  a_eta_range : assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> int'(i_eta) <= ETA_MAX);

  a_vec_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_vec_valid && !i_vec_ready |=> o_vec_valid && $stable(
    o_vec_index
  ) && $stable(
    o_vec_last
  ) && $stable(
    vec_flat
  ));

  a_weight_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != ST_IDLE |-> weight_r[0] >= -weight_t'(1) && weight_r[0] <= weight_t'(NSYM)
      && weight_r[1] >= -weight_t'(1) && weight_r[1] <= weight_t'(NSYM));

  a_weight_sum : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    capture |-> weight_r[0] + weight_r[1] == weight_t'(NSYM - 1));

  a_vec_degree : assert property (@(posedge i_clk) disable iff (!i_rst_n) capture |-> cap_excess_zero);

  a_back_nonzero : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide_r && it_unified_r |-> val_q1[0] != 8'h00 || val_q1[1] != 8'h00);

  a_fwd_nonzero : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    choose_r |-> fwd_eval[0] != 8'h00 || fwd_eval[1] != 8'h00);

  a_done_after_last : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> $past(
    o_vec_valid && i_vec_ready && o_vec_last
  ));
`endif
  // verilog_format: on

endmodule
