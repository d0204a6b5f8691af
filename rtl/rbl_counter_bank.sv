// =============================================================================
// rbl_counter_bank.sv : register counters, shadows and status word
// =============================================================================

module rbl_counter_bank #(
  parameter int COUNT           = 6,
  parameter int WIDTH           = 32,
  parameter int IN_FLIGHT_W     = 4,
  parameter int IN_FLIGHT_LIMIT = 5
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic [WIDTH-1:0] i_increment[COUNT],
  input  logic             i_snapshot,
  output logic [WIDTH-1:0] o_counter  [COUNT],
  output logic [WIDTH-1:0] o_shadow   [COUNT],

  input  logic             i_enter,
  input  logic             i_leave,
  output logic [WIDTH-1:0] o_status
);

  localparam int STATUS_IDLE_BIT = 0;
  localparam int STATUS_IN_FLIGHT_LSB = 4;

  if (IN_FLIGHT_LIMIT >= (1 << IN_FLIGHT_W)) begin : g_bad_in_flight_w
    $error("IN_FLIGHT_LIMIT does not fit IN_FLIGHT_W");
  end
  if (STATUS_IN_FLIGHT_LSB + IN_FLIGHT_W > WIDTH) begin : g_bad_status_w
    $error("the in-flight count does not fit the status word");
  end

  // ---------------------------------------------------------------------------
  // Counters and shadows
  // ---------------------------------------------------------------------------
  logic [      WIDTH-1:0] counter_r     [COUNT];
  logic [      WIDTH-1:0] counter_nxt   [COUNT];
  logic [      WIDTH-1:0] shadow_r      [COUNT];
  logic [      WIDTH-1:0] shadow_nxt    [COUNT];
  logic [IN_FLIGHT_W-1:0] in_flight_r;
  logic [IN_FLIGHT_W-1:0] in_flight_nxt;

  // A snapshot copies the registered counters, so an increment in the same
  // cycle lands in the live counter only.
  always_comb begin
    for (int index = 0; index < COUNT; index++) begin
      counter_nxt[index] = counter_r[index] + i_increment[index];
      shadow_nxt[index]  = i_snapshot ? counter_r[index] : shadow_r[index];
    end
  end

  // ---------------------------------------------------------------------------
  // Words in flight
  // ---------------------------------------------------------------------------
  always_comb begin
    in_flight_nxt = in_flight_r;
    if (i_enter && !i_leave) in_flight_nxt = in_flight_r + 1'b1;
    if (!i_enter && i_leave) in_flight_nxt = in_flight_r - 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int index = 0; index < COUNT; index++) begin
        counter_r[index] <= '0;
        shadow_r[index]  <= '0;
      end
      in_flight_r <= '0;
    end else begin
      counter_r   <= counter_nxt;
      shadow_r    <= shadow_nxt;
      in_flight_r <= in_flight_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_counter = counter_r;
  assign o_shadow  = shadow_r;

  always_comb begin
    o_status                                    = '0;
    o_status[STATUS_IDLE_BIT]                   = in_flight_r == '0;
    o_status[STATUS_IN_FLIGHT_LSB+:IN_FLIGHT_W] = in_flight_r;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  default disable iff (!i_rst_n);
  default clocking @(posedge i_clk);
  endclocking

  a_in_flight_bound :
  assert property (in_flight_r <= IN_FLIGHT_W'(IN_FLIGHT_LIMIT));

  a_no_leave_when_empty :
  assert property (i_leave && !i_enter |-> in_flight_r != '0);
`endif

endmodule
