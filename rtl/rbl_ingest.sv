// =============================================================================
// rbl_ingest.sv : soft input, syndromes and unreliable set
// =============================================================================

module rbl_ingest
  import rbl_gf_pkg::*;
  import rbl_types_pkg::*;
#(
  parameter int       NSYM         = 16,
  parameter int       FCR          = 0,
  parameter gf_poly_t FIELD_POLY   = 9'h11D,
  parameter int       TAG_W        = 8,
  parameter int       ADMIT_PERIOD = 360
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic                 i_s_axis_tvalid,
  output logic                 o_s_axis_tready,
  input  logic [IN_DATA_W-1:0] i_s_axis_tdata,
  input  logic [    TAG_W-1:0] i_s_axis_tuser,
  input  logic                 i_s_axis_tlast,

  input eta_t i_cfg_eta,
  input ns_t  i_cfg_n_s,

  input  logic             i_allow,
  output logic             o_start,
  output logic [TAG_W-1:0] o_start_tag,
  output eta_t             o_start_eta,
  output ns_t              o_start_n_s,
  output logic             o_complete,
  output logic             o_done,
  output logic             o_len_err,

  output logic o_ram_we,
  output e_t   o_ram_addr,
  output gf_t  o_ram_wdata,

  output gf_t         o_syndrome[NSYM],
  output rbar_entry_t o_rbar    [NSYM]
);

  localparam int ADMIT_W = (ADMIT_PERIOD > 1) ? $clog2(ADMIT_PERIOD) : 1;
  localparam int ADMIT_LOAD = (ADMIT_PERIOD > 0) ? ADMIT_PERIOD - 1 : 0;

  typedef enum logic [1:0] {
    FRAME_IDLE = 2'd0,
    FRAME_RECV = 2'd1,
    FRAME_FILL = 2'd2,
    FRAME_DROP = 2'd3
  } frame_state_t;

  typedef logic [LLR_W-1:0] llr_t;

  // ---------------------------------------------------------------------------
  // Frame control
  // ---------------------------------------------------------------------------
  frame_state_t               frame_state_r;
  frame_state_t               frame_state_nxt;
  e_t                         next_e_r;
  e_t                         next_e_nxt;
  logic         [ADMIT_W-1:0] admit_wait_r;
  logic         [ADMIT_W-1:0] admit_wait_nxt;
  logic                       completion_pending_r;
  logic                       completion_pending_nxt;
  logic                       ready_r;
  logic                       ready_nxt;
  logic                       word_busy_r;
  logic                       word_busy_nxt;
  logic                       len_err_r;
  logic                       len_err_nxt;

  e_t                         beat_e;
  logic                       position_final;
  logic                       recv_final_nxt;
  logic                       beat_final;
  logic                       admit_open;
  logic                       admit_open_nxt;
  logic                       beat_taken;
  logic                       beat_kept;
  logic                       beat_completes;
  logic                       frame_completes;
  logic                       completion_waits;
  logic                       fill_emit;

  // The first beat takes its position from the live N_s register, later beats
  // from the countdown. Position 0 is decided from the countdown alone to keep
  // i_cfg_n_s off o_complete. N_s is at least NSYM + 1 when a frame starts
  // (a_start_length), so a first beat ends its frame only by tlast.
  assign beat_e          = (frame_state_r == FRAME_IDLE) ? e_t'(i_cfg_n_s - 1'b1) : next_e_r;
  assign position_final  = (frame_state_r == FRAME_RECV) && (next_e_r == '0);
  assign beat_final      = i_s_axis_tlast || position_final;
  assign admit_open      = (admit_wait_r == '0);

  // Reset gates tready directly so that no beat is taken during reset.
  assign o_s_axis_tready = i_rst_n && ready_r;

  assign beat_taken      = i_s_axis_tvalid && o_s_axis_tready;
  assign beat_kept       = beat_taken && (frame_state_r inside {FRAME_IDLE, FRAME_RECV});
  assign beat_completes  = beat_kept && beat_final;
  assign fill_emit       = (frame_state_r == FRAME_FILL);

  assign o_start         = beat_taken && (frame_state_r == FRAME_IDLE);
  assign o_complete      = beat_completes;
  assign o_start_tag     = i_s_axis_tuser;
  assign o_start_eta     = i_cfg_eta;
  assign o_start_n_s     = i_cfg_n_s;

  // Next frame state
  always_comb begin
    frame_state_nxt = frame_state_r;
    next_e_nxt      = next_e_r;
    len_err_nxt     = o_start ? 1'b0 : len_err_r;

    unique case (frame_state_r)
      FRAME_IDLE, FRAME_RECV: begin
        if (beat_kept) begin
          next_e_nxt = beat_e - 1'b1;
          if (position_final) begin
            frame_state_nxt = i_s_axis_tlast ? FRAME_IDLE : FRAME_DROP;
            len_err_nxt     = !i_s_axis_tlast;
          end else if (i_s_axis_tlast) begin
            frame_state_nxt = FRAME_FILL;
            len_err_nxt     = 1'b1;
          end else begin
            frame_state_nxt = FRAME_RECV;
          end
        end
      end
      FRAME_FILL: begin
        next_e_nxt = next_e_r - 1'b1;
        if (next_e_r == '0) begin
          frame_state_nxt = FRAME_IDLE;
        end
      end
      FRAME_DROP: begin
        if (beat_taken && i_s_axis_tlast) begin
          frame_state_nxt = FRAME_IDLE;
        end
      end
      default: frame_state_nxt = FRAME_IDLE;
    endcase
  end

  // Completion pacing
  // tready cannot refuse an early tlast, so a frame whose tlast is taken before
  // the admit window opens is filled at once and completes when it opens.
  assign frame_completes        = admit_open && (beat_completes || completion_pending_r);
  assign completion_pending_nxt = (beat_completes || completion_pending_r) && !admit_open;
  assign completion_waits       = completion_pending_r && !admit_open;

  always_comb begin
    admit_wait_nxt = admit_wait_r;
    if (frame_completes) begin
      admit_wait_nxt = ADMIT_W'(ADMIT_LOAD);
    end else if (!admit_open) begin
      admit_wait_nxt = admit_wait_r - 1'b1;
    end
  end

  assign admit_open_nxt = (admit_wait_nxt == '0);

  // position 0 next, from the countdown
  assign recv_final_nxt = (frame_state_r == FRAME_RECV) && (next_e_r == e_t'(beat_kept));

  // Input handshake
  // tready is decided a cycle ahead from the state that the next beat meets,
  // so it never depends on the beat on the port. The scheduler lowers i_allow
  // only when ingest starts a word, so an allow seen now still holds in the
  // next cycle.
  always_comb begin
    unique case (frame_state_nxt)
      FRAME_IDLE: ready_nxt = i_allow;
      FRAME_RECV: ready_nxt = !recv_final_nxt || admit_open_nxt;
      FRAME_FILL: ready_nxt = 1'b0;
      FRAME_DROP: ready_nxt = 1'b1;
      default:    ready_nxt = 1'b0;
    endcase
  end

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_state_r        <= FRAME_IDLE;
      next_e_r             <= '0;
      admit_wait_r         <= '0;
      completion_pending_r <= 1'b0;
      ready_r              <= 1'b1;
      word_busy_r          <= 1'b0;
      len_err_r            <= 1'b0;
    end else begin
      frame_state_r        <= frame_state_nxt;
      next_e_r             <= next_e_nxt;
      admit_wait_r         <= admit_wait_nxt;
      completion_pending_r <= completion_pending_nxt;
      ready_r              <= ready_nxt;
      word_busy_r          <= word_busy_nxt;
      len_err_r            <= len_err_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  logic                 in_valid_r;
  e_t                   in_e_r;
  logic [IN_DATA_W-1:0] in_llr_r;
  gf_t                  in_hard;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= beat_kept || fill_emit;
    end
  end

  // Fill symbols carry all-zero LLRs.
  always_ff @(posedge i_clk) begin
    in_e_r   <= beat_kept ? beat_e : next_e_r;
    in_llr_r <= beat_kept ? i_s_axis_tdata : '0;
  end

  // Hard decision
  always_comb begin
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      in_hard[lane] = in_llr_r[LLR_W*lane+LLR_W-1];
    end
  end

  // Word buffer write
  assign o_ram_we    = in_valid_r;
  assign o_ram_addr  = in_e_r;
  assign o_ram_wdata = in_hard;

  // ---------------------------------------------------------------------------
  // Reliability and least reliable bit
  // ---------------------------------------------------------------------------
  rel_t lane_mag[  LLR_LANES];
  rel_t tree_rel[2*LLR_LANES];
  lrb_t tree_lrb[2*LLR_LANES];

  // Magnitude saturates at REL_MAX, so -16 reads as 15.
  always_comb begin
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      llr_t llr;
      llr = in_llr_r[LLR_W*lane+:LLR_W];
      if (!llr[LLR_W-1]) begin
        lane_mag[lane] = llr[REL_W-1:0];
      end else if (llr[REL_W-1:0] == '0) begin
        lane_mag[lane] = rel_t'(REL_MAX);
      end else begin
        lane_mag[lane] = rel_t'(~llr[REL_W-1:0]) + 1'b1;
      end
    end
  end

  // Minimum tree with leaves in lane order. The right child wins only on a
  // strictly smaller magnitude, which keeps the lowest lane on a tie.
  always_comb begin
    tree_rel[0] = '0;
    tree_lrb[0] = '0;
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      tree_rel[LLR_LANES+lane] = lane_mag[lane];
      tree_lrb[LLR_LANES+lane] = lrb_t'(lane);
    end
    for (int node = LLR_LANES - 1; node >= 1; node--) begin
      if (tree_rel[2*node+1] < tree_rel[2*node]) begin
        tree_rel[node] = tree_rel[2*node+1];
        tree_lrb[node] = tree_lrb[2*node+1];
      end else begin
        tree_rel[node] = tree_rel[2*node];
        tree_lrb[node] = tree_lrb[2*node];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol register
  // ---------------------------------------------------------------------------
  logic sym_valid_r;
  e_t   sym_e_r;
  gf_t  sym_hard_r;
  rel_t sym_rel_r;
  lrb_t sym_lrb_r;
  logic done_r;
  logic done_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sym_valid_r <= 1'b0;
      done_r      <= 1'b0;
      done_held_r <= 1'b0;
    end else begin
      sym_valid_r <= in_valid_r;
      done_r      <= sym_valid_r && (sym_e_r == '0);
      done_held_r <= (done_r || done_held_r) && completion_waits;
    end
  end

  // Symbol datapath
  always_ff @(posedge i_clk) begin
    sym_e_r    <= in_e_r;
    sym_hard_r <= in_hard;
    sym_rel_r  <= tree_rel[1];
    sym_lrb_r  <= tree_lrb[1];
  end

  // Word hand-off waits for a pending completion
  assign o_done        = (done_r || done_held_r) && !completion_waits;
  assign word_busy_nxt = o_start || (word_busy_r && !o_done);
  assign o_len_err     = len_err_r;

  // ---------------------------------------------------------------------------
  // Syndromes
  // ---------------------------------------------------------------------------
  gf_t syndrome_r[NSYM];

  // Horner in arrival order (descending e), cleared at the first beat because
  // pads contribute nothing.
  for (genvar m = 0; m < NSYM; m++) begin : g_syndrome
    localparam gf_t ROOT = gf_alpha_pow(FCR + m, FIELD_POLY);

    always_ff @(posedge i_clk) begin
      if (o_start) begin
        syndrome_r[m] <= '0;
      end else if (sym_valid_r) begin
        syndrome_r[m] <= gf_mul(syndrome_r[m], ROOT, FIELD_POLY) ^ sym_hard_r;
      end
    end
  end

  assign o_syndrome = syndrome_r;

  // ---------------------------------------------------------------------------
  // Unreliable set
  // ---------------------------------------------------------------------------
  logic sorter_full;

  rbl_sorter #(
    .NSYM(NSYM)
  ) u_sorter (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(o_start),
    .i_offer(sym_valid_r),
    .i_rel  (sym_rel_r),
    .i_e    (sym_e_r),
    .i_lrb  (sym_lrb_r),
    .o_full (sorter_full),
    .o_rbar (o_rbar)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int SINCE_W = $clog2(ADMIT_PERIOD + 2);

  ns_t                check_n_s_r;
  logic [      E_W:0] check_writes_r;
  logic [SINCE_W-1:0] check_since_r;
  logic               check_seen_r;
  logic               check_completed_r;
  logic               check_hold_r;
  logic               check_len_err_r;
  e_t                 check_beat_e_r;

  // Checker state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_writes_r    <= '0;
      check_since_r     <= '0;
      check_seen_r      <= 1'b0;
      check_completed_r <= 1'b0;
      check_hold_r      <= 1'b0;
    end else begin
      check_hold_r <= (o_done || !word_busy_r) && !o_start;
      if (o_start) begin
        check_n_s_r    <= i_cfg_n_s;
        check_writes_r <= '0;
      end else if (o_ram_we) begin
        check_writes_r <= check_writes_r + 1'b1;
      end
      if (frame_completes) begin
        check_completed_r <= 1'b1;
      end else if (o_start) begin
        check_completed_r <= 1'b0;
      end
      if (frame_completes) begin
        check_since_r <= SINCE_W'(1);
        check_seen_r  <= 1'b1;
      end else if (check_since_r <= SINCE_W'(ADMIT_PERIOD)) begin
        check_since_r <= check_since_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    check_beat_e_r <= beat_e;
  end

  // Handshake and word order
  a_ready_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axis_tready && !i_s_axis_tvalid |=> o_s_axis_tready || !i_rst_n);

  a_ready_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axis_tready && frame_state_r == FRAME_IDLE |-> i_allow);

  a_ready_final_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axis_tready && frame_state_r == FRAME_RECV && next_e_r == '0 |-> admit_open);

  a_beat_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_kept |=> o_ram_we && o_ram_addr == check_beat_e_r);

  a_start_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start |-> i_allow && !word_busy_r);

  a_start_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start |-> i_cfg_n_s > ns_t'(NSYM));

  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> word_busy_r);

  // Buffer writes and sorter input
  a_write_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ram_we |-> word_busy_r
      && {1'b0, o_ram_addr} == {1'b0, check_n_s_r} - 1'b1 - check_writes_r);

  a_write_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> check_writes_r == {1'b0, check_n_s_r});

  a_no_pad_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sym_valid_r |-> sym_e_r < check_n_s_r);

  a_list_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> sorter_full);

  // Length check and pacing
  a_fill_holds_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_state_r == FRAME_FILL |-> !o_s_axis_tready);

  a_pacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_completes && check_seen_r |-> check_since_r >= SINCE_W'(ADMIT_PERIOD));

  a_pending_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    completion_pending_r && frame_completes |-> check_since_r == SINCE_W'(ADMIT_PERIOD));

  a_pending_early_tlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_completes && !admit_open |-> i_s_axis_tlast && beat_e != '0 && !completion_pending_r);

  a_done_after_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> check_completed_r || frame_completes);

  // Previous values are kept in registers, because $stable on these array
  // elements misfired in Verilator 5.052.
  always_ff @(posedge i_clk) begin
    check_len_err_r <= o_len_err;
  end

  a_len_err_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_hold_r |-> o_len_err == check_len_err_r);

  for (genvar m = 0; m < NSYM; m++) begin : g_result_check
    logic [GF_W+$bits(rbar_entry_t)-1:0] result;
    logic [GF_W+$bits(rbar_entry_t)-1:0] result_r;

    assign result = {o_syndrome[m], o_rbar[m]};

    always_ff @(posedge i_clk) begin
      result_r <= result;
    end

    a_result_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) check_hold_r |-> result == result_r);
  end
`endif

endmodule
