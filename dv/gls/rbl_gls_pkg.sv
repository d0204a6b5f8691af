// =============================================================================
// rbl_gls_pkg.sv : error count and file reading of the gate-level runs
// =============================================================================

`timescale 1ns / 1ps

// Stands in for the error reporting of rbl_tb_pkg, which Icarus cannot
// compile (ref arguments, string methods)
package rbl_gls_pkg;

  int tb_error_count = 0;

  function automatic void tb_error(input string text);
    tb_error_count++;
    $display("ERROR %0t: %s", $time, text);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and expected file lines
  // ---------------------------------------------------------------------------
  localparam int GLS_LINE_MAX = 2048;

  typedef logic [8*GLS_LINE_MAX-1:0] gls_line_t;

  // $fgets fills the vector from the right, so the first character is the
  // highest nonzero byte. A blank line gives 0.
  function automatic logic [7:0] line_head(input gls_line_t line);
    logic [7:0] head;
    head = 8'd0;
    for (int index = GLS_LINE_MAX - 1; index >= 0; index--) begin
      if (line[8*index+:8] != 8'd0) begin
        head = line[8*index+:8];
        break;
      end
    end
    return head == "\n" ? 8'd0 : head;
  endfunction

  function automatic int open_read(input string path);
    int file;
    file = $fopen(path, "r");
    if (file == 0) tb_error($sformatf("cannot open %0s", path));
    return file;
  endfunction

  // Skips blank and comment lines. head is 0 at the end of the file and
  // after a line that fills the vector, which may have been cut.
  task automatic read_line(input int file, input string path, output gls_line_t line,
                           output logic [7:0] head);
    head = 8'd0;
    while ($fgets(line, file) != 0) begin
      if (line[8*GLS_LINE_MAX-1-:8] != 8'd0) begin
        tb_error($sformatf("line longer than %0d characters in %0s", GLS_LINE_MAX - 1, path));
        head = 8'd0;
        return;
      end
      head = line_head(line);
      if (head != "#" && head != 8'd0) return;
    end
    head = 8'd0;
  endtask

  function automatic bit unknown(input logic value);
    return value !== 1'b0 && value !== 1'b1;
  endfunction

endpackage
