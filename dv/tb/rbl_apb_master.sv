// =============================================================================
// rbl_apb_master.sv : APB4 master bus-functional model
// =============================================================================

`timescale 1ns / 1ps

// UNKNOWN_IDLE drives pwdata unknown outside a write. The gate-level
// testbench clears it, because an unknown input would spread through the
// netlist and hide the unknown values that come from its state.
module rbl_apb_master
`ifdef RBL_GLS
  import rbl_gls_pkg::*;
`else
  import rbl_tb_pkg::*;
`endif
#(
  parameter int ADDR_W       = 12,
  parameter int DATA_W       = 32,
  parameter int STRB_W       = DATA_W / 8,
  parameter bit UNKNOWN_IDLE = 1'b1
) (
  input  logic              i_clk,
  input  int unsigned       i_cycle,
  output logic              o_psel,
  output logic              o_penable,
  output logic              o_pwrite,
  output logic [ADDR_W-1:0] o_paddr,
  output logic [DATA_W-1:0] o_pwdata,
  output logic [STRB_W-1:0] o_pstrb,
  output logic [2:0]        o_pprot,
  input  logic [DATA_W-1:0] i_prdata,
  input  logic              i_pready,
  input  logic              i_pslverr
);

  localparam int WAIT_LIMIT = 16;

  bit          busy       = 1'b0;
  int unsigned last_cycle = 0;
  int          prot_value = -1;

  initial begin
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
    o_pstrb   = '0;
    o_pprot   = '0;
  end

  // ---------------------------------------------------------------------------
  // Transfer
  // ---------------------------------------------------------------------------
  // The slave has no wait states, so a low pready in the access phase is
  // reported. The transfer then waits a few more cycles before giving up.
  task automatic transfer(input logic write, input logic [ADDR_W-1:0] addr,
                          input logic [DATA_W-1:0] wdata, input logic [STRB_W-1:0] strb,
                          output logic [DATA_W-1:0] rdata, output logic error);
    int waits;
    wait (!busy);
    busy = 1'b1;

    o_psel    = 1'b1;
    o_penable = 1'b0;
    o_pwrite  = write;
    o_paddr   = addr;
    o_pstrb   = write ? strb : '0;
    o_pprot   = prot_value < 0 ? 3'($urandom_range(7)) : 3'(prot_value);
    if (write) o_pwdata = wdata;
    else if (UNKNOWN_IDLE) o_pwdata = {DATA_W{1'bx}};
    else o_pwdata = '0;
    @(posedge i_clk);
    #1;

    o_penable = 1'b1;
    waits     = 0;
    forever begin
      @(negedge i_clk);
      if (i_pready === 1'b1) break;
      waits++;
      if (waits == 1) tb_error($sformatf("APB wait state at address %03x", addr));
      if (waits == WAIT_LIMIT) begin
        tb_error($sformatf("APB transfer at address %03x never completed", addr));
        break;
      end
      @(posedge i_clk);
      #1;
    end
    rdata      = i_prdata;
    error      = i_pslverr;
    last_cycle = i_cycle;

    @(posedge i_clk);
    #1;
    o_psel    = 1'b0;
    o_penable = 1'b0;
    busy      = 1'b0;
    if (UNKNOWN_IDLE) o_pwdata = {DATA_W{1'bx}};
  endtask

  task automatic write(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                       input logic [STRB_W-1:0] strb, output logic error);
    logic [DATA_W-1:0] unused;
    transfer(1'b1, addr, data, strb, unused, error);
  endtask

  // Holds a write in its access phase until released, for accesses that
  // must not complete
  task automatic hold_write(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data);
    wait (!busy);
    busy      = 1'b1;
    o_psel    = 1'b1;
    o_penable = 1'b1;
    o_pwrite  = 1'b1;
    o_paddr   = addr;
    o_pwdata  = data;
    o_pstrb   = '1;
  endtask

  task automatic release_bus();
    o_psel    = 1'b0;
    o_penable = 1'b0;
    busy      = 1'b0;
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data,
                      output logic error);
    transfer(1'b0, addr, '0, '0, data, error);
  endtask

endmodule
