// =============================================================================
// rbl_axis_source.sv : AXI4-Stream source bus-functional model
// =============================================================================

`timescale 1ns / 1ps

// Every task starts and returns one time unit after a rising edge, the drive
// point. Handshakes are sampled at the falling edge before the edge that
// completes them.
//
// UNKNOWN_IDLE drives tdata and tlast unknown once a beat is taken. The
// gate-level testbench clears it, because an unknown input would spread
// through the netlist and hide the unknown values that come from its state.
module rbl_axis_source #(
  parameter int DATA_W       = 40,
  parameter int TAG_W        = 8,
  parameter bit UNKNOWN_IDLE = 1'b1
) (
  input  logic              i_clk,
  input  int unsigned       i_cycle,
  output logic              o_tvalid,
  input  logic              i_tready,
  output logic [DATA_W-1:0] o_tdata,
  output logic [TAG_W-1:0]  o_tuser,
  output logic              o_tlast
);

  int gap_pct = 0;
  int gap_max = 4;
  bit garbage = 1'b0;
  bit wobble  = 1'b0;
  int unsigned wobble_cycles = 0;
  bit seeded  = 1'b0;
  int seed;

  // Beat on offer
  logic [DATA_W-1:0] beat_data;
  logic [TAG_W-1:0]  beat_user;
  logic              beat_last;

  initial begin
    o_tvalid = 1'b0;
    o_tdata  = '0;
    o_tuser  = '0;
    o_tlast  = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  task automatic set_gaps(input int pct, input int longest);
    gap_pct = pct;
    gap_max = longest;
  endtask

  // Random tdata, tuser and tlast in every cycle without tvalid
  task automatic set_garbage();
    garbage = 1'b1;
  endtask

  // Random tdata, tuser and tlast in every cycle of an offered beat with
  // tready low
  task automatic set_wobble();
    wobble = 1'b1;
  endtask

  // Gaps then come from a sequence of this model alone, which repeats in
  // Icarus for a given seed
  task automatic set_seed(input int value);
    seed   = value;
    seeded = 1'b1;
  endtask

  function automatic int unsigned draw(input int unsigned high, input int unsigned low);
    if (!seeded) return $urandom_range(high, low);
    return low + {$random(seed)} % (high - low + 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Payload without tvalid
  // ---------------------------------------------------------------------------
  // Changed two time units after the drive point, so that it also moves
  // inside a cycle in which the block has already set tready.
  initial begin
    forever begin
      @(posedge i_clk);
      #3;
      if (garbage && !o_tvalid) begin
        o_tdata = DATA_W'({$urandom(), $urandom()});
        o_tuser = TAG_W'($urandom());
        o_tlast = 1'($urandom());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Payload of an offered beat
  // ---------------------------------------------------------------------------
  // tready comes from a register, so the value seen at the drive point holds
  // for the rest of the cycle. Its reset term can still rise at that point,
  // so a beat held through reset must not be combined with wobble.
  function automatic void present();
    if (wobble && i_tready !== 1'b1) begin
      wobble_cycles++;
      o_tdata = DATA_W'({$urandom(), $urandom()});
      o_tuser = TAG_W'($urandom());
      o_tlast = 1'($urandom());
    end else begin
      o_tdata = beat_data;
      o_tuser = beat_user;
      o_tlast = beat_last;
    end
  endfunction

  // A task may offer a beat at the same drive point, before or after this
  // process runs, so offer applies the same rule itself.
  initial begin
    wait (wobble);
    forever begin
      @(posedge i_clk);
      #1;
      if (wobble && o_tvalid) present();
    end
  end

  // ---------------------------------------------------------------------------
  // Beats
  // ---------------------------------------------------------------------------
  task automatic idle(input int cycles);
    o_tvalid = 1'b0;
    repeat (cycles) begin
      @(posedge i_clk);
      #1;
    end
  endtask

  // Drives a beat and returns at once, for beats that must not be taken
  task automatic offer(input logic [DATA_W-1:0] data, input logic [TAG_W-1:0] user,
                       input logic last);
    o_tvalid  = 1'b1;
    beat_data = data;
    beat_user = user;
    beat_last = last;
    present();
  endtask

  task automatic send(input logic [DATA_W-1:0] data, input logic [TAG_W-1:0] user, input logic last,
                      output int unsigned cycle);
    if (gap_pct > 0 && draw(99, 0) < gap_pct) idle(draw(gap_max, 1));
    send_now(data, user, last, cycle);
  endtask

  // As send, without the random gap before the beat
  task automatic send_now(input logic [DATA_W-1:0] data, input logic [TAG_W-1:0] user,
                          input logic last, output int unsigned cycle);
    offer(data, user, last);
    forever begin
      @(negedge i_clk);
      if (i_tready === 1'b1) break;
      @(posedge i_clk);
      #1;
    end
    cycle = i_cycle;

    @(posedge i_clk);
    #1;
    o_tvalid = 1'b0;
    if (UNKNOWN_IDLE) begin
      o_tdata = {DATA_W{1'bx}};
      o_tlast = 1'bx;
    end
  endtask

  // As send, without gaps, giving up after limit cycles of low tready. A
  // beat that was not taken is withdrawn at the drive point of return.
  task automatic send_within(input logic [DATA_W-1:0] data, input logic [TAG_W-1:0] user,
                             input logic last, input int limit, output bit taken,
                             output int unsigned cycle);
    int waited;
    offer(data, user, last);
    taken  = 1'b0;
    waited = 0;
    forever begin
      @(negedge i_clk);
      if (i_tready === 1'b1) begin
        taken = 1'b1;
        break;
      end
      @(posedge i_clk);
      #1;
      waited++;
      if (waited >= limit) break;
    end
    cycle = i_cycle;

    if (taken) begin
      @(posedge i_clk);
      #1;
    end
    o_tvalid = 1'b0;
    if (UNKNOWN_IDLE) begin
      o_tdata = {DATA_W{1'bx}};
      o_tlast = 1'bx;
    end
  endtask

endmodule
