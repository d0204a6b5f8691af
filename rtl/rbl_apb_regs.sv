// =============================================================================
// rbl_apb_regs.sv : APB4 register file and word counters
// =============================================================================

module rbl_apb_regs
  import rbl_gf_pkg::*;
  import rbl_types_pkg::*;
#(
  parameter int       NSYM       = 16,
  parameter int       ETA_MAX    = 3,
  parameter int       FCR        = 0,
  parameter gf_poly_t FIELD_POLY = 9'h11D
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic                  i_psel,
  input  logic                  i_penable,
  input  logic                  i_pwrite,
  input  logic [APB_ADDR_W-1:0] i_paddr,
  input  logic [APB_DATA_W-1:0] i_pwdata,
  input  logic [APB_STRB_W-1:0] i_pstrb,
  input  logic [APB_PROT_W-1:0] i_pprot,
  output logic [APB_DATA_W-1:0] o_prdata,
  output logic                  o_pready,
  output logic                  o_pslverr,

  output eta_t o_cfg_eta,
  output ns_t  o_cfg_n_s,

  input logic   i_word_start,
  input logic   i_frame_in,
  input logic   i_word_out,
  input logic   i_word_success,
  input logic   i_word_fallback,
  input logic   i_word_len_err,
  input count_t i_word_count
);

  // ---------------------------------------------------------------------------
  // Register layout
  // ---------------------------------------------------------------------------
  localparam int BYTE_LANES = APB_DATA_W / 8;
  localparam int FIELD_W = NS_W > ETA_W ? NS_W : ETA_W;
  localparam int IN_FLIGHT_W = 4;
  localparam int IN_FLIGHT_MAX = SLOT_COUNT + OUT_SLOT_COUNT;
  localparam int NS_MIN = NSYM + 1;
  localparam int NS_MAX = CODE_N;

  localparam int STATUS_IDLE_BIT = 0;
  localparam int STATUS_IN_FLIGHT_LSB = 4;
  localparam int BUILD_ETA_MAX_LSB = 8;
  localparam int BUILD_FCR_LSB = 16;
  localparam int SNAPSHOT_BIT = 0;

  localparam logic [APB_DATA_W-1:0] BUILD_CODE_VALUE =
      (APB_DATA_W'(FCR) << BUILD_FCR_LSB)
    | (APB_DATA_W'(ETA_MAX) << BUILD_ETA_MAX_LSB)
    | APB_DATA_W'(NSYM);
  localparam logic [APB_DATA_W-1:0] BUILD_FIELD_VALUE = APB_DATA_W'(FIELD_POLY);

  function automatic logic [APB_ADDR_W-1:0] counter_address(input logic [APB_ADDR_W-1:0] base,
                                                            input int index);
    return base + APB_ADDR_W'(BYTE_LANES * index);
  endfunction

  if (ETA_MAX >= (1 << ETA_W)) begin : g_bad_eta_w
    $error("ETA_MAX does not fit eta_t");
  end
  if (IN_FLIGHT_MAX >= (1 << IN_FLIGHT_W)) begin : g_bad_in_flight_w
    $error("words in flight do not fit the STATUS field");
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  eta_t                   eta_r;
  eta_t                   eta_nxt;
  ns_t                    n_s_r;
  ns_t                    n_s_nxt;
  logic [IN_FLIGHT_W-1:0] in_flight_r;
  logic [IN_FLIGHT_W-1:0] in_flight_nxt;
  logic [ APB_DATA_W-1:0] counter_r     [COUNTER_COUNT];
  logic [ APB_DATA_W-1:0] counter_nxt   [COUNTER_COUNT];
  logic [ APB_DATA_W-1:0] shadow_r      [COUNTER_COUNT];
  logic [ APB_DATA_W-1:0] shadow_nxt    [COUNTER_COUNT];
  logic [ APB_DATA_W-1:0] increment     [COUNTER_COUNT];

  // ---------------------------------------------------------------------------
  // Setup-phase decode
  // ---------------------------------------------------------------------------
  // Address, direction, data and strobes are stable from the setup phase on,
  // so the decode and range checks are registered there. The access phase
  // then sees only flops and the live register values.
  localparam int READ_ETA         = 0;
  localparam int READ_NS          = 1;
  localparam int READ_STATUS      = 2;
  localparam int READ_BUILD_CODE  = 3;
  localparam int READ_BUILD_FIELD = 4;
  localparam int READ_COUNTER     = 5;
  localparam int READ_SHADOW      = READ_COUNTER + COUNTER_COUNT;
  localparam int READ_SOURCES     = READ_SHADOW + COUNTER_COUNT;

  logic                    setup;
  logic                    hit_eta;
  logic                    hit_n_s;
  logic                    hit_snapshot;
  logic                    writable;
  logic                    mapped;
  logic [READ_SOURCES-1:0] read_select;

  assign setup        = i_psel && !i_penable;

  assign hit_eta      = i_paddr == REG_ETA;
  assign hit_n_s      = i_paddr == REG_NS;
  assign hit_snapshot = i_paddr == REG_SNAPSHOT;
  assign writable     = hit_eta || hit_n_s || hit_snapshot;

  always_comb begin
    read_select                   = '0;
    read_select[READ_ETA]         = hit_eta;
    read_select[READ_NS]          = hit_n_s;
    read_select[READ_STATUS]      = i_paddr == REG_STATUS;
    read_select[READ_BUILD_CODE]  = i_paddr == REG_BUILD_CODE;
    read_select[READ_BUILD_FIELD] = i_paddr == REG_BUILD_FIELD;
    for (int index = 0; index < COUNTER_COUNT; index++) begin
      read_select[READ_COUNTER+index] = i_paddr == counter_address(REG_COUNT_BASE, index);
      read_select[READ_SHADOW+index]  = i_paddr == counter_address(REG_SHADOW_BASE, index);
    end
    mapped = hit_snapshot || (read_select != '0);
  end

  // The range checks look at the whole merged word, so a set bit above the
  // field is refused like any other value out of range.
  logic [APB_DATA_W-1:0] merge_base;
  logic [APB_DATA_W-1:0] merged;
  logic                  range_error;
  logic                  write_error;

  always_comb begin
    merge_base = '0;
    if (hit_eta) merge_base = APB_DATA_W'(eta_r);
    if (hit_n_s) merge_base = APB_DATA_W'(n_s_r);

    for (int lane = 0; lane < BYTE_LANES; lane++) begin
      merged[lane*8+:8] = i_pstrb[lane] ? i_pwdata[lane*8+:8] : merge_base[lane*8+:8];
    end
  end

  assign range_error = (hit_eta && merged > APB_DATA_W'(ETA_MAX))
                    || (hit_n_s && (merged < APB_DATA_W'(NS_MIN) || merged > APB_DATA_W'(NS_MAX)));
  assign write_error = !writable || range_error;

  // ---------------------------------------------------------------------------
  // Setup-phase registers
  // ---------------------------------------------------------------------------
  logic                    setup_r;
  logic [READ_SOURCES-1:0] read_select_r;
  logic                    error_r;
  logic                    write_eta_r;
  logic                    write_n_s_r;
  logic                    snapshot_r;
  logic [     FIELD_W-1:0] merged_r;

  logic                    setup_error;
  logic                    setup_write_ok;

  assign setup_error    = i_pwrite ? write_error : !mapped;
  assign setup_write_ok = i_pwrite && !write_error;

  // datapath, loaded in every setup phase before the access uses it
  always_ff @(posedge i_clk) begin
    if (setup) merged_r <= FIELD_W'(merged);
  end

  // ---------------------------------------------------------------------------
  // Access phase
  // ---------------------------------------------------------------------------
  // An access phase without a setup phase in the cycle before is a master
  // error. It changes nothing, reads zero and completes with an error.
  logic                  access;
  logic                  snapshot;
  logic [APB_DATA_W-1:0] status_value;
  logic [APB_DATA_W-1:0] read_source [READ_SOURCES];
  logic [APB_DATA_W-1:0] read_data;

  assign access   = i_rst_n && i_psel && i_penable && setup_r;
  assign snapshot = access && snapshot_r;

  always_comb begin
    status_value                                    = '0;
    status_value[STATUS_IDLE_BIT]                   = in_flight_r == '0;
    status_value[STATUS_IN_FLIGHT_LSB+:IN_FLIGHT_W] = in_flight_r;
  end

  // Unselected sources are masked to zero, so the read mux is a flat AND-OR.
  always_comb begin
    read_source[READ_ETA]         = APB_DATA_W'(eta_r);
    read_source[READ_NS]          = APB_DATA_W'(n_s_r);
    read_source[READ_STATUS]      = status_value;
    read_source[READ_BUILD_CODE]  = BUILD_CODE_VALUE;
    read_source[READ_BUILD_FIELD] = BUILD_FIELD_VALUE;
    for (int index = 0; index < COUNTER_COUNT; index++) begin
      read_source[READ_COUNTER+index] = counter_r[index];
      read_source[READ_SHADOW+index]  = shadow_r[index];
    end

    read_data = '0;
    for (int source = 0; source < READ_SOURCES; source++) begin
      read_data = read_data | (read_source[source] & {APB_DATA_W{read_select_r[source]}});
    end
  end

  always_comb begin
    eta_nxt = eta_r;
    n_s_nxt = n_s_r;
    if (access && write_eta_r) eta_nxt = eta_t'(merged_r);
    if (access && write_n_s_r) n_s_nxt = ns_t'(merged_r);
  end

  // ---------------------------------------------------------------------------
  // Counters, shadows and words in flight
  // ---------------------------------------------------------------------------
  always_comb begin
    increment[CNT_FRAMES_IN]  = APB_DATA_W'(i_frame_in);
    increment[CNT_FRAMES_OUT] = APB_DATA_W'(i_word_out);
    increment[CNT_SUCCESSES]  = APB_DATA_W'(i_word_out && i_word_success);
    increment[CNT_FALLBACKS]  = APB_DATA_W'(i_word_out && i_word_fallback);
    increment[CNT_CORRECTED]  = i_word_out ? APB_DATA_W'(i_word_count) : '0;
    increment[CNT_LEN_ERRORS] = APB_DATA_W'(i_word_out && i_word_len_err);
  end

  // A snapshot copies the registered counters, so an increment in the same
  // cycle lands in the live counter only.
  always_comb begin
    for (int index = 0; index < COUNTER_COUNT; index++) begin
      counter_nxt[index] = counter_r[index] + increment[index];
      shadow_nxt[index]  = snapshot ? counter_r[index] : shadow_r[index];
    end
  end

  always_comb begin
    in_flight_nxt = in_flight_r;
    if (i_word_start && !i_word_out) in_flight_nxt = in_flight_r + 1'b1;
    if (!i_word_start && i_word_out) in_flight_nxt = in_flight_r - 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eta_r         <= eta_t'(ETA_MAX);
      n_s_r         <= ns_t'(NS_MAX);
      in_flight_r   <= '0;
      for (int index = 0; index < COUNTER_COUNT; index++) begin
        counter_r[index] <= '0;
        shadow_r[index]  <= '0;
      end
      setup_r       <= 1'b0;
      read_select_r <= '0;
      error_r       <= 1'b0;
      write_eta_r   <= 1'b0;
      write_n_s_r   <= 1'b0;
      snapshot_r    <= 1'b0;
    end else begin
      eta_r         <= eta_nxt;
      n_s_r         <= n_s_nxt;
      in_flight_r   <= in_flight_nxt;
      counter_r     <= counter_nxt;
      shadow_r      <= shadow_nxt;
      setup_r       <= setup;
      if (setup) begin
        read_select_r <= i_pwrite ? '0 : read_select;
        error_r       <= setup_error;
        write_eta_r   <= setup_write_ok && hit_eta;
        write_n_s_r   <= setup_write_ok && hit_n_s;
        snapshot_r    <= setup_write_ok && hit_snapshot && merged[SNAPSHOT_BIT];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_pready  = i_rst_n;
  assign o_prdata  = access ? read_data : '0;
  assign o_pslverr = (access && error_r) || (i_rst_n && i_psel && i_penable && !setup_r);
  assign o_cfg_eta = eta_r;
  assign o_cfg_n_s = n_s_r;

  // protection is not checked
  logic unused_pprot;
  assign unused_pprot = ^i_pprot;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Stages 1 to 3 hold one word slot each, and recovery starts only into a
  // free output slot, so a word in stage 4 is already counted there.
  localparam int IN_FLIGHT_LIMIT = SLOT_COUNT - 1 + OUT_SLOT_COUNT;

  // packed copies for $past and $stable
  logic [COUNTER_COUNT-1:0][APB_DATA_W-1:0] counter_values;
  logic [COUNTER_COUNT-1:0][APB_DATA_W-1:0] shadow_values;
  logic [     APB_ADDR_W:0]                 request;
  logic [   APB_DATA_W+3:0]                 request_data;
  logic                                     setup_seen_r;
  logic                                     bus_access;
  logic                                     bus_snapshot;

  always_comb begin
    for (int index = 0; index < COUNTER_COUNT; index++) begin
      counter_values[index] = counter_r[index];
      shadow_values[index]  = shadow_r[index];
    end
  end

  assign request      = {i_pwrite, i_paddr};
  assign request_data = i_pwrite ? {i_pstrb, i_pwdata} : '0;

  // bus phases seen at the ports
  always_ff @(posedge i_clk) begin
    setup_seen_r <= i_rst_n && i_psel && !i_penable;
  end

  assign bus_access   = i_psel && i_penable && setup_seen_r;
  assign bus_snapshot = bus_access && i_pwrite && i_paddr == REG_SNAPSHOT && i_pstrb[0]
                     && i_pwdata[SNAPSHOT_BIT];

  default disable iff (!i_rst_n);
  default clocking @(posedge i_clk);
  endclocking

  // bus
  a_setup_then_access :
  assert property (i_psel && !i_penable |=> i_psel && i_penable);

  a_access_stable :
  assert property (i_psel && !i_penable |=> $stable(request) && $stable(request_data));

  c_access_without_setup :
  cover property (i_psel && i_penable && !setup_seen_r);

  a_read_select_onehot :
  assert property ($onehot0(read_select_r));

  // registers and words in flight
  a_eta_range :
  assert property (eta_r <= eta_t'(ETA_MAX));

  a_n_s_range :
  assert property (n_s_r >= ns_t'(NS_MIN));

  a_in_flight_bound :
  assert property (in_flight_r <= IN_FLIGHT_W'(IN_FLIGHT_LIMIT));

  a_no_word_out_when_empty :
  assert property (i_word_out && !i_word_start |-> in_flight_r != '0);

  a_status_one_verdict :
  assert property (i_word_out |-> i_word_success != i_word_fallback);

  // counters and shadows
  a_verdict_total :
  assert property (counter_r[CNT_FRAMES_OUT]
                   == counter_r[CNT_SUCCESSES] + counter_r[CNT_FALLBACKS]);

  a_shadow_copy :
  assert property (bus_snapshot |=> shadow_values == $past(counter_values));

  a_shadow_hold :
  assert property (!bus_snapshot |=> $stable(shadow_values));
`endif

endmodule
