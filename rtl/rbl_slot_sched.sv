// =============================================================================
// rbl_slot_sched.sv : word-slot scheduler across the pipeline stages
// =============================================================================

module rbl_slot_sched #(
  parameter  int STAGE_COUNT = 4,
  parameter  int SLOT_COUNT  = 4,
  localparam int SLOT_W      = $clog2(SLOT_COUNT)
) (
  input logic i_clk,
  input logic i_rst_n,

  output logic o_ingest_allow,
  input  logic i_ingest_start,

  output logic [STAGE_COUNT-1:1] o_start,
  input  logic [STAGE_COUNT-1:0] i_done,
  output logic [     SLOT_W-1:0] o_slot         [STAGE_COUNT],
  input  logic                   i_out_slot_free
);

  // ---------------------------------------------------------------------------
  // Stages and their states
  // ---------------------------------------------------------------------------
  localparam int STAGE_INGEST = 0;
  localparam int STAGE_LAST = STAGE_COUNT - 1;

  if (STAGE_COUNT < 2) begin : g_bad_stage_count
    $error("STAGE_COUNT must be at least 2");
  end
  if (SLOT_COUNT < 2 || SLOT_COUNT != (1 << SLOT_W)) begin : g_bad_slot_count
    $error("SLOT_COUNT must be a power of two of at least 2");
  end

  typedef enum logic [1:0] {
    STAGE_IDLE = 2'd0,
    STAGE_BUSY = 2'd1,
    STAGE_HELD = 2'd2
  } stage_state_t;

  typedef logic [SLOT_W-1:0] slot_t;

  stage_state_t                   state_r       [STAGE_COUNT];
  stage_state_t                   state_nxt     [STAGE_COUNT];
  slot_t                          slot_r        [STAGE_COUNT];
  slot_t                          slot_nxt      [STAGE_COUNT];
  logic         [ SLOT_COUNT-1:0] slot_busy_r;
  logic         [ SLOT_COUNT-1:0] slot_busy_nxt;
  logic                           allow_r;
  logic                           allow_nxt;

  logic         [STAGE_COUNT-1:0] start;
  logic         [STAGE_COUNT-1:0] leave;

  // ---------------------------------------------------------------------------
  // Starts and completions
  // ---------------------------------------------------------------------------
  assign start[STAGE_INGEST] = i_ingest_start && state_r[STAGE_INGEST] == STAGE_IDLE;

  for (genvar stage = 1; stage < STAGE_COUNT; stage++) begin : g_start
    assign start[stage] = state_r[stage-1] == STAGE_HELD && state_r[stage] == STAGE_IDLE
                       && (stage != STAGE_LAST || i_out_slot_free);
  end

  // A stage lets go of its slot when the next stage starts. The last stage
  // has no successor and lets go at its done pulse.
  assign leave[STAGE_LAST-1:0] = start[STAGE_LAST:1];
  assign leave[STAGE_LAST]     = i_done[STAGE_LAST] && state_r[STAGE_LAST] == STAGE_BUSY;

  // ---------------------------------------------------------------------------
  // Stage state machines
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int stage = 0; stage < STAGE_COUNT; stage++) begin
      state_nxt[stage] = state_r[stage];
      case (state_r[stage])
        STAGE_IDLE: begin
          if (start[stage]) state_nxt[stage] = STAGE_BUSY;
        end
        STAGE_BUSY: begin
          if (i_done[stage]) begin
            state_nxt[stage] = (stage == STAGE_LAST) ? STAGE_IDLE : STAGE_HELD;
          end
        end
        STAGE_HELD: begin
          if (leave[stage]) state_nxt[stage] = STAGE_IDLE;
        end
        default: state_nxt[stage] = STAGE_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Slot pointers and ownership
  // ---------------------------------------------------------------------------
  // Every stage sees the words in the same order, so each stage keeps its own
  // round-robin pointer and advances it as a word leaves.
  always_comb begin
    for (int stage = 0; stage < STAGE_COUNT; stage++) begin
      slot_nxt[stage] = leave[stage] ? slot_r[stage] + 1'b1 : slot_r[stage];
    end
  end

  always_comb begin
    slot_busy_nxt = slot_busy_r;
    if (leave[STAGE_LAST]) slot_busy_nxt[slot_r[STAGE_LAST]] = 1'b0;
    if (start[STAGE_INGEST]) slot_busy_nxt[slot_r[STAGE_INGEST]] = 1'b1;
  end

  assign allow_nxt = state_nxt[STAGE_INGEST] == STAGE_IDLE
                  && !slot_busy_nxt[slot_nxt[STAGE_INGEST]];

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  // The allow flag resets high so that a first beat can be taken in the first
  // cycle after reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < STAGE_COUNT; stage++) begin
        state_r[stage] <= STAGE_IDLE;
        slot_r[stage]  <= '0;
      end
      slot_busy_r <= '0;
      allow_r     <= 1'b1;
    end else begin
      state_r     <= state_nxt;
      slot_r      <= slot_nxt;
      slot_busy_r <= slot_busy_nxt;
      allow_r     <= allow_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_ingest_allow = allow_r;
  assign o_start        = start[STAGE_LAST:1];
  assign o_slot         = slot_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [ SLOT_COUNT-1:0] slot_owned;
  logic [STAGE_COUNT-1:0] stage_idle;

  always_comb begin
    slot_owned = '0;
    for (int stage = 0; stage < STAGE_COUNT; stage++) begin
      stage_idle[stage] = state_r[stage] == STAGE_IDLE;
      if (!stage_idle[stage]) slot_owned[slot_r[stage]] = 1'b1;
    end
  end

  // Stage phases rebuilt from the start and done ports
  logic  [STAGE_COUNT-1:0] port_start;
  logic  [STAGE_COUNT-1:0] model_busy_r;
  logic  [STAGE_COUNT-1:0] model_held_r;
  slot_t                   model_owner_r [STAGE_COUNT];
  slot_t                   model_turn_r  [STAGE_COUNT];
  logic  [STAGE_COUNT-1:0] model_idle;
  logic  [STAGE_COUNT-1:0] model_handoff;

  assign port_start = {o_start, i_ingest_start};
  assign model_idle = ~(model_busy_r | model_held_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_busy_r <= '0;
      model_held_r <= '0;
      for (int stage = 0; stage < STAGE_COUNT; stage++) begin
        model_turn_r[stage] <= '0;
      end
    end else begin
      for (int stage = 0; stage < STAGE_COUNT; stage++) begin
        if (port_start[stage]) begin
          model_busy_r[stage]  <= 1'b1;
          model_owner_r[stage] <= o_slot[stage];
          model_turn_r[stage]  <= model_turn_r[stage] + 1'b1;
        end else if (model_busy_r[stage] && i_done[stage]) begin
          model_busy_r[stage] <= 1'b0;
          model_held_r[stage] <= stage != STAGE_LAST;
        end
        if (stage != STAGE_LAST && port_start[(stage+1)%STAGE_COUNT]) begin
          model_held_r[stage] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    model_handoff = '0;
    for (int stage = 1; stage < STAGE_COUNT; stage++) begin
      model_handoff[stage] = model_held_r[stage-1] && model_idle[stage];
    end
    model_handoff[STAGE_LAST] = model_handoff[STAGE_LAST] && i_out_slot_free;
  end

  default disable iff (!i_rst_n);
  default clocking @(posedge i_clk);
  endclocking

  // admission
  a_ingest_start_allowed :
  assert property (i_ingest_start |-> o_ingest_allow);

  a_allow_state :
  assert property (o_ingest_allow == (stage_idle[STAGE_INGEST]
                                      && !slot_busy_r[slot_r[STAGE_INGEST]]));

  a_ingest_free_slot :
  assert property (i_ingest_start |-> !slot_owned[slot_r[STAGE_INGEST]]);

  // ownership
  a_ownership :
  assert property (slot_busy_r == slot_owned);

  // hand-off and slot order
  a_handoff :
  assert property (port_start[STAGE_LAST:1] == model_handoff[STAGE_LAST:1]);

  for (genvar stage = 0; stage < STAGE_COUNT; stage++) begin : g_stage_checks
    a_done_when_busy :
    assert property (i_done[stage] |-> state_r[stage] == STAGE_BUSY);

    a_round_robin :
    assert property (port_start[stage] |-> o_slot[stage] == model_turn_r[stage]);

    a_slot_kept :
    assert property (!model_idle[stage] |-> o_slot[stage] == model_owner_r[stage]);

    if (stage > 0) begin : g_handoff
      a_start_on_held_slot :
      assert property (start[stage] |-> slot_r[stage] == slot_r[stage-1]);
    end

    for (genvar other = stage + 1; other < STAGE_COUNT; other++) begin : g_pair
      a_exclusive :
      assert property (!stage_idle[stage] && !stage_idle[other] |-> slot_r[stage] != slot_r[other]);
    end
  end
`endif

endmodule
