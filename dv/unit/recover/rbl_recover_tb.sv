// =============================================================================
// rbl_recover_tb.sv : recovery and inverter unit test on model vectors
// =============================================================================

module rbl_recover_tb
  import rbl_gf_pkg::*;
  import rbl_types_pkg::*;
#(
  parameter int       NSYM       = 16,
  parameter int       FCR        = 0,
  parameter gf_poly_t FIELD_POLY = 9'h11D
);

  localparam int T = NSYM / 2;
  localparam int STAGE_EXTRA = 16;
  localparam int RESET_PERIOD = 23;
  localparam int CASE_MIN = 20;

  localparam int CASE_A = 0;
  localparam int CASE_B = 1;
  localparam int CASE_C = 2;
  localparam int CASE_D = 3;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUTs
  // ---------------------------------------------------------------------------
  logic        clk;
  logic        rst_n;

  logic        start;
  ns_t         n_s;
  logic        done;
  gf_t         q0        [   T+1];
  gf_t         q1        [   T+1];
  gf_t         w         [NSYM+1];
  logic        ram_re;
  e_t          ram_addr;
  logic [15:0] ram_rdata;
  logic        sym_valid;
  gf_t         sym_c;
  gf_t         sym_r;
  logic        sym_last;

  gf_t         inv_in;
  gf_t         inv_out;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  rbl_recover #(
    .NSYM      (NSYM),
    .FCR       (FCR),
    .FIELD_POLY(FIELD_POLY)
  ) u_dut (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_start    (start),
    .i_n_s      (n_s),
    .o_done     (done),
    .i_q0       (q0),
    .i_q1       (q1),
    .i_w        (w),
    .o_ram_re   (ram_re),
    .o_ram_addr (ram_addr),
    .i_ram_rdata(ram_rdata),
    .o_sym_valid(sym_valid),
    .o_sym_c    (sym_c),
    .o_sym_r    (sym_r),
    .o_sym_last (sym_last)
  );

  rbl_gf_inv #(
    .FIELD_POLY(FIELD_POLY)
  ) u_inv (
    .i_clk(clk),
    .i_a  (inv_in),
    .o_inv(inv_out)
  );

  // ---------------------------------------------------------------------------
  // Word record and buffer model
  // ---------------------------------------------------------------------------
  int          word_n_s;
  logic        word_selected;
  gf_t         word_q0        [   T+1];
  gf_t         word_q1        [   T+1];
  gf_t         word_w         [NSYM+1];
  logic [15:0] word_ram       [   256];
  gf_t         expect_c       [   256];
  int          expect_case    [   256];

  int          fd;
  int          errors;
  int          monitor_errors;
  int          words;
  int          symbols;
  int          resets;
  int          gated;
  int          case_count     [     4];
  int          max_cycles;

  // The buffer answers one cycle after a read, and drives noise otherwise.
  always @(posedge clk) begin
    if (ram_re) begin
      ram_rdata <= word_ram[ram_addr];
      if (rst_n && int'(ram_addr) >= word_n_s) begin
        $display("ERROR: word %0d: read of pad address %0d", words, ram_addr);
        monitor_errors++;
      end
    end else begin
      ram_rdata <= 16'($urandom);
    end
  end

  function automatic int read_hex();
    int value;
    if ($fscanf(fd, "%h", value) != 1) begin
      $fatal(1, "vector file ended early");
    end
    return value;
  endfunction

  task automatic read_word(int first);
    word_n_s      = first;
    word_selected = 1'(read_hex());
    foreach (word_q0[j]) word_q0[j] = gf_t'(read_hex());
    foreach (word_q1[j]) word_q1[j] = gf_t'(read_hex());
    foreach (word_w[j]) word_w[j] = gf_t'(read_hex());
    for (int e = 0; e < word_n_s; e++) word_ram[e] = 16'(read_hex());
    for (int e = 0; e < word_n_s; e++) expect_c[e] = gf_t'(read_hex());
    for (int e = 0; e < word_n_s; e++) expect_case[e] = read_hex();
  endtask

  task automatic scramble_inputs();
    n_s = ns_t'($urandom);
    foreach (q0[j]) q0[j] = gf_t'($urandom);
    foreach (q1[j]) q1[j] = gf_t'($urandom);
    foreach (w[j]) w[j] = gf_t'($urandom);
  endtask

  // ---------------------------------------------------------------------------
  // Symbol and zero-gating monitors
  // ---------------------------------------------------------------------------
  int   out_index;
  int   gate_index;
  logic word_open;

  always @(posedge clk) begin
    if (start) begin
      out_index <= 0;
    end else if (rst_n && sym_valid) begin
      if (!word_open || out_index >= word_n_s) begin
        $display("ERROR: word %0d: symbol outside the word", words);
        monitor_errors++;
      end else begin
        if (sym_c !== expect_c[out_index] || sym_r !== word_ram[out_index][7:0]) begin
          $display("ERROR: word %0d e %0d case %0d: c %02x (model %02x) r %02x (expected %02x)",
                   words, out_index, expect_case[out_index], sym_c, expect_c[out_index], sym_r,
                   word_ram[out_index][7:0]);
          monitor_errors++;
        end
        if (sym_last !== (out_index == word_n_s - 1)) begin
          $display("ERROR: word %0d e %0d: last %b", words, out_index, sym_last);
          monitor_errors++;
        end
        symbols++;
        if (word_selected) case_count[expect_case[out_index]]++;
      end
      out_index <= out_index + 1;
    end
  end

  // Case B must send zeros to both multipliers, and R-bar membership must
  // match the model.
  always @(posedge clk) begin
    if (start) begin
      gate_index <= 0;
    end else if (rst_n && u_dut.valid_2_r && word_open && gate_index < word_n_s) begin
      if (expect_case[gate_index] == CASE_B) begin
        if (u_dut.numerator_2_r != '0 || u_dut.factor_a_r != '0 || u_dut.factor_b_r != '0) begin
          $display("ERROR: word %0d e %0d: case B not gated", words, gate_index);
          monitor_errors++;
        end
        gated++;
      end
      if (u_dut.in_rbar_2_r !== (expect_case[gate_index] inside {CASE_C, CASE_D})) begin
        $display("ERROR: word %0d e %0d: R-bar membership %b", words, gate_index,
                 u_dut.in_rbar_2_r);
        monitor_errors++;
      end
      gate_index <= gate_index + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Inverter over every input
  // ---------------------------------------------------------------------------
  task automatic check_inverter(string path);
    gf_t expect_inv[256];
    int  inv_fd;
    int  value;
    int  checked;

    inv_fd = $fopen(path, "r");
    if (inv_fd == 0) $fatal(1, "cannot open %s", path);
    foreach (expect_inv[x]) begin
      if ($fscanf(inv_fd, "%h", value) != 1) $fatal(1, "inverse table ended early");
      expect_inv[x] = gf_t'(value);
    end
    $fclose(inv_fd);

    checked = 0;
    for (int x = 0; x < 256 + GF_INV_STAGES; x++) begin
      inv_in = gf_t'(x);
      @(posedge clk);
      #1;
      if (x >= GF_INV_STAGES - 1 && x - GF_INV_STAGES + 1 < 256) begin
        if (inv_out !== expect_inv[x-GF_INV_STAGES+1]) begin
          $display("ERROR: inverse of %02x is %02x (model %02x)", x - GF_INV_STAGES + 1, inv_out,
                   expect_inv[x-GF_INV_STAGES+1]);
          errors++;
        end
        checked++;
      end
    end
    $display("inverter FIELD_POLY=%03x: %0d inputs checked", FIELD_POLY, checked);
  endtask

  // ---------------------------------------------------------------------------
  // One word
  // ---------------------------------------------------------------------------
  // With cut set, reset is asserted in mid-word and the same word is started
  // again in the first cycle after reset.
  task automatic run_word(bit cut);
    int cycles;
    int cut_at;
    int hold;

    n_s = ns_t'(word_n_s);
    foreach (q0[j]) q0[j] = word_q0[j];
    foreach (q1[j]) q1[j] = word_q1[j];
    foreach (w[j]) w[j] = word_w[j];
    word_open = 1'b1;
    start     = 1'b1;
    @(posedge clk);
    #1;
    start = 1'b0;
    scramble_inputs();

    cycles = 1;
    cut_at = cut ? int'($urandom_range(2, word_n_s + 8)) : -1;
    while (!done && cycles != cut_at) begin
      @(posedge clk);
      #1;
      cycles++;
      if (cycles > word_n_s + STAGE_EXTRA + 4) begin
        $fatal(1, "word %0d: no done pulse", words);
      end
    end

    if (cycles == cut_at) begin
      rst_n = 1'b0;
      hold  = int'($urandom_range(1, 3));
      repeat (hold) begin
        @(posedge clk);
        #1;
        if (sym_valid || done || ram_re) begin
          $display("ERROR: output during reset");
          errors++;
        end
      end
      rst_n = 1'b1;
      resets++;
      run_word(1'b0);
      return;
    end

    if (out_index != word_n_s) begin
      $display("ERROR: word %0d: %0d symbols, expected %0d", words, out_index, word_n_s);
      errors++;
    end
    if (cycles > word_n_s + STAGE_EXTRA) begin
      $display("ERROR: word %0d: done after %0d cycles, budget %0d", words, cycles,
               word_n_s + STAGE_EXTRA);
      errors++;
    end
    if (cycles - word_n_s > max_cycles) max_cycles = cycles - word_n_s;
    word_open = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  a_single_done :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  initial begin
    string prefix;
    int    first;
    int    gap;

    if (!$value$plusargs("vectors=%s", prefix)) $fatal(1, "+vectors=<prefix> missing");
    errors         = 0;
    monitor_errors = 0;
    words          = 0;
    symbols        = 0;
    resets         = 0;
    gated          = 0;
    max_cycles     = 0;
    case_count     = '{default: 0};
    word_open      = 1'b0;
    start          = 1'b0;
    inv_in         = '0;
    scramble_inputs();

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    check_inverter({prefix, ".inverse"});

    fd = $fopen({prefix, ".recover"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s.recover", prefix);
    forever begin
      if ($fscanf(fd, "%h", first) != 1) break;
      read_word(first);

      // Every third word starts in the cycle of the done pulse.
      gap = (words % 3 == 0) ? 0 : int'($urandom_range(1, 4));
      if (gap > 0) begin
        repeat (gap) @(posedge clk);
        #1;
      end
      run_word(words % RESET_PERIOD == RESET_PERIOD - 1);
      words++;
    end
    $fclose(fd);

    repeat (4) @(posedge clk);
    errors += monitor_errors;
    $display(
        "recover NSYM=%0d FCR=%0d FIELD_POLY=%03x: %0d words, %0d symbols, %0d resets, %0d errors",
        NSYM, FCR, FIELD_POLY, words, symbols, resets, errors);
    $display("selected words: cases A %0d B %0d C %0d D %0d, case B gated %0d, done by N_s + %0d",
             case_count[CASE_A], case_count[CASE_B], case_count[CASE_C], case_count[CASE_D], gated,
             max_cycles);
    if (words == 0 || symbols == 0) begin
      $display("ERROR: no vectors");
      errors++;
    end
    for (int k = 0; k < 4; k++) begin
      if (case_count[k] < CASE_MIN) begin
        $display("ERROR: case %0d seen %0d times on selected words", k, case_count[k]);
        errors++;
      end
    end
    if (errors != 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

endmodule
