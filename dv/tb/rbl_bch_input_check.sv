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
  import rbl_tb_check_pkg::*;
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
    CAUSE_NONE,
    CAUSE_FILL,
    CAUSE_PACING,
    CAUSE_SLOT,
    CAUSE_COUNT
  } cause_e;

  // ---------------------------------------------------------------------------
  // Port-level state
  // ---------------------------------------------------------------------------
  rbl_tb_input_port port = new(ADMIT_PERIOD, BEATS);

  int unsigned block_end = 0;
  int unsigned last_status = 0;
  int slot_wait = 0;
  bit trace = 1'b0;

  // ---------------------------------------------------------------------------
  // Tallies
  // ---------------------------------------------------------------------------
  int unsigned low_cycles[CAUSE_COUNT];
  int unsigned late_completions = 0;
  int unsigned held_cycles = 0;
  int unsigned free_refusals = 0;
  int slot_wait_max = 0;

  initial begin
    foreach (low_cycles[i]) low_cycles[i] = 0;
    trace = $test$plusargs("input_trace");
  end

  // ---------------------------------------------------------------------------
  // Ready rule
  // ---------------------------------------------------------------------------
  // CAUSE_FILL and CAUSE_PACING force tready low, CAUSE_SLOT allows it low and
  // CAUSE_NONE requires it high.
  function automatic cause_e ready_cause(int unsigned cycle);
    int unsigned settled;
    if (port.fill_left > 0) return CAUSE_FILL;
    case (port.state)
      INPUT_BODY:
      if (port.position + 1 == BEATS - 1 && port.have_previous && cycle < port.opening())
        return CAUSE_PACING;
      INPUT_IDLE: begin
        if (port.in_flight > 0) return CAUSE_SLOT;
        settled = block_end + INGEST_TAIL + 1;
        if (last_status + 1 > settled) settled = last_status + 1;
        if (port.have_previous && cycle <= settled) return CAUSE_SLOT;
      end
      default: ;
    endcase
    return CAUSE_NONE;
  endfunction

  // ---------------------------------------------------------------------------
  // Beat tracking
  // ---------------------------------------------------------------------------
  function automatic void note_frame(frame_event_e frame, int unsigned cycle);
    case (frame)
      FRAME_DROP_END: block_end = cycle;
      FRAME_FULL: begin
        block_end = cycle;
        if (i_s_tlast !== 1'b1) late_completions++;
      end
      FRAME_EARLY:    block_end = cycle + port.fill_left;
      default:        ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle check
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    #0.5;
    port.capture(i_s_tready, !i_rst_n);
  end

  always @(negedge i_clk) begin
    cause_e cause;
    if (!i_rst_n || port.reset_at_edge) begin
      // The cycle in which i_rst_n rises still shows the reset state.
      port.reset();
      slot_wait = 0;
    end else begin
      cause = ready_cause(i_cycle);
      port.check_ready(i_cycle, i_s_tready, cause inside {CAUSE_FILL, CAUSE_PACING},
                       cause == CAUSE_SLOT, cause.name());
      if (i_s_tready !== 1'b1) begin
        low_cycles[cause]++;
        if (cause == CAUSE_PACING && i_s_tvalid) held_cycles++;
        if (cause == CAUSE_SLOT && i_s_tvalid) begin
          slot_wait++;
          if (slot_wait > slot_wait_max) slot_wait_max = slot_wait;
          if (trace && slot_wait % 50 == 1)
            tb_info($sformatf(
                    "first beat refused for %0d cycles in cycle %0d, %0d in flight, end of the previous codeblock %0d",
                    slot_wait,
                    i_cycle,
                    port.in_flight,
                    block_end
                    ));
          if (port.in_flight < SLOT_COUNT) free_refusals++;
        end
      end else begin
        slot_wait = 0;
      end

      note_frame(port.advance(i_cycle, i_s_tvalid, i_s_tready, i_s_tlast, BEATS), i_cycle);
      if (i_m_tvalid === 1'b1 && i_m_tready && i_m_tlast === 1'b1) begin
        port.leave();
        last_status = i_cycle;
      end
      port.end_cycle(i_s_tready);
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  function automatic void report();
    tb_info($sformatf(
            "input: %0d completions, %0d early (%0d pending), %0d late, %0d at the opening, %0d held cycles",
            port.completions,
            port.early_completions,
            port.pending,
            late_completions,
            port.window_hits,
            held_cycles
            ));
    tb_info($sformatf(
            "input tready low: fill %0d, pacing %0d, slot %0d (%0d with a slot free, longest wait %0d), %0d violations",
            low_cycles[CAUSE_FILL],
            low_cycles[CAUSE_PACING],
            low_cycles[CAUSE_SLOT],
            free_refusals,
            slot_wait_max,
            port.violations
            ));
    if (port.completions == 0) tb_error("input check saw no completed codeblock");
  endfunction

endmodule
