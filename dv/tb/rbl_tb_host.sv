// =============================================================================
// rbl_tb_host.sv : testbench reset and checked register access
// =============================================================================

`timescale 1ns / 1ps

// The tasks drive the input source and the APB master of the enclosing
// testbench by upward name, so every top-level testbench names them u_source
// and u_apb.
module rbl_tb_host
  import rbl_tb_pkg::tb_error;
#(
  parameter int ADDR_W = 12,
  parameter int DATA_W = 32,
  parameter int STRB_W = DATA_W / 8
) (
  input  logic i_clk,
  output logic o_rst_n
);

  initial o_rst_n = 1'b0;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // Offers a beat of all ones and holds a write of hold_data to hold_addr
  // throughout reset, neither of which may be taken. Returns at the drive
  // point in which i_rst_n rises, so an access started by the caller has its
  // access phase in the first cycle out of reset.
  //
  // With keep_beat set, the beat that the source already offers stays on the
  // bus through reset and into the cycle in which i_rst_n rises, where the
  // block can take it. The caller waits for its handshake.
  task automatic apply_reset(input int cycles, input logic [ADDR_W-1:0] hold_addr,
                             input logic [DATA_W-1:0] hold_data, input bit keep_beat = 1'b0);
    o_rst_n = 1'b0;
    if (!keep_beat) u_source.offer('1, '1, 1'b0);
    u_apb.hold_write(hold_addr, hold_data);
    repeat (cycles) begin
      @(posedge i_clk);
      #1;
    end
    if (!keep_beat) u_source.idle(0);
    u_apb.release_bus();
    o_rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  // A refused read returns zero
  task automatic reg_expect(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] value,
                            input logic error, input string name);
    logic [DATA_W-1:0] data;
    logic              seen_error;
    u_apb.read(addr, data, seen_error);
    if (seen_error !== error || data !== (error ? '0 : value))
      tb_error($sformatf(
               "%s: read %03x gave %08x err %0d, expected %08x err %0d",
               name,
               addr,
               data,
               seen_error,
               error ? '0 : value,
               error
               ));
  endtask

  task automatic reg_write(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] value,
                           input logic [STRB_W-1:0] strb, input logic error, input string name);
    logic seen_error;
    u_apb.write(addr, value, strb, seen_error);
    if (seen_error !== error)
      tb_error($sformatf(
               "%s: write %03x = %08x strb %b gave err %0d, expected %0d",
               name,
               addr,
               value,
               strb,
               seen_error,
               error
               ));
  endtask

endmodule
