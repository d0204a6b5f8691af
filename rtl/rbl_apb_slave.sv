// =============================================================================
// rbl_apb_slave.sv : APB4 slave phases, write merge and read mux
// =============================================================================

module rbl_apb_slave #(
  parameter int ADDR_W      = 12,
  parameter int DATA_W      = 32,
  parameter int READ_COUNT  = 1,
  parameter int WRITE_COUNT = 1,
  parameter int WRITE_W     = 8,

  parameter logic [ADDR_W-1:0] READ_ADDRESS [ READ_COUNT] = '{default: '0},
  parameter logic [ADDR_W-1:0] WRITE_ADDRESS[WRITE_COUNT] = '{default: '0},

  localparam int STRB_W = DATA_W / 8,
  localparam int PROT_W = 3
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic              i_psel,
  input  logic              i_penable,
  input  logic              i_pwrite,
  input  logic [ADDR_W-1:0] i_paddr,
  input  logic [DATA_W-1:0] i_pwdata,
  input  logic [STRB_W-1:0] i_pstrb,
  input  logic [PROT_W-1:0] i_pprot,
  output logic [DATA_W-1:0] o_prdata,
  output logic              o_pready,
  output logic              o_pslverr,

  output logic [WRITE_COUNT-1:0] o_write_select,
  input  logic [     DATA_W-1:0] i_write_base,
  output logic [     DATA_W-1:0] o_write_merged,
  input  logic                   i_range_error,

  input  logic [     DATA_W-1:0] i_read_data [READ_COUNT],
  output logic [WRITE_COUNT-1:0] o_write,
  output logic [    WRITE_W-1:0] o_write_data
);

  // ---------------------------------------------------------------------------
  // Setup-phase decode
  // ---------------------------------------------------------------------------
  // Address, direction, data and strobes are stable from the setup phase on,
  // so the decode and range checks are registered there. The access phase
  // then sees only flops and the live register values.
  logic [ READ_COUNT-1:0] read_select;
  logic [WRITE_COUNT-1:0] write_select;
  logic                   setup;
  logic                   mapped;
  logic                   write_error;
  logic                   setup_error;
  logic                   setup_write_ok;

  always_comb begin
    for (int index = 0; index < READ_COUNT; index++) begin
      read_select[index] = i_paddr == READ_ADDRESS[index];
    end
    for (int index = 0; index < WRITE_COUNT; index++) begin
      write_select[index] = i_paddr == WRITE_ADDRESS[index];
    end
  end

  assign setup          = i_psel && !i_penable;
  assign o_write_select = write_select;

  // A write-only register is mapped for reads and reads zero.
  assign mapped         = read_select != '0 || write_select != '0;

  always_comb begin
    for (int lane = 0; lane < STRB_W; lane++) begin
      o_write_merged[lane*8+:8] = i_pstrb[lane] ? i_pwdata[lane*8+:8] : i_write_base[lane*8+:8];
    end
  end

  assign write_error    = write_select == '0 || i_range_error;
  assign setup_error    = i_pwrite ? write_error : !mapped;
  assign setup_write_ok = i_pwrite && !write_error;

  // ---------------------------------------------------------------------------
  // Setup-phase registers
  // ---------------------------------------------------------------------------
  logic                   setup_r;
  logic [ READ_COUNT-1:0] read_select_r;
  logic                   error_r;
  logic [WRITE_COUNT-1:0] write_r;
  logic [    WRITE_W-1:0] merged_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_r       <= 1'b0;
      read_select_r <= '0;
      error_r       <= 1'b0;
      write_r       <= '0;
    end else begin
      setup_r <= setup;
      if (setup) begin
        read_select_r <= i_pwrite ? '0 : read_select;
        error_r       <= setup_error;
        write_r       <= setup_write_ok ? write_select : '0;
      end
    end
  end

  // datapath, loaded in every setup phase before the access uses it
  always_ff @(posedge i_clk) begin
    if (setup) merged_r <= WRITE_W'(o_write_merged);
  end

  // ---------------------------------------------------------------------------
  // Access phase
  // ---------------------------------------------------------------------------
  // An access phase without a setup phase in the cycle before is a master
  // error. It changes nothing, reads zero and completes with an error.
  logic              access;
  logic [DATA_W-1:0] read_data;

  assign access = i_rst_n && i_psel && i_penable && setup_r;

  // Unselected sources are masked to zero, so the read mux is a flat AND-OR.
  always_comb begin
    read_data = '0;
    for (int source = 0; source < READ_COUNT; source++) begin
      read_data = read_data | (i_read_data[source] & {DATA_W{read_select_r[source]}});
    end
  end

  assign o_pready     = i_rst_n;
  assign o_prdata     = access ? read_data : '0;
  assign o_pslverr    = (access && error_r) || (i_rst_n && i_psel && i_penable && !setup_r);
  assign o_write      = access ? write_r : '0;
  assign o_write_data = merged_r;

  // protection is not checked
  logic unused_pprot;
  assign unused_pprot = ^i_pprot;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [         ADDR_W:0] request;
  logic [DATA_W+STRB_W-1:0] request_data;
  logic                     setup_seen_r;

  assign request      = {i_pwrite, i_paddr};
  assign request_data = i_pwrite ? {i_pstrb, i_pwdata} : '0;

  always_ff @(posedge i_clk) begin
    setup_seen_r <= i_rst_n && i_psel && !i_penable;
  end

  default disable iff (!i_rst_n);
  default clocking @(posedge i_clk);
  endclocking

  a_setup_then_access :
  assert property (i_psel && !i_penable |=> i_psel && i_penable);

  a_access_stable :
  assert property (i_psel && !i_penable |=> $stable(request) && $stable(request_data));

  c_access_without_setup :
  cover property (i_psel && i_penable && !setup_seen_r);

  a_read_select_onehot :
  assert property ($onehot0(read_select_r));

  a_write_onehot :
  assert property ($onehot0(write_r));
`endif

endmodule
