// =============================================================================
// rbl_gls_apb.sv : APB4 master for the gate-level testbench
// =============================================================================

`timescale 1ns / 1ps

module rbl_gls_apb #(
  parameter int ADDR_W     = 12,
  parameter int DATA_W     = 32,
  parameter int WAIT_LIMIT = 16
) (
  input  logic                  i_clk,
  output logic                  o_psel,
  output logic                  o_penable,
  output logic                  o_pwrite,
  output logic [ADDR_W-1:0]     o_paddr,
  output logic [DATA_W-1:0]     o_pwdata,
  output logic [DATA_W/8-1:0]   o_pstrb,
  output logic [2:0]            o_pprot,
  input  logic [DATA_W-1:0]     i_prdata,
  input  logic                  i_pready,
  input  logic                  i_pslverr
);

  int errors = 0;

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
  // The slave has no wait states, so a low pready in the access phase counts
  // as an error. The access still waits up to WAIT_LIMIT cycles for it.
  task automatic transfer(input logic write, input logic [ADDR_W-1:0] addr,
                          input logic [DATA_W-1:0] wdata, output logic [DATA_W-1:0] rdata,
                          output logic error);
    int waits;
    o_psel    = 1'b1;
    o_penable = 1'b0;
    o_pwrite  = write;
    o_paddr   = addr;
    o_pwdata  = write ? wdata : '0;
    o_pstrb   = write ? '1 : '0;
    @(posedge i_clk);
    #1;

    o_penable = 1'b1;
    waits     = 0;
    forever begin
      @(negedge i_clk);
      if (i_pready === 1'b1) break;
      waits++;
      if (waits == 1) begin
        $display("ERROR APB wait state at address %h", addr);
        errors++;
      end
      if (waits == WAIT_LIMIT) begin
        $display("ERROR APB access at address %h never completed", addr);
        errors++;
        break;
      end
      @(posedge i_clk);
      #1;
    end
    rdata = i_prdata;
    error = i_pslverr;

    @(posedge i_clk);
    #1;
    release_bus();
  endtask

  task automatic write(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                       output logic error);
    logic [DATA_W-1:0] unused;
    transfer(1'b1, addr, data, unused, error);
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data,
                      output logic error);
    transfer(1'b0, addr, '0, data, error);
  endtask

  // Holds a write in its access phase, for an access that must not complete
  task automatic hold_write(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data);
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
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
    o_pstrb   = '0;
  endtask

endmodule
