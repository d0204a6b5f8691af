// =============================================================================
// rbl_interp_tb.sv : interpolator unit test against model vectors
// =============================================================================

module rbl_interp_tb
  import rbl_gf_pkg::*;
  import rbl_types_pkg::*;
#(
  parameter int NSYM    = 16,
  parameter int ETA_MAX = 3
);

  localparam int T = NSYM / 2;
  localparam int FLIP_N = (ETA_MAX > 0) ? ETA_MAX : 1;
  localparam int VECTORS = 1 << ETA_MAX;
  localparam gf_poly_t FIELD_POLY = 9'h11D;
  localparam int P = 5;
  // encoding of ST_HOLD in the interpolator's state register
  localparam int HOLD_STATE = 3;

  // Stage 3 budget, with selection counting one vector per SELECT_COUNT cycles
  localparam int SELECT_LANES = (CODE_N + T + 6) / (T + 7);
  localparam int SELECT_COUNT = (CODE_N + SELECT_LANES - 1) / SELECT_LANES;
  localparam int STAGE_BUDGET = (NSYM == 16) ? 340 : 960;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  logic start;
  eta_t eta;
  logic done;
  gf_t  point_x   [  NSYM];
  gf_t  point_beta[  NSYM];
  gf_t  flip_beta [FLIP_N];
  gf_t  w_in      [NSYM+1];
  logic vec_valid;
  logic vec_ready;
  vec_t vec_index;
  logic vec_last;
  gf_t  vec_q0    [   T+1];
  gf_t  vec_q1    [   T+1];
  gf_t  w_out     [NSYM+1];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  rbl_interp #(
    .NSYM      (NSYM),
    .ETA_MAX   (ETA_MAX),
    .FIELD_POLY(FIELD_POLY)
  ) u_dut (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_start     (start),
    .i_eta       (eta),
    .o_done      (done),
    .i_point_x   (point_x),
    .i_point_beta(point_beta),
    .i_flip_beta (flip_beta),
    .i_w         (w_in),
    .o_vec_valid (vec_valid),
    .i_vec_ready (vec_ready),
    .o_vec_index (vec_index),
    .o_vec_last  (vec_last),
    .o_vec_q0    (vec_q0),
    .o_vec_q1    (vec_q1),
    .o_w         (w_out)
  );

  // ---------------------------------------------------------------------------
  // Word record
  // ---------------------------------------------------------------------------
  int  word_eta;
  int  word_timed;
  gf_t word_x          [   NSYM];
  gf_t word_beta       [   NSYM];
  gf_t word_flip       [ FLIP_N];
  gf_t word_w          [ NSYM+1];
  gf_t expect_q0       [VECTORS] [T+1];
  gf_t expect_q1       [VECTORS] [T+1];
  int  expect_top      [VECTORS];

  int  fd;
  int  errors;
  int  vectors_checked;
  int  ready_percent;
  int  resets;
  int  hold_cycles;
  int  reset_word;
  int  error_free_last;
  int  longest_word;

  // step weights and timing
  int  steps_fd;
  int  forward_top     [   NSYM];
  int  ties_forward;
  int  ties_unified;
  int  ties_backward;
  int  gray_steps      [ FLIP_N];
  int  offer_previous;
  bit  taken_previous;
  int  timed_forward;
  int  timed_exact;
  int  timed_stalled;

  function automatic int read_hex();
    int value;
    if ($fscanf(fd, "%h", value) != 1) begin
      $fatal(1, "stimulus file ended early");
    end
    return value;
  endfunction

  task automatic read_word();
    int weight0;
    int weight1;

    word_eta   = read_hex();
    word_timed = read_hex();
    foreach (word_x[i]) word_x[i] = gf_t'(read_hex());
    foreach (word_beta[i]) word_beta[i] = gf_t'(read_hex());
    foreach (word_flip[i]) word_flip[i] = gf_t'(read_hex());
    foreach (word_w[i]) word_w[i] = gf_t'(read_hex());
    for (int v = 0; v < (1 << word_eta); v++) begin
      for (int j = 0; j <= T; j++) expect_q0[v][j] = gf_t'(read_hex());
      for (int j = 0; j <= T; j++) expect_q1[v][j] = gf_t'(read_hex());
      // weights are written plus one
      weight0 = read_hex() - 1;
      weight1 = read_hex() - 1;
      expect_top[v] = (weight0 > weight1) ? weight0 : weight1;
    end
  endtask

  function automatic int read_step_value();
    int value;
    if ($fscanf(steps_fd, "%d", value) != 1) begin
      $fatal(1, "step file ended early");
    end
    return value;
  endfunction

  task automatic read_steps();
    foreach (forward_top[s]) forward_top[s] = read_step_value();
    ties_forward  += read_step_value();
    ties_unified  += read_step_value();
    ties_backward += read_step_value();
  endtask

  // ---------------------------------------------------------------------------
  // Checks on one handed-over vector
  // ---------------------------------------------------------------------------
  function automatic gf_t poly_eval(input gf_t coef[T+1], input gf_t x);
    gf_t acc;
    acc = 8'h00;
    for (int j = T; j >= 0; j--) acc = gf_mul(acc, x, FIELD_POLY) ^ coef[j];
    return acc;
  endfunction

  task automatic check_vector(input int v);
    int  mask;
    gf_t y;
    gf_t value;

    if (int'(vec_index) != v || vec_last != (v == (1 << word_eta) - 1)) begin
      $display("ERROR: vector %0d: index %0d last %0d", v, vec_index, vec_last);
      errors++;
    end

    for (int j = 0; j <= T; j++) begin
      if (vec_q0[j] != expect_q0[v][j] || vec_q1[j] != expect_q1[v][j]) begin
        $display("ERROR: vector %0d coefficient %0d: q0 %02x (model %02x) q1 %02x (model %02x)", v,
                 j, vec_q0[j], expect_q0[v][j], vec_q1[j], expect_q1[v][j]);
        errors++;
      end
    end

    if (vec_q0[T] != 8'h00) begin
      $display("ERROR: vector %0d: q0 reaches degree t", v);
      errors++;
    end

    // interpolation property on the points of this vector
    mask = v ^ (v >> 1);
    for (int r = 0; r < NSYM; r++) begin
      y = word_beta[r];
      if (r < FLIP_N && r < word_eta && mask[r]) y = word_flip[r];
      value = gf_mul(poly_eval(vec_q1, word_x[r]), y, FIELD_POLY) ^ poly_eval(vec_q0, word_x[r]);
      if (value != 8'h00) begin
        $display("ERROR: vector %0d does not vanish at rank %0d", v, r);
        errors++;
      end
    end
    vectors_checked++;
  endtask

  // ---------------------------------------------------------------------------
  // Cycle counts
  // ---------------------------------------------------------------------------
  // In an error-free word one polynomial grows to w(x) while the other stays y,
  // so forward step s reads ceil((s + 2) / 2) pairs. A unified iteration reads
  // ceil((d_x + 1) / 2) pairs with d_x one above the larger weight.
  // Forward steps of an error-free word, the longest they can be
  function automatic int forward_worst_cycles();
    int cycles;
    cycles = 0;
    for (int s = 0; s < NSYM; s++) cycles += (s + 3) / 2 + P;
    return cycles;
  endfunction

  function automatic int error_free_cycles();
    int cycles;
    cycles = 1 + forward_worst_cycles();
    for (int v = 1; v < (1 << word_eta); v++) cycles += (expect_top[v-1] + 3) / 2 + P;
    return cycles;
  endfunction

  function automatic int worst_cycles(input int eta_value);
    return 1 + forward_worst_cycles() + ((1 << eta_value) - 1) * (T + 1 + P);
  endfunction

  // Forward steps, then the counter paced by one count per vector
  function automatic int stage_cycles();
    return forward_worst_cycles() + 6 + VECTORS * SELECT_COUNT;
  endfunction

  function automatic int iteration_cycles(input int top);
    return (top + 3) / 2 + P;
  endfunction

  function automatic int forward_cycles();
    int cycles;
    cycles = 1;
    foreach (forward_top[s]) cycles += iteration_cycles(forward_top[s]);
    return cycles;
  endfunction

  function automatic int trailing_zeros(input int value);
    int count;
    count = 0;
    while (count < 31 && !value[count]) count++;
    return count;
  endfunction

  // An iteration runs free when the vector before it was taken in the cycle
  // it was offered, so only those intervals must equal the formula exactly.
  // After a held hand-over the interval can only be longer.
  task automatic check_offer(input int word, input int v, input int cycle);
    int expected;

    if (v == 0) begin
      expected = forward_cycles();
      timed_forward++;
      if (cycle != expected) begin
        $display("ERROR: word %0d: vector 0 offered after %0d cycles, forward steps take %0d",
                 word, cycle, expected);
        errors++;
      end
    end else begin
      expected = iteration_cycles(expect_top[v-1]);
      if (word_eta == ETA_MAX) gray_steps[trailing_zeros(v)]++;
      if (taken_previous) begin
        timed_exact++;
        if (cycle - offer_previous != expected) begin
          $display("ERROR: word %0d vector %0d: offered %0d cycles after vector %0d, expected %0d",
                   word, v, cycle - offer_previous, v - 1, expected);
          errors++;
        end
      end else begin
        timed_stalled++;
        if (cycle - offer_previous < expected) begin
          $display("ERROR: word %0d vector %0d: offered %0d cycles after vector %0d, at least %0d",
                   word, v, cycle - offer_previous, v - 1, expected);
          errors++;
        end
      end
    end
    offer_previous = cycle;
    taken_previous = vec_ready;
  endtask

  // ---------------------------------------------------------------------------
  // Sink ready
  // ---------------------------------------------------------------------------
  logic ready_always;

  always @(posedge clk) begin
    vec_ready <= ready_always || ($urandom_range(99) < ready_percent);
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // The re-encoder may be started again in the cycle after i_start, so the
  // word inputs hold only through that cycle and are random after it.
  task automatic scramble_inputs(input bit points);
    eta = eta_t'($urandom);
    if (points) begin
      foreach (point_x[i]) point_x[i] = gf_t'($urandom);
      foreach (point_beta[i]) point_beta[i] = gf_t'($urandom);
      foreach (flip_beta[i]) flip_beta[i] = gf_t'($urandom);
      foreach (w_in[i]) w_in[i] = gf_t'($urandom);
    end
  endtask

  task automatic run_word(input int word, output logic aborted);
    int cycle;
    int v;
    bit offered;

    aborted = 1'b0;
    ready_always = (word_timed != 0);
    case ($urandom_range(
      3
    ))
      0: ready_percent = 100;
      1: ready_percent = 15;
      default: ready_percent = 70;
    endcase
    eta = eta_t'(word_eta);
    point_x = word_x;
    point_beta = word_beta;
    flip_beta = word_flip;
    w_in = word_w;
    start = 1'b1;
    @(posedge clk);
    #1;
    start = 1'b0;
    cycle = 0;
    v = 0;
    offered = 1'b0;

    // Signals are sampled 1 ns after the edge, so a handshake seen here
    // completes at the next edge.
    while (v < (1 << word_eta)) begin
      scramble_inputs(cycle > 0);
      if (word == reset_word && resets == 0 && v == (1 << word_eta) / 2 && cycle > 40) begin
        rst_n = 1'b0;
        repeat (3) begin
          @(posedge clk);
          #1;
          if (vec_valid || done) begin
            $display("ERROR: vector valid or done during reset");
            errors++;
          end
        end
        rst_n = 1'b1;
        resets++;
        aborted = 1'b1;
        return;
      end
      if (vec_valid && vec_last && word_timed != 0 && error_free_last == 0) begin
        error_free_last = cycle;
        if (cycle != error_free_cycles()) begin
          $display("ERROR: error-free word: last vector after %0d cycles, expected %0d", cycle,
                   error_free_cycles());
          errors++;
        end
        if (cycle > worst_cycles(
            word_eta
          ) || stage_cycles() > STAGE_BUDGET) begin
          $display("ERROR: stage budget %0d exceeded", STAGE_BUDGET);
          errors++;
        end
      end
      if (int'(u_dut.state_r) == HOLD_STATE) hold_cycles++;
      if (vec_valid && !offered) begin
        check_offer(word, v, cycle);
        offered = 1'b1;
      end
      if (vec_valid && vec_ready) begin
        check_vector(v);
        v++;
        offered = 1'b0;
      end
      if (done) begin
        $display("ERROR: word %0d: done before the last vector", word);
        errors++;
      end
      @(posedge clk);
      #1;
      cycle++;
      if (cycle > 20 * STAGE_BUDGET) begin
        $fatal(1, "word %0d hangs after %0d vectors", word, v);
      end
    end

    if (!done) begin
      $display("ERROR: word %0d: no done pulse after the last vector", word);
      errors++;
    end
    if (w_out != word_w) begin
      $display("ERROR: word %0d: w not held", word);
      errors++;
    end
    if (cycle > longest_word) longest_word = cycle;
  endtask

  initial begin
    string path;
    int    words;
    int    gap;
    logic  aborted;

    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "+vectors=<file> missing");
    if (!$value$plusargs("reset_word=%d", reset_word)) reset_word = 7;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    words = read_hex();
    if (!$value$plusargs("steps=%s", path)) $fatal(1, "+steps=<file> missing");
    steps_fd = $fopen(path, "r");
    if (steps_fd == 0) $fatal(1, "cannot open %s", path);
    ties_forward  = 0;
    ties_unified  = 0;
    ties_backward = 0;
    timed_forward = 0;
    timed_exact   = 0;
    timed_stalled = 0;
    foreach (gray_steps[b]) gray_steps[b] = 0;

    errors = 0;
    resets = 0;
    hold_cycles = 0;
    vectors_checked = 0;
    error_free_last = 0;
    longest_word = 0;
    ready_always = 1'b0;
    start = 1'b0;
    rst_n = 1'b0;
    eta = '0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    for (int word = 0; word < words; word++) begin
      read_word();
      read_steps();
      run_word(word, aborted);
      if (aborted) begin
        run_word(word, aborted);
      end
      gap = $urandom_range(3);
      repeat (gap) begin
        @(posedge clk);
        #1;
      end
    end

    $display("interp NSYM=%0d: %0d words, %0d vectors checked, %0d errors", NSYM, words,
             vectors_checked, errors);
    $display(
      "error-free word at ETA %0d: last vector after %0d cycles, worst case %0d, with selection %0d of %0d",
      ETA_MAX, error_free_last, worst_cycles(ETA_MAX), stage_cycles(),
      STAGE_BUDGET);
    $display("longest word with sink backpressure: %0d cycles, %0d cycles held, %0d resets",
             longest_word, hold_cycles, resets);
    if (words > reset_word && resets == 0) begin
      $display("ERROR: reset in mid-word never applied");
      errors++;
    end
    if (hold_cycles == 0 || error_free_last == 0) begin
      $display("ERROR: hand-over stall or error-free word not exercised");
      errors++;
    end

    // step timing, Gray steps and weight ties
    $display("hand-over timing: vector 0 of %0d words, %0d iterations exact, %0d after a hold",
             timed_forward, timed_exact, timed_stalled);
    if (timed_forward == 0 || timed_exact == 0) begin
      $display("ERROR: hand-over timing not measured");
      errors++;
    end
    for (int b = 0; b < ETA_MAX; b++) begin
      $display("Gray step on rank %0d at ETA %0d: %0d iterations", b, ETA_MAX, gray_steps[b]);
      if (gray_steps[b] == 0) begin
        $display("ERROR: no iteration toggled rank %0d at ETA_MAX", b);
        errors++;
      end
    end
    $display("weight ties: %0d forward steps, %0d forward halves of iterations, %0d backward steps",
             ties_forward, ties_unified, ties_backward);
    if (ties_forward == 0 || (ETA_MAX > 0 && ties_unified == 0)) begin
      $display("ERROR: a forward-step weight tie never occurs");
      errors++;
    end

    if (errors != 0 || vectors_checked == 0) begin
      $fatal(1, "FAIL");
    end
    $display("PASS");
    $finish;
  end

endmodule
