// =============================================================================
// rbl_cover.sv : decoding corner cover points of the top level
// =============================================================================

module rbl_cover
  import rbl_gf_pkg::*;
  import rbl_types_pkg::*;
#(
  parameter int NSYM = 16
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic       i_start,
  input eta_t       i_start_eta,
  input ns_t        i_start_n_s,
  input logic [1:0] i_frame_state,
  input logic       i_beat_taken,

  input logic            i_offer,
  input rel_t            i_offer_rel,
  input logic [NSYM-1:0] i_used,
  input rel_t            i_rel      [NSYM],

  input logic       i_case_valid,
  input logic [1:0] i_case,
  input gf_t        i_q1_value,
  input gf_t        i_q1_odd,
  input gf_t        i_q0_value,
  input gf_t        i_q0_odd,
  input gf_t        i_w_value,
  input gf_t        i_w_odd,

  input logic                  i_word_out,
  input logic [OUT_DATA_W-1:0] i_status,

  input logic       i_m_tvalid,
  input logic       i_m_tready,
  input logic [1:0] i_skid_count
);

  localparam logic [1:0] FRAME_FILL = 2'd2;
  localparam logic [1:0] FRAME_DROP = 2'd3;
  localparam logic [1:0] CASE_A = 2'b01;
  localparam logic [1:0] CASE_B = 2'b00;
  localparam logic [1:0] CASE_C = 2'b10;
  localparam logic [1:0] CASE_D = 2'b11;
  localparam int IN_FLIGHT_W = 4;

  // ---------------------------------------------------------------------------
  // Derived conditions
  // ---------------------------------------------------------------------------
  logic                   tie_held;
  logic                   tie_boundary;
  logic                   first_position;
  logic                   case_valid_r;
  logic [IN_FLIGHT_W-1:0] in_flight_r;
  vec_t                   status_vec;

  always_comb begin
    tie_held = 1'b0;
    for (int rank = 0; rank < NSYM; rank++) begin
      tie_held |= i_used[rank] && (i_rel[rank] == i_offer_rel);
    end
  end

  // An offer that ties the last rank of a full sorter stays out of R-bar.
  assign tie_boundary = i_used[NSYM-1] && (i_rel[NSYM-1] == i_offer_rel);

  // Recovery idles between words, so the first valid cycle is e = 0.
  assign first_position = i_case_valid && !case_valid_r;
  assign status_vec = i_status[STATUS_VEC_LSB+:VEC_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      case_valid_r <= 1'b0;
    end else begin
      case_valid_r <= i_case_valid;
    end
  end

  // The count starts at zero rather than from the random initial state, and
  // reset clears it one cycle late, so the first reset cycle still sees the
  // words that the reset drops.
  initial in_flight_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
    end else begin
      in_flight_r <= in_flight_r + IN_FLIGHT_W'(i_start) - IN_FLIGHT_W'(i_word_out);
    end
  end

  // ---------------------------------------------------------------------------
  // Ingest and sorter
  // ---------------------------------------------------------------------------
  c_eta_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_start_eta == '0);

  c_n_s_minimum :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start && i_start_n_s == ns_t'(NSYM + 1));

  c_len_err_short :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_state == FRAME_FILL);

  c_len_err_long :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_frame_state == FRAME_DROP && i_beat_taken);

  c_tie_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_offer && tie_held);

  c_tie_boundary :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_offer && tie_boundary);

  // ---------------------------------------------------------------------------
  // Recovery cases
  // ---------------------------------------------------------------------------
  // A zero q1 (no vector selected) lands in cases A and D with zero
  // numerators, so those points ask for nonzero factors.
  c_case_a :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_case_valid && i_case == CASE_A && i_q0_value != '0 && i_q1_odd != '0 && i_w_value != '0);

  c_case_b :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_case_valid && i_case == CASE_B);

  c_case_c :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_case_valid && i_case == CASE_C && i_q0_value != '0 && i_w_odd != '0);

  c_case_d :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_case_valid && i_case == CASE_D && i_q0_odd != '0 && i_q1_odd != '0 && i_w_odd != '0);

  c_root_at_one :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    first_position && i_q1_value == '0 && i_q1_odd != '0);

  // ---------------------------------------------------------------------------
  // Word verdicts
  // ---------------------------------------------------------------------------
  c_flipped_vector_selected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_word_out && i_status[STATUS_SUCCESS_BIT] && status_vec != '0);

  c_fallback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_word_out && i_status[STATUS_FALLBACK_BIT]);

  c_no_vector_selected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_word_out && !i_status[STATUS_SELECTED_BIT]);

  c_len_err_status :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_word_out && i_status[STATUS_LEN_ERR_BIT]);

  // ---------------------------------------------------------------------------
  // Flow control and reset
  // ---------------------------------------------------------------------------
  c_output_backpressure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_m_tvalid && !i_m_tready);

  c_skid_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_skid_count == 2'd2);

  c_reset_in_traffic :
  cover property (@(posedge i_clk) !i_rst_n && in_flight_r != '0);

endmodule

// -----------------------------------------------------------------------------
// Binding into the top
// -----------------------------------------------------------------------------
bind rbl_lcc_top rbl_cover #(
  .NSYM(NSYM)
) u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_start      (ingest_start),
    .i_start_eta  (ingest_start_eta),
    .i_start_n_s  (ingest_start_n_s),
    .i_frame_state(u_ingest.frame_state_r),
    .i_beat_taken (u_ingest.beat_taken),
    .i_offer      (u_ingest.u_sorter.i_offer),
    .i_offer_rel  (u_ingest.u_sorter.i_rel),
    .i_used       (u_ingest.u_sorter.used_r),
    .i_rel        (u_ingest.u_sorter.rel_r),
    .i_case_valid (u_recover.valid_1_r),
    .i_case       (u_recover.position_case),
    .i_q1_value   (u_recover.q1_value),
    .i_q1_odd     (u_recover.q1_odd_r),
    .i_q0_value   (u_recover.q0_value),
    .i_q0_odd     (u_recover.q0_odd_r),
    .i_w_value    (u_recover.w_value),
    .i_w_odd      (u_recover.w_odd_r),
    .i_word_out   (word_out),
    .i_status     (o_m_axis_tdata),
    .i_m_tvalid   (o_m_axis_tvalid),
    .i_m_tready   (i_m_axis_tready),
    .i_skid_count (u_outcheck.skid_count_r)
);
