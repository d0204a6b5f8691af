// =============================================================================
// rbl_gls_pkg.sv : error count of the gate-level bus models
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

endpackage
