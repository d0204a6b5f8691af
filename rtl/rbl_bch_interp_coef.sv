// =============================================================================
// rbl_bch_interp_coef.sv : BCH interpolator coefficient pipeline
// =============================================================================

module rbl_bch_interp_coef
  import rbl_bch_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input  logic i_init,
  input  logic i_launch,
  output logic o_final,
  output logic o_end,

  input logic i_keep,
  input logic i_grow_kept,
  input gf6_t i_back_keep,
  input gf6_t i_back_other,
  input gf6_t i_fwd_keep,
  input gf6_t i_fwd_other,
  input logic i_divide_q0,
  input logic i_divide_q1,
  input logic i_transform,
  input gf6_t i_x,
  input gf6_t i_x_sq,

  input  gf6_t i_next_x,
  input  gf6_t i_next_x_sq,
  output gf6_t o_q0_at    [2],
  output gf6_t o_q1_at    [2],
  output gf6_t o_q0_slope [2],
  output gf6_t o_q1_slope [2],

  input  logic i_out_poly,
  output gf6_t o_q0      [Q_COEFS],
  output gf6_t o_q1      [Q_COEFS]
);

  localparam int PAIRS = Q_COEFS / 2;
  localparam int PAIR_W = $clog2(PAIRS + 1);
  localparam int PHASE_W = 3;

  // array indices: polynomial, part (q0 or q1), element of a pair
  localparam int PART_Q0 = 0;
  localparam int PART_Q1 = 1;
  localparam int EVEN = 0;
  localparam int ODD = 1;

  // Pair PAIRS-1-p is read in phase p and written one phase later. The read
  // in phase PAIRS is a flush of zeros, and the write in phase 1 is the pair
  // above the registers, which must be zero. The evaluation trails the write
  // by one more phase.
  localparam int PH_FLUSH = PAIRS;
  localparam int PH_DROP = 1;
  localparam int PH_FINAL = PAIRS + 1;
  localparam int PH_EVAL_FIRST = PH_DROP + 2;
  localparam int PH_LAST = PAIRS + 2;

  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic [PAIR_W-1:0] pair_t;

  // ---------------------------------------------------------------------------
  // Phase sequencer
  // ---------------------------------------------------------------------------
  logic   active_r;
  phase_t phase_r;
  logic   reading;
  logic   writing;
  logic   evaluating;
  pair_t  read_pair;
  pair_t  write_pair;
  pair_t  eval_pair;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      phase_r  <= '0;
    end else if (i_launch) begin
      active_r <= 1'b1;
      phase_r  <= '0;
    end else if (active_r) begin
      if (phase_r == phase_t'(PH_LAST)) active_r <= 1'b0;
      phase_r <= phase_r + phase_t'(1);
    end
  end

  assign reading    = active_r && phase_r <= phase_t'(PH_FLUSH);
  assign writing    = active_r && phase_r >= phase_t'(PH_DROP) && phase_r <= phase_t'(PH_FINAL);
  assign evaluating = active_r && phase_r >= phase_t'(PH_EVAL_FIRST);
  assign read_pair  = pair_t'(PAIRS - 1) - pair_t'(phase_r);
  assign write_pair = pair_t'(PAIRS + 1) - pair_t'(phase_r);
  assign eval_pair  = pair_t'(PAIRS + 2) - pair_t'(phase_r);

  assign o_final    = active_r && phase_r == phase_t'(PH_FINAL);
  assign o_end      = active_r && phase_r == phase_t'(PH_LAST);

  // ---------------------------------------------------------------------------
  // Coefficient registers
  // ---------------------------------------------------------------------------
  gf6_t coef_r    [2][2] [Q_COEFS];
  gf6_t grow      [2][2];
  gf6_t blend     [2][2];
  logic grow_poly;

  assign grow_poly = i_grow_kept ? i_keep : !i_keep;

  // Q0 = 1 and Q1 = y
  always_ff @(posedge i_clk) begin
    if (i_init) begin
      for (int l = 0; l < 2; l++) begin
        for (int part = 0; part < 2; part++) begin
          for (int j = 0; j < Q_COEFS; j++) begin
            coef_r[l][part][j] <= (j == 0 && l == part) ? gf6_t'(1) : '0;
          end
        end
      end
    end else if (writing && write_pair < pair_t'(PAIRS)) begin
      for (int part = 0; part < 2; part++) begin
        for (int s = 0; s < 2; s++) begin
          coef_r[grow_poly][part][2*write_pair+s]  <= grow[part][s];
          coef_r[!grow_poly][part][2*write_pair+s] <= blend[part][s];
        end
      end
    end
  end

  always_comb begin
    for (int j = 0; j < Q_COEFS; j++) begin
      o_q0[j] = coef_r[i_out_poly][PART_Q0][j];
      o_q1[j] = coef_r[i_out_poly][PART_Q1][j];
    end
  end

  // ---------------------------------------------------------------------------
  // Backward combination and division by (x + a)
  // ---------------------------------------------------------------------------
  // N = B_u Q^(o) + B_o Q^(u), and H = N / (x + a) from the top down:
  //   h(2k+1) = n(2k+2) + a h(2k+2)
  //   h(2k)   = n(2k+1) + a n(2k+2) + a^2 h(2k+2)
  // A forward step sets B_u = 1 and B_o = 0 and does not divide, so H = Q^(o).
  gf6_t read_kept   [2] [2];
  gf6_t read_other  [2] [2];
  gf6_t comb        [2] [2];
  gf6_t quot        [2] [2];

  gf6_t comb_above_r[2];
  gf6_t quot_r      [2] [2];
  gf6_t kept_r      [2] [2];
  gf6_t quot_hold_r [2] [2];
  gf6_t kept_hold_r [2] [2];

  always_comb begin
    for (int part = 0; part < 2; part++) begin
      for (int s = 0; s < 2; s++) begin
        if (phase_r == phase_t'(PH_FLUSH)) begin
          read_kept[part][s]  = '0;
          read_other[part][s] = '0;
        end else begin
          read_kept[part][s]  = coef_r[i_keep][part][2*read_pair+s];
          read_other[part][s] = coef_r[!i_keep][part][2*read_pair+s];
        end
        comb[part][s] = gf6_mul(i_back_keep, read_other[part][s]) ^
          gf6_mul(i_back_other, read_kept[part][s]);
      end

      quot[part][ODD] = comb_above_r[part] ^ gf6_mul(i_x, quot_r[part][EVEN]);
      quot[part][EVEN] = comb[part][ODD] ^ gf6_mul(i_x, comb_above_r[part]) ^
        gf6_mul(i_x_sq, quot_r[part][EVEN]);
    end
  end

  // zero pair above the top
  always_ff @(posedge i_clk) begin
    if (i_launch) begin
      comb_above_r <= '{default: '0};
      quot_r       <= '{default: '{default: '0}};
      kept_r       <= '{default: '{default: '0}};
      quot_hold_r  <= '{default: '{default: '0}};
      kept_hold_r  <= '{default: '{default: '0}};
    end else if (reading) begin
      for (int part = 0; part < 2; part++) begin
        comb_above_r[part] <= comb[part][EVEN];
        if ((part == PART_Q0) ? i_divide_q0 : i_divide_q1) begin
          quot_r[part] <= quot[part];
        end else begin
          quot_r[part] <= comb[part];
        end
        kept_r[part]      <= read_kept[part];
        quot_hold_r[part] <= quot_r[part];
        kept_hold_r[part] <= kept_r[part];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Forward update
  // ---------------------------------------------------------------------------
  // Output pair k+1 is formed from the held pair k+1 and the current pair k.
  // The grown polynomial is (x + a) times K or H, and the other one is
  // E_u H + E_o K. On a transformation the q0 part of K carries one more
  // factor (x + a), so the grown kept q0 becomes (x^2 + a^2) K.
  always_comb begin
    gf6_t kept_x    [2];
    gf6_t kept_x_sq [2];
    gf6_t quot_x    [2];
    gf6_t kept_term;
    logic squared;

    for (int part = 0; part < 2; part++) begin
      squared      = i_transform && part == PART_Q0;

      kept_x[ODD]  = kept_hold_r[part][EVEN] ^ gf6_mul(i_x, kept_hold_r[part][ODD]);
      kept_x[EVEN] = kept_r[part][ODD] ^ gf6_mul(i_x, kept_hold_r[part][EVEN]);
      quot_x[ODD]  = quot_hold_r[part][EVEN] ^ gf6_mul(i_x, quot_hold_r[part][ODD]);
      quot_x[EVEN] = quot_r[part][ODD] ^ gf6_mul(i_x, quot_hold_r[part][EVEN]);

      for (int s = 0; s < 2; s++) begin
        kept_x_sq[s] = kept_r[part][s] ^ gf6_mul(i_x_sq, kept_hold_r[part][s]);

        if (!i_grow_kept) grow[part][s] = quot_x[s];
        else if (squared) grow[part][s] = kept_x_sq[s];
        else grow[part][s] = kept_x[s];

        kept_term = squared ? kept_x[s] : kept_hold_r[part][s];
        blend[part][s] = gf6_mul(i_fwd_keep, quot_hold_r[part][s]) ^
          gf6_mul(i_fwd_other, kept_term);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Look-ahead evaluation
  // ---------------------------------------------------------------------------
  // Horner in x^2 on each stream (Q0 q0, Q0 q1, Q1 q0, Q1 q1), top pair first.
  // The slope takes the odd coefficients alone, which gives the derivative.
  localparam int STREAMS = 4;

  gf6_t at_point_r[STREAMS];
  gf6_t slope_r   [STREAMS];

  always_ff @(posedge i_clk) begin
    gf6_t carry;
    gf6_t slope_carry;
    gf6_t pair_coef   [2];

    if (i_init) begin
      at_point_r <= '{gf6_t'(1), '0, '0, gf6_t'(1)};
      slope_r    <= '{default: '0};
    end else if (evaluating) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        pair_coef[EVEN] = coef_r[stream/2][stream%2][2*eval_pair];
        pair_coef[ODD]  = coef_r[stream/2][stream%2][2*eval_pair+1];
        if (phase_r == phase_t'(PH_EVAL_FIRST)) begin
          carry       = '0;
          slope_carry = '0;
        end else begin
          carry       = gf6_mul(at_point_r[stream], i_next_x_sq);
          slope_carry = gf6_mul(slope_r[stream], i_next_x_sq);
        end
        at_point_r[stream] <= carry ^ gf6_mul(pair_coef[ODD], i_next_x) ^ pair_coef[EVEN];
        slope_r[stream]    <= slope_carry ^ pair_coef[ODD];
      end
    end
  end

  assign o_q0_at    = '{at_point_r[0], at_point_r[2]};
  assign o_q1_at    = '{at_point_r[1], at_point_r[3]};
  assign o_q0_slope = '{slope_r[0], slope_r[2]};
  assign o_q1_slope = '{slope_r[1], slope_r[3]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic top_pair_zero;
  logic remainder_zero;

  always_comb begin
    top_pair_zero  = 1'b1;
    remainder_zero = 1'b1;
    for (int part = 0; part < 2; part++) begin
      for (int s = 0; s < 2; s++) begin
        if (grow[part][s] != '0 || blend[part][s] != '0) top_pair_zero = 1'b0;
      end
    end
    if (i_divide_q0 && quot[PART_Q0][ODD] != '0) remainder_zero = 1'b0;
    if (i_divide_q1 && quot[PART_Q1][ODD] != '0) remainder_zero = 1'b0;
  end

  default disable iff (!i_rst_n);
  default clocking @(posedge i_clk);
  endclocking

  a_launch_idle :
  assert property (i_launch |-> !active_r);

  a_init_idle :
  assert property (i_init |-> !active_r);

  // every x-degree stays within Q_DEG_MAX
  a_degree :
  assert property (writing && write_pair == pair_t'(PAIRS) |-> top_pair_zero);

  a_exact_division :
  assert property (reading && phase_r == phase_t'(PH_FLUSH) |-> remainder_zero);
`endif

endmodule
