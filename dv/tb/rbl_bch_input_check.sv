// =============================================================================
// rbl_bch_input_check.sv : BCH input ready and pacing rules at the ports
// =============================================================================

// Only the ports are read, so the wait for a free codeblock slot is checked
// loosely. Before a first beat tready may stay low while any codeblock is in
// flight, and once none is it must be high from INGEST_TAIL + 2 cycles after
// the end of the previous codeblock and two cycles after the last status beat.
module rbl_bch_input_check
  import rbl_bch_pkg::*;
  import rbl_tb_pkg::tb_error;
  import rbl_tb_pkg::tb_info;
(
  input logic        i_clk,
  input logic        i_rst_n,
  input int unsigned i_cycle,
  input logic        i_s_tvalid,
  input logic        i_s_tready,
  input logic        i_s_tlast,
  input logic        i_m_tvalid,
  input logic        i_m_tready,
  input logic        i_m_tlast
);

  typedef enum int {
    INPUT_IDLE,
    INPUT_BODY,
    INPUT_DROP
  } input_state_e;

  typedef enum int {
    CAUSE_NONE,
    CAUSE_FILL,
    CAUSE_PACING,
    CAUSE_SLOT,
    CAUSE_COUNT
  } cause_e;

  // ---------------------------------------------------------------------------
  // Port-level state
  // ---------------------------------------------------------------------------
  input_state_e state         = INPUT_IDLE;
  int           position      = 0;
  int           fill_left     = 0;
  int           in_flight     = 0;
  bit           have_previous = 1'b0;
  int unsigned  previous_done = 0;
  int unsigned  block_end     = 0;
  int unsigned  last_status   = 0;
  logic         ready_at_edge = 1'b0;
  logic         reset_at_edge = 1'b1;
  logic         ready_before  = 1'b0;
  bit           taken_before  = 1'b0;
  bit           reset_before  = 1'b1;
  int           slot_wait     = 0;
  bit           trace         = 1'b0;

  // ---------------------------------------------------------------------------
  // Tallies
  // ---------------------------------------------------------------------------
  int unsigned low_cycles[CAUSE_COUNT];
  int unsigned violations        = 0;
  int unsigned completions       = 0;
  int unsigned early_completions = 0;
  int unsigned late_completions  = 0;
  int unsigned pending           = 0;
  int unsigned window_hits       = 0;
  int unsigned held_cycles       = 0;
  int unsigned free_refusals     = 0;
  int          slot_wait_max     = 0;

  initial begin
    foreach (low_cycles[i]) low_cycles[i] = 0;
    trace = $test$plusargs("input_trace");
  end

  function automatic void violation(string text);
    violations++;
    if (violations <= 12)
      tb_error($sformatf("input cycle %0d: %s (beat %0d, state %s, %0d in flight, last completion %0d)",
                         i_cycle, text, position, state.name(), in_flight,
                         have_previous ? int'(previous_done) : -1));
  endfunction

  function automatic int unsigned opening();
    return previous_done + ADMIT_PERIOD;
  endfunction

  // ---------------------------------------------------------------------------
  // Ready rule
  // ---------------------------------------------------------------------------
  // CAUSE_FILL and CAUSE_PACING force tready low, CAUSE_SLOT allows it low and
  // CAUSE_NONE requires it high.
  function automatic cause_e ready_cause(int unsigned cycle);
    int unsigned settled;
    if (fill_left > 0) return CAUSE_FILL;
    case (state)
      INPUT_BODY:
      if (position + 1 == BEATS - 1 && have_previous && cycle < opening()) return CAUSE_PACING;
      INPUT_IDLE: begin
        if (in_flight > 0) return CAUSE_SLOT;
        settled = block_end + INGEST_TAIL + 1;
        if (last_status + 1 > settled) settled = last_status + 1;
        if (have_previous && cycle <= settled) return CAUSE_SLOT;
      end
      default: ;
    endcase
    return CAUSE_NONE;
  endfunction

  // ---------------------------------------------------------------------------
  // Beat tracking
  // ---------------------------------------------------------------------------
  function automatic void take_beat(int unsigned cycle);
    case (state)
      INPUT_IDLE: begin
        position = 0;
        in_flight++;
      end
      INPUT_BODY: position++;
      default: begin
        if (i_s_tlast) begin
          block_end = cycle;
          state     = INPUT_IDLE;
        end
        return;
      end
    endcase
    state = INPUT_BODY;
    if (!i_s_tlast && position != BEATS - 1) return;

    completions++;
    if (position == BEATS - 1) begin
      if (have_previous && cycle < opening())
        violation($sformatf("beat 7 taken %0d cycles after the previous completion",
                            cycle - previous_done));
      if (have_previous && cycle == opening()) window_hits++;
      previous_done = cycle;
      block_end     = cycle;
      if (!i_s_tlast) late_completions++;
      state = i_s_tlast ? INPUT_IDLE : INPUT_DROP;
    end else begin
      early_completions++;
      if (have_previous && cycle < opening()) begin
        pending++;
        previous_done = opening();
      end else begin
        previous_done = cycle;
      end
      fill_left = BEATS - 1 - position;
      block_end = cycle + fill_left;
      state     = INPUT_IDLE;
    end
    have_previous = 1'b1;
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
    if (!i_rst_n || reset_at_edge) begin
      // The cycle in which i_rst_n rises still shows the reset state.
      state         = INPUT_IDLE;
      position      = 0;
      fill_left     = 0;
      in_flight     = 0;
      have_previous = 1'b0;
      slot_wait     = 0;
      reset_before  = 1'b1;
    end else begin
      if ($isunknown(i_s_tready)) violation("tready unknown");
      if (i_s_tready !== ready_at_edge) violation("tready changed inside the cycle");
      if (!reset_before && ready_before === 1'b1 && !taken_before && i_s_tready !== 1'b1)
        violation("tready fell without an accepted beat");

      cause = ready_cause(i_cycle);
      if (i_s_tready !== 1'b1) begin
        low_cycles[cause]++;
        if (cause == CAUSE_NONE) violation("tready low without a cause");
        if (cause == CAUSE_PACING && i_s_tvalid) held_cycles++;
        if (cause == CAUSE_SLOT && i_s_tvalid) begin
          slot_wait++;
          if (slot_wait > slot_wait_max) slot_wait_max = slot_wait;
          if (trace && slot_wait % 50 == 1)
            tb_info($sformatf("first beat refused for %0d cycles in cycle %0d, %0d in flight, end of the previous codeblock %0d",
                              slot_wait, i_cycle, in_flight, block_end));
          if (in_flight < SLOT_COUNT) free_refusals++;
        end
      end else begin
        slot_wait = 0;
        if (cause inside {CAUSE_FILL, CAUSE_PACING})
          violation($sformatf("tready high in a cycle of %s", cause.name()));
      end

      if (fill_left > 0) fill_left--;
      taken_before = i_s_tvalid === 1'b1 && i_s_tready === 1'b1;
      if (taken_before) take_beat(i_cycle);
      if (i_m_tvalid === 1'b1 && i_m_tready && i_m_tlast === 1'b1) begin
        in_flight--;
        last_status = i_cycle;
      end
      ready_before = i_s_tready;
      reset_before = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  function automatic void report();
    tb_info($sformatf("input: %0d completions, %0d early (%0d pending), %0d late, %0d at the opening, %0d held cycles",
                      completions, early_completions, pending, late_completions, window_hits,
                      held_cycles));
    tb_info($sformatf("input tready low: fill %0d, pacing %0d, slot %0d (%0d with a slot free, longest wait %0d), %0d violations",
                      low_cycles[CAUSE_FILL], low_cycles[CAUSE_PACING], low_cycles[CAUSE_SLOT],
                      free_refusals, slot_wait_max, violations));
    if (completions == 0) tb_error("input check saw no completed codeblock");
  endfunction

endmodule
