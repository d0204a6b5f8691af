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
  localparam int NS_MIN = NSYM + 1;
  localparam int NS_MAX = CODE_N;

  // Stages 1 to 3 hold one word slot each, and recovery starts only into a
  // free output slot, so a word in stage 4 is already counted there.
  localparam int IN_FLIGHT_LIMIT = SLOT_COUNT - 1 + OUT_SLOT_COUNT;

  localparam int BUILD_ETA_MAX_LSB = 8;
  localparam int BUILD_FCR_LSB = 16;
  localparam int SNAPSHOT_BIT = 0;

  localparam logic [APB_DATA_W-1:0] BUILD_CODE_VALUE =
      (APB_DATA_W'(FCR) << BUILD_FCR_LSB)
    | (APB_DATA_W'(ETA_MAX) << BUILD_ETA_MAX_LSB)
    | APB_DATA_W'(NSYM);
  localparam logic [APB_DATA_W-1:0] BUILD_FIELD_VALUE = APB_DATA_W'(FIELD_POLY);

  if (ETA_MAX >= (1 << ETA_W)) begin : g_bad_eta_w
    $error("ETA_MAX does not fit eta_t");
  end

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam int WRITE_ETA = 0;
  localparam int WRITE_NS = 1;
  localparam int WRITE_SNAPSHOT = 2;
  localparam int WRITE_TARGETS = 3;

  localparam int READ_ETA = 0;
  localparam int READ_NS = 1;
  localparam int READ_STATUS = 2;
  localparam int READ_BUILD_CODE = 3;
  localparam int READ_BUILD_FIELD = 4;
  localparam int READ_COUNTER = 5;
  localparam int READ_SHADOW = READ_COUNTER + COUNTER_COUNT;
  localparam int READ_SOURCES = READ_SHADOW + COUNTER_COUNT;

  typedef logic [APB_ADDR_W-1:0] address_t;
  typedef address_t read_map_t[READ_SOURCES];

  function automatic read_map_t build_read_map();
    read_map_t map;
    map[READ_ETA]         = REG_ETA;
    map[READ_NS]          = REG_NS;
    map[READ_STATUS]      = REG_STATUS;
    map[READ_BUILD_CODE]  = REG_BUILD_CODE;
    map[READ_BUILD_FIELD] = REG_BUILD_FIELD;
    for (int index = 0; index < COUNTER_COUNT; index++) begin
      map[READ_COUNTER+index] = REG_COUNT_BASE + address_t'(BYTE_LANES * index);
      map[READ_SHADOW+index]  = REG_SHADOW_BASE + address_t'(BYTE_LANES * index);
    end
    return map;
  endfunction

  localparam read_map_t READ_MAP = build_read_map();
  localparam address_t WRITE_MAP[WRITE_TARGETS] = '{
    WRITE_ETA: REG_ETA,
    WRITE_NS: REG_NS,
    WRITE_SNAPSHOT: REG_SNAPSHOT
  };

  eta_t                     eta_r;
  eta_t                     eta_nxt;
  ns_t                      n_s_r;
  ns_t                      n_s_nxt;
  logic [WRITE_TARGETS-1:0] write_select;

  // The range checks look at the whole merged word, so a set bit above the
  // field is refused like any other value out of range.
  logic [   APB_DATA_W-1:0] merge_base;
  logic [   APB_DATA_W-1:0] merged;
  logic                     range_error;

  always_comb begin
    merge_base = '0;
    if (write_select[WRITE_ETA]) merge_base = APB_DATA_W'(eta_r);
    if (write_select[WRITE_NS]) merge_base = APB_DATA_W'(n_s_r);
  end

  assign range_error = (write_select[WRITE_ETA] && merged > APB_DATA_W'(ETA_MAX))
                    || (write_select[WRITE_NS]
                        && (merged < APB_DATA_W'(NS_MIN) || merged > APB_DATA_W'(NS_MAX)));

  // ---------------------------------------------------------------------------
  // Bus phases
  // ---------------------------------------------------------------------------
  logic [   APB_DATA_W-1:0] read_source[READ_SOURCES];
  logic [WRITE_TARGETS-1:0] write;
  logic [      FIELD_W-1:0] write_data;

  rbl_apb_slave #(
    .ADDR_W       (APB_ADDR_W),
    .DATA_W       (APB_DATA_W),
    .READ_COUNT   (READ_SOURCES),
    .WRITE_COUNT  (WRITE_TARGETS),
    .WRITE_W      (FIELD_W),
    .READ_ADDRESS (READ_MAP),
    .WRITE_ADDRESS(WRITE_MAP)
  ) u_apb_slave (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_psel        (i_psel),
    .i_penable     (i_penable),
    .i_pwrite      (i_pwrite),
    .i_paddr       (i_paddr),
    .i_pwdata      (i_pwdata),
    .i_pstrb       (i_pstrb),
    .i_pprot       (i_pprot),
    .o_prdata      (o_prdata),
    .o_pready      (o_pready),
    .o_pslverr     (o_pslverr),
    .o_write_select(write_select),
    .i_write_base  (merge_base),
    .o_write_merged(merged),
    .i_range_error (range_error),
    .i_read_data   (read_source),
    .o_write       (write),
    .o_write_data  (write_data)
  );

  always_comb begin
    eta_nxt = eta_r;
    n_s_nxt = n_s_r;
    if (write[WRITE_ETA]) eta_nxt = eta_t'(write_data);
    if (write[WRITE_NS]) n_s_nxt = ns_t'(write_data);
  end

  // ---------------------------------------------------------------------------
  // Counters, shadows and words in flight
  // ---------------------------------------------------------------------------
  logic [APB_DATA_W-1:0] increment    [COUNTER_COUNT];
  logic [APB_DATA_W-1:0] counter      [COUNTER_COUNT];
  logic [APB_DATA_W-1:0] shadow       [COUNTER_COUNT];
  logic                  snapshot;
  logic [APB_DATA_W-1:0] status_value;

  always_comb begin
    increment[CNT_FRAMES_IN]  = APB_DATA_W'(i_frame_in);
    increment[CNT_FRAMES_OUT] = APB_DATA_W'(i_word_out);
    increment[CNT_SUCCESSES]  = APB_DATA_W'(i_word_out && i_word_success);
    increment[CNT_FALLBACKS]  = APB_DATA_W'(i_word_out && i_word_fallback);
    increment[CNT_CORRECTED]  = i_word_out ? APB_DATA_W'(i_word_count) : '0;
    increment[CNT_LEN_ERRORS] = APB_DATA_W'(i_word_out && i_word_len_err);
  end

  assign snapshot = write[WRITE_SNAPSHOT] && write_data[SNAPSHOT_BIT];

  rbl_counter_bank #(
    .COUNT          (COUNTER_COUNT),
    .WIDTH          (APB_DATA_W),
    .IN_FLIGHT_W    (IN_FLIGHT_W),
    .IN_FLIGHT_LIMIT(IN_FLIGHT_LIMIT)
  ) u_counter_bank (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_increment(increment),
    .i_snapshot (snapshot),
    .o_counter  (counter),
    .o_shadow   (shadow),
    .i_enter    (i_word_start),
    .i_leave    (i_word_out),
    .o_status   (status_value)
  );

  // ---------------------------------------------------------------------------
  // Read sources
  // ---------------------------------------------------------------------------
  always_comb begin
    read_source[READ_ETA]         = APB_DATA_W'(eta_r);
    read_source[READ_NS]          = APB_DATA_W'(n_s_r);
    read_source[READ_STATUS]      = status_value;
    read_source[READ_BUILD_CODE]  = BUILD_CODE_VALUE;
    read_source[READ_BUILD_FIELD] = BUILD_FIELD_VALUE;
    for (int index = 0; index < COUNTER_COUNT; index++) begin
      read_source[READ_COUNTER+index] = counter[index];
      read_source[READ_SHADOW+index]  = shadow[index];
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eta_r <= eta_t'(ETA_MAX);
      n_s_r <= ns_t'(NS_MAX);
    end else begin
      eta_r <= eta_nxt;
      n_s_r <= n_s_nxt;
    end
  end

  assign o_cfg_eta = eta_r;
  assign o_cfg_n_s = n_s_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // packed copies for $past and $stable
  logic [COUNTER_COUNT-1:0][APB_DATA_W-1:0] counter_values;
  logic [COUNTER_COUNT-1:0][APB_DATA_W-1:0] shadow_values;
  logic                                     setup_seen_r;
  logic                                     bus_snapshot;

  always_comb begin
    for (int index = 0; index < COUNTER_COUNT; index++) begin
      counter_values[index] = counter[index];
      shadow_values[index]  = shadow[index];
    end
  end

  // bus phases seen at the ports
  always_ff @(posedge i_clk) begin
    setup_seen_r <= i_rst_n && i_psel && !i_penable;
  end

  assign bus_snapshot = i_psel && i_penable && setup_seen_r && i_pwrite && i_paddr == REG_SNAPSHOT
                     && i_pstrb[0] && i_pwdata[SNAPSHOT_BIT];

  default disable iff (!i_rst_n);
  default clocking @(posedge i_clk);
  endclocking

  // registers
  a_eta_range :
  assert property (eta_r <= eta_t'(ETA_MAX));

  a_n_s_range :
  assert property (n_s_r >= ns_t'(NS_MIN));

  a_status_one_verdict :
  assert property (i_word_out |-> i_word_success != i_word_fallback);

  // counters and shadows
  a_verdict_total :
  assert property (counter[CNT_FRAMES_OUT] == counter[CNT_SUCCESSES] + counter[CNT_FALLBACKS]);

  a_shadow_copy :
  assert property (bus_snapshot |=> shadow_values == $past(counter_values));

  a_shadow_hold :
  assert property (!bus_snapshot |=> $stable(shadow_values));
`endif

endmodule
