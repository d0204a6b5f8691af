// =============================================================================
// rbl_select_tb.sv : selection unit test on model vectors
// =============================================================================

module rbl_select_tb
  import rbl_gf_pkg::*;
  import rbl_types_pkg::*;
#(
  parameter int       NSYM       = 16,
  parameter gf_poly_t FIELD_POLY = 9'h11D
);

  localparam int T = NSYM / 2;
  localparam int VECTORS = 16;
  localparam int INTERVAL_MAX = T + 7;
  localparam int RESET_PERIOD = 29;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  logic start;
  ns_t  n_s;
  logic done;
  logic vec_valid;
  logic vec_ready;
  vec_t vec_index;
  logic vec_last;
  gf_t  vec_q0    [T+1];
  gf_t  vec_q1    [T+1];
  logic selected;
  vec_t sel_index;
  gf_t  sel_q0    [T+1];
  gf_t  sel_q1    [T+1];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  rbl_select #(
    .NSYM      (NSYM),
    .FIELD_POLY(FIELD_POLY)
  ) u_dut (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_start    (start),
    .i_n_s      (n_s),
    .o_done     (done),
    .i_vec_valid(vec_valid),
    .o_vec_ready(vec_ready),
    .i_vec_index(vec_index),
    .i_vec_last (vec_last),
    .i_vec_q0   (vec_q0),
    .i_vec_q1   (vec_q1),
    .o_selected (selected),
    .o_sel_index(sel_index),
    .o_sel_q0   (sel_q0),
    .o_sel_q1   (sel_q1)
  );

  // ---------------------------------------------------------------------------
  // Word record
  // ---------------------------------------------------------------------------
  int  word_n_s;
  int  word_count;
  bit  expect_selected;
  int  expect_index;
  gf_t word_q0         [VECTORS][T+1];
  gf_t word_q1         [VECTORS][T+1];

  int  fd;
  int  errors;
  int  words;
  int  selected_words;
  int  vectors;
  int  resets;
  int  max_interval;
  int  max_tail;

  function automatic int read_hex();
    int value;
    if ($fscanf(fd, "%h", value) != 1) begin
      $fatal(1, "vector file ended early");
    end
    return value;
  endfunction

  task automatic read_word(int first);
    word_n_s        = first;
    word_count      = read_hex();
    expect_selected = 1'(read_hex());
    expect_index    = read_hex();
    for (int v = 0; v < word_count; v++) begin
      foreach (word_q0[v][j]) word_q0[v][j] = gf_t'(read_hex());
      foreach (word_q1[v][j]) word_q1[v][j] = gf_t'(read_hex());
    end
  endtask

  task automatic scramble_vector();
    vec_index = vec_t'($urandom);
    vec_last  = 1'($urandom);
    foreach (vec_q0[j]) vec_q0[j] = gf_t'($urandom);
    foreach (vec_q1[j]) vec_q1[j] = gf_t'($urandom);
  endtask

  // ---------------------------------------------------------------------------
  // Result check
  // ---------------------------------------------------------------------------
  task automatic check_result(string when);
    bit wrong;
    wrong = (selected !== expect_selected) || (sel_index !== vec_t'(expect_index));
    for (int j = 0; j <= T; j++) begin
      if (expect_selected) begin
        wrong |= (sel_q0[j] !== word_q0[expect_index][j]) || (sel_q1[j] !== word_q1[expect_index][j]);
      end else begin
        wrong |= (sel_q0[j] !== '0) || (sel_q1[j] !== '0);
      end
    end
    if (wrong) begin
      $display("ERROR: word %0d (%s): selected %b vector %0d, model %b vector %0d", words, when,
               selected, sel_index, expect_selected, expect_index);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // One word
  // ---------------------------------------------------------------------------
  // Pacing 0 holds valid high (full rate), 1 leaves random gaps and 2 offers
  // one vector every INTERVAL_MAX cycles like the shortest interpolator
  // iteration. With cut set, reset is asserted in mid-word and the same word
  // is started again in the first cycle after reset.
  task automatic run_word(int pacing, bit cut);
    int accepted_at;
    int cycle;
    int cut_at;
    int done_count;
    int hold;
    bit taken;

    n_s   = ns_t'(word_n_s);
    start = 1'b1;
    @(posedge clk);
    #1;
    start       = 1'b0;
    n_s         = ns_t'($urandom);
    cycle       = 1;
    accepted_at = 1;
    done_count  = 0;
    cut_at      = cut ? int'($urandom_range(2, word_count * INTERVAL_MAX + 8)) : -1;

    for (int v = 0; v < word_count && cycle != cut_at; v++) begin
      if (pacing == 1) begin
        hold = int'($urandom_range(0, 2 * INTERVAL_MAX));
        repeat (hold) begin
          if (cycle == cut_at) break;
          @(posedge clk);
          #1;
          cycle++;
          done_count += int'(done);
        end
      end else if (pacing == 2 && v > 0) begin
        while (cycle - accepted_at < INTERVAL_MAX && cycle != cut_at) begin
          @(posedge clk);
          #1;
          cycle++;
          done_count += int'(done);
        end
      end
      if (cycle == cut_at) break;

      vec_valid = 1'b1;
      vec_index = vec_t'(v);
      vec_last  = (v == word_count - 1);
      foreach (vec_q0[j]) vec_q0[j] = word_q0[v][j];
      foreach (vec_q1[j]) vec_q1[j] = word_q1[v][j];
      do begin
        taken = vec_ready;
        @(posedge clk);
        #1;
        cycle++;
        done_count += int'(done);
      end while (!taken && cycle != cut_at);
      vec_valid = 1'b0;
      scramble_vector();
      if (!taken) break;

      if (pacing == 0 && v > 0) begin
        if (cycle - accepted_at > INTERVAL_MAX) begin
          $display("ERROR: word %0d: vector %0d taken %0d cycles after the previous one", words, v,
                   cycle - accepted_at);
          errors++;
        end
        if (cycle - accepted_at > max_interval) max_interval = cycle - accepted_at;
      end
      accepted_at = cycle;
      vectors++;
    end

    if (done_count != 0) begin
      $display("ERROR: word %0d: done before the last vector", words);
      errors++;
    end
    while (!done && cycle != cut_at) begin
      @(posedge clk);
      #1;
      cycle++;
      if (cycle - accepted_at > 4 * INTERVAL_MAX) $fatal(1, "word %0d: no done pulse", words);
    end

    if (cycle == cut_at && !done) begin
      rst_n = 1'b0;
      hold  = int'($urandom_range(1, 3));
      repeat (hold) begin
        @(posedge clk);
        #1;
        if (done || vec_ready) begin
          $display("ERROR: done or ready during reset");
          errors++;
        end
      end
      rst_n = 1'b1;
      resets++;
      run_word(pacing, 1'b0);
      return;
    end

    if (cycle - accepted_at > max_tail) max_tail = cycle - accepted_at;
    check_result("at done");

    // The result must hold until the next start
    hold = int'($urandom_range(1, 6));
    repeat (hold) begin
      @(posedge clk);
      #1;
      if (done) begin
        $display("ERROR: word %0d: second done pulse", words);
        errors++;
      end
    end
    check_result("before the next start");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string path;
    int    first;

    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "+vectors=<prefix> missing");
    errors         = 0;
    words          = 0;
    selected_words = 0;
    vectors        = 0;
    resets         = 0;
    max_interval   = 0;
    max_tail       = 0;
    start          = 1'b0;
    vec_valid      = 1'b0;
    n_s            = '0;
    scramble_vector();

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    fd    = $fopen({path, ".select"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s.select", path);
    forever begin
      if ($fscanf(fd, "%h", first) != 1) break;
      read_word(first);
      run_word(words % 3, words % RESET_PERIOD == RESET_PERIOD - 1);
      selected_words += int'(expect_selected);
      words++;
    end
    $fclose(fd);

    $display(
        "select NSYM=%0d FIELD_POLY=%03x: %0d words (%0d selected), %0d vectors, %0d resets, %0d errors",
        NSYM, FIELD_POLY, words, selected_words, vectors, resets, errors);
    $display(
        "full-rate vector interval at most %0d cycles (limit %0d), last vector to done at most %0d",
        max_interval, INTERVAL_MAX, max_tail);
    if (words == 0 || selected_words == 0 || selected_words == words) begin
      $display("ERROR: vectors do not cover both outcomes");
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

endmodule
