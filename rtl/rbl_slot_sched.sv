// =============================================================================
// rbl_slot_sched.sv : word-slot scheduler across the pipeline stages
// =============================================================================

module rbl_slot_sched
  import rbl_types_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  output logic  o_ingest_allow,
  output slot_t o_ingest_slot,
  input  logic  i_ingest_start,
  input  logic  i_ingest_done,

  output logic  o_reenc_start,
  output slot_t o_reenc_slot,
  input  logic  i_reenc_done,

  output logic  o_interp_start,
  output slot_t o_interp_slot,
  input  logic  i_select_done,

  output logic  o_recover_start,
  output slot_t o_recover_slot,
  input  logic  i_recover_done,
  input  logic  i_out_slot_free
);

  // ---------------------------------------------------------------------------
  // Stages and their states
  // ---------------------------------------------------------------------------
  localparam int STAGE_COUNT = 4;
  localparam int STAGE_INGEST = 0;
  localparam int STAGE_REENC = 1;
  localparam int STAGE_INTERP = 2;
  localparam int STAGE_RECOVER = 3;

  typedef enum logic [1:0] {
    STAGE_IDLE = 2'd0,
    STAGE_BUSY = 2'd1,
    STAGE_HELD = 2'd2
  } stage_state_t;

  stage_state_t                   state_r       [STAGE_COUNT];
  stage_state_t                   state_nxt     [STAGE_COUNT];
  slot_t                          slot_r        [STAGE_COUNT];
  slot_t                          slot_nxt      [STAGE_COUNT];
  logic         [ SLOT_COUNT-1:0] slot_busy_r;
  logic         [ SLOT_COUNT-1:0] slot_busy_nxt;
  logic                           allow_r;
  logic                           allow_nxt;

  logic         [STAGE_COUNT-1:0] start;
  logic         [STAGE_COUNT-1:0] done;
  logic         [STAGE_COUNT-1:0] leave;

  // ---------------------------------------------------------------------------
  // Starts and completions
  // ---------------------------------------------------------------------------
  assign start[STAGE_INGEST] = i_ingest_start && state_r[STAGE_INGEST] == STAGE_IDLE;
  assign start[STAGE_REENC]   = state_r[STAGE_INGEST] == STAGE_HELD
                             && state_r[STAGE_REENC] == STAGE_IDLE;
  assign start[STAGE_INTERP]  = state_r[STAGE_REENC] == STAGE_HELD
                             && state_r[STAGE_INTERP] == STAGE_IDLE;
  assign start[STAGE_RECOVER] = state_r[STAGE_INTERP] == STAGE_HELD
                             && state_r[STAGE_RECOVER] == STAGE_IDLE
                             && i_out_slot_free;

  assign done[STAGE_INGEST] = i_ingest_done;
  assign done[STAGE_REENC] = i_reenc_done;
  assign done[STAGE_INTERP] = i_select_done;
  assign done[STAGE_RECOVER] = i_recover_done;

  // A stage lets go of its slot when the next stage starts. Recovery has no
  // successor and lets go at its done pulse.
  assign leave[STAGE_INGEST] = start[STAGE_REENC];
  assign leave[STAGE_REENC] = start[STAGE_INTERP];
  assign leave[STAGE_INTERP] = start[STAGE_RECOVER];
  assign leave[STAGE_RECOVER] = done[STAGE_RECOVER] && state_r[STAGE_RECOVER] == STAGE_BUSY;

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
          if (done[stage]) begin
            state_nxt[stage] = (stage == STAGE_RECOVER) ? STAGE_IDLE : STAGE_HELD;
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
    if (leave[STAGE_RECOVER]) slot_busy_nxt[slot_r[STAGE_RECOVER]] = 1'b0;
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
  assign o_ingest_allow  = allow_r;
  assign o_ingest_slot   = slot_r[STAGE_INGEST];
  assign o_reenc_start   = start[STAGE_REENC];
  assign o_reenc_slot    = slot_r[STAGE_REENC];
  assign o_interp_start  = start[STAGE_INTERP];
  assign o_interp_slot   = slot_r[STAGE_INTERP];
  assign o_recover_start = start[STAGE_RECOVER];
  assign o_recover_slot  = slot_r[STAGE_RECOVER];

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
  logic [STAGE_COUNT-1:0]             port_start;
  logic [STAGE_COUNT-1:0]             port_done;
  logic [STAGE_COUNT-1:0][SLOT_W-1:0] port_slot;
  logic [STAGE_COUNT-1:0]             model_busy_r;
  logic [STAGE_COUNT-1:0]             model_held_r;
  logic [STAGE_COUNT-1:0][SLOT_W-1:0] model_owner_r;
  logic [STAGE_COUNT-1:0][SLOT_W-1:0] model_turn_r;
  logic [STAGE_COUNT-1:0]             model_idle;
  logic [STAGE_COUNT-1:0]             model_handoff;

  assign port_start = {o_recover_start, o_interp_start, o_reenc_start, i_ingest_start};
  assign port_done  = {i_recover_done, i_select_done, i_reenc_done, i_ingest_done};
  assign port_slot  = {o_recover_slot, o_interp_slot, o_reenc_slot, o_ingest_slot};
  assign model_idle = ~(model_busy_r | model_held_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_busy_r <= '0;
      model_held_r <= '0;
      model_turn_r <= '0;
    end else begin
      for (int stage = 0; stage < STAGE_COUNT; stage++) begin
        if (port_start[stage]) begin
          model_busy_r[stage]  <= 1'b1;
          model_owner_r[stage] <= port_slot[stage];
          model_turn_r[stage]  <= model_turn_r[stage] + 1'b1;
        end else if (model_busy_r[stage] && port_done[stage]) begin
          model_busy_r[stage] <= 1'b0;
          model_held_r[stage] <= stage != STAGE_RECOVER;
        end
        if (stage != STAGE_RECOVER && port_start[(stage+1)%STAGE_COUNT]) begin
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
    model_handoff[STAGE_RECOVER] = model_handoff[STAGE_RECOVER] && i_out_slot_free;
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
  assert property (port_start[STAGE_COUNT-1:1] == model_handoff[STAGE_COUNT-1:1]);

  for (genvar stage = 0; stage < STAGE_COUNT; stage++) begin : g_stage_checks
    a_done_when_busy :
    assert property (done[stage] |-> state_r[stage] == STAGE_BUSY);

    a_round_robin :
    assert property (port_start[stage] |-> port_slot[stage] == model_turn_r[stage]);

    a_slot_kept :
    assert property (!model_idle[stage] |-> port_slot[stage] == model_owner_r[stage]);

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
