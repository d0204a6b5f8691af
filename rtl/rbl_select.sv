// =============================================================================
// rbl_select.sv : root-counting selection of the first qualifying vector
// =============================================================================

module rbl_select
  import rbl_gf_pkg::*;
  import rbl_types_pkg::*;
#(
  parameter int       NSYM       = 16,
  parameter gf_poly_t FIELD_POLY = 9'h11D,
  parameter int       LANES      = (CODE_N + NSYM / 2 + 6) / (NSYM / 2 + 7)
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic i_start,
  input  ns_t  i_n_s,
  output logic o_done,

  input  logic i_vec_valid,
  output logic o_vec_ready,
  input  vec_t i_vec_index,
  input  logic i_vec_last,
  input  gf_t  i_vec_q0   [NSYM/2+1],
  input  gf_t  i_vec_q1   [NSYM/2+1],

  output logic o_selected,
  output vec_t o_sel_index,
  output gf_t  o_sel_q0   [NSYM/2+1],
  output gf_t  o_sel_q1   [NSYM/2+1]
);

  localparam int T = NSYM / 2;
  localparam int POS_W = E_W + 1;
  localparam int LANE_W = $clog2(LANES + 1);
  localparam int DEG_W = $clog2(T + 1);
  localparam int MIN_STEPS = 3;

  typedef logic [POS_W-1:0] pos_t;

  // A vector must be counted within the shortest interpolator iteration.
  if ((CODE_N + LANES - 1) / LANES > T + 7) begin : g_bad_lanes
    $error("LANES too small to count a vector within NSYM/2 + 7 cycles");
  end

  // ---------------------------------------------------------------------------
  // Word control
  // ---------------------------------------------------------------------------
  logic word_active_r;
  ns_t  n_s_r;
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      n_s_r <= i_n_s;
    end
  end

  // ---------------------------------------------------------------------------
  // Vector queue
  // ---------------------------------------------------------------------------
  logic queue_full_r;
  vec_t queue_index_r;
  logic queue_last_r;
  gf_t  queue_q0_r    [T+1];
  gf_t  queue_q1_r    [T+1];

  logic accept;
  logic load;

  assign o_vec_ready = word_active_r && !queue_full_r;
  assign accept      = i_vec_valid && o_vec_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_full_r <= 1'b0;
    end else if (accept) begin
      queue_full_r <= 1'b1;
    end else if (load) begin
      queue_full_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_last_r <= 1'b0;
    end else if (accept) begin
      queue_last_r <= i_vec_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      queue_index_r <= i_vec_index;
      queue_q0_r    <= i_vec_q0;
      queue_q1_r    <= i_vec_q1;
    end
  end

  // degree of the queued q1
  logic [DEG_W-1:0] queue_degree;

  always_comb begin
    queue_degree = '0;
    for (int j = 0; j <= T; j++) begin
      if (queue_q1_r[j] != '0) begin
        queue_degree = DEG_W'(j);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counting engine
  // ---------------------------------------------------------------------------
  // Lane l of a step evaluates q1 at alpha^(base + l). Every vector takes at
  // least MIN_STEPS steps, so its result is judged before the next vector can
  // overwrite the candidate registers.
  logic             engine_busy_r;
  pos_t             base_r;
  logic             step_last;
  vec_t             engine_index_r;
  logic             engine_last_r;
  logic [DEG_W-1:0] engine_degree_r;
  gf_t              engine_q0_r     [T+1];
  gf_t              engine_q1_r     [T+1];

  assign step_last = engine_busy_r && (base_r + pos_t'(LANES) >= pos_t'(n_s_r))
                     && (base_r >= pos_t'((MIN_STEPS - 1) * LANES));
  assign load = queue_full_r && (!engine_busy_r || step_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      engine_busy_r <= 1'b0;
    end else if (load) begin
      engine_busy_r <= 1'b1;
    end else if (step_last) begin
      engine_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r        <= '0;
      engine_last_r <= 1'b0;
    end else if (load) begin
      base_r        <= '0;
      engine_last_r <= queue_last_r;
    end else if (engine_busy_r) begin
      base_r <= base_r + pos_t'(LANES);
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      engine_index_r  <= queue_index_r;
      engine_degree_r <= queue_degree;
      engine_q0_r     <= queue_q0_r;
      engine_q1_r     <= queue_q1_r;
    end
  end

  // coefficient terms at lane 0
  gf_t term[T+1];

  for (genvar j = 0; j <= T; j++) begin : g_term
    rbl_chien_cell #(
      .FIELD_POLY(FIELD_POLY),
      .MULT      (gf_alpha_pow(j * LANES, FIELD_POLY))
    ) u_cell (
      .i_clk    (i_clk),
      .i_load   (load),
      .i_coef   (queue_q1_r[j]),
      .i_advance(engine_busy_r),
      .o_term   (term[j])
    );
  end

  // lane sums
  gf_t              lane_value[LANES];
  logic [LANES-1:0] lane_root;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    gf_t lane_term[T+1];

    for (genvar j = 0; j <= T; j++) begin : g_coef
      localparam gf_t LANE_MULT = gf_alpha_pow(j * l, FIELD_POLY);
      assign lane_term[j] = gf_mul(term[j], LANE_MULT, FIELD_POLY);
    end

    always_comb begin
      lane_value[l] = '0;
      for (int j = 0; j <= T; j++) begin
        lane_value[l] = lane_value[l] ^ lane_term[j];
      end
    end

    assign lane_root[l] = (lane_value[l] == '0) && (base_r + pos_t'(l) < pos_t'(n_s_r));
  end

  // ---------------------------------------------------------------------------
  // Root count
  // ---------------------------------------------------------------------------
  logic [ LANES-1:0] flag_r;
  logic              flag_valid_r;
  logic              flag_first_r;
  logic              flag_last_r;
  logic [LANE_W-1:0] flag_count;
  ns_t               count_r;
  logic              count_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flag_valid_r <= 1'b0;
      flag_first_r <= 1'b0;
      flag_last_r  <= 1'b0;
      count_done_r <= 1'b0;
    end else begin
      flag_valid_r <= engine_busy_r;
      flag_first_r <= (base_r == '0);
      flag_last_r  <= step_last;
      count_done_r <= flag_valid_r && flag_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    flag_r <= lane_root;
  end

  always_comb begin
    flag_count = '0;
    for (int l = 0; l < LANES; l++) begin
      flag_count = flag_count + LANE_W'(flag_r[l]);
    end
  end

  // Reset so that the first-step clear never meets an unknown start value in
  // gate-level simulation.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (flag_valid_r) begin
      count_r <= (flag_first_r ? '0 : count_r) + ns_t'(flag_count);
    end
  end

  // ---------------------------------------------------------------------------
  // Candidate and selection
  // ---------------------------------------------------------------------------
  // The candidate registers double as the result. They stop loading once a
  // vector is selected and hold it until the next start.
  logic             selected_r;
  vec_t             cand_index_r;
  logic             cand_last_r;
  logic [DEG_W-1:0] cand_degree_r;
  gf_t              cand_q0_r     [T+1];
  gf_t              cand_q1_r     [T+1];
  logic             qualify;

  always_ff @(posedge i_clk) begin
    if (step_last && !selected_r) begin
      cand_index_r  <= engine_index_r;
      cand_degree_r <= engine_degree_r;
      cand_q0_r     <= engine_q0_r;
      cand_q1_r     <= engine_q1_r;
    end
  end

  // The last flag always follows the vector, selected or not.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_last_r <= 1'b0;
    end else if (step_last) begin
      cand_last_r <= engine_last_r;
    end
  end

  // A zero q1 counts N_s roots against degree 0, so it never qualifies and
  // needs no test of its own.
  assign qualify = (count_r == ns_t'(cand_degree_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      selected_r    <= 1'b0;
      word_active_r <= 1'b0;
      done_r        <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (i_start) begin
        selected_r    <= 1'b0;
        word_active_r <= 1'b1;
      end else if (count_done_r) begin
        if (qualify) begin
          selected_r <= 1'b1;
        end
        if (cand_last_r) begin
          word_active_r <= 1'b0;
          done_r        <= 1'b1;
        end
      end
    end
  end

  assign o_done      = done_r;
  assign o_selected  = selected_r;
  assign o_sel_index = selected_r ? cand_index_r : '0;

  // Zero polynomials go to recovery when no vector qualified.
  always_comb begin
    for (int j = 0; j <= T; j++) begin
      o_sel_q0[j] = selected_r ? cand_q0_r[j] : '0;
      o_sel_q1[j] = selected_r ? cand_q1_r[j] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  logic last_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      last_taken_r <= 1'b0;
    end else if (accept && i_vec_last) begin
      last_taken_r <= 1'b1;
    end
  end

  // vectors of the word taken, loaded into the counter and judged
  logic [VEC_W:0] accepted_r;
  logic [VEC_W:0] loaded_r;
  logic [VEC_W:0] judged_r;
  vec_t           accepted_index_r[2**VEC_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      accepted_r <= '0;
      loaded_r   <= '0;
      judged_r   <= '0;
    end else begin
      if (accept) accepted_r <= accepted_r + 1'b1;
      if (load) loaded_r <= loaded_r + 1'b1;
      if (step_last) judged_r <= judged_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) accepted_index_r[accepted_r[VEC_W-1:0]] <= i_vec_index;
  end

  a_start_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> !word_active_r && !queue_full_r && !engine_busy_r);

  a_done_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_r |-> $past(word_active_r) && !word_active_r);

  a_no_vector_after_last : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_vec_valid && o_vec_ready |-> !last_taken_r);

  a_queue_depth : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    loaded_r <= accepted_r && accepted_r <= loaded_r + 1'b1);

  a_engine_depth : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    judged_r <= loaded_r && loaded_r <= judged_r + 1'b1);

  a_judged_in_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step_last |-> engine_index_r == accepted_index_r[judged_r[VEC_W-1:0]]);

  a_all_judged : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_r |-> judged_r == accepted_r && accepted_r != '0);

  a_vec_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_vec_valid && !o_vec_ready && word_active_r && !i_start |=> i_vec_valid
      && $stable(i_vec_index) && $stable(i_vec_last));

  a_result_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !word_active_r && !i_start |=> $stable(o_selected) && $stable(o_sel_index));

  // $stable does not take unpacked arrays in Verilator, so the coefficients
  // are packed first.
  logic [T:0][GF_W-1:0] vec_q0_packed;
  logic [T:0][GF_W-1:0] vec_q1_packed;
  logic [T:0][GF_W-1:0] sel_q0_packed;
  logic [T:0][GF_W-1:0] sel_q1_packed;

  always_comb begin
    for (int j = 0; j <= T; j++) begin
      vec_q0_packed[j] = i_vec_q0[j];
      vec_q1_packed[j] = i_vec_q1[j];
      sel_q0_packed[j] = o_sel_q0[j];
      sel_q1_packed[j] = o_sel_q1[j];
    end
  end

  a_vec_coef_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_vec_valid && !o_vec_ready && word_active_r && !i_start |=> $stable(vec_q0_packed)
      && $stable(vec_q1_packed));

  a_result_coef_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !word_active_r && !i_start |=> $stable(sel_q0_packed) && $stable(sel_q1_packed));

  a_candidate_judged : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step_last |-> !flag_last_r && !count_done_r);
`endif
  // verilog_format: on

endmodule
