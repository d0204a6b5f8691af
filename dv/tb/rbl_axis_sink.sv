// =============================================================================
// rbl_axis_sink.sv : AXI4-Stream sink bus-functional model
// =============================================================================

`timescale 1ns / 1ps

module rbl_axis_sink
`ifdef RBL_GLS
  import rbl_gls_pkg::*;
`else
  import rbl_tb_pkg::*;
`endif
#(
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

  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_TOGGLE
  } ready_mode_e;

  ready_mode_e mode          = READY_ALWAYS;
  int          ready_pct     = 100;
  int          stall_left    = 0;
  int unsigned beats         = 0;
  int unsigned ready_cycles  = 0;
  int unsigned active_cycles = 0;
  bit          seeded        = 1'b0;
  int          seed;

  initial o_tready = 1'b0;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  task automatic set_always();
    mode = READY_ALWAYS;
  endtask

  task automatic set_random(input int pct);
    mode      = READY_RANDOM;
    ready_pct = pct;
  endtask

  task automatic set_toggle();
    mode = READY_TOGGLE;
  endtask

  // Random ready then comes from a sequence of this model alone, which
  // repeats in Icarus for a given seed
  task automatic set_seed(input int value);
    seed   = value;
    seeded = 1'b1;
  endtask

  function automatic int unsigned draw(input int unsigned high, input int unsigned low);
    if (!seeded) return $urandom_range(high, low);
    return low + {$random(seed)} % (high - low + 1);
  endfunction

  // Holds ready low for the given number of cycles, then returns
  task automatic stall(input int cycles);
    stall_left = cycles;
    wait (stall_left == 0);
  endtask

  // Holds ready low until released, without waiting
  task automatic hold(input bit on);
    stall_left = on ? 32'h7FFF_FFFF : 0;
  endtask

  // ---------------------------------------------------------------------------
  // Ready generation
  // ---------------------------------------------------------------------------
  initial begin
    forever begin
      @(posedge i_clk);
      #1;
      if (stall_left > 0) begin
        o_tready   = 1'b0;
        stall_left = stall_left - 1;
      end else begin
        case (mode)
          READY_RANDOM: o_tready = (draw(99, 0) < ready_pct);
          READY_TOGGLE: o_tready = ~o_tready;
          default:      o_tready = 1'b1;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Protocol check
  // ---------------------------------------------------------------------------
  logic              held;
  logic [DATA_W-1:0] held_data;
  logic [TAG_W-1:0]  held_user;
  logic              held_last;

  initial held = 1'b0;

  always @(negedge i_clk) begin
    if (i_rst_n !== 1'b1) begin
      held = 1'b0;
    end else begin
      if (held) begin
        if (i_tvalid !== 1'b1) tb_error("output tvalid dropped before the beat was taken");
        else if ({i_tdata, i_tuser, i_tlast} !== {held_data, held_user, held_last})
          tb_error($sformatf(
                   "output beat changed while stalled: %04x/%02x/%0d to %04x/%02x/%0d",
                   held_data,
                   held_user,
                   held_last,
                   i_tdata,
                   i_tuser,
                   i_tlast
                   ));
      end
      held      = (i_tvalid === 1'b1) && !o_tready;
      held_data = i_tdata;
      held_user = i_tuser;
      held_last = i_tlast;
      if (i_tvalid === 1'b1 && o_tready) beats++;
      if (o_tready) ready_cycles++;
      active_cycles++;
    end
  end

endmodule
