// =============================================================================
// rbl_slot_sched_formal.sv : proof harness of the slot scheduler
// =============================================================================

module rbl_slot_sched_formal
  import rbl_types_pkg::*;
#(
  parameter int STAGE_LIMIT = 0,
  parameter int FREE_GAP    = 0,
  parameter int WORD_LIMIT  = 0
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_ingest_start,
  input logic i_ingest_done,
  input logic i_reenc_done,
  input logic i_select_done,
  input logic i_recover_done,
  input logic i_out_slot_free
);

  // ---------------------------------------------------------------------------
  // Scheduler under proof
  // ---------------------------------------------------------------------------
  logic  ingest_allow;
  slot_t ingest_slot;
  logic  reenc_start;
  slot_t reenc_slot;
  logic  interp_start;
  slot_t interp_slot;
  logic  recover_start;
  slot_t recover_slot;

  rbl_slot_sched u_slot_sched (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .o_ingest_allow (ingest_allow),
    .o_ingest_slot  (ingest_slot),
    .i_ingest_start (i_ingest_start),
    .i_ingest_done  (i_ingest_done),
    .o_reenc_start  (reenc_start),
    .o_reenc_slot   (reenc_slot),
    .i_reenc_done   (i_reenc_done),
    .o_interp_start (interp_start),
    .o_interp_slot  (interp_slot),
    .i_select_done  (i_select_done),
    .o_recover_start(recover_start),
    .o_recover_slot (recover_slot),
    .i_recover_done (i_recover_done),
    .i_out_slot_free(i_out_slot_free)
  );

  // ---------------------------------------------------------------------------
  // Reference model of the stages
  // ---------------------------------------------------------------------------
  localparam int STAGE_COUNT = 4;
  localparam int LAST_STAGE = STAGE_COUNT - 1;
  localparam int SEQ_W = 3;
  localparam int AGE_W = 8;

  localparam logic [1:0] PHASE_IDLE = 2'd0;
  localparam logic [1:0] PHASE_BUSY = 2'd1;
  localparam logic [1:0] PHASE_HELD = 2'd2;

  logic                    init_r = 1'b1;
  logic                    check;

  logic  [STAGE_COUNT-1:0] start;
  logic  [STAGE_COUNT-1:0] done;
  slot_t                   start_slot     [STAGE_COUNT];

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
  logic  [      SEQ_W-1:0] stages_holding;

  assign start      = {recover_start, interp_start, reenc_start, i_ingest_start};
  assign done       = {i_recover_done, i_select_done, i_reenc_done, i_ingest_done};
  assign start_slot = '{ingest_slot, reenc_slot, interp_slot, recover_slot};

  assign check      = !init_r;
  assign in_flight  = seq_in_r - seq_out_r;

  always_comb begin
    stages_holding = '0;
    for (int stage = 0; stage < STAGE_COUNT; stage++) begin
      stages_holding = stages_holding + SEQ_W'(phase_r[stage] != PHASE_IDLE);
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
      if (i_recover_done) seq_out_r <= seq_out_r + 1'b1;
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
      assert (phase_r[0] != PHASE_IDLE || ingest_slot == next_slot_r);

      // hand-off only from a held word into an idle stage, on its slot
      assert (reenc_start == (phase_r[0] == PHASE_HELD && phase_r[1] == PHASE_IDLE));
      assert (interp_start == (phase_r[1] == PHASE_HELD && phase_r[2] == PHASE_IDLE));
      assert (recover_start == (phase_r[2] == PHASE_HELD && phase_r[3] == PHASE_IDLE
                                && i_out_slot_free));
      for (int stage = 1; stage < STAGE_COUNT; stage++) begin
        assert (!start[stage] || start_slot[stage] == owner_r[stage-1]);
      end

      // exclusive ownership
      for (int stage = 0; stage < STAGE_COUNT; stage++) begin
        assert (phase_r[stage] == PHASE_IDLE || start_slot[stage] == owner_r[stage]);
        for (int other = stage + 1; other < STAGE_COUNT; other++) begin
          assert (phase_r[stage] == PHASE_IDLE || phase_r[other] == PHASE_IDLE
                  || owner_r[stage] != owner_r[other]);
        end
        assert (!i_ingest_start || phase_r[stage] == PHASE_IDLE || owner_r[stage] != ingest_slot);
      end

      // nothing lost or duplicated
      assert (in_flight == stages_holding);
      assert (in_flight <= SEQ_W'(SLOT_COUNT));
      assert (!i_recover_done || sequence_r[LAST_STAGE] == seq_out_r);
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
