// =============================================================================
// rbl_tb_clock.sv : testbench clock and cycle count
// =============================================================================

`timescale 1ns / 1ps

module rbl_tb_clock #(
  parameter real HALF_PERIOD_NS = 6.25
) (
  output logic        o_clk,
  output int unsigned o_cycle
);

  initial begin
    o_clk   = 1'b0;
    o_cycle = 0;
    forever #(HALF_PERIOD_NS) o_clk = ~o_clk;
  end

  always @(posedge o_clk) o_cycle <= o_cycle + 1;

endmodule
