// =============================================================================
// rbl_gls_port_check.sv : control output, reset and progress checks
// =============================================================================

`timescale 1ns / 1ps

module rbl_gls_port_check
  import rbl_gls_pkg::*;
#(
  parameter int WATCHDOG   = 2048,
  parameter int MAX_CYCLES = 100_000
) (
  input  logic        i_clk,
  input  logic        i_rst_n,
  input  int unsigned i_cycle,
  input  logic        i_armed,
  input  logic        i_done,
  input  logic        i_s_tvalid,
  input  logic        i_s_tready,
  input  logic        i_m_tvalid,
  input  logic        i_m_tready,
  input  logic        i_m_tlast,
  input  logic        i_psel,
  input  logic        i_penable,
  input  logic        i_pready,
  input  logic        i_pslverr,
  output logic        o_stop
);

  int          watchdog      = WATCHDOG;
  int          max_cycles    = MAX_CYCLES;
  int unsigned last_progress = 0;
  logic        reset_seen    = 1'b0;

  initial begin
    o_stop = 1'b0;
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("max_cycles=%d", max_cycles));
  end

  function automatic void fail(input string text);
    tb_error($sformatf("cycle %0d: %0s", i_cycle, text));
    o_stop = 1'b1;
  endfunction

  // A rising edge with i_rst_n low has reset the block
  always @(posedge i_clk) reset_seen <= (i_rst_n === 1'b0);

  always @(negedge i_clk) begin
    if (!i_done && !o_stop) begin

      // unknown control outputs
      if (i_armed && (unknown(i_s_tready) || unknown(i_m_tvalid) || unknown(i_m_tlast)
                      || unknown(i_pready) || unknown(i_pslverr)))
        fail($sformatf("unknown control output: tready %b tvalid %b tlast %b pready %b pslverr %b",
                       i_s_tready, i_m_tvalid, i_m_tlast, i_pready, i_pslverr));

      // nothing offered or accepted in reset
      if (i_rst_n === 1'b0 && reset_seen) begin
        if (i_s_tready !== 1'b0) tb_error($sformatf("o_s_axis_tready is %b in reset", i_s_tready));
        if (i_m_tvalid !== 1'b0) tb_error($sformatf("o_m_axis_tvalid is %b in reset", i_m_tvalid));
        if (i_pready !== 1'b0) tb_error($sformatf("o_pready is %b in reset", i_pready));
      end

      // watchdog
      if (i_rst_n !== 1'b1 || (i_s_tvalid && i_s_tready === 1'b1)
          || (i_m_tvalid === 1'b1 && i_m_tready) || (i_psel && i_penable))
        last_progress = i_cycle;
      else if (i_cycle - last_progress > watchdog)
        fail($sformatf("watchdog: no transfer for %0d cycles", watchdog));
      if (i_cycle > max_cycles) fail($sformatf("watchdog: run longer than %0d cycles", max_cycles));
    end
  end

endmodule
