// =============================================================================
// rbl_lcc_top.sv : LCC Reed-Solomon decoder top level
// =============================================================================

module rbl_lcc_top
  import rbl_gf_pkg::*;
  import rbl_types_pkg::*;
#(
  parameter int       NSYM         = 16,
  parameter int       ETA_MAX      = 3,
  parameter int       FCR          = 0,
  parameter gf_poly_t FIELD_POLY   = 9'h11D,
  parameter int       TAG_W        = 8,
  parameter int       WORD_PERIOD  = 384,
  parameter int       ADMIT_PERIOD = 360
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic                 i_s_axis_tvalid,
  output logic                 o_s_axis_tready,
  input  logic [IN_DATA_W-1:0] i_s_axis_tdata,
  input  logic [    TAG_W-1:0] i_s_axis_tuser,
  input  logic                 i_s_axis_tlast,

  output logic                  o_m_axis_tvalid,
  input  logic                  i_m_axis_tready,
  output logic [OUT_DATA_W-1:0] o_m_axis_tdata,
  output logic [     TAG_W-1:0] o_m_axis_tuser,
  output logic                  o_m_axis_tlast,

  input  logic                  i_psel,
  input  logic                  i_penable,
  input  logic                  i_pwrite,
  input  logic [APB_ADDR_W-1:0] i_paddr,
  input  logic [APB_DATA_W-1:0] i_pwdata,
  input  logic [APB_STRB_W-1:0] i_pstrb,
  input  logic [APB_PROT_W-1:0] i_pprot,
  output logic [APB_DATA_W-1:0] o_prdata,
  output logic                  o_pready,
  output logic                  o_pslverr
);

  localparam int T = NSYM / 2;

  // ---------------------------------------------------------------------------
  // Build checks
  // ---------------------------------------------------------------------------
  if (!gf_is_primitive(FIELD_POLY)) begin : g_bad_field_poly
    $error("FIELD_POLY is not primitive");
  end
  if (NSYM % 2 != 0 || NSYM < 2 || NSYM > 64) begin : g_bad_nsym
    $error("NSYM must be even and in 2 .. 64");
  end
  // The re-encoder cycle budget is sized for the two shipped builds only.
  if (NSYM > 32) begin : g_bad_nsym_budget
    $error("NSYM above 32 exceeds the re-encoder budget");
  end
  if (FCR < 0 || FCR > GF_ORDER - 1) begin : g_bad_fcr
    $error("FCR must lie in 0 .. 254");
  end
  if (ETA_MAX < 0 || ETA_MAX > 4 || ETA_MAX > NSYM) begin : g_bad_eta_max
    $error("ETA_MAX must lie in 0 .. 4");
  end
  if (ADMIT_PERIOD > WORD_PERIOD) begin : g_bad_admit
    $error("ADMIT_PERIOD exceeds WORD_PERIOD");
  end

  // ---------------------------------------------------------------------------
  // Configuration and slot control
  // ---------------------------------------------------------------------------
  eta_t               cfg_eta;
  ns_t                cfg_n_s;

  logic               ingest_allow;
  slot_t              ingest_slot;
  logic               ingest_start;
  logic   [TAG_W-1:0] ingest_start_tag;
  eta_t               ingest_start_eta;
  ns_t                ingest_start_n_s;
  logic               ingest_complete;
  logic               ingest_done;
  logic               ingest_len_err;

  logic               reenc_start;
  slot_t              reenc_slot;
  logic               reenc_done;

  logic               interp_start;
  eta_t               interp_eta;
  ns_t                interp_n_s;
  logic               select_done;

  logic               recover_start;
  slot_t              recover_slot;
  ns_t                recover_n_s;
  logic   [TAG_W-1:0] recover_tag;
  logic               recover_len_err;
  logic               recover_done;
  logic               out_slot_free;

  logic               word_out;
  logic               word_success;
  logic               word_fallback;
  logic               word_len_err;
  count_t             word_count;

  rbl_ctrl #(
    .NSYM      (NSYM),
    .ETA_MAX   (ETA_MAX),
    .FCR       (FCR),
    .FIELD_POLY(FIELD_POLY),
    .TAG_W     (TAG_W)
  ) u_ctrl (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_psel           (i_psel),
    .i_penable        (i_penable),
    .i_pwrite         (i_pwrite),
    .i_paddr          (i_paddr),
    .i_pwdata         (i_pwdata),
    .i_pstrb          (i_pstrb),
    .i_pprot          (i_pprot),
    .o_prdata         (o_prdata),
    .o_pready         (o_pready),
    .o_pslverr        (o_pslverr),
    .o_cfg_eta        (cfg_eta),
    .o_cfg_n_s        (cfg_n_s),
    .o_ingest_allow   (ingest_allow),
    .o_ingest_slot    (ingest_slot),
    .i_ingest_start   (ingest_start),
    .i_ingest_tag     (ingest_start_tag),
    .i_ingest_eta     (ingest_start_eta),
    .i_ingest_n_s     (ingest_start_n_s),
    .i_ingest_complete(ingest_complete),
    .i_ingest_done    (ingest_done),
    .i_ingest_len_err (ingest_len_err),
    .o_reenc_start    (reenc_start),
    .o_reenc_slot     (reenc_slot),
    .i_reenc_done     (reenc_done),
    .o_interp_start   (interp_start),
    .o_interp_eta     (interp_eta),
    .o_interp_n_s     (interp_n_s),
    .i_select_done    (select_done),
    .o_recover_start  (recover_start),
    .o_recover_slot   (recover_slot),
    .o_recover_n_s    (recover_n_s),
    .o_recover_tag    (recover_tag),
    .o_recover_len_err(recover_len_err),
    .i_recover_done   (recover_done),
    .i_out_slot_free  (out_slot_free),
    .i_word_out       (word_out),
    .i_word_success   (word_success),
    .i_word_fallback  (word_fallback),
    .i_word_len_err   (word_len_err),
    .i_word_count     (word_count)
  );

  // ---------------------------------------------------------------------------
  // Stage 1: ingest
  // ---------------------------------------------------------------------------
  logic        ingest_ram_we;
  e_t          ingest_ram_addr;
  gf_t         ingest_ram_wdata;
  gf_t         ingest_syndrome  [NSYM];
  rbar_entry_t ingest_rbar      [NSYM];

  rbl_ingest #(
    .NSYM        (NSYM),
    .FCR         (FCR),
    .FIELD_POLY  (FIELD_POLY),
    .TAG_W       (TAG_W),
    .ADMIT_PERIOD(ADMIT_PERIOD)
  ) u_ingest (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_s_axis_tvalid(i_s_axis_tvalid),
    .o_s_axis_tready(o_s_axis_tready),
    .i_s_axis_tdata (i_s_axis_tdata),
    .i_s_axis_tuser (i_s_axis_tuser),
    .i_s_axis_tlast (i_s_axis_tlast),
    .i_cfg_eta      (cfg_eta),
    .i_cfg_n_s      (cfg_n_s),
    .i_allow        (ingest_allow),
    .o_start        (ingest_start),
    .o_start_tag    (ingest_start_tag),
    .o_start_eta    (ingest_start_eta),
    .o_start_n_s    (ingest_start_n_s),
    .o_complete     (ingest_complete),
    .o_done         (ingest_done),
    .o_len_err      (ingest_len_err),
    .o_ram_we       (ingest_ram_we),
    .o_ram_addr     (ingest_ram_addr),
    .o_ram_wdata    (ingest_ram_wdata),
    .o_syndrome     (ingest_syndrome),
    .o_rbar         (ingest_rbar)
  );

  // ---------------------------------------------------------------------------
  // Word buffers
  // ---------------------------------------------------------------------------
  logic                  reenc_ram_we;
  e_t                    reenc_ram_addr;
  gf_t                   reenc_ram_wdata;
  logic                  recover_ram_re;
  e_t                    recover_ram_addr;
  logic [RAM_DATA_W-1:0] recover_ram_rdata;

  rbl_word_buf u_word_buf (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_ingest_slot  (ingest_slot),
    .i_ingest_we    (ingest_ram_we),
    .i_ingest_addr  (ingest_ram_addr),
    .i_ingest_wdata (ingest_ram_wdata),
    .i_reenc_slot   (reenc_slot),
    .i_reenc_we     (reenc_ram_we),
    .i_reenc_addr   (reenc_ram_addr),
    .i_reenc_wdata  (reenc_ram_wdata),
    .i_recover_slot (recover_slot),
    .i_recover_re   (recover_ram_re),
    .i_recover_addr (recover_ram_addr),
    .o_recover_rdata(recover_ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Stage 2: re-encoder
  // ---------------------------------------------------------------------------
  gf_t reenc_point_x   [                     NSYM];
  gf_t reenc_point_beta[                     NSYM];
  gf_t reenc_flip_beta [ETA_MAX > 0 ? ETA_MAX : 1];
  gf_t reenc_w         [                   NSYM+1];

  rbl_reencoder #(
    .NSYM      (NSYM),
    .ETA_MAX   (ETA_MAX),
    .FCR       (FCR),
    .FIELD_POLY(FIELD_POLY)
  ) u_reencoder (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_start     (reenc_start),
    .o_done      (reenc_done),
    .i_syndrome  (ingest_syndrome),
    .i_rbar      (ingest_rbar),
    .o_ram_we    (reenc_ram_we),
    .o_ram_addr  (reenc_ram_addr),
    .o_ram_wdata (reenc_ram_wdata),
    .o_point_x   (reenc_point_x),
    .o_point_beta(reenc_point_beta),
    .o_flip_beta (reenc_flip_beta),
    .o_w         (reenc_w)
  );

  // ---------------------------------------------------------------------------
  // Stage 3: interpolation and selection
  // ---------------------------------------------------------------------------
  logic interp_done;
  logic vec_valid;
  logic vec_ready;
  vec_t vec_index;
  logic vec_last;
  gf_t  vec_q0       [   T+1];
  gf_t  vec_q1       [   T+1];
  gf_t  interp_w     [NSYM+1];

  logic sel_selected;
  vec_t sel_index;
  gf_t  sel_q0       [   T+1];
  gf_t  sel_q1       [   T+1];

  rbl_interp #(
    .NSYM      (NSYM),
    .ETA_MAX   (ETA_MAX),
    .FIELD_POLY(FIELD_POLY)
  ) u_interp (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_start     (interp_start),
    .i_eta       (interp_eta),
    .o_done      (interp_done),
    .i_point_x   (reenc_point_x),
    .i_point_beta(reenc_point_beta),
    .i_flip_beta (reenc_flip_beta),
    .i_w         (reenc_w),
    .o_vec_valid (vec_valid),
    .i_vec_ready (vec_ready),
    .o_vec_index (vec_index),
    .o_vec_last  (vec_last),
    .o_vec_q0    (vec_q0),
    .o_vec_q1    (vec_q1),
    .o_w         (interp_w)
  );

  rbl_select #(
    .NSYM      (NSYM),
    .FIELD_POLY(FIELD_POLY)
  ) u_select (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_start    (interp_start),
    .i_n_s      (interp_n_s),
    .o_done     (select_done),
    .i_vec_valid(vec_valid),
    .o_vec_ready(vec_ready),
    .i_vec_index(vec_index),
    .i_vec_last (vec_last),
    .i_vec_q0   (vec_q0),
    .i_vec_q1   (vec_q1),
    .o_selected (sel_selected),
    .o_sel_index(sel_index),
    .o_sel_q0   (sel_q0),
    .o_sel_q1   (sel_q1)
  );

  // ---------------------------------------------------------------------------
  // Stage 4: recovery
  // ---------------------------------------------------------------------------
  logic sym_valid;
  gf_t  sym_c;
  gf_t  sym_r;
  logic sym_last;

  rbl_recover #(
    .NSYM      (NSYM),
    .FCR       (FCR),
    .FIELD_POLY(FIELD_POLY)
  ) u_recover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_start    (recover_start),
    .i_n_s      (recover_n_s),
    .o_done     (recover_done),
    .i_q0       (sel_q0),
    .i_q1       (sel_q1),
    .i_w        (interp_w),
    .o_ram_re   (recover_ram_re),
    .o_ram_addr (recover_ram_addr),
    .i_ram_rdata(recover_ram_rdata),
    .o_sym_valid(sym_valid),
    .o_sym_c    (sym_c),
    .o_sym_r    (sym_r),
    .o_sym_last (sym_last)
  );

  // ---------------------------------------------------------------------------
  // Stages 4 and 5: output check and streamer
  // ---------------------------------------------------------------------------
  rbl_outcheck #(
    .NSYM      (NSYM),
    .FCR       (FCR),
    .FIELD_POLY(FIELD_POLY),
    .TAG_W     (TAG_W)
  ) u_outcheck (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_start        (recover_start),
    .i_n_s          (recover_n_s),
    .i_tag          (recover_tag),
    .i_len_err      (recover_len_err),
    .i_selected     (sel_selected),
    .i_vec_index    (sel_index),
    .i_sym_valid    (sym_valid),
    .i_sym_c        (sym_c),
    .i_sym_r        (sym_r),
    .i_sym_last     (sym_last),
    .o_slot_free    (out_slot_free),
    .o_m_axis_tvalid(o_m_axis_tvalid),
    .i_m_axis_tready(i_m_axis_tready),
    .o_m_axis_tdata (o_m_axis_tdata),
    .o_m_axis_tuser (o_m_axis_tuser),
    .o_m_axis_tlast (o_m_axis_tlast),
    .o_word_out     (word_out),
    .o_word_success (word_success),
    .o_word_fallback(word_fallback),
    .o_word_len_err (word_len_err),
    .o_word_count   (word_count)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // reset
  logic [1:0] reset_history_r;
  logic       tlast_taken_r;

  always_ff @(posedge i_clk) begin
    reset_history_r <= {reset_history_r[0], i_rst_n};
    tlast_taken_r   <= i_s_axis_tvalid && o_s_axis_tready && i_s_axis_tlast;
  end

  a_in_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_s_axis_tready && !o_m_axis_tvalid && !o_pready);

  // A beat can be taken in the cycle in which i_rst_n rises. If it carries
  // tlast, its fill symbols hold tready low from the next cycle.
  a_ready_at_reset_rise :
  assert property (@(posedge i_clk) i_rst_n && !reset_history_r[0] |-> o_s_axis_tready && o_pready);

  a_ready_after_reset :
  assert property (@(posedge i_clk)
    i_rst_n && reset_history_r == 2'b01 |-> o_pready && o_s_axis_tready == !tlast_taken_r);

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axis_tvalid && !i_m_axis_tready |=> o_m_axis_tvalid
      && $stable(
    o_m_axis_tdata
  ) && $stable(
    o_m_axis_tuser
  ) && $stable(
    o_m_axis_tlast
  ));

  // hand-off to interpolation
  // The interpolator copies the re-encoder's results in the cycle after its
  // start, so they must still hold then.
  localparam int FLIP_COUNT = ETA_MAX > 0 ? ETA_MAX : 1;

  logic [(3 * NSYM + FLIP_COUNT + 1)*GF_W-1:0] reenc_results;

  always_comb begin
    for (int index = 0; index < NSYM; index++) begin
      reenc_results[index*GF_W+:GF_W]        = reenc_point_x[index];
      reenc_results[(NSYM+index)*GF_W+:GF_W] = reenc_point_beta[index];
    end
    for (int index = 0; index <= NSYM; index++) begin
      reenc_results[(2*NSYM+index)*GF_W+:GF_W] = reenc_w[index];
    end
    for (int index = 0; index < FLIP_COUNT; index++) begin
      reenc_results[(3*NSYM+1+index)*GF_W+:GF_W] = reenc_flip_beta[index];
    end
  end

  a_reenc_results_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) interp_start |=> $stable(reenc_results));

  // stage 3 timing
  // Stage 3 ends within F + 6 + 2^ETA C cycles of its start, where F bounds
  // the forward steps and C is the count of one vector on L lanes.
  localparam int FORWARD_MAX = (NSYM / 2) * (NSYM / 2 + 2) + 5 * NSYM;
  localparam int COUNT_LANES = (CODE_N + NSYM / 2 + 6) / (NSYM / 2 + 7);
  localparam int COUNT_CYCLES = (CODE_N + COUNT_LANES - 1) / COUNT_LANES;
  localparam int STAGE3_BUDGET = NSYM <= 16 ? 340 : 960;

  if (FORWARD_MAX + 6 + (1 << ETA_MAX) * COUNT_CYCLES > STAGE3_BUDGET) begin : g_stage3_over
    $error("stage 3 bound exceeds its budget");
  end

  logic        interp_pending_r;
  logic        stage3_open_r;
  int unsigned stage3_cycles_r;
  int unsigned stage3_bound_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      interp_pending_r <= 1'b0;
    end else if (interp_start) begin
      interp_pending_r <= 1'b1;
    end else if (interp_done) begin
      interp_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage3_open_r <= 1'b0;
    end else if (interp_start) begin
      stage3_open_r <= 1'b1;
    end else if (select_done) begin
      stage3_open_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (interp_start) begin
      stage3_cycles_r <= 1;
      stage3_bound_r  <= FORWARD_MAX + 6 + (1 << interp_eta) * COUNT_CYCLES;
    end else if (stage3_open_r) begin
      stage3_cycles_r <= stage3_cycles_r + 1;
    end
  end

  // interpolation ends before selection counts its last vector
  a_interp_before_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) select_done |-> !interp_pending_r);

  a_stage3_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage3_open_r |-> stage3_cycles_r <= stage3_bound_r);

  // codewords out
  // Symbols leave in descending e, so Horner steps by alpha^(FCR+m) give the
  // syndromes of the output word.
  gf_t  out_syndrome_r[NSYM];
  logic out_first_r;
  logic out_data;
  logic out_zero;

  assign out_data = o_m_axis_tvalid && i_m_axis_tready && !o_m_axis_tlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_first_r <= 1'b1;
    end else if (o_m_axis_tvalid && i_m_axis_tready) begin
      out_first_r <= o_m_axis_tlast;
    end
  end

  for (genvar m = 0; m < NSYM; m++) begin : g_out_syndrome
    localparam gf_t ROOT = gf_alpha_pow(FCR + m, FIELD_POLY);

    always_ff @(posedge i_clk) begin
      if (out_data) begin
        out_syndrome_r[m] <= (out_first_r ? '0 : gf_mul(out_syndrome_r[m], ROOT, FIELD_POLY)) ^
          o_m_axis_tdata[GF_W-1:0];
      end
    end
  end

  always_comb begin
    out_zero = 1'b1;
    for (int m = 0; m < NSYM; m++) begin
      if (out_syndrome_r[m] != '0) out_zero = 1'b0;
    end
  end

  a_success_codeword :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axis_tvalid && o_m_axis_tlast && o_m_axis_tdata[STATUS_SUCCESS_BIT] |-> out_zero);
`endif

endmodule
