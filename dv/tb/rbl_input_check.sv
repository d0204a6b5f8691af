// =============================================================================
// rbl_input_check.sv : input ready and pacing rules at the ports
// =============================================================================

// Frame lengths come from the NS writes seen on the APB bus. The stage 3
// start pulse is read because the ports cannot show when a word has left the
// re-encoder.
module rbl_input_check
  import rbl_types_pkg::*;
  import rbl_tb_pkg::*;
(
  input logic                  i_clk,
  input logic                  i_rst_n,
  input int unsigned           i_cycle,
  input logic                  i_s_tvalid,
  input logic                  i_s_tready,
  input logic                  i_s_tlast,
  input logic                  i_m_tvalid,
  input logic                  i_m_tready,
  input logic                  i_m_tlast,
  input logic                  i_psel,
  input logic                  i_penable,
  input logic                  i_pwrite,
  input logic [APB_ADDR_W-1:0] i_paddr,
  input logic [APB_DATA_W-1:0] i_pwdata,
  input logic [APB_STRB_W-1:0] i_pstrb,
  input logic                  i_interp_start
);

  localparam int RISE_AFTER_SYMBOL     = 6;
  localparam int RISE_AFTER_COMPLETION = 3;
  localparam int RISE_AFTER_DROP       = 1;

  // Cycles after a word starts stage 3 in which the first beat two frames
  // later may still be refused. The interface gives no figure for it.
  localparam int REENCODER_SLACK = 3;

  typedef enum int {
    INPUT_IDLE,
    INPUT_BODY,
    INPUT_DROP
  } input_state_e;

  typedef enum int {
    CAUSE_NONE,
    CAUSE_FILL,
    CAUSE_PACING,
    CAUSE_ENDING,
    CAUSE_BUSY,
    CAUSE_COUNT
  } cause_e;

  // ---------------------------------------------------------------------------
  // Port-level state
  // ---------------------------------------------------------------------------
  input_state_e state         = INPUT_IDLE;
  int           position      = 0;
  int           frame_ns      = 255;
  int           fill_left     = 0;
  int           in_flight     = 0;
  int           ns_register   = 255;
  bit           setup_seen    = 1'b0;
  bit           have_previous = 1'b0;
  int unsigned  previous_done = 0;
  int unsigned  last_symbol   = 0;
  int unsigned  drop_end      = 0;
  int           words_started = 0;
  int unsigned  stage3_cycle[$];
  logic         ready_at_edge = 1'b0;
  logic         reset_at_edge = 1'b1;
  logic         ready_before  = 1'b0;
  bit           taken_before  = 1'b0;
  bit           reset_before  = 1'b1;

  // ---------------------------------------------------------------------------
  // Tallies
  // ---------------------------------------------------------------------------
  int unsigned low_cycles[CAUSE_COUNT];
  int unsigned violations        = 0;
  int unsigned completions       = 0;
  int unsigned early_completions = 0;
  int unsigned pending           = 0;
  int unsigned early_at_opening  = 0;
  int unsigned window_hits       = 0;
  int unsigned held_cycles       = 0;
  int unsigned opening_stalls    = 0;
  int unsigned exact_rises       = 0;
  int unsigned busy_refusals     = 0;
  int unsigned early_when_full   = 0;
  int unsigned status_meetings   = 0;
  int unsigned drop_resets       = 0;
  int unsigned fill_resets       = 0;
  int unsigned pending_resets    = 0;
  bit          early_last        = 1'b0;
  bit          trace             = 1'b0;
  string       reset_in          = "";

  initial begin
    foreach (low_cycles[i]) low_cycles[i] = 0;
    trace = $test$plusargs("input_trace");
    void'($value$plusargs("reset_in=%s", reset_in));
    if (reset_in != "" && reset_in != "drop")
      tb_error($sformatf("unknown +reset_in=%s", reset_in));
  end

  function automatic void violation(string text);
    violations++;
    if (violations <= 12)
      tb_error($sformatf(
               "input cycle %0d: %s (beat %0d of %0d, state %s, %0d words in flight, last completion %0d)",
               i_cycle,
               text,
               position,
               frame_ns,
               state.name(),
               in_flight,
               have_previous ? int'(previous_done) : -1
               ));
  endfunction

  function automatic int unsigned opening();
    return previous_done + ADMIT_PERIOD;
  endfunction

  function automatic int unsigned rise_cycle();
    int unsigned rise;
    rise = last_symbol + RISE_AFTER_SYMBOL;
    if (previous_done + RISE_AFTER_COMPLETION > rise) rise = previous_done + RISE_AFTER_COMPLETION;
    if (drop_end + RISE_AFTER_DROP > rise) rise = drop_end + RISE_AFTER_DROP;
    return rise;
  endfunction

  // The word before the previous one may still hold the re-encoder
  function automatic bit reencoder_held(int unsigned cycle);
    if (words_started < 2) return 1'b0;
    if (stage3_cycle.size() < words_started - 1) return 1'b1;
    return cycle <= stage3_cycle[words_started-2] + REENCODER_SLACK;
  endfunction

  // ---------------------------------------------------------------------------
  // Ready rule
  // ---------------------------------------------------------------------------
  // Returns the cause that forces tready low in this cycle, CAUSE_BUSY where
  // the block may hold it low, or CAUSE_NONE where it must be high.
  function automatic cause_e ready_cause(int unsigned cycle);
    if (fill_left > 0) return CAUSE_FILL;
    case (state)
      INPUT_BODY:
      if (position + 1 == frame_ns - 1 && have_previous && cycle < opening()) return CAUSE_PACING;
      INPUT_IDLE: begin
        if (have_previous && cycle < rise_cycle()) return CAUSE_ENDING;
        if (in_flight >= SLOT_COUNT || reencoder_held(cycle)) return CAUSE_BUSY;
      end
      default: ;
    endcase
    return CAUSE_NONE;
  endfunction

  // ---------------------------------------------------------------------------
  // Beat tracking
  // ---------------------------------------------------------------------------
  function automatic void take_beat(int unsigned cycle);
    bit completes;
    case (state)
      INPUT_IDLE: begin
        early_last = 1'b0;
        frame_ns = ns_register;
        position = 0;
        in_flight++;
        words_started++;
      end
      INPUT_BODY: position++;
      default: begin
        if (i_s_tlast) begin
          drop_end = cycle;
          state    = INPUT_IDLE;
        end
        return;
      end
    endcase
    state     = INPUT_BODY;
    completes = i_s_tlast || position == frame_ns - 1;
    if (!completes) return;

    completions++;
    if (i_m_tvalid && i_m_tready && i_m_tlast) status_meetings++;
    if (position == frame_ns - 1) begin
      if (have_previous && cycle < opening())
        violation($sformatf("beat N_s-1 taken %0d cycles after the previous completion",
                            cycle - previous_done));
      if (have_previous && cycle == opening()) window_hits++;
      previous_done = cycle;
      last_symbol   = cycle;
      drop_end      = cycle;
      state         = i_s_tlast ? INPUT_IDLE : INPUT_DROP;
    end else begin
      early_completions++;
      early_last = 1'b1;
      if (have_previous && cycle + 1 >= opening() && cycle <= opening() + 1) early_at_opening++;
      if (have_previous && cycle < opening()) begin
        pending++;
        previous_done = opening();
      end else begin
        previous_done = cycle;
      end
      fill_left   = frame_ns - 1 - position;
      last_symbol = cycle + fill_left;
      drop_end    = previous_done;
      state       = INPUT_IDLE;
    end
    have_previous = 1'b1;
    if (trace)
      tb_info($sformatf(
              "input word %0d: tlast %0d on beat %0d of %0d in cycle %0d, completion %0d, last symbol %0d",
              words_started - 1,
              i_s_tlast,
              position,
              frame_ns,
              cycle,
              previous_done,
              last_symbol
              ));
  endfunction

  // NS as written through the APB port, applied after a first beat of the
  // same cycle has sampled it
  function automatic void snoop_apb();
    logic [APB_DATA_W-1:0] merged;
    if (!(i_psel && i_penable && setup_seen && i_pwrite && i_paddr == REG_NS)) return;
    merged = APB_DATA_W'(ns_register);
    for (int lane = 0; lane < APB_STRB_W; lane++)
      if (i_pstrb[lane]) merged[8*lane+:8] = i_pwdata[8*lane+:8];
    if (merged >= NSYM + 1 && merged <= 255) ns_register = int'(merged);
  endfunction

  // State of the input met by the first cycle of a reset
  function automatic void note_reset(int unsigned cycle);
    if (state == INPUT_DROP) drop_resets++;
    if (fill_left > 0) fill_resets++;
    if (have_previous && previous_done > cycle) pending_resets++;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle check
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    #0.5;
    ready_at_edge = i_s_tready;
    reset_at_edge = !i_rst_n;
  end

  always @(negedge i_clk) begin
    cause_e cause;
    if (!i_rst_n) begin
      if (!reset_before) note_reset(i_cycle);
      state         = INPUT_IDLE;
      position      = 0;
      fill_left     = 0;
      in_flight     = 0;
      ns_register   = 255;
      setup_seen    = 1'b0;
      have_previous = 1'b0;
      words_started = 0;
      early_last    = 1'b0;
      stage3_cycle.delete();
      reset_before = 1'b1;
    end else begin
      // A reset released at the drive point moves tready inside the cycle.
      if (!reset_at_edge && i_s_tready !== ready_at_edge)
        violation("tready changed inside the cycle, after the inputs moved");
      if (!reset_before && ready_before === 1'b1 && !taken_before && i_s_tready !== 1'b1)
        violation("tready fell without an accepted beat");

      cause = ready_cause(i_cycle);
      if (i_s_tready !== 1'b1) begin
        low_cycles[cause]++;
        if (cause == CAUSE_NONE) violation("tready low without a cause");
        if (cause == CAUSE_PACING && i_s_tvalid) held_cycles++;
        if (cause == CAUSE_BUSY && i_s_tvalid) busy_refusals++;
        if (cause == CAUSE_BUSY && i_s_tvalid && early_last && in_flight >= SLOT_COUNT) begin
          early_when_full++;
          early_last = 1'b0;
        end
      end else if (cause inside {CAUSE_FILL, CAUSE_PACING, CAUSE_ENDING}) begin
        violation($sformatf("tready high in a cycle of %s", cause.name()));
      end
      if (cause == CAUSE_NONE && state == INPUT_IDLE && have_previous && i_cycle == rise_cycle())
        exact_rises++;
      if (state == INPUT_BODY && position + 1 == frame_ns - 1 && have_previous
          && i_cycle == opening() && !i_s_tvalid)
        opening_stalls++;

      if (i_interp_start) stage3_cycle.push_back(i_cycle);
      if (fill_left > 0) fill_left--;
      taken_before = i_s_tvalid && i_s_tready === 1'b1;
      if (taken_before) take_beat(i_cycle);
      if (i_m_tvalid && i_m_tready && i_m_tlast) in_flight--;
      snoop_apb();
      setup_seen   = i_psel && !i_penable;
      ready_before = i_s_tready;
      reset_before = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  function automatic void report();
    tb_info($sformatf(
            "input: %0d completions, %0d early (%0d pending, %0d within a cycle of the opening, %0d followed by a busy block), %0d at the opening, %0d held cycles, %0d stalls at the opening, %0d exact first-beat rises",
            completions,
            early_completions,
            pending,
            early_at_opening,
            early_when_full,
            window_hits,
            held_cycles,
            opening_stalls,
            exact_rises
            ));
    tb_info($sformatf(
            "input tready low: fill %0d, pacing %0d, frame end %0d, busy %0d (%0d refused beats), %0d violations",
            low_cycles[CAUSE_FILL],
            low_cycles[CAUSE_PACING],
            low_cycles[CAUSE_ENDING],
            low_cycles[CAUSE_BUSY],
            busy_refusals,
            violations
            ));
    tb_info($sformatf(
            "input: %0d completing beats met a status beat, resets met %0d dropping, %0d filling, %0d pending",
            status_meetings,
            drop_resets,
            fill_resets,
            pending_resets
            ));
    if (completions == 0) tb_error("input check saw no completed frame");
    if (reset_in == "drop" && drop_resets == 0) tb_error("no reset met a frame dropping beats");
  endfunction

endmodule
