// =============================================================================
// rbl_slot_sched_formal.sv : proof harness of the slot scheduler
// =============================================================================

module rbl_slot_sched_formal #(
  parameter int STAGE_COUNT = 4,
  parameter int SLOT_COUNT  = 4,
  parameter int STAGE_LIMIT = 0,
  parameter int FREE_GAP    = 0,
  parameter int WORD_LIMIT  = 0
) (
  input logic                   i_clk,
  input logic                   i_rst_n,
  input logic                   i_ingest_start,
  input logic [STAGE_COUNT-1:0] i_done,
  input logic                   i_out_slot_free
);

  // ---------------------------------------------------------------------------
  // Scheduler under proof
  // ---------------------------------------------------------------------------
  localparam int SLOT_W = $clog2(SLOT_COUNT);

  typedef logic [SLOT_W-1:0] slot_t;

  logic                   ingest_allow;
  logic [STAGE_COUNT-1:1] stage_start;
  slot_t                  start_slot   [STAGE_COUNT];

  rbl_slot_sched #(
    .STAGE_COUNT(STAGE_COUNT),
    .SLOT_COUNT (SLOT_COUNT)
  ) u_slot_sched (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .o_ingest_allow (ingest_allow),
    .i_ingest_start (i_ingest_start),
    .o_start        (stage_start),
    .i_done         (i_done),
    .o_slot         (start_slot),
    .i_out_slot_free(i_out_slot_free)
  );

  // ---------------------------------------------------------------------------
  // Reference model of the stages
  // ---------------------------------------------------------------------------
  // Sequence numbers carry one bit more than a slot index, so a full set of
  // slots stays apart from an empty one.
  localparam int LAST_STAGE = STAGE_COUNT - 1;
  localparam int SEQ_W = SLOT_W + 1;
  localparam int HOLD_W = $clog2(STAGE_COUNT + 1);
  localparam int AGE_W = 8;

  localparam logic [1:0] PHASE_IDLE = 2'd0;
  localparam logic [1:0] PHASE_BUSY = 2'd1;
  localparam logic [1:0] PHASE_HELD = 2'd2;

  logic                    init_r = 1'b1;
  logic                    check;

  logic  [STAGE_COUNT-1:0] start;
  logic  [STAGE_COUNT-1:0] done;

  logic  [            1:0] phase_r        [STAGE_COUNT];
  slot_t                   owner_r        [STAGE_COUNT];
  logic  [      SEQ_W-1:0] sequence_r     [STAGE_COUNT];
  logic  [      AGE_W-1:0] busy_age_r     [STAGE_COUNT];
  logic  [      AGE_W-1:0] word_age_r     [STAGE_COUNT];
  logic  [      SEQ_W-1:0] seq_in_r;
  logic  [      SEQ_W-1:0] seq_out_r;
  slot_t                   next_slot_r;
  logic  [      AGE_W-1:0] free_low_r;

  logic  [      SEQ_W-1:0] in_flight;
  logic  [     HOLD_W-1:0] stages_holding;

  assign start      = {stage_start, i_ingest_start};
  assign done       = i_done;

  assign check      = !init_r;
  assign in_flight  = seq_in_r - seq_out_r;

  always_comb begin
    stages_holding = '0;
    for (int stage = 0; stage < STAGE_COUNT; stage++) begin
      stages_holding = stages_holding + HOLD_W'(phase_r[stage] != PHASE_IDLE);
    end
  end

  // The wrapped stage indices below keep the branches that an unrolled
  // stage never takes inside the array bounds.
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;

    if (!i_rst_n) begin
      for (int stage = 0; stage < STAGE_COUNT; stage++) begin
        phase_r[stage]    <= PHASE_IDLE;
        busy_age_r[stage] <= '0;
        word_age_r[stage] <= '0;
      end
      seq_in_r    <= '0;
      seq_out_r   <= '0;
      next_slot_r <= '0;
      free_low_r  <= '0;
    end else begin
      for (int stage = 0; stage < STAGE_COUNT; stage++) begin
        busy_age_r[stage] <= (phase_r[stage] == PHASE_BUSY) ? busy_age_r[stage] + 1'b1 : '0;
        if (word_age_r[stage] != '1) word_age_r[stage] <= word_age_r[stage] + 1'b1;

        unique case (phase_r[stage])
          PHASE_IDLE: begin
            if (start[stage]) begin
              phase_r[stage] <= PHASE_BUSY;
              owner_r[stage] <= start_slot[stage];
              if (stage == 0) begin
                sequence_r[stage] <= seq_in_r;
                word_age_r[stage] <= '0;
              end else begin
                sequence_r[stage] <= sequence_r[(stage+LAST_STAGE)%STAGE_COUNT];
                word_age_r[stage] <= word_age_r[(stage+LAST_STAGE)%STAGE_COUNT] + 1'b1;
              end
            end
          end
          PHASE_BUSY: begin
            if (done[stage]) phase_r[stage] <= (stage == LAST_STAGE) ? PHASE_IDLE : PHASE_HELD;
          end
          PHASE_HELD: begin
            if (stage < LAST_STAGE && start[(stage+1)%STAGE_COUNT]) phase_r[stage] <= PHASE_IDLE;
          end
          default: phase_r[stage] <= PHASE_IDLE;
        endcase
      end

      if (i_ingest_start) begin
        seq_in_r    <= seq_in_r + 1'b1;
        next_slot_r <= next_slot_r + 1'b1;
      end
      if (done[LAST_STAGE]) seq_out_r <= seq_out_r + 1'b1;
      free_low_r <= i_out_slot_free ? '0 : free_low_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Every unit answers a start with exactly one done, and ingest starts only
  // when allowed. The progress task also bounds the stage times and the gaps
  // in the free output slot.
  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (!i_ingest_start || ingest_allow);
    for (int stage = 0; stage < STAGE_COUNT; stage++) begin
      assume (!done[stage] || phase_r[stage] == PHASE_BUSY);
      if (STAGE_LIMIT > 0) begin
        assume (phase_r[stage] != PHASE_BUSY || busy_age_r[stage] < AGE_W'(STAGE_LIMIT - 1)
                || done[stage]);
      end
    end
    if (FREE_GAP > 0) assume (i_out_slot_free || free_low_r < AGE_W'(FREE_GAP));
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (check) begin
      // admission
      assert (ingest_allow == (phase_r[0] == PHASE_IDLE && in_flight < SEQ_W'(SLOT_COUNT)));
      assert (phase_r[0] != PHASE_IDLE || start_slot[0] == next_slot_r);

      // hand-off only from a held word into an idle stage, on its slot
      for (int stage = 1; stage < STAGE_COUNT; stage++) begin
        assert (start[stage] == (phase_r[stage-1] == PHASE_HELD && phase_r[stage] == PHASE_IDLE
                                 && (stage < LAST_STAGE || i_out_slot_free)));
        assert (!start[stage] || start_slot[stage] == owner_r[stage-1]);
      end

      // exclusive ownership
      for (int stage = 0; stage < STAGE_COUNT; stage++) begin
        assert (phase_r[stage] == PHASE_IDLE || start_slot[stage] == owner_r[stage]);
        for (int other = stage + 1; other < STAGE_COUNT; other++) begin
          assert (phase_r[stage] == PHASE_IDLE || phase_r[other] == PHASE_IDLE
                  || owner_r[stage] != owner_r[other]);
        end
        assert (!i_ingest_start || phase_r[stage] == PHASE_IDLE || owner_r[stage] != start_slot[0]);
      end

      // nothing lost or duplicated
      assert (int'(in_flight) == int'(stages_holding));
      assert (in_flight <= SEQ_W'(SLOT_COUNT));
      assert (!done[LAST_STAGE] || sequence_r[LAST_STAGE] == seq_out_r);
      for (int stage = 1; stage < STAGE_COUNT; stage++) begin
        assert (phase_r[stage] == PHASE_IDLE || phase_r[stage-1] == PHASE_IDLE
                || sequence_r[stage-1] == sequence_r[stage] + 1'b1);
      end

      // bounded progress
      if (WORD_LIMIT > 0) begin
        for (int stage = 0; stage < STAGE_COUNT; stage++) begin
          assert (phase_r[stage] == PHASE_IDLE || word_age_r[stage] < AGE_W'(WORD_LIMIT));
        end
      end
    end
  end

endmodule
