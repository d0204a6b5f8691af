// =============================================================================
// rbl_interp_stream.sv : interpolator coefficient registers and update pipeline
// =============================================================================

module rbl_interp_stream
  import rbl_gf_pkg::*;
#(
  parameter  int       NSYM       = 16,
  parameter  gf_poly_t FIELD_POLY = 9'h11D,
  localparam int       PAIRS      = NSYM / 2 + 1,
  localparam int       COEFS      = 2 * PAIRS,
  localparam int       PAIR_W     = $clog2(PAIRS + 2)
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic              i_init,
  input  logic              i_launch,
  input  logic [PAIR_W-1:0] i_pairs,
  output logic              o_end,

  input logic i_back_keep,
  input gf_t  i_back_keep_eval,
  input gf_t  i_back_other_eval,
  input logic i_divide,
  input gf_t  i_point_x,
  input gf_t  i_point_x_sq,
  input logic i_fwd_grow,
  input logic i_fwd_grow_divided,
  input gf_t  i_fwd_grow_eval,
  input gf_t  i_fwd_other_eval,
  input gf_t  i_eval_x,
  input gf_t  i_eval_x_sq,

  output gf_t o_val_q0[2],
  output gf_t o_val_q1[2],
  output gf_t o_der_q0[2],
  output gf_t o_der_q1[2],

  input  logic i_cap_poly,
  output gf_t  o_cap_q0  [COEFS],
  output gf_t  o_cap_q1  [COEFS]
);

  // Array indices: polynomial l, part (0 = q0, 1 = q1), element (0 = even, 1 = odd)
  localparam int PART_Q0 = 0;
  localparam int PART_Q1 = 1;
  localparam int EVEN = 0;
  localparam int ODD = 1;

  typedef logic [PAIR_W-1:0] pair_t;

  // ---------------------------------------------------------------------------
  // Coefficient registers
  // ---------------------------------------------------------------------------
  gf_t   coef_r     [2][2][COEFS];
  logic  write_en;
  pair_t write_pair;
  gf_t   write_coef [2][2][    2];

  // datapath registers, set by i_init before every word
  always_ff @(posedge i_clk) begin
    if (i_init) begin
      for (int l = 0; l < 2; l++) begin
        for (int p = 0; p < 2; p++) begin
          for (int c = 0; c < COEFS; c++) begin
            coef_r[l][p][c] <= (c == 0 && l == p) ? 8'h01 : 8'h00;
          end
        end
      end
    end else if (write_en) begin
      for (int l = 0; l < 2; l++) begin
        for (int p = 0; p < 2; p++) begin
          coef_r[l][p][2*write_pair]   <= write_coef[l][p][EVEN];
          coef_r[l][p][2*write_pair+1] <= write_coef[l][p][ODD];
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < COEFS; c++) begin
      o_cap_q0[c] = coef_r[i_cap_poly][PART_Q0][c];
      o_cap_q1[c] = coef_r[i_cap_poly][PART_Q1][c];
    end
  end

  // ---------------------------------------------------------------------------
  // Read sequencer
  // ---------------------------------------------------------------------------
  // Pairs are read from i_pairs-1 down to 0, then one flush pair of zeros
  // pushes the last product term out of the shift by (x + a).
  logic  read_active_r;
  logic  read_flush_r;
  logic  read_first_r;
  pair_t read_pair_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_active_r <= 1'b0;
      read_flush_r  <= 1'b0;
      read_first_r  <= 1'b0;
      read_pair_r   <= '0;
    end else if (i_launch) begin
      read_active_r <= 1'b1;
      read_flush_r  <= 1'b0;
      read_first_r  <= 1'b1;
      read_pair_r   <= i_pairs - pair_t'(1);
    end else if (read_active_r) begin
      read_first_r <= 1'b0;
      if (read_flush_r) begin
        read_active_r <= 1'b0;
      end else if (read_pair_r == '0) begin
        read_flush_r <= 1'b1;
      end else begin
        read_pair_r <= read_pair_r - pair_t'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: read
  // ---------------------------------------------------------------------------
  logic  s1_valid_r;
  logic  s1_first_r;
  logic  s1_last_r;
  pair_t s1_out_pair_r;
  gf_t   s1_coef_r     [2][2][2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r    <= 1'b0;
      s1_first_r    <= 1'b0;
      s1_last_r     <= 1'b0;
      s1_out_pair_r <= '0;
    end else begin
      s1_valid_r    <= read_active_r;
      s1_first_r    <= read_first_r;
      s1_last_r     <= read_flush_r;
      s1_out_pair_r <= read_flush_r ? pair_t'(0) : read_pair_r + pair_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < 2; l++) begin
      for (int p = 0; p < 2; p++) begin
        for (int e = 0; e < 2; e++) begin
          s1_coef_r[l][p][e] <= read_flush_r ? 8'h00 : coef_r[l][p][2*read_pair_r+e];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: backward combination
  // ---------------------------------------------------------------------------
  // N = B_b Q^(o) + B_o Q^(b). A forward step sets B_b = 1 and B_o = 0 with
  // b = 1, so N is Q^(0) and the same path serves both iteration kinds.
  logic  s2_valid_r;
  logic  s2_first_r;
  logic  s2_last_r;
  pair_t s2_out_pair_r;
  gf_t   s2_comb_r     [2][2];
  gf_t   s2_keep_r     [2][2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r    <= 1'b0;
      s2_first_r    <= 1'b0;
      s2_last_r     <= 1'b0;
      s2_out_pair_r <= '0;
    end else begin
      s2_valid_r    <= s1_valid_r;
      s2_first_r    <= s1_first_r;
      s2_last_r     <= s1_last_r;
      s2_out_pair_r <= s1_out_pair_r;
    end
  end

  gf_t comb_other[2][2];
  gf_t comb_keep [2][2];
  gf_t comb      [2][2];

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int e = 0; e < 2; e++) begin
        comb_other[p][e] = s1_coef_r[!i_back_keep][p][e];
        comb_keep[p][e] = s1_coef_r[i_back_keep][p][e];
        comb[p][e] = gf_mul(i_back_keep_eval, comb_other[p][e], FIELD_POLY) ^
          gf_mul(i_back_other_eval, comb_keep[p][e], FIELD_POLY);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s2_comb_r <= comb;
    s2_keep_r <= comb_keep;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: division by (x + a)
  // ---------------------------------------------------------------------------
  // Two quotient terms per cycle from the high end:
  //   h(2k+1) = n(2k+2) + a h(2k+2)
  //   h(2k)   = n(2k+1) + a n(2k+2) + a^2 h(2k+2)
  // Both are one multiplier deep from registers.
  logic  s3_valid_r;
  logic  s3_first_r;
  logic  s3_last_r;
  pair_t s3_out_pair_r;
  gf_t   s3_div_r      [2] [2];
  gf_t   s3_keep_r     [2] [2];

  gf_t   prev_comb_r   [2];
  gf_t   prev_quot_r   [2];
  gf_t   prev_comb     [2];
  gf_t   prev_quot     [2];
  gf_t   quot          [2] [2];

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      prev_comb[p] = s2_first_r ? 8'h00 : prev_comb_r[p];
      prev_quot[p] = s2_first_r ? 8'h00 : prev_quot_r[p];
      quot[p][ODD] = prev_comb[p] ^ gf_mul(i_point_x, prev_quot[p], FIELD_POLY);
      quot[p][EVEN] = s2_comb_r[p][ODD] ^ gf_mul(i_point_x, prev_comb[p], FIELD_POLY) ^
        gf_mul(i_point_x_sq, prev_quot[p], FIELD_POLY);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r    <= 1'b0;
      s3_first_r    <= 1'b0;
      s3_last_r     <= 1'b0;
      s3_out_pair_r <= '0;
    end else begin
      s3_valid_r    <= s2_valid_r;
      s3_first_r    <= s2_first_r;
      s3_last_r     <= s2_last_r;
      s3_out_pair_r <= s2_out_pair_r;
    end
  end

  // The held terms load only valid pairs and are reset, so the first-step
  // clear never meets an unknown value in gate-level simulation.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < 2; p++) begin
        prev_comb_r[p] <= 8'h00;
        prev_quot_r[p] <= 8'h00;
      end
    end else if (s2_valid_r) begin
      for (int p = 0; p < 2; p++) begin
        prev_comb_r[p] <= s2_comb_r[p][EVEN];
        prev_quot_r[p] <= quot[p][EVEN];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < 2; p++) begin
      for (int e = 0; e < 2; e++) begin
        s3_keep_r[p][e] <= s2_keep_r[p][e];
        if (!i_divide) begin
          s3_div_r[p][e] <= s2_comb_r[p][e];
        end else if (s2_last_r) begin
          s3_div_r[p][e] <= 8'h00;
        end else begin
          s3_div_r[p][e] <= quot[p][e];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: forward update and write-back
  // ---------------------------------------------------------------------------
  // Output pair k+1 is formed when pair k arrives, because (x + a) F needs the
  // odd term of the next lower pair.
  logic s4_valid_r;
  logic s4_first_r;
  logic s4_last_r;
  gf_t  s4_coef_r  [2][2] [2];

  gf_t  hold_div_r [2][2];
  gf_t  hold_keep_r[2][2];
  gf_t  grow_now   [2][2];
  gf_t  grow_held  [2][2];
  gf_t  other_held [2][2];
  gf_t  grow_out   [2][2];
  gf_t  other_out  [2][2];

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int e = 0; e < 2; e++) begin
        grow_now[p][e] = i_fwd_grow_divided ? s3_div_r[p][e] : s3_keep_r[p][e];
        grow_held[p][e]  = s3_first_r ? 8'h00
                         : (i_fwd_grow_divided ? hold_div_r[p][e] : hold_keep_r[p][e]);
        other_held[p][e] = s3_first_r ? 8'h00
                         : (i_fwd_grow_divided ? hold_keep_r[p][e] : hold_div_r[p][e]);
      end

      grow_out[p][ODD]  = grow_held[p][EVEN] ^ gf_mul(i_point_x, grow_held[p][ODD], FIELD_POLY);
      grow_out[p][EVEN] = grow_now[p][ODD] ^ gf_mul(i_point_x, grow_held[p][EVEN], FIELD_POLY);

      for (int e = 0; e < 2; e++) begin
        other_out[p][e] = gf_mul(i_fwd_grow_eval, other_held[p][e], FIELD_POLY) ^
          gf_mul(i_fwd_other_eval, grow_held[p][e], FIELD_POLY);
      end
    end

    for (int l = 0; l < 2; l++) begin
      for (int p = 0; p < 2; p++) begin
        for (int e = 0; e < 2; e++) begin
          write_coef[l][p][e] = (l == int'(i_fwd_grow)) ? grow_out[p][e] : other_out[p][e];
        end
      end
    end
  end

  // The top output pair can fall one past the registers only for a
  // polynomial already at its degree limit, where it is zero.
  assign write_en   = s3_valid_r && (s3_out_pair_r < pair_t'(PAIRS));
  assign write_pair = s3_out_pair_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
      s4_first_r <= 1'b0;
      s4_last_r  <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
      s4_first_r <= s3_first_r;
      s4_last_r  <= s3_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_coef_r <= write_coef;
  end

  // reset for the same reason as the stage 3 held terms
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < 2; p++) begin
        for (int e = 0; e < 2; e++) begin
          hold_div_r[p][e]  <= 8'h00;
          hold_keep_r[p][e] <= 8'h00;
        end
      end
    end else if (s3_valid_r) begin
      hold_div_r  <= s3_div_r;
      hold_keep_r <= s3_keep_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: look-ahead evaluation
  // ---------------------------------------------------------------------------
  // Horner in x^2 over the pairs. The odd accumulator skips the final
  // multiplication by x, so it holds the derivative a_odd(x) / x directly.
  gf_t val_r  [2][2];
  gf_t der_r  [2][2];
  gf_t val_nxt[2][2];
  gf_t der_nxt[2][2];

  always_comb begin
    gf_t val_carry;
    gf_t der_carry;
    for (int l = 0; l < 2; l++) begin
      for (int p = 0; p < 2; p++) begin
        val_carry = gf_mul(val_r[l][p], i_eval_x_sq, FIELD_POLY);
        der_carry = gf_mul(der_r[l][p], i_eval_x_sq, FIELD_POLY);
        val_nxt[l][p] = (s4_first_r ? 8'h00 : val_carry) ^
          gf_mul(s4_coef_r[l][p][ODD], i_eval_x, FIELD_POLY) ^ s4_coef_r[l][p][EVEN];
        der_nxt[l][p] = (s4_first_r ? 8'h00 : der_carry) ^ s4_coef_r[l][p][ODD];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_init) begin
      for (int l = 0; l < 2; l++) begin
        for (int p = 0; p < 2; p++) begin
          val_r[l][p] <= (l == p) ? 8'h01 : 8'h00;
          der_r[l][p] <= 8'h00;
        end
      end
    end else if (s4_valid_r) begin
      val_r <= val_nxt;
      der_r <= der_nxt;
    end
  end

  assign o_end = s4_valid_r && s4_last_r;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      o_val_q0[l] = val_r[l][PART_Q0];
      o_val_q1[l] = val_r[l][PART_Q1];
      o_der_q0[l] = der_r[l][PART_Q0];
      o_der_q1[l] = der_r[l][PART_Q1];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  gf_t         dropped_pair;
  logic [15:0] remainder;

  always_comb begin
    dropped_pair = '0;
    remainder    = {quot[PART_Q1][ODD], quot[PART_Q0][ODD]};
    for (int l = 0; l < 2; l++) begin
      for (int p = 0; p < 2; p++) begin
        dropped_pair = dropped_pair | write_coef[l][p][EVEN] | write_coef[l][p][ODD];
      end
    end
  end

  a_launch_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_launch |-> !read_active_r && !s1_valid_r && !s2_valid_r && !s3_valid_r
      && (!s4_valid_r || s4_last_r));

  a_init_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_init |-> !read_active_r && !s4_valid_r);

  a_pairs_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_launch |-> i_pairs >= pair_t'(1) && i_pairs <= pair_t'(PAIRS));

  a_exact_division : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && s2_last_r && i_divide |-> remainder == '0);

  a_dropped_pair_zero : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s3_valid_r && s3_out_pair_r >= pair_t'(PAIRS) |-> dropped_pair == '0);
`endif
  // verilog_format: on

endmodule
