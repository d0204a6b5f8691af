// =============================================================================
// rbl_gls_source.sv : AXI4-Stream source for the gate-level testbench
// =============================================================================

`timescale 1ns / 1ps

// Beats are driven one time unit after a rising edge, and tready is sampled at
// the falling edge before the edge that completes the transfer.
module rbl_gls_source #(
  parameter int DATA_W  = 40,
  parameter int TAG_W   = 8,
  parameter int GAP_MAX = 4
) (
  input  logic              i_clk,
  output logic              o_tvalid,
  input  logic              i_tready,
  output logic [DATA_W-1:0] o_tdata,
  output logic [TAG_W-1:0]  o_tuser,
  output logic              o_tlast
);

  int          gap_pct = 0;
  int          seed    = 1;
  int unsigned beats   = 0;

  initial begin
    o_tvalid = 1'b0;
    o_tdata  = '0;
    o_tuser  = '0;
    o_tlast  = 1'b0;
  end

  function automatic int draw(input int range);
    draw = {$random(seed)} % range;
  endfunction

  // ---------------------------------------------------------------------------
  // Beats
  // ---------------------------------------------------------------------------
  // Idle inputs are driven to zero, so that an unknown output comes only from
  // the state of the netlist.
  task automatic idle(input int cycles);
    o_tvalid = 1'b0;
    o_tdata  = '0;
    o_tuser  = '0;
    o_tlast  = 1'b0;
    repeat (cycles) begin
      @(posedge i_clk);
      #1;
    end
  endtask

  // Drives a beat without waiting, for beats that must not be taken
  task automatic offer(input logic [DATA_W-1:0] data, input logic [TAG_W-1:0] user,
                       input logic last);
    o_tvalid = 1'b1;
    o_tdata  = data;
    o_tuser  = user;
    o_tlast  = last;
  endtask

  task automatic send(input logic [DATA_W-1:0] data, input logic [TAG_W-1:0] user,
                      input logic last);
    logic taken;
    if (gap_pct > 0 && draw(100) < gap_pct) idle(1 + draw(GAP_MAX));

    offer(data, user, last);
    taken = 1'b0;
    while (!taken) begin
      @(negedge i_clk);
      taken = (i_tready === 1'b1);
      @(posedge i_clk);
      #1;
    end
    beats++;
    idle(0);
  endtask

endmodule
