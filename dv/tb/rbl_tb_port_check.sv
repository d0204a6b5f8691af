// =============================================================================
// rbl_tb_port_check.sv : reset, control output and progress checks
// =============================================================================

`timescale 1ns / 1ps

// Progress is a stream transfer or a cycle in reset. APB accesses do not
// count, because a test that polls registers would otherwise hide a block
// that has stopped. While i_busy is low nothing is owed by the block, so the
// watchdog rests.
module rbl_tb_port_check
`ifdef RBL_GLS
  import rbl_gls_pkg::*;
`else
  import rbl_tb_pkg::*;
`endif
#(
  parameter int WATCHDOG           = 2048,
  parameter int MAX_CYCLES         = 0,
  parameter bit READY_AT_RESET_END = 1'b0
) (
  input  logic        i_clk,
  input  logic        i_rst_n,
  input  int unsigned i_cycle,
  input  logic        i_armed,
  input  logic        i_done,
  input  logic        i_busy,
  input  logic        i_s_tvalid,
  input  logic        i_s_tready,
  input  logic        i_m_tvalid,
  input  logic        i_m_tready,
  input  logic        i_m_tlast,
  input  logic        i_pready,
  input  logic        i_pslverr,
  output logic        o_stop
);

  int          watchdog      = WATCHDOG;
  int          max_cycles    = MAX_CYCLES;
  int unsigned last_progress = 0;
  logic        rst_n_seen;
  string       stop_reason   = "";

  initial begin
    o_stop = 1'b0;
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("max_cycles=%d", max_cycles));
  end

  function automatic bit is_unknown(input logic value);
    return value !== 1'b0 && value !== 1'b1;
  endfunction

  // The reason is kept for the stop message, because the error print limit
  // may already have been reached
  function automatic void fail(input string text);
    stop_reason = $sformatf("cycle %0d: %0s", i_cycle, text);
    tb_error(stop_reason);
    o_stop = 1'b1;
  endfunction

  always @(negedge i_clk) begin
    if (!i_done && !o_stop) begin

      // unknown control outputs
      if (i_armed && (is_unknown(i_s_tready) || is_unknown(i_m_tvalid) || is_unknown(i_m_tlast)
                      || is_unknown(i_pready) || is_unknown(i_pslverr)))
        fail($sformatf("unknown control output: tready %b tvalid %b tlast %b pready %b pslverr %b",
                       i_s_tready, i_m_tvalid, i_m_tlast, i_pready, i_pslverr));

      // nothing offered or accepted in reset
      if (i_rst_n === 1'b0 && i_cycle > 0) begin
        if (i_s_tready !== 1'b0) tb_error($sformatf("input tready %b in reset", i_s_tready));
        if (i_m_tvalid !== 1'b0) tb_error($sformatf("output tvalid %b in reset", i_m_tvalid));
        if (i_pready !== 1'b0) tb_error($sformatf("pready %b in reset", i_pready));
      end

      // o_pready follows i_rst_n without a register, so the cycle in which
      // i_rst_n rises is included.
      if (i_rst_n === 1'b1 && i_pready !== 1'b1)
        tb_error($sformatf("pready %b out of reset", i_pready));

      // tready is low only in the cycles of the block's ready table, and the
      // cycle in which i_rst_n rises is not among them.
      if (READY_AT_RESET_END && i_rst_n === 1'b1 && rst_n_seen !== 1'b1 && i_cycle > 0
          && i_s_tready !== 1'b1)
        tb_error($sformatf("input tready %b in the cycle in which i_rst_n rises", i_s_tready));

      // watchdog
      if (i_rst_n !== 1'b1 || !i_busy || (i_s_tvalid === 1'b1 && i_s_tready === 1'b1)
          || (i_m_tvalid === 1'b1 && i_m_tready === 1'b1))
        last_progress = i_cycle;
      else if (i_cycle - last_progress > watchdog)
        fail($sformatf("watchdog: no transfer for %0d cycles with work outstanding", watchdog));
      if (max_cycles > 0 && i_cycle >= max_cycles)
        fail($sformatf("cycle limit %0d reached", max_cycles));
    end
    rst_n_seen <= i_rst_n;
  end

endmodule
