// =============================================================================
// rbl_outcheck.sv : output syndrome check, output buffer and streamer
// =============================================================================

module rbl_outcheck
  import rbl_gf_pkg::*;
  import rbl_types_pkg::*;
#(
  parameter int       NSYM       = 16,
  parameter int       FCR        = 0,
  parameter gf_poly_t FIELD_POLY = 9'h11D,
  parameter int       TAG_W      = 8
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic             i_start,
  input ns_t              i_n_s,
  input logic [TAG_W-1:0] i_tag,
  input logic             i_len_err,
  input logic             i_selected,
  input vec_t             i_vec_index,

  input logic i_sym_valid,
  input gf_t  i_sym_c,
  input gf_t  i_sym_r,
  input logic i_sym_last,

  output logic o_slot_free,

  output logic                  o_m_axis_tvalid,
  input  logic                  i_m_axis_tready,
  output logic [OUT_DATA_W-1:0] o_m_axis_tdata,
  output logic [     TAG_W-1:0] o_m_axis_tuser,
  output logic                  o_m_axis_tlast,

  output logic   o_word_out,
  output logic   o_word_success,
  output logic   o_word_fallback,
  output logic   o_word_len_err,
  output count_t o_word_count
);

  localparam int OUT_SLOT_W = $clog2(OUT_SLOT_COUNT);
  localparam int WORD_W = 2 * GF_W;
  localparam int SKID_DEPTH = 2;
  localparam int SKID_W = $clog2(SKID_DEPTH + 1);

  typedef logic [OUT_SLOT_W-1:0] out_slot_t;
  typedef logic [SKID_W-1:0] skid_count_t;

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_FILL,
    SLOT_READY,
    SLOT_STREAM
  } slot_state_e;

  typedef struct packed {
    logic                  last;
    logic [TAG_W-1:0]      tag;
    logic [OUT_DATA_W-1:0] data;
  } beat_t;

  // ---------------------------------------------------------------------------
  // Slot pointers and states
  // ---------------------------------------------------------------------------
  slot_state_e slot_state_r    [OUT_SLOT_COUNT];
  slot_state_e slot_state_nxt  [OUT_SLOT_COUNT];

  out_slot_t   start_slot_r;
  out_slot_t   check_slot_r;
  out_slot_t   fetch_slot_r;
  out_slot_t   drain_slot_r;

  logic        verdict_valid_r;
  logic        fetch_go;
  logic        fetch_first;
  logic        status_out;

  always_comb begin
    for (int slot = 0; slot < OUT_SLOT_COUNT; slot++) begin
      slot_state_nxt[slot] = slot_state_r[slot];
      if (i_start && start_slot_r == out_slot_t'(slot)) begin
        slot_state_nxt[slot] = SLOT_FILL;
      end
      if (verdict_valid_r && check_slot_r == out_slot_t'(slot)) begin
        slot_state_nxt[slot] = SLOT_READY;
      end
      if (fetch_first && fetch_slot_r == out_slot_t'(slot)) begin
        slot_state_nxt[slot] = SLOT_STREAM;
      end
      if (status_out && drain_slot_r == out_slot_t'(slot)) begin
        slot_state_nxt[slot] = SLOT_FREE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < OUT_SLOT_COUNT; slot++) begin
        slot_state_r[slot] <= SLOT_FREE;
      end
      start_slot_r <= '0;
      check_slot_r <= '0;
      drain_slot_r <= '0;
    end else begin
      slot_state_r <= slot_state_nxt;
      if (i_start) start_slot_r <= start_slot_r + 1'b1;
      if (verdict_valid_r) check_slot_r <= check_slot_r + 1'b1;
      if (status_out) drain_slot_r <= drain_slot_r + 1'b1;
    end
  end

  assign o_slot_free = (slot_state_r[start_slot_r] == SLOT_FREE);

  // ---------------------------------------------------------------------------
  // Word context
  // ---------------------------------------------------------------------------
  e_t                       context_last_e  [OUT_SLOT_COUNT];
  logic         [TAG_W-1:0] context_tag     [OUT_SLOT_COUNT];
  status_beat_t             context_status  [OUT_SLOT_COUNT];

  logic                     verdict_success;
  count_t                   diff_count_r;

  // No reset here. The context is written at start and at the verdict and
  // read only after the verdict.
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      context_last_e[start_slot_r]           <= e_t'(i_n_s - 1'b1);
      context_tag[start_slot_r]              <= i_tag;
      context_status[start_slot_r].len_err   <= i_len_err;
      context_status[start_slot_r].selected  <= i_selected;
      context_status[start_slot_r].vec_index <= i_selected ? i_vec_index : '0;
    end
    if (verdict_valid_r) begin
      context_status[check_slot_r].success  <= verdict_success;
      context_status[check_slot_r].fallback <= !verdict_success;
      context_status[check_slot_r].count    <= verdict_success ? diff_count_r : '0;
    end
  end

  // ===========================================================================
  // Check
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Symbol input register
  // ---------------------------------------------------------------------------
  logic sym_valid_r;
  gf_t  sym_c_r;
  gf_t  sym_r_r;
  logic sym_last_r;
  e_t   sym_e_r;
  logic sym_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sym_valid_r     <= 1'b0;
      sym_last_r      <= 1'b0;
      verdict_valid_r <= 1'b0;
      sym_e_r         <= '0;
    end else begin
      sym_valid_r     <= i_sym_valid;
      verdict_valid_r <= sym_valid_r && sym_last_r;
      if (i_sym_valid) sym_last_r <= i_sym_last;
      if (sym_valid_r) sym_e_r <= sym_last_r ? '0 : sym_e_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sym_valid) begin
      sym_c_r <= i_sym_c;
      sym_r_r <= i_sym_r;
    end
  end

  assign sym_first = (sym_e_r == '0);

  // ---------------------------------------------------------------------------
  // Syndrome accumulators
  // ---------------------------------------------------------------------------
  // The stream runs in ascending e, so the Horner constants are the inverse
  // roots. Each accumulator ends as a nonzero multiple of its syndrome.
  // The accumulators and the change count are reset although the first symbol
  // discards their old value, because synthesis can fold that discard into
  // logic that a gate-level simulation cannot resolve from an unknown start.
  gf_t             syndrome_r       [NSYM];
  logic [NSYM-1:0] syndrome_nonzero;

  for (genvar m = 0; m < NSYM; m++) begin : g_syndrome
    localparam gf_t HORNER = gf_alpha_pow(-(FCR + m), FIELD_POLY);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        syndrome_r[m] <= '0;
      end else if (sym_valid_r) begin
        syndrome_r[m] <= (sym_first ? '0 : gf_mul(syndrome_r[m], HORNER, FIELD_POLY)) ^ sym_c_r;
      end
    end

    assign syndrome_nonzero[m] = (syndrome_r[m] != '0);
  end

  // ---------------------------------------------------------------------------
  // Changed symbols and verdict
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diff_count_r <= '0;
    end else if (sym_valid_r) begin
      diff_count_r <= (sym_first ? '0 : diff_count_r) + count_t'(sym_c_r != sym_r_r);
    end
  end

  assign verdict_success = context_status[check_slot_r].selected && !(|syndrome_nonzero);

  // ===========================================================================
  // Output buffer
  // ===========================================================================
  logic                      fetch_read;
  e_t                        fetch_e;
  logic [        WORD_W-1:0] ram_rdata  [OUT_SLOT_COUNT];
  logic [OUT_SLOT_COUNT-1:0] ram_en;
  logic [OUT_SLOT_COUNT-1:0] ram_we;
  e_t                        ram_addr   [OUT_SLOT_COUNT];

  // Only a FILL slot takes the check's writes, and the streamer reads only
  // READY and STREAM slots.
  always_comb begin
    for (int slot = 0; slot < OUT_SLOT_COUNT; slot++) begin
      if (slot_state_r[slot] == SLOT_FILL) begin
        ram_en[slot]   = sym_valid_r && check_slot_r == out_slot_t'(slot);
        ram_we[slot]   = ram_en[slot];
        ram_addr[slot] = sym_e_r;
      end else begin
        ram_en[slot]   = fetch_read && fetch_slot_r == out_slot_t'(slot);
        ram_we[slot]   = 1'b0;
        ram_addr[slot] = fetch_e;
      end
    end
  end

  for (genvar slot = 0; slot < OUT_SLOT_COUNT; slot++) begin : g_slot
    rbl_ram_sp #(
      .ADDR_W(E_W),
      .DATA_W(WORD_W)
    ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en[slot]),
      .i_we   (ram_we[slot]),
      .i_addr (ram_addr[slot]),
      .i_wdata({sym_c_r, sym_r_r}),
      .i_wmask({WORD_W{1'b1}}),
      .o_rdata(ram_rdata[slot])
    );
  end

  // ===========================================================================
  // Streamer
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Fetch
  // ---------------------------------------------------------------------------
  logic        fetch_active_r;
  logic        fetch_status_r;
  e_t          fetch_e_r;
  logic        fetch_item;
  logic        fetch_is_status;

  logic        pending_r;
  logic        pending_status_r;
  out_slot_t   pending_slot_r;

  skid_count_t skid_count_r;
  logic        skid_pop;

  assign fetch_item = fetch_active_r || (slot_state_r[fetch_slot_r] == SLOT_READY);
  assign fetch_is_status = fetch_active_r && fetch_status_r;
  assign fetch_e = fetch_active_r ? fetch_e_r : context_last_e[fetch_slot_r];
  assign fetch_first = fetch_go && !fetch_active_r;

  // The RAM is read in every cycle with a symbol to fetch, whether or not the
  // skid buffer has room, so the sink ready never reaches the macro pins.
  // The data of a read that was not counted is dropped.
  assign fetch_read = fetch_item && !fetch_is_status;
  assign fetch_go   = fetch_item
                   && (skid_count_r + skid_count_t'(pending_r) < skid_count_t'(SKID_DEPTH)
                       || skid_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_active_r   <= 1'b0;
      fetch_status_r   <= 1'b0;
      fetch_slot_r     <= '0;
      pending_r        <= 1'b0;
      pending_status_r <= 1'b0;
      pending_slot_r   <= '0;
    end else begin
      pending_r <= fetch_go;
      if (fetch_go) begin
        pending_status_r <= fetch_is_status;
        pending_slot_r   <= fetch_slot_r;
        if (fetch_is_status) begin
          fetch_active_r <= 1'b0;
          fetch_status_r <= 1'b0;
          fetch_slot_r   <= fetch_slot_r + 1'b1;
        end else begin
          fetch_active_r <= 1'b1;
          fetch_status_r <= (fetch_e == '0);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_go) fetch_e_r <= fetch_e - 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Beat assembly
  // ---------------------------------------------------------------------------
  beat_t                     push_beat;
  status_beat_t              push_status;
  logic         [WORD_W-1:0] push_word;

  always_comb begin
    push_status   = context_status[pending_slot_r];
    push_word     = ram_rdata[pending_slot_r];
    push_beat.tag = context_tag[pending_slot_r];
    if (pending_status_r) begin
      push_beat.last = 1'b1;
      push_beat.data = push_status;
    end else begin
      push_beat.last = 1'b0;
      push_beat.data = OUT_DATA_W'(push_status.success ? push_word[WORD_W-1:GF_W]
                                                       : push_word[GF_W-1:0]);
    end
  end

  // ---------------------------------------------------------------------------
  // Skid buffer
  // ---------------------------------------------------------------------------
  // Entry 0 is the head and drives the stream directly.
  beat_t skid_beat_r[SKID_DEPTH];

  assign skid_pop = o_m_axis_tvalid && i_m_axis_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_count_r <= '0;
    end else begin
      skid_count_r <= skid_count_r - skid_count_t'(skid_pop) + skid_count_t'(pending_r);
    end
  end

  // Entries are reset so that the stream outputs are known out of reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_beat_r[0] <= '0;
      skid_beat_r[1] <= '0;
    end else if (skid_pop) begin
      skid_beat_r[0] <= skid_beat_r[1];
      if (skid_count_r == skid_count_t'(1)) skid_beat_r[0] <= push_beat;
      if (skid_count_r == skid_count_t'(2)) skid_beat_r[1] <= push_beat;
    end else if (pending_r) begin
      if (skid_count_r == '0) skid_beat_r[0] <= push_beat;
      else skid_beat_r[1] <= push_beat;
    end
  end

  assign o_m_axis_tvalid = i_rst_n && (skid_count_r != '0);
  assign o_m_axis_tdata  = skid_beat_r[0].data;
  assign o_m_axis_tuser  = skid_beat_r[0].tag;
  assign o_m_axis_tlast  = skid_beat_r[0].last;

  // ---------------------------------------------------------------------------
  // Word completion
  // ---------------------------------------------------------------------------
  assign status_out      = skid_pop && skid_beat_r[0].last;
  assign o_word_out      = status_out;
  assign o_word_success  = skid_beat_r[0].data[STATUS_SUCCESS_BIT];
  assign o_word_fallback = skid_beat_r[0].data[STATUS_FALLBACK_BIT];
  assign o_word_len_err  = skid_beat_r[0].data[STATUS_LEN_ERR_BIT];
  assign o_word_count    = skid_beat_r[0].data[STATUS_COUNT_LSB+:COUNT_W];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int BEAT_COUNT_W = NS_W + 1;
  localparam int STAGE_BUDGET = 16;

  // status beat constants against the fields of status_beat_t
  localparam status_beat_t SUCCESS_FIELD = '{success: 1'b1, default: '0};
  localparam status_beat_t FALLBACK_FIELD = '{fallback: 1'b1, default: '0};
  localparam status_beat_t LEN_ERR_FIELD = '{len_err: 1'b1, default: '0};
  localparam status_beat_t SELECTED_FIELD = '{selected: 1'b1, default: '0};
  localparam status_beat_t VEC_FIELD = '{vec_index: '1, default: '0};
  localparam status_beat_t COUNT_FIELD = '{count: '1, default: '0};

  localparam bit STATUS_FLAGS_OK =
      OUT_DATA_W'(SUCCESS_FIELD) == OUT_DATA_W'(1) << STATUS_SUCCESS_BIT
      && OUT_DATA_W'(FALLBACK_FIELD) == OUT_DATA_W'(1) << STATUS_FALLBACK_BIT
      && OUT_DATA_W'(LEN_ERR_FIELD) == OUT_DATA_W'(1) << STATUS_LEN_ERR_BIT
      && OUT_DATA_W'(SELECTED_FIELD) == OUT_DATA_W'(1) << STATUS_SELECTED_BIT;
  localparam bit STATUS_FIELDS_OK =
      OUT_DATA_W'(VEC_FIELD) == OUT_DATA_W'((1 << VEC_W) - 1) << STATUS_VEC_LSB
      && OUT_DATA_W'(COUNT_FIELD) == OUT_DATA_W'((1 << COUNT_W) - 1) << STATUS_COUNT_LSB;

  localparam int STATUS_W = $bits(status_beat_t);

  if (STATUS_W != OUT_DATA_W || !STATUS_FLAGS_OK || !STATUS_FIELDS_OK) begin : g_bad_status_layout
    $error("status bit constants do not match status_beat_t");
  end

  // start cycle and length of the word in each slot
  int unsigned cycle_r;
  int unsigned start_cycle_r[OUT_SLOT_COUNT];
  ns_t         start_n_s_r  [OUT_SLOT_COUNT];
  int unsigned stage_cycles;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= 0;
    end else begin
      cycle_r <= cycle_r + 1;
    end
    if (i_start) begin
      start_cycle_r[start_slot_r] <= cycle_r;
      start_n_s_r[start_slot_r]   <= i_n_s;
    end
  end

  assign stage_cycles = cycle_r - start_cycle_r[check_slot_r];

  logic  [BEAT_COUNT_W-1:0] symbol_beats_r;
  logic                     stalled_r;
  beat_t                    stalled_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      symbol_beats_r <= '0;
    end else if (skid_pop) begin
      symbol_beats_r <= o_m_axis_tlast ? '0 : symbol_beats_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    stalled_r      <= i_rst_n && o_m_axis_tvalid && !i_m_axis_tready;
    stalled_beat_r <= {o_m_axis_tlast, o_m_axis_tuser, o_m_axis_tdata};
  end

  a_axis_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stalled_r |-> o_m_axis_tvalid && {o_m_axis_tlast, o_m_axis_tuser, o_m_axis_tdata} == stalled_beat_r);

  a_start_into_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_slot_free && !i_sym_valid);

  a_symbol_into_filling_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sym_valid_r |-> slot_state_r[check_slot_r] == SLOT_FILL);

  a_no_write_while_streaming :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sym_valid_r |-> !(fetch_item && check_slot_r == fetch_slot_r));

  a_symbols_match_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sym_valid_r && sym_last_r |-> sym_e_r == context_last_e[check_slot_r]);

  a_skid_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(skid_count_r) + int'(pending_r) <= SKID_DEPTH
      && !(pending_r && !skid_pop && skid_count_r == skid_count_t'(SKID_DEPTH)));

  a_fetch_reads_finished_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fetch_read |-> slot_state_r[fetch_slot_r] inside {SLOT_READY, SLOT_STREAM});

  a_status_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    status_out |-> slot_state_r[drain_slot_r] == SLOT_STREAM
      && o_m_axis_tuser == context_tag[drain_slot_r]);

  a_one_status_per_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    skid_pop |-> o_m_axis_tlast == (symbol_beats_r == BEAT_COUNT_W'(context_last_e[drain_slot_r]) + 1'b1));

  a_fetch_behind_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fetch_active_r |-> slot_state_r[fetch_slot_r] == SLOT_STREAM);

  a_slots_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_state_r[drain_slot_r] == SLOT_FREE |->
      slot_state_r[drain_slot_r+1'b1] == SLOT_FREE && start_slot_r == drain_slot_r);

  // Recovery and output check share the stage budget of N_s + 16 cycles,
  // which ends with the verdict.
  a_stage_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_state_r[check_slot_r] == SLOT_FILL
      |-> stage_cycles <= int'(start_n_s_r[check_slot_r]) + STAGE_BUDGET);
`endif

endmodule
