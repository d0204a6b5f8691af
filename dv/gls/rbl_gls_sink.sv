// =============================================================================
// rbl_gls_sink.sv : AXI4-Stream sink for the gate-level testbench
// =============================================================================

`timescale 1ns / 1ps

module rbl_gls_sink #(
  parameter int DATA_W = 16,
  parameter int TAG_W  = 8
) (
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  logic              i_tvalid,
  output logic              o_tready,
  input  logic [DATA_W-1:0] i_tdata,
  input  logic [TAG_W-1:0]  i_tuser,
  input  logic              i_tlast
);

  int ready_pct = 100;
  int seed      = 1;
  int errors    = 0;

  initial o_tready = 1'b0;

  // ---------------------------------------------------------------------------
  // Ready
  // ---------------------------------------------------------------------------
  task automatic set_ready(input int pct, input int start_seed);
    ready_pct = pct;
    seed      = start_seed;
  endtask

  always @(posedge i_clk) begin
    #1;
    o_tready = ({$random(seed)} % 100) < ready_pct;
  end

  // ---------------------------------------------------------------------------
  // Stable beat under backpressure
  // ---------------------------------------------------------------------------
  logic              held = 1'b0;
  logic [DATA_W-1:0] held_data;
  logic [TAG_W-1:0]  held_user;
  logic              held_last;

  always @(negedge i_clk) begin
    if (i_rst_n !== 1'b1) begin
      held = 1'b0;
    end else begin
      if (held && i_tvalid !== 1'b1) begin
        $display("ERROR output tvalid dropped before the beat was taken");
        errors++;
      end else if (held && {i_tdata, i_tuser, i_tlast} !== {held_data, held_user, held_last}) begin
        $display("ERROR output beat changed under backpressure: %h/%h/%b to %h/%h/%b", held_data,
                 held_user, held_last, i_tdata, i_tuser, i_tlast);
        errors++;
      end
      held      = (i_tvalid === 1'b1) && !o_tready;
      held_data = i_tdata;
      held_user = i_tuser;
      held_last = i_tlast;
    end
  end

endmodule
