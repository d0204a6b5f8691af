// =============================================================================
// rbl_tb_pkg.sv : testbench field arithmetic and text parsing
// =============================================================================

package rbl_tb_pkg;

  import rbl_gf_pkg::*;

  // ---------------------------------------------------------------------------
  // Build constants
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifdef RBL_BUILD_255_223
  localparam string BUILD_NAME   = "255_223";
  localparam int    NSYM         = 32;
  localparam int    ETA_MAX      = 4;
  localparam int    WORD_PERIOD  = 1024;
  localparam int    ADMIT_PERIOD = 960;
  localparam int    LATENCY_MAX  = 4096;
  localparam int    INTERP_MAX   = 960;
`else
  localparam string BUILD_NAME   = "255_239";
  localparam int    NSYM         = 16;
  localparam int    ETA_MAX      = 3;
  localparam int    WORD_PERIOD  = 384;
  localparam int    ADMIT_PERIOD = 360;
  localparam int    LATENCY_MAX  = 1536;
  localparam int    INTERP_MAX   = 340;
`endif
  // verilog_format: on

  typedef byte unsigned byte_queue_t[$];

  // ---------------------------------------------------------------------------
  // Error reporting
  // ---------------------------------------------------------------------------
  localparam int ERROR_PRINT_LIMIT = 40;

  int tb_error_count = 0;

  function automatic void tb_error(string text);
    tb_error_count++;
    if (tb_error_count <= ERROR_PRINT_LIMIT) $display("ERROR %0t: %s", $time, text);
    if (tb_error_count == ERROR_PRINT_LIMIT) $display("ERROR further errors are counted only");
  endfunction

  function automatic void tb_info(string text);
    $display("INFO  %0t: %s", $time, text);
  endfunction

  // ---------------------------------------------------------------------------
  // Field arithmetic
  // ---------------------------------------------------------------------------
  function automatic gf_t tb_alpha_pow(int exponent, gf_poly_t poly);
    return gf_alpha_pow(exponent, poly);
  endfunction

  function automatic gf_t tb_poly_eval(byte_queue_t coeffs, gf_t point, gf_poly_t poly);
    gf_t acc;
    acc = '0;
    for (int index = coeffs.size() - 1; index >= 0; index--) begin
      acc = gf_mul(acc, point, poly) ^ gf_t'(coeffs[index]);
    end
    return acc;
  endfunction

  // Symbols arrive in transmission order, so word[i] is the coefficient of x^(N_s-1-i).
  function automatic bit tb_syndromes_zero(byte_queue_t word, int fcr, int nsym, gf_poly_t poly);
    gf_t root;
    gf_t acc;
    for (int m = 0; m < nsym; m++) begin
      root = gf_alpha_pow(fcr + m, poly);
      acc  = '0;
      foreach (word[i]) acc = gf_mul(acc, root, poly) ^ gf_t'(word[i]);
      if (acc != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Text parsing
  // ---------------------------------------------------------------------------
  function automatic int tb_hex_digit(byte character);
    int code;
    code = int'(character);
    if (code >= "0" && code <= "9") return code - "0";
    if (code >= "a" && code <= "f") return code - "a" + 10;
    if (code >= "A" && code <= "F") return code - "A" + 10;
    return -1;
  endfunction

  // Two digits per byte, first byte first
  function automatic bit tb_parse_hex_string(string text, ref byte_queue_t bytes);
    int high;
    int low;
    bytes.delete();
    if (text.len() % 2 != 0) return 1'b0;
    for (int index = 0; index < text.len(); index += 2) begin
      high = tb_hex_digit(text.getc(index));
      low  = tb_hex_digit(text.getc(index + 1));
      if (high < 0 || low < 0) return 1'b0;
      bytes.push_back(byte'(high * 16 + low));
    end
    return 1'b1;
  endfunction

  // Comma-separated hex values, "-" for an empty list
  function automatic bit tb_parse_hex_list(string text, ref byte_queue_t bytes);
    int value;
    int digits;
    int digit;
    bytes.delete();
    if (text == "-") return 1'b1;
    value  = 0;
    digits = 0;
    for (int index = 0; index <= text.len(); index++) begin
      if (index == text.len() || text.getc(index) == ",") begin
        if (digits == 0 || value > 255) return 1'b0;
        bytes.push_back(byte'(value));
        value  = 0;
        digits = 0;
      end else begin
        digit = tb_hex_digit(text.getc(index));
        if (digit < 0) return 1'b0;
        value = value * 16 + digit;
        digits++;
      end
    end
    return 1'b1;
  endfunction

  function automatic string tb_bytes_text(byte_queue_t bytes);
    string text;
    text = "";
    foreach (bytes[i]) text = {text, $sformatf("%02x", bytes[i])};
    return text;
  endfunction

endpackage
