// =============================================================================
// rbl_recover.sv : full-Chien-search codeword recovery
// =============================================================================

module rbl_recover
  import rbl_gf_pkg::*;
  import rbl_types_pkg::*;
#(
  parameter int       NSYM       = 16,
  parameter int       FCR        = 0,
  parameter gf_poly_t FIELD_POLY = 9'h11D
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic i_start,
  input  ns_t  i_n_s,
  output logic o_done,

  input gf_t i_q0[NSYM/2+1],
  input gf_t i_q1[NSYM/2+1],
  input gf_t i_w [  NSYM+1],

  output logic                  o_ram_re,
  output e_t                    o_ram_addr,
  input  logic [RAM_DATA_W-1:0] i_ram_rdata,

  output logic o_sym_valid,
  output gf_t  o_sym_c,
  output gf_t  o_sym_r,
  output logic o_sym_last
);

  localparam int T = NSYM / 2;

  // word buffer layout
  localparam int RAM_R_LSB = 0;
  localparam int RAM_EHAT_LSB = GF_W;

  // ---------------------------------------------------------------------------
  // Position counter
  // ---------------------------------------------------------------------------
  logic run_r;
  e_t   e_r;
  ns_t  n_s_r;
  logic run_last;

  assign run_last = run_r && (e_r == e_t'(n_s_r - 1'b1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else if (i_start) begin
      run_r <= 1'b1;
    end else if (run_last) begin
      run_r <= 1'b0;
    end
  end

  // e_r drives the SRAM address while the enable is low, so it is reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e_r   <= '0;
      n_s_r <= '0;
    end else if (i_start) begin
      e_r   <= '0;
      n_s_r <= i_n_s;
    end else if (run_r) begin
      e_r <= e_r + 1'b1;
    end
  end

  assign o_ram_re   = run_r;
  assign o_ram_addr = e_r;

  // ---------------------------------------------------------------------------
  // Chien searches
  // ---------------------------------------------------------------------------
  // The q0 steps carry an extra alpha^(1-FCR), so every q0 value already
  // includes the division by the column multiplier s_e.
  gf_t q1_term[   T+1];
  gf_t q0_term[   T+1];
  gf_t w_term [NSYM+1];

  for (genvar j = 0; j <= T; j++) begin : g_q
    rbl_chien_cell #(
      .FIELD_POLY(FIELD_POLY),
      .MULT      (gf_alpha_pow(j, FIELD_POLY))
    ) u_q1_cell (
      .i_clk    (i_clk),
      .i_load   (i_start),
      .i_coef   (i_q1[j]),
      .i_advance(run_r),
      .o_term   (q1_term[j])
    );

    rbl_chien_cell #(
      .FIELD_POLY(FIELD_POLY),
      .MULT      (gf_alpha_pow(j + 1 - FCR, FIELD_POLY))
    ) u_q0_cell (
      .i_clk    (i_clk),
      .i_load   (i_start),
      .i_coef   (i_q0[j]),
      .i_advance(run_r),
      .o_term   (q0_term[j])
    );
  end

  for (genvar j = 0; j <= NSYM; j++) begin : g_w
    rbl_chien_cell #(
      .FIELD_POLY(FIELD_POLY),
      .MULT      (gf_alpha_pow(j, FIELD_POLY))
    ) u_w_cell (
      .i_clk    (i_clk),
      .i_load   (i_start),
      .i_coef   (i_w[j]),
      .i_advance(run_r),
      .o_term   (w_term[j])
    );
  end

  // ---------------------------------------------------------------------------
  // Stage 1: even and odd sums
  // ---------------------------------------------------------------------------
  gf_t q1_even;
  gf_t q1_odd;
  gf_t q0_even;
  gf_t q0_odd;
  gf_t w_even;
  gf_t w_odd;

  always_comb begin
    q1_even = '0;
    q1_odd  = '0;
    q0_even = '0;
    q0_odd  = '0;
    w_even  = '0;
    w_odd   = '0;
    for (int j = 0; j <= T; j++) begin
      if (j % 2 == 0) begin
        q1_even = q1_even ^ q1_term[j];
        q0_even = q0_even ^ q0_term[j];
      end else begin
        q1_odd = q1_odd ^ q1_term[j];
        q0_odd = q0_odd ^ q0_term[j];
      end
    end
    for (int j = 0; j <= NSYM; j++) begin
      if (j % 2 == 0) begin
        w_even = w_even ^ w_term[j];
      end else begin
        w_odd = w_odd ^ w_term[j];
      end
    end
  end

  logic valid_1_r;
  logic last_1_r;
  gf_t  q1_even_r;
  gf_t  q1_odd_r;
  gf_t  q0_even_r;
  gf_t  q0_odd_r;
  gf_t  w_even_r;
  gf_t  w_odd_r;

  always_ff @(posedge i_clk) begin
    q1_even_r <= q1_even;
    q1_odd_r  <= q1_odd;
    q0_even_r <= q0_even;
    q0_odd_r  <= q0_odd;
    w_even_r  <= w_even;
    w_odd_r   <= w_odd;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: case selection
  // ---------------------------------------------------------------------------
  // Case codes are {R-bar member, q1 zero}. Case B and idle cycles drive zeros
  // into the multipliers to save power. The inverse of zero is zero, so they
  // also give fbar_e = 0.
  localparam logic [1:0] CASE_A = 2'b01;
  localparam logic [1:0] CASE_B = 2'b00;
  localparam logic [1:0] CASE_C = 2'b10;
  localparam logic [1:0] CASE_D = 2'b11;

  gf_t        q1_value;
  gf_t        q0_value;
  gf_t        w_value;
  logic [1:0] position_case;
  gf_t        numerator;
  gf_t        factor_a;
  gf_t        factor_b;

  always_comb begin
    q1_value      = q1_even_r ^ q1_odd_r;
    q0_value      = q0_even_r ^ q0_odd_r;
    w_value       = w_even_r ^ w_odd_r;
    position_case = {w_value == '0, q1_value == '0};
    numerator     = '0;
    factor_a      = '0;
    factor_b      = '0;
    if (valid_1_r) begin
      case (position_case)
        CASE_A: begin
          numerator = q0_value;
          factor_a  = q1_odd_r;
          factor_b  = w_value;
        end
        CASE_C: begin
          numerator = q0_value;
          factor_a  = q1_value;
          factor_b  = w_odd_r;
        end
        CASE_D: begin
          numerator = q0_odd_r;
          factor_a  = q1_odd_r;
          factor_b  = w_odd_r;
        end
        CASE_B: begin
        end
      endcase
    end
  end

  logic                  valid_2_r;
  logic                  last_2_r;
  logic                  in_rbar_2_r;
  gf_t                   numerator_2_r;
  gf_t                   factor_a_r;
  gf_t                   factor_b_r;
  logic [RAM_DATA_W-1:0] ram_data_r;

  always_ff @(posedge i_clk) begin
    in_rbar_2_r   <= position_case[1];
    numerator_2_r <= numerator;
    factor_a_r    <= factor_a;
    factor_b_r    <= factor_b;
    ram_data_r    <= i_ram_rdata;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: denominator and phi
  // ---------------------------------------------------------------------------
  gf_t  denominator;
  gf_t  phi;

  gf_t  denominator_r;
  gf_t  numerator_3_r;
  gf_t  phi_3_r;
  gf_t  r_3_r;
  logic valid_3_r;
  logic last_3_r;

  rbl_gf_mul #(
    .FIELD_POLY(FIELD_POLY)
  ) u_denominator_mul (
    .i_a      (factor_a_r),
    .i_b      (factor_b_r),
    .o_product(denominator)
  );

  assign phi = ram_data_r[RAM_R_LSB+:GF_W] ^ (in_rbar_2_r ? ram_data_r[RAM_EHAT_LSB+:GF_W] : '0);

  always_ff @(posedge i_clk) begin
    denominator_r <= denominator;
    numerator_3_r <= numerator_2_r;
    phi_3_r       <= phi;
    r_3_r         <= ram_data_r[RAM_R_LSB+:GF_W];
  end

  // ---------------------------------------------------------------------------
  // Stages 4 to 7: inversion
  // ---------------------------------------------------------------------------
  gf_t inverse;

  rbl_gf_inv #(
    .FIELD_POLY(FIELD_POLY)
  ) u_inv (
    .i_clk(i_clk),
    .i_a  (denominator_r),
    .o_inv(inverse)
  );

  gf_t                      numerator_pipe_r[GF_INV_STAGES];
  gf_t                      phi_pipe_r      [GF_INV_STAGES];
  gf_t                      r_pipe_r        [GF_INV_STAGES];
  logic [GF_INV_STAGES-1:0] valid_pipe_r;
  logic [GF_INV_STAGES-1:0] last_pipe_r;

  always_ff @(posedge i_clk) begin
    numerator_pipe_r[0] <= numerator_3_r;
    phi_pipe_r[0]       <= phi_3_r;
    r_pipe_r[0]         <= r_3_r;
    for (int stage = 1; stage < GF_INV_STAGES; stage++) begin
      numerator_pipe_r[stage] <= numerator_pipe_r[stage-1];
      phi_pipe_r[stage]       <= phi_pipe_r[stage-1];
      r_pipe_r[stage]         <= r_pipe_r[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 8: numerator product and phi
  // ---------------------------------------------------------------------------
  gf_t fbar;

  rbl_gf_mul #(
    .FIELD_POLY(FIELD_POLY)
  ) u_numerator_mul (
    .i_a      (numerator_pipe_r[GF_INV_STAGES-1]),
    .i_b      (inverse),
    .o_product(fbar)
  );

  logic sym_valid_r;
  logic sym_last_r;
  gf_t  sym_c_r;
  gf_t  sym_r_r;
  logic done_r;

  always_ff @(posedge i_clk) begin
    sym_c_r <= fbar ^ phi_pipe_r[GF_INV_STAGES-1];
    sym_r_r <= r_pipe_r[GF_INV_STAGES-1];
  end

  // ---------------------------------------------------------------------------
  // Valid and last pipeline
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_1_r    <= 1'b0;
      valid_2_r    <= 1'b0;
      valid_3_r    <= 1'b0;
      valid_pipe_r <= '0;
      sym_valid_r  <= 1'b0;
      done_r       <= 1'b0;
      last_1_r     <= 1'b0;
      last_2_r     <= 1'b0;
      last_3_r     <= 1'b0;
      last_pipe_r  <= '0;
      sym_last_r   <= 1'b0;
    end else begin
      valid_1_r    <= run_r;
      valid_2_r    <= valid_1_r;
      valid_3_r    <= valid_2_r;
      valid_pipe_r <= {valid_pipe_r[GF_INV_STAGES-2:0], valid_3_r};
      sym_valid_r  <= valid_pipe_r[GF_INV_STAGES-1];
      done_r       <= sym_valid_r && sym_last_r;
      last_1_r     <= run_last;
      last_2_r     <= last_1_r;
      last_3_r     <= last_2_r;
      last_pipe_r  <= {last_pipe_r[GF_INV_STAGES-2:0], last_3_r};
      sym_last_r   <= last_pipe_r[GF_INV_STAGES-1];
    end
  end

  assign o_sym_valid = sym_valid_r;
  assign o_sym_c     = sym_c_r;
  assign o_sym_r     = sym_r_r;
  assign o_sym_last  = sym_last_r;
  assign o_done      = done_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  localparam int STAGE_BUDGET    = 16;
  localparam int DONE_AFTER_READ = 9;

  logic        busy;
  logic        word_open_r;
  e_t          sym_e_r;
  int unsigned word_cycles_r;
  ns_t         word_n_s_r;
  logic        last_read;
  int unsigned after_read_r;

  assign busy = run_r || valid_1_r || valid_2_r || valid_3_r || sym_valid_r
                || (valid_pipe_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_open_r <= 1'b0;
    end else if (i_start) begin
      word_open_r <= 1'b1;
    end else if (done_r) begin
      word_open_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      word_cycles_r <= 1;
      word_n_s_r    <= i_n_s;
    end else if (word_open_r) begin
      word_cycles_r <= word_cycles_r + 1;
    end
  end

  // cycles since the last symbol of the word was read, zero before it
  assign last_read = o_ram_re && o_ram_addr == e_t'(word_n_s_r - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      after_read_r <= 0;
    end else if (last_read) begin
      after_read_r <= 1;
    end else if (after_read_r != 0 && after_read_r <= DONE_AFTER_READ) begin
      after_read_r <= after_read_r + 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      sym_e_r <= '0;
    end else if (sym_valid_r) begin
      sym_e_r <= sym_e_r + 1'b1;
    end
  end

  a_start_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> !busy);

  a_done_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_r |-> word_open_r && !busy);

  a_symbol_in_word : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sym_valid_r |-> word_open_r && (sym_e_r < e_t'(n_s_r)));

  a_symbol_last : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sym_valid_r |-> sym_last_r == (sym_e_r == e_t'(n_s_r - 1'b1)));

  a_read_in_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ram_re && $past(o_ram_re) && !$past(i_start) |-> o_ram_addr == $past(o_ram_addr) + 1'b1);

  a_read_in_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ram_re |-> o_ram_addr < e_t'(n_s_r));

  // stage budget of recovery and output check together
  a_budget : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    word_open_r |-> word_cycles_r <= int'(word_n_s_r) + STAGE_BUDGET);

  a_done_after_read : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_r == (after_read_r == DONE_AFTER_READ));
`endif
  // verilog_format: on

endmodule
