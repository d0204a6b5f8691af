// =============================================================================
// rbl_input_check.sv : input ready and pacing rules at the ports
// =============================================================================

// Frame lengths come from the NS writes seen on the APB bus. The stage 3
// start pulse is read because the ports cannot show when a word has left the
// re-encoder.
module rbl_input_check
  import rbl_types_pkg::*;
  import rbl_tb_pkg::*;
  import rbl_tb_check_pkg::*;
(
  input logic                         i_clk,
  input logic                         i_rst_n,
  input int unsigned                  i_cycle,
  input logic                         i_s_tvalid,
  input logic                         i_s_tready,
  input logic                         i_s_tlast,
  input logic                         i_m_tvalid,
  input logic                         i_m_tready,
  input logic                         i_m_tlast,
  input logic                         i_psel,
  input logic                         i_penable,
  input logic                         i_pwrite,
  input logic        [APB_ADDR_W-1:0] i_paddr,
  input logic        [APB_DATA_W-1:0] i_pwdata,
  input logic        [APB_STRB_W-1:0] i_pstrb,
  input logic                         i_interp_start
);

  localparam int RISE_AFTER_SYMBOL = 6;
  localparam int RISE_AFTER_COMPLETION = 3;
  localparam int RISE_AFTER_DROP = 1;

  // Cycles after a word starts stage 3 in which the first beat two frames
  // later may still be refused. The interface gives no figure for it.
  localparam int REENCODER_SLACK = 3;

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
  rbl_tb_input_port port = new(ADMIT_PERIOD, 255);

  int               ns_register = 255;
  bit               setup_seen = 1'b0;
  int unsigned      last_symbol = 0;
  int unsigned      drop_end = 0;

  int unsigned      stage3_cycle                  [          $];

  // ---------------------------------------------------------------------------
  // Tallies
  // ---------------------------------------------------------------------------
  int unsigned      low_cycles                    [CAUSE_COUNT];

  int unsigned      early_at_opening = 0;
  int unsigned      held_cycles = 0;
  int unsigned      opening_stalls = 0;
  int unsigned      exact_rises = 0;
  int unsigned      busy_refusals = 0;
  int unsigned      early_when_full = 0;
  int unsigned      status_meetings = 0;
  int unsigned      drop_resets = 0;
  int unsigned      fill_resets = 0;
  int unsigned      pending_resets = 0;
  bit               early_last = 1'b0;
  bit               trace = 1'b0;
  string            reset_in = "";

  initial begin
    foreach (low_cycles[i]) low_cycles[i] = 0;
    trace = $test$plusargs("input_trace");
    void'($value$plusargs("reset_in=%s", reset_in));
    if (reset_in != "" && reset_in != "drop") tb_error($sformatf("unknown +reset_in=%s", reset_in));
  end

  function automatic int unsigned rise_cycle();
    int unsigned rise;
    rise = last_symbol + RISE_AFTER_SYMBOL;
    if (port.previous_done + RISE_AFTER_COMPLETION > rise)
      rise = port.previous_done + RISE_AFTER_COMPLETION;
    if (drop_end + RISE_AFTER_DROP > rise) rise = drop_end + RISE_AFTER_DROP;
    return rise;
  endfunction

  // The word before the previous one may still hold the re-encoder
  function automatic bit reencoder_held(int unsigned cycle);
    if (port.started < 2) return 1'b0;
    if (stage3_cycle.size() < port.started - 1) return 1'b1;
    return cycle <= stage3_cycle[port.started-2] + REENCODER_SLACK;
  endfunction

  // ---------------------------------------------------------------------------
  // Ready rule
  // ---------------------------------------------------------------------------
  // Returns the cause that forces tready low in this cycle, CAUSE_BUSY where
  // the block may hold it low, or CAUSE_NONE where it must be high.
  function automatic cause_e ready_cause(int unsigned cycle);
    if (port.fill_left > 0) return CAUSE_FILL;
    case (port.state)
      INPUT_BODY:
      if (port.position + 1 == port.length - 1 && port.have_previous && cycle < port.opening())
        return CAUSE_PACING;
      INPUT_IDLE: begin
        if (port.have_previous && cycle < rise_cycle()) return CAUSE_ENDING;
        if (port.in_flight >= SLOT_COUNT || reencoder_held(cycle)) return CAUSE_BUSY;
      end
      default: ;
    endcase
    return CAUSE_NONE;
  endfunction

  // ---------------------------------------------------------------------------
  // Beat tracking
  // ---------------------------------------------------------------------------
  // near_opening is set for a beat within a cycle of the window opening
  function automatic void note_frame(frame_event_e frame, bit near_opening, int unsigned cycle);
    case (frame)
      FRAME_FULL: begin
        last_symbol = cycle;
        drop_end    = cycle;
      end
      FRAME_EARLY: begin
        early_last = 1'b1;
        if (near_opening) early_at_opening++;
        last_symbol = cycle + port.fill_left;
        drop_end    = port.previous_done;
      end
      FRAME_DROP_END: begin
        drop_end = cycle;
        return;
      end
      default: return;
    endcase

    if (i_m_tvalid && i_m_tready && i_m_tlast) status_meetings++;
    if (trace)
      tb_info($sformatf(
              "input word %0d: tlast %0d on beat %0d of %0d in cycle %0d, completion %0d, last symbol %0d",
              port.started - 1,
              i_s_tlast,
              port.position,
              port.length,
              cycle,
              port.previous_done,
              last_symbol
              ));
  endfunction

  // NS as written through the APB port, applied after a first beat of the
  // same cycle has sampled it
  function automatic void snoop_apb();
    logic [APB_DATA_W-1:0] merged;
    if (!(i_psel && i_penable && setup_seen && i_pwrite && i_paddr == REG_NS)) return;
    merged = APB_DATA_W'(ns_register);
    for (int lane = 0; lane < APB_STRB_W; lane++) begin
      if (i_pstrb[lane]) merged[8*lane+:8] = i_pwdata[8*lane+:8];
    end
    if (merged >= NSYM + 1 && merged <= 255) ns_register = int'(merged);
  endfunction

  // State of the input met by the first cycle of a reset
  function automatic void note_reset(int unsigned cycle);
    if (port.state == INPUT_DROP) drop_resets++;
    if (port.fill_left > 0) fill_resets++;
    if (port.have_previous && port.previous_done > cycle) pending_resets++;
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
    frame_event_e frame;
    bit near_opening;
    if (!i_rst_n) begin
      if (!port.reset_before) note_reset(i_cycle);
      port.reset();
      ns_register = 255;
      setup_seen  = 1'b0;
      early_last  = 1'b0;
      stage3_cycle.delete();
    end else begin
      cause = ready_cause(i_cycle);
      port.check_ready(i_cycle, i_s_tready, cause inside {CAUSE_FILL, CAUSE_PACING, CAUSE_ENDING},
                       cause == CAUSE_BUSY, cause.name());
      if (i_s_tready !== 1'b1) begin
        low_cycles[cause]++;
        if (cause == CAUSE_PACING && i_s_tvalid) held_cycles++;
        if (cause == CAUSE_BUSY && i_s_tvalid) busy_refusals++;
        if (cause == CAUSE_BUSY && i_s_tvalid && early_last && port.in_flight >= SLOT_COUNT) begin
          early_when_full++;
          early_last = 1'b0;
        end
      end
      if (cause == CAUSE_NONE && port.state == INPUT_IDLE && port.have_previous
          && i_cycle == rise_cycle())
        exact_rises++;
      if (port.state == INPUT_BODY && port.position + 1 == port.length - 1 && port.have_previous
          && i_cycle == port.opening() && !i_s_tvalid)
        opening_stalls++;

      if (i_interp_start) stage3_cycle.push_back(i_cycle);
      if (port.state == INPUT_IDLE && i_s_tvalid && i_s_tready === 1'b1) early_last = 1'b0;
      near_opening = port.have_previous && i_cycle + 1 >= port.opening()
          && i_cycle <= port.opening() + 1;
      frame = port.advance(i_cycle, i_s_tvalid, i_s_tready, i_s_tlast, ns_register);
      note_frame(frame, near_opening, i_cycle);
      if (i_m_tvalid && i_m_tready && i_m_tlast) port.leave();
      snoop_apb();
      setup_seen = i_psel && !i_penable;
      port.end_cycle(i_s_tready);
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  function automatic void report();
    tb_info($sformatf(
            "input: %0d completions, %0d early (%0d pending, %0d within a cycle of the opening, %0d followed by a busy block), %0d at the opening, %0d held cycles, %0d stalls at the opening, %0d exact first-beat rises",
            port.completions,
            port.early_completions,
            port.pending,
            early_at_opening,
            early_when_full,
            port.window_hits,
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
            port.violations
            ));
    tb_info($sformatf(
            "input: %0d completing beats met a status beat, resets met %0d dropping, %0d filling, %0d pending",
            status_meetings,
            drop_resets,
            fill_resets,
            pending_resets
            ));
    if (port.completions == 0) tb_error("input check saw no completed frame");
    if (reset_in == "drop" && drop_resets == 0) tb_error("no reset met a frame dropping beats");
  endfunction

endmodule
