// =============================================================================
// rbl_tb_top.sv : top-level testbench of the decoder builds
// =============================================================================

`ifdef RBL_BUILD_255_223
`define RBL_DUT rbl_lcc_255_223
`else
`define RBL_DUT rbl_lcc_255_239
`endif

module rbl_tb_top
  import rbl_gf_pkg::*;
  import rbl_types_pkg::*;
  import rbl_tb_pkg::*;
#(
  parameter int FCR        = 0,
  parameter int FIELD_POLY = 'h11D,
  parameter int TAG_W      = 8
);

  localparam int LAG_MARGIN         = 16;
  localparam int CORRECTION_PERCENT = 99;
  localparam int WATCHDOG_CYCLES    = 20_000;

  // ---------------------------------------------------------------------------
  // Clock, cycle count and reset
  // ---------------------------------------------------------------------------
  logic        clk;
  logic        rst_n;
  int unsigned cycle;

  rbl_tb_clock u_clock (
    .o_clk   (clk),
    .o_cycle (cycle)
  );

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                  s_tvalid;
  logic                  s_tready;
  logic [IN_DATA_W-1:0]  s_tdata;
  logic [TAG_W-1:0]      s_tuser;
  logic                  s_tlast;
  logic                  m_tvalid;
  logic                  m_tready;
  logic [OUT_DATA_W-1:0] m_tdata;
  logic [TAG_W-1:0]      m_tuser;
  logic                  m_tlast;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0]            pstrb;
  logic [2:0]            pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;

  `RBL_DUT #(
    .FCR        (FCR),
    .FIELD_POLY (gf_poly_t'(FIELD_POLY)),
    .TAG_W      (TAG_W)
  ) u_dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_s_axis_tvalid (s_tvalid),
    .o_s_axis_tready (s_tready),
    .i_s_axis_tdata  (s_tdata),
    .i_s_axis_tuser  (s_tuser),
    .i_s_axis_tlast  (s_tlast),
    .o_m_axis_tvalid (m_tvalid),
    .i_m_axis_tready (m_tready),
    .o_m_axis_tdata  (m_tdata),
    .o_m_axis_tuser  (m_tuser),
    .o_m_axis_tlast  (m_tlast),
    .i_psel          (psel),
    .i_penable       (penable),
    .i_pwrite        (pwrite),
    .i_paddr         (paddr),
    .i_pwdata        (pwdata),
    .i_pstrb         (pstrb),
    .i_pprot         (pprot),
    .o_prdata        (prdata),
    .o_pready        (pready),
    .o_pslverr       (pslverr)
  );

  // Stage pulses of the interpolator, the only internal signals used
  logic interp_start;
  logic select_done;

`ifdef RBL_TB_NO_PROBES
  assign interp_start = 1'b0;
  assign select_done  = 1'b0;
`else
  assign interp_start = u_dut.u_top.interp_start;
  assign select_done  = u_dut.u_top.select_done;
`endif

  // ---------------------------------------------------------------------------
  // Bus-functional models and scoreboard
  // ---------------------------------------------------------------------------
  rbl_axis_source #(
    .DATA_W (IN_DATA_W),
    .TAG_W  (TAG_W)
  ) u_source (
    .i_clk    (clk),
    .i_cycle  (cycle),
    .o_tvalid (s_tvalid),
    .i_tready (s_tready),
    .o_tdata  (s_tdata),
    .o_tuser  (s_tuser),
    .o_tlast  (s_tlast)
  );

  rbl_axis_sink #(
    .DATA_W (OUT_DATA_W),
    .TAG_W  (TAG_W)
  ) u_sink (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
    .i_tvalid (m_tvalid),
    .o_tready (m_tready),
    .i_tdata  (m_tdata),
    .i_tuser  (m_tuser),
    .i_tlast  (m_tlast)
  );

  rbl_apb_master #(
    .ADDR_W (APB_ADDR_W),
    .DATA_W (APB_DATA_W)
  ) u_apb (
    .i_clk     (clk),
    .i_cycle   (cycle),
    .o_psel    (psel),
    .o_penable (penable),
    .o_pwrite  (pwrite),
    .o_paddr   (paddr),
    .o_pwdata  (pwdata),
    .o_pstrb   (pstrb),
    .o_pprot   (pprot),
    .i_prdata  (prdata),
    .i_pready  (pready),
    .i_pslverr (pslverr)
  );

  rbl_tb_host #(
    .ADDR_W (APB_ADDR_W),
    .DATA_W (APB_DATA_W)
  ) u_host (
    .i_clk   (clk),
    .o_rst_n (rst_n)
  );

  rbl_scoreboard #(
    .FCR        (FCR),
    .FIELD_POLY (gf_poly_t'(FIELD_POLY)),
    .TAG_W      (TAG_W)
  ) u_scoreboard (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_cycle        (cycle),
    .i_tvalid       (m_tvalid),
    .i_tready       (m_tready),
    .i_tdata        (m_tdata),
    .i_tuser        (m_tuser),
    .i_tlast        (m_tlast),
    .i_interp_start (interp_start),
    .i_select_done  (select_done)
  );

  rbl_input_check u_input_check (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_cycle        (cycle),
    .i_s_tvalid     (s_tvalid),
    .i_s_tready     (s_tready),
    .i_s_tlast      (s_tlast),
    .i_m_tvalid     (m_tvalid),
    .i_m_tready     (m_tready),
    .i_m_tlast      (m_tlast),
    .i_psel         (psel),
    .i_penable      (penable),
    .i_pwrite       (pwrite),
    .i_paddr        (paddr),
    .i_pwdata       (pwdata),
    .i_pstrb        (pstrb),
    .i_interp_start (interp_start)
  );

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------
  string stim_path;
  string exp_path;
  string cor_path       = "";
  string src_mode       = "always";
  int    seed           = 1;
  int    sink_pct       = 100;
  bit    sink_toggle    = 1'b0;
  int    sink_stall     = 0;
  int    sink_stall_at  = 4;
  int    recover_words  = 0;
  int    resync_words   = 0;
  int    src_gap_pct    = 20;
  int    src_period     = WORD_PERIOD;
  int    stall_pct      = 50;
  int    stall_min      = WORD_PERIOD / 2;
  int    stall_max      = 2 * WORD_PERIOD;
  bit    latency_check  = 1'b1;
  bit    tput_check     = 1'b0;
  int    tput_skip      = 4;
  bit    interp_check   = 1'b0;
  bit    reg_test       = 1'b0;
  int    reset_after    = 0;
  int    probe_every    = 0;
  bit    skip_frames_in = 1'b0;
  int    drain_cycles   = 2_000;
  string cfg_mode       = "between";
  string reset_mode     = "";
  int    reset_frame    = 4;
  int    reset_every    = 0;
  bit    snap_align     = 1'b0;
  string edge_mode      = "";
  bit    src_garbage    = 1'b0;
  bit    src_wobble     = 1'b0;
  bit    input_full     = 1'b0;
  bit    reset_snapshot = 1'b0;

  task automatic read_knobs();
    int flag;
    if (!$value$plusargs("stim=%s", stim_path)) tb_error("no +stim= given");
    if (!$value$plusargs("exp=%s", exp_path)) tb_error("no +exp= given");
    void'($value$plusargs("cor=%s", cor_path));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("src_mode=%s", src_mode));
    void'($value$plusargs("src_gap_pct=%d", src_gap_pct));
    void'($value$plusargs("src_period=%d", src_period));
    void'($value$plusargs("stall_pct=%d", stall_pct));
    void'($value$plusargs("stall_min=%d", stall_min));
    void'($value$plusargs("stall_max=%d", stall_max));
    void'($value$plusargs("sink_pct=%d", sink_pct));
    void'($value$plusargs("sink_stall=%d", sink_stall));
    void'($value$plusargs("sink_stall_at=%d", sink_stall_at));
    void'($value$plusargs("recover_words=%d", recover_words));
    void'($value$plusargs("resync_words=%d", resync_words));
    void'($value$plusargs("tput_skip=%d", tput_skip));
    void'($value$plusargs("reset_after=%d", reset_after));
    void'($value$plusargs("probe_every=%d", probe_every));
    void'($value$plusargs("drain=%d", drain_cycles));
    void'($value$plusargs("cfg_mode=%s", cfg_mode));
    void'($value$plusargs("reset_mode=%s", reset_mode));
    void'($value$plusargs("reset_frame=%d", reset_frame));
    void'($value$plusargs("reset_every=%d", reset_every));
    void'($value$plusargs("edge_mode=%s", edge_mode));
    snap_align     = $test$plusargs("snap_align");
    src_garbage    = $test$plusargs("src_garbage");
    src_wobble     = $test$plusargs("src_wobble");
    input_full     = $test$plusargs("input_full");
    reset_snapshot = $test$plusargs("reset_snapshot");
    if ($value$plusargs("latency_check=%d", flag)) latency_check = (flag != 0);
    sink_toggle    = $test$plusargs("sink_toggle");
    tput_check     = $test$plusargs("tput_check");
    interp_check   = $test$plusargs("interp_check");
    reg_test       = $test$plusargs("reg_test");
    skip_frames_in = $test$plusargs("probe_skip_frames_in");
    if (src_mode != "always" && src_mode != "gaps" && src_mode != "stall" && src_mode != "rated")
      tb_error($sformatf("unknown +src_mode=%s", src_mode));
    if (cfg_mode != "between" && cfg_mode != "in_frame" && cfg_mode != "first_beat")
      tb_error($sformatf("unknown +cfg_mode=%s", cfg_mode));
    if (edge_mode != "" && edge_mode != "window" && edge_mode != "stall")
      tb_error($sformatf("unknown +edge_mode=%s", edge_mode));
    if (reset_mode != "" && reset_mode != "idle" && reset_mode != "frame" && reset_mode != "output"
        && reset_mode != "full" && reset_mode != "mixed" && reset_mode != "held"
        && reset_mode != "rising" && reset_mode != "rising_full")
      tb_error($sformatf("unknown +reset_mode=%s", reset_mode));
    if ((reset_mode == "rising" || reset_mode == "rising_full") && src_wobble)
      tb_error("+src_wobble would change a beat held through reset in the cycle it is taken");
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus file
  // ---------------------------------------------------------------------------
  typedef enum logic {
    ITEM_CONFIG,
    ITEM_BEAT
  } item_kind_e;

  item_kind_e           item_kind[$];
  logic [IN_DATA_W-1:0] item_data[$];
  int                   item_value[$];
  logic [TAG_W-1:0]     item_user[$];
  logic                 item_last[$];

  function automatic bit load_stim(string path);
    int                   file;
    int                   fields;
    int                   eta;
    int                   ns;
    int                   last;
    string                line;
    logic [IN_DATA_W-1:0] data;
    logic [TAG_W-1:0]     user;

    file = $fopen(path, "r");
    if (file == 0) begin
      tb_error($sformatf("cannot open stimulus file %s", path));
      return 1'b0;
    end
    forever begin
      if ($fgets(line, file) == 0) break;
      if (line.len() == 0 || line.getc(0) == "#" || line.getc(0) == "\n") continue;
      if (line.getc(0) == "C") begin
        fields = $sscanf(line, "C %d %d", eta, ns);
        if (fields != 2) begin
          tb_error($sformatf("malformed C line: %s", line));
          return 1'b0;
        end
        item_kind.push_back(ITEM_CONFIG);
        item_data.push_back('0);
        item_value.push_back(eta * 256 + ns);
        item_user.push_back('0);
        item_last.push_back(1'b0);
      end else if (line.getc(0) == "B") begin
        fields = $sscanf(line, "B %h %h %d", data, user, last);
        if (fields != 3) begin
          tb_error($sformatf("malformed B line: %s", line));
          return 1'b0;
        end
        item_kind.push_back(ITEM_BEAT);
        item_data.push_back(data);
        item_value.push_back(0);
        item_user.push_back(user);
        item_last.push_back(last != 0);
      end else begin
        tb_error($sformatf("unknown line in stimulus file: %s", line));
        return 1'b0;
      end
    end
    $fclose(file);
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  int          current_eta = ETA_MAX;
  int          current_ns  = 255;

  function automatic logic [31:0] build_code();
    return 32'(NSYM) | (32'(ETA_MAX) << 8) | (32'(FCR & 'hFF) << 16);
  endfunction

  task automatic check_identity();
    u_host.reg_expect(REG_STATUS, 32'h1, 1'b0, "status after reset");
    u_host.reg_expect(REG_ETA, 32'(ETA_MAX), 1'b0, "ETA after reset");
    u_host.reg_expect(REG_NS, 32'd255, 1'b0, "NS after reset");
    u_host.reg_expect(REG_BUILD_CODE, build_code(), 1'b0, "build code");
    u_host.reg_expect(REG_BUILD_FIELD, 32'(FIELD_POLY), 1'b0, "build field");
  endtask

  task automatic register_test();
    tb_info("register test");
    u_host.reg_expect(REG_ETA, 32'(ETA_MAX), 1'b0, "ETA reset value");
    u_host.reg_expect(REG_NS, 32'd255, 1'b0, "NS reset value");
    u_host.reg_expect(REG_SNAPSHOT, 32'h0, 1'b0, "SNAPSHOT reads zero");
    for (int index = 0; index < COUNTER_COUNT; index++) begin
      u_host.reg_expect(REG_COUNT_BASE + 12'(4 * index), 32'h0, 1'b0, "counter reset value");
      u_host.reg_expect(REG_SHADOW_BASE + 12'(4 * index), 32'h0, 1'b0, "shadow reset value");
    end

    // range checks leave the register unchanged
    u_host.reg_write(REG_ETA, 32'(ETA_MAX + 1), 4'hF, 1'b1, "ETA above ETA_MAX");
    u_host.reg_write(REG_ETA, 32'h7, 4'h1, 1'b1, "ETA above ETA_MAX by strobe");
    u_host.reg_expect(REG_ETA, 32'(ETA_MAX), 1'b0, "ETA after refused writes");
    u_host.reg_write(REG_NS, 32'(NSYM), 4'hF, 1'b1, "NS at NSYM");
    u_host.reg_write(REG_NS, 32'h0, 4'hF, 1'b1, "NS zero");
    u_host.reg_expect(REG_NS, 32'd255, 1'b0, "NS after refused writes");

    // strobes
    u_host.reg_write(REG_NS, 32'hFFFF_FF00 | 32'(NSYM + 1), 4'h1, 1'b0, "NS low byte");
    u_host.reg_expect(REG_NS, 32'(NSYM + 1), 1'b0, "NS after low-byte write");
    u_host.reg_write(REG_NS, 32'h0000_00FF, 4'h0, 1'b0, "NS without strobes");
    u_host.reg_expect(REG_NS, 32'(NSYM + 1), 1'b0, "NS after strobeless write");
    u_host.reg_write(REG_ETA, 32'h0, 4'hF, 1'b0, "ETA zero");
    u_host.reg_expect(REG_ETA, 32'h0, 1'b0, "ETA after zero write");

    // read-only and unmapped offsets
    u_host.reg_write(REG_STATUS, 32'h0, 4'hF, 1'b1, "write STATUS");
    u_host.reg_write(REG_BUILD_CODE, 32'h0, 4'hF, 1'b1, "write BUILD_CODE");
    u_host.reg_write(REG_COUNT_BASE, 32'h5, 4'hF, 1'b1, "write FRAMES_IN");
    u_host.reg_write(REG_SHADOW_BASE + 12'h14, 32'h5, 4'hF, 1'b1, "write SHADOW_5");
    u_host.reg_expect(REG_BUILD_CODE, build_code(), 1'b0, "BUILD_CODE after refused write");
    u_host.reg_expect(REG_COUNT_BASE, 32'h0, 1'b0, "FRAMES_IN after refused write");
    u_host.reg_expect(12'h018, 32'h0, 1'b1, "unmapped 0x018");
    u_host.reg_expect(12'h058, 32'h0, 1'b1, "unmapped 0x058");
    u_host.reg_expect(12'hFFC, 32'h0, 1'b1, "unmapped 0xFFC");
    u_host.reg_write(12'h100, 32'h1, 4'hF, 1'b1, "write unmapped 0x100");
    u_host.reg_write(REG_SNAPSHOT, 32'h1, 4'hF, 1'b0, "SNAPSHOT at rest");
    u_host.reg_expect(REG_SHADOW_BASE, 32'h0, 1'b0, "shadow after idle snapshot");

    // back to reset values
    u_host.reg_write(REG_ETA, 32'(ETA_MAX), 4'hF, 1'b0, "ETA restore");
    u_host.reg_write(REG_NS, 32'd255, 4'hF, 1'b0, "NS restore");
    current_eta = ETA_MAX;
    current_ns  = 255;
  endtask

  // Register values out of reset with ETA and NS at their reset values
  function automatic void reset_map(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] value,
                                    output logic error);
    value = '0;
    error = 1'b0;
    case (addr)
      REG_ETA:         value = 32'(ETA_MAX);
      REG_NS:          value = 32'd255;
      REG_SNAPSHOT:    value = '0;
      REG_STATUS:      value = 32'h1;
      REG_BUILD_CODE:  value = build_code();
      REG_BUILD_FIELD: value = 32'(FIELD_POLY & 'h1FF);
      default: begin
        error = !((addr >= REG_COUNT_BASE && addr < REG_COUNT_BASE + 4 * COUNTER_COUNT)
                  || (addr >= REG_SHADOW_BASE && addr < REG_SHADOW_BASE + 4 * COUNTER_COUNT))
                || addr[1:0] != 2'b00;
      end
    endcase
  endfunction

  task automatic register_map_test();
    logic [APB_ADDR_W-1:0] odd[12];
    logic [APB_ADDR_W-1:0] read_only[15];
    int                    good_ns[5];
    int                    bad_ns[5];
    logic [31:0]           value;
    logic                  error;
    tb_info("register map test");

    // every word offset of the first 256 bytes, then partial decodes
    for (int offset = 0; offset < 'h100; offset += 4) begin
      reset_map(12'(offset), value, error);
      u_host.reg_expect(12'(offset), value, error, "offset sweep");
    end
    odd = '{12'h001, 12'h002, 12'h003, 12'h006, 12'h00D, 12'h022, 12'h041, 12'h400, 12'h404,
            12'h820, 12'hC40, 12'hFFF};
    foreach (odd[i]) u_host.reg_expect(odd[i], 32'h0, 1'b1, "unmapped offset");

    // ETA values and strobe merges
    for (int eta = 0; eta <= ETA_MAX; eta++) begin
      u_host.reg_write(REG_ETA, 32'(eta), 4'hF, 1'b0, "ETA in range");
      u_host.reg_expect(REG_ETA, 32'(eta), 1'b0, "ETA read back");
    end
    for (int eta = ETA_MAX + 1; eta < 16; eta++)
      u_host.reg_write(REG_ETA, 32'(eta), 4'hF, 1'b1, "ETA above ETA_MAX");
    u_host.reg_write(REG_ETA, 32'h13, 4'hF, 1'b1, "ETA 0x13");
    u_host.reg_write(REG_ETA, 32'h0000_0100, 4'h3, 1'b1, "ETA bit 8 by strobe");
    u_host.reg_write(REG_ETA, 32'hFFFF_FF00, 4'hE, 1'b1, "ETA upper bytes by strobe");
    u_host.reg_write(REG_ETA, 32'h8000_0000, 4'h8, 1'b1, "ETA bit 31 by strobe");
    u_host.reg_write(REG_ETA, 32'hFFFF_FF01, 4'h1, 1'b0, "ETA low byte only");
    u_host.reg_expect(REG_ETA, 32'h1, 1'b0, "ETA after low-byte write");
    u_host.reg_write(REG_ETA, 32'h0000_0002, 4'hE, 1'b0, "ETA upper bytes zero");
    u_host.reg_expect(REG_ETA, 32'h1, 1'b0, "ETA kept by masked strobes");

    // NS limits and strobe merges
    good_ns = '{NSYM + 1, NSYM + 2, 128, 254, 255};
    bad_ns  = '{0, 1, NSYM - 1, NSYM, 256};
    foreach (good_ns[i]) begin
      u_host.reg_write(REG_NS, 32'(good_ns[i]), 4'hF, 1'b0, "NS in range");
      u_host.reg_expect(REG_NS, 32'(good_ns[i]), 1'b0, "NS read back");
    end
    foreach (bad_ns[i]) u_host.reg_write(REG_NS, 32'(bad_ns[i]), 4'hF, 1'b1, "NS out of range");
    u_host.reg_expect(REG_NS, 32'd255, 1'b0, "NS after refused writes");
    u_host.reg_write(REG_NS, 32'h0000_0164, 4'h1, 1'b0, "NS low byte of 0x164");
    u_host.reg_expect(REG_NS, 32'h64, 1'b0, "NS after low-byte write");
    u_host.reg_write(REG_NS, 32'h0000_0100, 4'h2, 1'b1, "NS bit 8 by strobe");
    u_host.reg_write(REG_NS, 32'h0000_0000 | 32'(NSYM), 4'h1, 1'b1, "NS at NSYM by strobe");
    u_host.reg_write(REG_NS, 32'hAB00_0000, 4'h8, 1'b1, "NS top byte by strobe");
    u_host.reg_expect(REG_NS, 32'h64, 1'b0, "NS after refused strobe writes");

    // read-only registers and aliases of the writable ones
    read_only = '{REG_STATUS, REG_BUILD_CODE, REG_BUILD_FIELD, 12'h020, 12'h024, 12'h028, 12'h02C,
                  12'h030, 12'h034, 12'h040, 12'h044, 12'h048, 12'h04C, 12'h050, 12'h054};
    foreach (read_only[i])
      u_host.reg_write(read_only[i], 32'hFFFF_FFFF, 4'hF, 1'b1, "read-only register");
    u_host.reg_write(12'h400, 32'h0, 4'hF, 1'b1, "alias of ETA");
    u_host.reg_write(12'h804, 32'(NSYM + 3), 4'hF, 1'b1, "alias of NS");
    u_host.reg_write(12'h001, 32'h0, 4'hF, 1'b1, "ETA offset plus one");
    u_host.reg_write(12'h005, 32'(NSYM + 3), 4'hF, 1'b1, "NS offset plus one");
    u_host.reg_write(12'h108, 32'h1, 4'hF, 1'b1, "alias of SNAPSHOT");
    u_host.reg_expect(REG_ETA, 32'h1, 1'b0, "ETA after unmapped writes");
    u_host.reg_expect(REG_NS, 32'h64, 1'b0, "NS after unmapped writes");
    u_host.reg_write(REG_SNAPSHOT, 32'h0, 4'hF, 1'b0, "SNAPSHOT write of zero");
    u_host.reg_write(REG_SNAPSHOT, 32'hFFFF_FFFF, 4'hF, 1'b0, "SNAPSHOT write of ones");
    u_host.reg_expect(REG_SNAPSHOT, 32'h0, 1'b0, "SNAPSHOT reads zero");
    for (int offset = REG_STATUS; offset < 'h58; offset += 4) begin
      reset_map(12'(offset), value, error);
      if (!error) u_host.reg_expect(12'(offset), value, 1'b0, "read-only register after writes");
    end

    // PPROT has no effect
    for (int prot = 0; prot < 8; prot++) begin
      u_apb.prot_value = prot;
      u_host.reg_write(REG_ETA, 32'(prot % (ETA_MAX + 1)), 4'hF, 1'b0, "ETA write with PPROT");
      u_host.reg_expect(REG_ETA, 32'(prot % (ETA_MAX + 1)), 1'b0, "ETA read with PPROT");
      u_host.reg_write(REG_STATUS, 32'h0, 4'hF, 1'b1, "STATUS write with PPROT");
    end
    u_apb.prot_value = -1;

    u_host.reg_write(REG_ETA, 32'(ETA_MAX), 4'hF, 1'b0, "ETA restore");
    u_host.reg_write(REG_NS, 32'd255, 4'hF, 1'b0, "NS restore");
    current_eta = ETA_MAX;
    current_ns  = 255;
  endtask

  task automatic check_counters();
    logic [31:0] data;
    logic        error;
    string       names[COUNTER_COUNT];
    int unsigned expected[COUNTER_COUNT];
    names = '{"FRAMES_IN", "FRAMES_OUT", "SUCCESSES", "FALLBACKS", "CORRECTED", "LEN_ERRORS"};
    if (!u_scoreboard.exp_counters_valid) return;
    if (resets_done > 0) u_scoreboard.counters_before(cycle + 1, expected);
    else foreach (expected[i]) expected[i] = u_scoreboard.exp_counters[i];

    for (int index = 0; index < COUNTER_COUNT; index++) begin
      u_apb.read(REG_COUNT_BASE + 12'(4 * index), data, error);
      if (error || data != 32'(expected[index]))
        tb_error($sformatf(
                 "counter %s reads %0d err %0d, expected %0d",
                 names[index],
                 data,
                 error,
                 expected[index]
                 ));
    end

    u_host.reg_write(REG_SNAPSHOT, 32'h1, 4'hF, 1'b0, "SNAPSHOT");
    for (int index = 0; index < COUNTER_COUNT; index++) begin
      u_apb.read(REG_SHADOW_BASE + 12'(4 * index), data, error);
      if (error || data != 32'(expected[index]))
        tb_error($sformatf(
                 "shadow %s reads %0d err %0d, expected %0d",
                 names[index],
                 data,
                 error,
                 expected[index]
                 ));
    end
    u_host.reg_expect(REG_STATUS, 32'h1, 1'b0, "status at the end");
  endtask

  // ---------------------------------------------------------------------------
  // Counters under traffic
  // ---------------------------------------------------------------------------
  bit traffic_done = 1'b0;
  int probes       = 0;

  task automatic probe_compare(input string what, input int index, input int unsigned at,
                               input logic [31:0] data, input logic error);
    int unsigned expected[COUNTER_COUNT];
    string       events;
    if (index == CNT_FRAMES_IN && skip_frames_in) return;
    u_scoreboard.counters_before(at, expected);
    if (!error && data == expected[index]) return;
    events = u_scoreboard.recent_events(at);
    tb_error($sformatf(
             "%s %0d in cycle %0d reads %0d, expected %0d, %s",
             what,
             index,
             at,
             data,
             expected[index],
             events
             ));
  endtask

  task automatic probe_counters();
    logic [31:0] data;
    logic        error;
    int unsigned snap_cycle;
    int          in_flight;

    while (!traffic_done) begin
      repeat (probe_every + $urandom_range(probe_every / 4)) @(posedge clk);
      #1;
      if (traffic_done) break;

      // snapshot, then the shadows
      u_host.reg_write(REG_SNAPSHOT, 32'h1, 4'hF, 1'b0, "SNAPSHOT under traffic");
      snap_cycle = u_apb.last_cycle;
      for (int index = 0; index < COUNTER_COUNT; index++) begin
        u_apb.read(REG_SHADOW_BASE + 12'(4 * index), data, error);
        probe_compare("shadow of snapshot", index, snap_cycle, data, error);
      end

      // live counters
      for (int index = 0; index < COUNTER_COUNT; index++) begin
        u_apb.read(REG_COUNT_BASE + 12'(4 * index), data, error);
        probe_compare("counter", index, u_apb.last_cycle, data, error);
      end

      // words in flight
      u_apb.read(REG_STATUS, data, error);
      snap_cycle = u_apb.last_cycle;
      in_flight  = u_scoreboard.words_in_flight(snap_cycle);
      if (error || data != {24'h0, 4'(in_flight), 3'b000, in_flight == 0})
        tb_error($sformatf("STATUS %08x in cycle %0d, %0d in flight", data, snap_cycle, in_flight));
      probes++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Snapshot before a reset
  // ---------------------------------------------------------------------------
  int counted_word    = 0;
  int snapshot_resets = 0;
  int cleared_checks  = 0;
  bit shadows_armed   = 1'b0;

  // Counts of the model's status beats of the given words
  function automatic void model_counts(input int first, input int words,
                                       output int unsigned values[COUNTER_COUNT]);
    status_beat_t status;
    int           position;
    foreach (values[i]) values[i] = 0;
    for (int word = first; word < first + words; word++) begin
      position = u_scoreboard.exp_first_beat[word] + u_scoreboard.exp_beat_count[word] - 1;
      status   = status_beat_t'(u_scoreboard.exp_data[position]);
      values[CNT_FRAMES_OUT]++;
      if (status.success) values[CNT_SUCCESSES]++;
      if (status.fallback) values[CNT_FALLBACKS]++;
      values[CNT_CORRECTED] += int'(status.count);
      if (status.len_err) values[CNT_LEN_ERRORS]++;
    end
  endfunction

  // Copies the counters to the shadows and checks them against the model.
  // The reset that follows is then seen to clear nonzero shadows.
  task automatic snapshot_before_reset();
    int unsigned seen[COUNTER_COUNT];
    int unsigned expected[COUNTER_COUNT];
    int unsigned at;
    logic [31:0] data;
    logic        error;
    bit          nonzero;

    wait (!reset_check_busy);
    u_host.reg_write(REG_SNAPSHOT, 32'h1, 4'hF, 1'b0, "SNAPSHOT before reset");
    at = u_apb.last_cycle;
    u_scoreboard.counters_before(at, seen);
    model_counts(counted_word, int'(seen[CNT_FRAMES_OUT]), expected);
    expected[CNT_FRAMES_IN] = seen[CNT_FRAMES_IN];

    nonzero = 1'b1;
    for (int index = 0; index < COUNTER_COUNT; index++) begin
      u_apb.read(REG_SHADOW_BASE + 12'(4 * index), data, error);
      if (error || data != 32'(expected[index]))
        tb_error($sformatf("shadow %0d reads %0d err %0d before reset, expected %0d", index, data,
                           error, expected[index]));
      if (expected[index] == 0) nonzero = 1'b0;
    end
    tb_info($sformatf("snapshot before reset in cycle %0d: %0d %0d %0d %0d %0d %0d", at,
                      expected[0], expected[1], expected[2], expected[3], expected[4],
                      expected[5]));
    if (nonzero) snapshot_resets++;
    shadows_armed = nonzero;
  endtask

  // ---------------------------------------------------------------------------
  // Reset under traffic
  // ---------------------------------------------------------------------------
  int          resets_done      = 0;
  int unsigned first_beat_due   = 0;
  bit          reset_check_busy = 1'b0;
  int          full_statuses    = 0;
  int          first_beats      = 0;
  int          first_beats_due  = 0;
  int          next_reset       = -1;
  string       mixed_modes[4]   = '{"frame", "output", "full", "idle"};

  // Kind of the next reset; mixed takes the four in turn
  function automatic string next_reset_kind();
    if (reset_mode == "mixed") return mixed_modes[resets_done%4];
    return reset_mode;
  endfunction

  // Registers in the cycles after a reset, the first read in the first cycle
  task automatic check_after_reset(input int unsigned first);
    logic [31:0] data;
    logic        error;
    int          in_flight;
    reset_check_busy = 1'b1;
    u_apb.read(REG_ETA, data, error);
    if (u_apb.last_cycle != first)
      tb_error($sformatf("first access after reset in cycle %0d, expected %0d", u_apb.last_cycle,
                         first));
    if (error || data != 32'(ETA_MAX))
      tb_error($sformatf("ETA reads %0d err %0d after reset, a write held in reset was taken",
                         data, error));
    u_host.reg_expect(REG_NS, 32'd255, 1'b0, "NS after reset");
    u_host.reg_expect(REG_BUILD_CODE, build_code(), 1'b0, "build code after reset");
    for (int index = 0; index < COUNTER_COUNT; index++) begin
      u_apb.read(REG_COUNT_BASE + 12'(4 * index), data, error);
      probe_compare("counter after reset", index, u_apb.last_cycle, data, error);
      u_host.reg_expect(REG_SHADOW_BASE + 12'(4 * index), 32'h0, 1'b0, "shadow after reset");
    end
    if (shadows_armed) cleared_checks++;
    shadows_armed = 1'b0;
    u_apb.read(REG_STATUS, data, error);
    in_flight = u_scoreboard.words_in_flight(u_apb.last_cycle);
    if (error || data != {24'h0, 4'(in_flight), 3'b000, in_flight == 0})
      tb_error($sformatf("STATUS %08x after reset, %0d in flight", data, in_flight));
    reset_check_busy = 1'b0;
  endtask

  // Resets the block from a drive point. Returns at the drive point of the
  // cycle before the first cycle out of reset.
  task automatic reset_traffic(input string where);
    tb_info($sformatf("reset %s, %0d frames in, %0d words out", where, frames_started,
                      u_scoreboard.words_out));
    if (reset_snapshot) snapshot_before_reset();
    u_host.apply_reset($urandom_range(6, 1), REG_ETA, 32'h0);
    restart_after_reset(1'b0);
  endtask

  // From the drive point in which i_rst_n rises. The first access goes in the
  // next cycle, and so does the first beat unless one was held through the
  // reset, which is then due in this cycle.
  task automatic restart_after_reset(input bit beat_held);
    int          eta;
    int          ns;
    int unsigned first;
    u_sink.hold(1'b0);
    first = cycle + 1;
    u_scoreboard.drop_for_reset(frames_started, beat_held ? cycle : first, beat_held);
    counted_word = frames_started;
    resets_done++;
    first_beat_due = 0;
    next_reset     = reset_every > 0 ? frames_started + reset_every : -1;

    // A frame that needs other settings waits for them, and its own first
    // access is then the first write.
    if (current_eta != ETA_MAX || current_ns != 255) begin
      eta         = current_eta;
      ns          = current_ns;
      current_eta = ETA_MAX;
      current_ns  = 255;
      configure(eta, ns);
    end else begin
      fork
        check_after_reset(first);
      join_none
      if (!beat_held) begin
        first_beat_due = first;
        first_beats_due++;
      end
    end
  endtask

  // Statuses under a held sink until the first beat of a frame is refused
  task automatic report_full(input int unsigned at);
    logic [31:0] data;
    logic        error;
    int          in_flight;
    u_apb.read(REG_STATUS, data, error);
    in_flight = u_scoreboard.words_in_flight(u_apb.last_cycle);
    tb_info($sformatf("input full in cycle %0d, STATUS %08x, %0d words in flight", at, data,
                      in_flight));
    if (error || data != {24'h0, 4'(in_flight), 3'b000, in_flight == 0})
      tb_error($sformatf("STATUS %08x with the input full, %0d in flight", data, in_flight));
    if (in_flight < SLOT_COUNT)
      tb_error($sformatf("first beat refused with only %0d words in flight", in_flight));
    full_statuses++;
  endtask

  // ---------------------------------------------------------------------------
  // First beat held through reset
  // ---------------------------------------------------------------------------
  // reset lengths in turn
  int rising_lengths[4] = '{1, 3, 2, 6};
  int rising_resets     = 0;
  int rising_leads      = 0;
  int rising_refused    = 0;
  int rising_full       = 0;
  int rising_beats      = 0;

  // A one-beat frame that the model decoded with the reset values of ETA and
  // NS, the settings that the block samples with a beat taken after reset
  function automatic bit can_hold(input int item);
    return item_last[item] && current_eta == ETA_MAX && current_ns == 255;
  endfunction

  // First cycle in which the ready rules no longer hold tready low before a
  // first beat, or the present cycle when they do not hold it low now
  function automatic int unsigned ready_low_until();
    if (u_input_check.port.state != rbl_tb_check_pkg::INPUT_IDLE
        || !u_input_check.port.have_previous || u_input_check.rise_cycle() < cycle)
      return cycle;
    return u_input_check.rise_cycle();
  endfunction

  // First frame of a run of frames that can be held. The sink is held from
  // there until the block refuses one of them.
  function automatic bit starts_run(input int item, input int previous);
    return can_hold(item) && (previous < 0 || !can_hold(previous));
  endfunction

  // Offers the first beat of a one-beat frame, keeps it on the bus through a
  // reset and expects it taken in the cycle in which i_rst_n rises. Before
  // the reset the beat waits only in cycles in which the ready rules hold
  // tready low, some of them at random, none or all, in turn. A beat that
  // the block has just refused for a full block goes into reset at once.
  task automatic reset_holding_first(input int item, input bit refused,
                                     output int unsigned accepted);
    int          lead;
    int          length;
    int unsigned rise;
    bit          taken;

    if (reset_snapshot) snapshot_before_reset();
    lead = int'(ready_low_until() - cycle);
    case (rising_resets % 3)
      0: if (lead > 1) lead = $urandom_range(lead, 1);
      1: lead = 0;
      default: ;
    endcase
    if (refused) lead = 0;
    length = rising_lengths[rising_resets%4];
    rising_resets++;
    if (lead > 0) rising_leads++;
    if (refused) rising_refused++;
    if (u_scoreboard.words_in_flight(cycle) >= SLOT_COUNT) rising_full++;
    tb_info($sformatf(
            "reset in cycle %0d for %0d cycles, first beat %0s %0d cycles before, %0d words in flight, %0d frames in, %0d words out",
            cycle + lead,
            length,
            refused ? "refused" : "offered",
            refused ? 4 * WORD_PERIOD : lead,
            u_scoreboard.words_in_flight(cycle),
            frames_started,
            u_scoreboard.words_out
            ));

    u_source.offer(item_data[item], item_user[item], item_last[item]);
    taken = 1'b0;
    repeat (lead) begin
      @(negedge clk);
      if (s_tready === 1'b1) begin
        taken    = 1'b1;
        accepted = cycle;
      end
      @(posedge clk);
      #1;
      if (taken) break;
    end
    if (taken) begin
      u_source.idle(0);
      tb_error($sformatf("first beat to be held through reset taken in cycle %0d, before the reset",
                         accepted));
      return;
    end

    u_host.apply_reset(length, REG_ETA, 32'h0, 1'b1);
    rise = cycle;
    restart_after_reset(1'b1);
    u_source.send_now(item_data[item], item_user[item], item_last[item], accepted);
    if (accepted == rise) rising_beats++;
    else
      tb_error($sformatf("first beat held through reset taken in cycle %0d, i_rst_n rose in %0d",
                         accepted, rise));
  endtask

  // ---------------------------------------------------------------------------
  // Settings moved into the previous frame
  // ---------------------------------------------------------------------------
  int cfg_moves = 0;
  int cfg_meets = 0;

  // Index of the C line that follows the frame starting at item first, or -1
  function automatic int pending_config(input int first, output int frame_items);
    int index;
    index = first;
    while (index < item_kind.size() && !(item_kind[index] == ITEM_BEAT && item_last[index]))
      index++;
    frame_items = index - first + 1;
    if (index + 1 < item_kind.size() && item_kind[index+1] == ITEM_CONFIG) return index + 1;
    return -1;
  endfunction

  task automatic configure_ordered(input int eta, input int ns, input bit ns_first);
    wait (!reset_check_busy);
    if (ns_first) begin
      u_host.reg_write(REG_NS, 32'(ns), 4'hF, 1'b0, "NS inside a frame");
      u_host.reg_write(REG_ETA, 32'(eta), 4'hF, 1'b0, "ETA inside a frame");
    end else begin
      u_host.reg_write(REG_ETA, 32'(eta), 4'hF, 1'b0, "ETA inside a frame");
      u_host.reg_write(REG_NS, 32'(ns), 4'hF, 1'b0, "NS inside a frame");
    end
    current_eta = eta;
    current_ns  = ns;
  endtask

  // ---------------------------------------------------------------------------
  // Counter accesses aligned with increments
  // ---------------------------------------------------------------------------
  // Meetings by offset of the increment from the access cycle (-1, 0, +1)
  int status_snap_meets[3];
  int status_read_meets[3];
  int frame_snap_meets [3];
  int frame_read_meets [3];

  task automatic aligned_access(input bit snapshot, input int index, output int unsigned at,
                                output logic [31:0] data, output logic error);
    if (snapshot) begin
      u_host.reg_write(REG_SNAPSHOT, 32'h1, 4'hF, 1'b0, "SNAPSHOT at an increment");
      data  = '0;
      error = 1'b0;
    end else begin
      u_apb.read(REG_COUNT_BASE + 12'(4 * index), data, error);
    end
    at = u_apb.last_cycle;
  endtask

  // Checked once the increment has been noted by the scoreboard
  task automatic check_aligned(input bit snapshot, input int index, input int unsigned at,
                               input logic [31:0] data, input logic error);
    logic [31:0] shadow;
    logic        shadow_error;
    if (!snapshot) begin
      probe_compare("counter read at an increment", index, at, data, error);
      return;
    end
    for (int counter = 0; counter < COUNTER_COUNT; counter++) begin
      u_apb.read(REG_SHADOW_BASE + 12'(4 * counter), shadow, shadow_error);
      probe_compare("shadow of a snapshot at an increment", counter, at, shadow, shadow_error);
    end
  endtask

  // Holds the sink off a status beat so that it is taken one cycle before,
  // in, or one cycle after the access phase of a SNAPSHOT write or a counter
  // read. Ready is forced two time units after the edge, after the sink has
  // drawn its own.
  task automatic align_status_beats();
    int          turn;
    int          offset;
    int          index;
    int          seen;
    bit          snapshot;
    int unsigned at;
    int unsigned beat;
    logic [31:0] data;
    logic        error;
    int          statuses;
    turn = 0;
    while (!traffic_done) begin
      @(posedge clk);
      #2;
      if (!(m_tvalid && m_tlast) || u_apb.busy) continue;
      snapshot = (turn % 2 == 0);
      offset   = (turn / 2) % 3 - 1;
      index    = 1 + (turn / 6) % (COUNTER_COUNT - 1);
      turn++;
      u_sink.o_tready = 1'b0;
      statuses        = u_scoreboard.status_cycle.size();
      @(posedge clk);
      #2;
      u_sink.o_tready = 1'b0;
      fork
        aligned_access(snapshot, index, at, data, error);
        begin
          for (int step = -1; step < offset; step++) begin
            @(posedge clk);
            #2;
            u_sink.o_tready = 1'b0;
          end
          u_sink.o_tready = 1'b1;
        end
      join
      wait (u_scoreboard.status_cycle.size() > statuses);
      beat = u_scoreboard.status_cycle[statuses];
      seen = int'(beat) - int'(at);
      if (seen >= -1 && seen <= 1) begin
        if (snapshot) status_snap_meets[seen+1]++;
        else status_read_meets[seen+1]++;
      end
      check_aligned(snapshot, index, at, data, error);
    end
  endtask

  // Sends a completing beat one cycle before, in, or one cycle after the
  // access phase of a SNAPSHOT write or a FRAMES_IN read
  int          frame_turn = 0;
  bit          frame_snapshot;
  int unsigned frame_access;
  logic [31:0] frame_data;
  logic        frame_error;

  task automatic send_aligned(input int item, output int unsigned accepted);
    int          offset;
    int          seen;
    int unsigned previous;

    previous = u_scoreboard.input_done_cycle.size() > 0 ?
        u_scoreboard.input_done_cycle[u_scoreboard.input_done_cycle.size()-1] : 0;
    while (cycle < previous + ADMIT_PERIOD + 2) u_source.idle(1);
    wait (!u_apb.busy);
    frame_snapshot = (frame_turn % 2 == 0);
    offset         = (frame_turn / 2) % 3 - 1;
    frame_turn++;
    fork
      aligned_access(frame_snapshot, CNT_FRAMES_IN, frame_access, frame_data, frame_error);
      begin
        u_source.idle(offset + 1);
        u_source.send_now(item_data[item], item_user[item], item_last[item], accepted);
      end
    join
    seen = int'(accepted) - int'(frame_access);
    if (seen >= -1 && seen <= 1) begin
      if (frame_snapshot) frame_snap_meets[seen+1]++;
      else frame_read_meets[seen+1]++;
    end
  endtask

  task automatic report_alignment();
    string text;
    text = $sformatf(
        "meetings at -1/0/+1: status and snapshot %0d/%0d/%0d, status and read %0d/%0d/%0d, ",
        status_snap_meets[0], status_snap_meets[1], status_snap_meets[2], status_read_meets[0],
        status_read_meets[1], status_read_meets[2]);
    text = {text, $sformatf("frame and snapshot %0d/%0d/%0d, frame and read %0d/%0d/%0d",
                            frame_snap_meets[0], frame_snap_meets[1], frame_snap_meets[2],
                            frame_read_meets[0], frame_read_meets[1], frame_read_meets[2])};
    tb_info(text);
    for (int offset = 0; offset < 3; offset++) begin
      if (status_snap_meets[offset] == 0 || status_read_meets[offset] == 0
          || frame_snap_meets[offset] == 0 || frame_read_meets[offset] == 0)
        tb_error($sformatf("no aligned meeting at offset %0d", offset - 1));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Completing beats around the admit window
  // ---------------------------------------------------------------------------
  localparam int EDGE_WINDOW_PATTERNS = 5;
  localparam int EDGE_STALL_PATTERNS  = 6;

  int edge_offsets[EDGE_WINDOW_PATTERNS] = '{-60, -3, -1, 0, 1};
  int edge_turn                          = 0;
  int edge_placed[EDGE_STALL_PATTERNS];
  bit edge_follow                        = 1'b0;
  int held_resets                        = 0;
  int held_inside                        = 0;

  // Cycle in which the window of the next completion opens, zero when no
  // frame has completed since reset
  function automatic int unsigned window_opening();
    if (!u_input_check.port.have_previous) return 0;
    return u_input_check.port.opening();
  endfunction

  function automatic bit can_place(input int lead);
    int unsigned opening;
    opening = window_opening();
    return opening != 0 && cycle + lead <= opening;
  endfunction

  task automatic idle_until(input int unsigned target);
    while (cycle < target) u_source.idle(1);
  endtask

  // Patterns 4 and 5 of the stall mode delay the beat before the completing
  // one so that it goes in two cycles or one cycle before the opening.
  task automatic send_before_completing(input int item, output int unsigned accepted);
    int pattern;
    pattern = edge_turn % EDGE_STALL_PATTERNS;
    if (edge_mode == "stall" && pattern >= 4 && can_place(3)) begin
      idle_until(window_opening() - 6 + pattern);
      edge_follow = 1'b1;
      edge_placed[pattern]++;
    end
    u_source.send(item_data[item], item_user[item], item_last[item], accepted);
  endtask

  // Offers a completing beat around the opening of its window in the
  // pattern of this turn. Stall patterns withdraw the beat and offer it
  // again, with tvalid low in the opening cycle.
  task automatic send_completing(input int item, output int unsigned accepted);
    int unsigned opening;
    int          pattern;
    bit          taken;
    opening = window_opening();
    pattern = edge_turn % (edge_mode == "window" ? EDGE_WINDOW_PATTERNS : EDGE_STALL_PATTERNS);
    edge_turn++;
    taken = 1'b0;

    if (edge_follow || !can_place(3)) begin
      edge_follow = 1'b0;
    end else if (edge_mode == "window") begin
      if (int'(cycle) <= int'(opening) + edge_offsets[pattern]) begin
        idle_until(opening + edge_offsets[pattern]);
        edge_placed[pattern]++;
      end
    end else if (pattern < 3) begin
      idle_until(opening - 3 + pattern);
      u_source.send_within(item_data[item], item_user[item], item_last[item], 1, taken, accepted);
      if (!taken) idle_until(opening + 1);
      edge_placed[pattern]++;
    end else begin
      idle_until(opening - 3);
      forever begin
        u_source.send_within(item_data[item], item_user[item], item_last[item], 1, taken,
                             accepted);
        if (taken) break;
        u_source.idle(1);
      end
      edge_placed[3]++;
    end
    if (!taken) u_source.send(item_data[item], item_user[item], item_last[item], accepted);
  endtask

  // Offers a completing beat before its window opens and resets while it
  // waits, on the bus or inside the block. Every other turn asserts reset
  // in the opening cycle itself.
  task automatic reset_with_held_beat(input int item);
    int unsigned opening;
    int          hold;
    bit          taken;
    string       where;
    if (!can_place(8)) begin
      tb_info("completing beat too late to be held, reset without it");
      reset_traffic("after a frame whose completing beat came too late");
      return;
    end
    opening = window_opening();
    hold    = (held_resets % 2 == 0) ? 4 : 3;
    idle_until(opening - hold - (held_resets % 2 == 0 ? 4 : 0));
    u_source.offer(item_data[item], item_user[item], item_last[item]);
    taken = 1'b0;
    repeat (hold) begin
      @(negedge clk);
      if (s_tready) taken = 1'b1;
      @(posedge clk);
      #1;
      if (taken) u_source.idle(0);
    end
    held_resets++;
    if (taken) begin
      held_inside++;
      where = "inside";
    end else begin
      where = "on the bus";
    end
    reset_traffic($sformatf("with a completing beat held %s, %0d cycles before its window", where,
                            int'(opening - cycle)));
  endtask

  // Situations that the input cases exist for
  function automatic void report_edges();
    string text;
    int    patterns;
    if (input_full && u_input_check.early_when_full == 0)
      tb_error("no early tlast was followed by a first beat refused with four words in flight");
    if (input_full && u_input_check.busy_refusals == 0)
      tb_error("no first beat was refused for a busy block");
    if (reset_mode == "held" && (held_inside == 0 || held_inside == held_resets))
      tb_error($sformatf("%0d of %0d held resets met the beat inside the block, both kinds due",
                         held_inside, held_resets));
    if (edge_mode == "") return;
    if (u_input_check.port.window_hits == 0) tb_error("no beat N_s-1 was taken at the window opening");
    if (u_input_check.port.pending == 0) tb_error("no early tlast came before the window opened");
    if (edge_mode == "window" && u_input_check.early_at_opening == 0)
      tb_error("no early tlast came within a cycle of the window opening");
    if (edge_mode == "stall" && u_input_check.opening_stalls == 0)
      tb_error("tvalid was never low in the opening cycle before beat N_s-1");
    patterns = edge_mode == "window" ? EDGE_WINDOW_PATTERNS : EDGE_STALL_PATTERNS;
    text = $sformatf("completing beats placed by pattern (%s):", edge_mode);
    for (int pattern = 0; pattern < patterns; pattern++)
      text = {text, $sformatf(" %0d", edge_placed[pattern])};
    tb_info(text);
    for (int pattern = 0; pattern < patterns; pattern++)
      if (edge_placed[pattern] == 0)
        tb_error($sformatf("no completing beat was placed in pattern %0d", pattern));
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus player
  // ---------------------------------------------------------------------------
  typedef enum int {
    FRAME_IDLE,
    FRAME_BODY,
    FRAME_DROP
  } frame_state_e;

  int          frames_started = 0;
  int          frames_done    = 0;
  int          frame_lag[$];
  int unsigned frame_due;

  task automatic configure(input int eta, input int ns);
    u_host.reg_write(REG_ETA, 32'(eta), 4'hF, 1'b0, "ETA from stimulus");
    u_host.reg_write(REG_NS, 32'(ns), 4'hF, 1'b0, "NS from stimulus");
    current_eta = eta;
    current_ns  = ns;
  endtask

  // Waits for a word in the middle of its output, then resets
  task automatic reset_in_output();
    if (u_scoreboard.words_out >= frames_started) begin
      tb_error("no word left in flight to cut inside its output");
      return;
    end
    forever begin
      u_source.idle(1);
      if (u_scoreboard.beat_index == 0) continue;
      u_source.idle($urandom_range(20));
      if (u_scoreboard.beat_index > 0) break;
    end
    reset_traffic("inside an output packet");
  endtask

  // The first beat after a reset goes in the first cycle out of reset
  task automatic send_first_after_reset(input int item, output int unsigned accepted);
    u_source.idle(1);
    u_source.send_now(item_data[item], item_user[item], item_last[item], accepted);
    if (accepted != first_beat_due)
      tb_error($sformatf("first beat after reset taken in cycle %0d, first cycle out of reset %0d",
                         accepted, first_beat_due));
    first_beat_due = 0;
    first_beats++;
  endtask

  // Plays the stimulus from the start, stopping after beat_limit beats when it
  // is nonzero.
  task automatic play(input int beat_limit);
    frame_state_e state;
    int           beats;
    int           frame_beat;
    int           frame_first;
    int           frame_items;
    int           frame_ns;
    int           frame_eta;
    int           stall_beat;
    int           cfg_item;
    int           cfg_beat;
    int           reset_beat;
    int unsigned  accepted;
    int unsigned  start_cycle;
    bit           completing;
    bit           cutting;
    bit           full_armed;
    bit           taken;
    bit           aligned;
    bit           held_armed;
    bit           rising_armed;
    bit           refuse_armed;
    bit           completes;
    bit           next_completes;
    bit           skip[];

    state          = FRAME_IDLE;
    beats          = 0;
    frame_beat     = 0;
    frame_first    = 0;
    frame_ns       = current_ns;
    frame_eta      = current_eta;
    stall_beat     = -1;
    cfg_item       = -1;
    cfg_beat       = -1;
    reset_beat     = -1;
    cutting        = 1'b0;
    full_armed     = 1'b0;
    aligned        = 1'b0;
    held_armed     = 1'b0;
    rising_armed   = 1'b0;
    refuse_armed   = 1'b0;
    frames_started = 0;
    frames_done    = 0;
    start_cycle    = cycle;
    next_reset     = reset_mode != "" ? reset_frame : -1;
    skip           = new[item_kind.size()];
    frame_lag.delete();

    foreach (item_kind[i]) begin
      if (beat_limit > 0 && beats >= beat_limit) break;
      if (skip[i]) continue;

      // rest of a frame cut by reset
      if (cutting) begin
        if (item_kind[i] == ITEM_BEAT && item_last[i]) cutting = 1'b0;
        continue;
      end

      if (item_kind[i] == ITEM_CONFIG) begin
        configure(item_value[i] / 256, item_value[i] % 256);
        first_beat_due = 0;
        continue;
      end

      // first beat of a frame
      if (state == FRAME_IDLE) begin
        if (reset_mode != "" && frames_started == next_reset && !full_armed && !refuse_armed
            && reset_beat < 0) begin
          case (next_reset_kind())
            "idle": begin
              wait (u_scoreboard.words_out >= frames_started);
              u_source.idle(8);
              reset_traffic("with the block idle");
            end
            "output": reset_in_output();
            "full": begin
              u_sink.hold(1'b1);
              full_armed = 1'b1;
            end
            "held": held_armed = 1'b1;
            "rising": begin
              // the reset waits for a frame that can be held through it
              if (can_hold(i)) rising_armed = 1'b1;
              else next_reset++;
            end
            "rising_full": begin
              if (starts_run(i, frames_started > 0 ? frame_first : -1)) begin
                u_sink.hold(1'b1);
                refuse_armed = 1'b1;
              end else begin
                next_reset++;
              end
            end
            default: reset_beat = $urandom_range(current_ns - 2, 1);
          endcase
        end
        if (src_mode == "rated" && first_beat_due == 0) begin
          frame_due = start_cycle + int'(frames_started) * src_period;
          if (cycle < frame_due) u_source.idle(frame_due - cycle);
        end
        frame_ns    = current_ns;
        frame_eta   = current_eta;
        frame_first = i;
        stall_beat  = -1;
        if (src_mode == "stall" && $urandom_range(99) < stall_pct)
          stall_beat = $urandom_range(frame_ns - 2, 1);

        cfg_item = -1;
        cfg_beat = -1;
        if (cfg_mode != "between" && first_beat_due == 0 && !full_armed && !rising_armed
            && !refuse_armed) begin
          cfg_item = pending_config(i, frame_items);
          if (cfg_item >= 0) begin
            skip[cfg_item] = 1'b1;
            cfg_beat = (cfg_mode == "in_frame" && frame_items > 1) ?
                $urandom_range(frame_items - 1, 1) : 0;
          end
        end
      end
      if (state == FRAME_BODY && frame_beat + 1 == stall_beat)
        u_source.idle($urandom_range(stall_max, stall_min));

      // settings of the next frame, written inside this one
      if (cfg_item >= 0 && cfg_beat > 0 && i - frame_first == cfg_beat) begin
        configure_ordered(item_value[cfg_item] / 256, item_value[cfg_item] % 256,
                          cfg_moves % 2 == 1);
        cfg_moves++;
        cfg_item = -1;
      end

      // whether this beat or the next one completes the frame
      completes = item_last[i] || (state == FRAME_BODY && frame_beat + 1 == frame_ns - 1);
      next_completes = !completes && i + 1 < item_kind.size() && item_kind[i+1] == ITEM_BEAT
          && (item_last[i+1] || (state == FRAME_IDLE ? 1 : frame_beat + 2) == frame_ns - 1);

      if (rising_armed) begin
        rising_armed = 1'b0;
        reset_holding_first(i, 1'b0, accepted);
      end else if (state == FRAME_IDLE && refuse_armed && !can_hold(i)) begin
        tb_error("a frame that cannot be held came before the block was full");
        refuse_armed = 1'b0;
        u_sink.hold(1'b0);
        u_source.send(item_data[i], item_user[i], item_last[i], accepted);
      end else if (state == FRAME_IDLE && refuse_armed) begin
        u_source.send_within(item_data[i], item_user[i], item_last[i], 4 * WORD_PERIOD, taken,
                             accepted);
        if (!taken) begin
          refuse_armed = 1'b0;
          reset_holding_first(i, 1'b1, accepted);
        end
      end else if (state == FRAME_IDLE && first_beat_due != 0) begin
        send_first_after_reset(i, accepted);
      end else if (state == FRAME_IDLE && cfg_item >= 0 && cfg_beat == 0) begin
        // The write meets the first beat, so this frame keeps the old values.
        fork
          configure_ordered(item_value[cfg_item] / 256, item_value[cfg_item] % 256,
                            cfg_moves % 2 == 1);
        join_none
        u_source.idle(1);
        u_source.send_now(item_data[i], item_user[i], item_last[i], accepted);
        if (accepted == u_apb.last_cycle) cfg_meets++;
        cfg_moves++;
        cfg_item = -1;
      end else if (state == FRAME_IDLE && full_armed) begin
        u_source.send_within(item_data[i], item_user[i], item_last[i], 4 * WORD_PERIOD, taken,
                             accepted);
        if (!taken) begin
          report_full(accepted);
          reset_traffic("with every slot full");
          full_armed = 1'b0;
          if (first_beat_due != 0) send_first_after_reset(i, accepted);
          else u_source.send(item_data[i], item_user[i], item_last[i], accepted);
        end
      end else if (snap_align && state == FRAME_BODY
                   && (item_last[i] || frame_beat + 1 == frame_ns - 1)) begin
        send_aligned(i, accepted);
        aligned = 1'b1;
      end else if (held_armed && state == FRAME_BODY && completes) begin
        held_armed = 1'b0;
        reset_with_held_beat(i);
        if (cfg_item >= 0) skip[cfg_item] = 1'b0;
        cfg_item = -1;
        cutting  = !item_last[i];
        state    = FRAME_IDLE;
        continue;
      end else if (edge_mode != "" && state != FRAME_DROP && completes) begin
        send_completing(i, accepted);
      end else if (edge_mode != "" && state != FRAME_DROP && next_completes) begin
        send_before_completing(i, accepted);
      end else begin
        u_source.send(item_data[i], item_user[i], item_last[i], accepted);
      end
      beats++;

      completing = 1'b0;
      case (state)
        FRAME_IDLE: begin
          u_scoreboard.note_frame_start(item_user[i], frame_eta, frame_ns, accepted);
          frames_started++;
          frame_beat = 0;
          state      = FRAME_BODY;
          completing = item_last[i];
        end
        FRAME_BODY: begin
          frame_beat++;
          completing = item_last[i] || frame_beat == frame_ns - 1;
        end
        default: if (item_last[i]) state = FRAME_IDLE;
      endcase

      // reset inside this frame, which is then lost with the rest of its beats
      if (state == FRAME_BODY && !completing && frame_beat == reset_beat) begin
        reset_beat = -1;
        reset_traffic("inside a frame");
        if (cfg_item >= 0) skip[cfg_item] = 1'b0;
        cfg_item = -1;
        cutting  = !item_last[i];
        state    = FRAME_IDLE;
        continue;
      end

      if (completing) begin
        u_scoreboard.note_frame_done(accepted);
        if (src_mode == "rated") frame_lag.push_back(int'(accepted - frame_due) - frame_beat);
        frames_done++;
        state = item_last[i] ? FRAME_IDLE : FRAME_DROP;
      end
      if (aligned) begin
        check_aligned(frame_snapshot, CNT_FRAMES_IN, frame_access, frame_data, frame_error);
        aligned = 1'b0;
      end
    end
    if (full_armed) begin
      tb_info("stimulus ended before the input filled, sink released");
      u_sink.hold(1'b0);
    end
    if (refuse_armed) begin
      tb_error("stimulus ended before a held frame was refused for a full block");
      u_sink.hold(1'b0);
    end
    u_source.idle(0);
  endtask

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  // A word is owed from its first beat until its status beat, and a beat on
  // offer is owed a tready. A reset drops the words in flight from the count.
  bit   finishing = 1'b0;
  logic busy;
  logic stop;

  assign busy = s_tvalid || frames_started > u_scoreboard.words_out;

  rbl_tb_port_check #(
    .WATCHDOG           (WATCHDOG_CYCLES),
    .READY_AT_RESET_END (1'b1)
  ) u_port_check (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_cycle    (cycle),
    .i_armed    (1'b1),
    .i_done     (finishing),
    .i_busy     (busy),
    .i_s_tvalid (s_tvalid),
    .i_s_tready (s_tready),
    .i_m_tvalid (m_tvalid),
    .i_m_tready (m_tready),
    .i_m_tlast  (m_tlast),
    .i_pready   (pready),
    .i_pslverr  (pslverr),
    .o_stop     (stop)
  );

  always @(posedge stop) begin
    tb_info($sformatf("stopped in %0s, %0d of %0d words out, %0d frames in",
                      u_port_check.stop_reason, u_scoreboard.words_out, u_scoreboard.word_count,
                      frames_done));
    finish_test();
  end

  // ---------------------------------------------------------------------------
  // Sink stall controller
  // ---------------------------------------------------------------------------
  int stall_word  = -1;
  int stall_frame = -1;

  task automatic stall_sink();
    wait (u_scoreboard.words_out >= sink_stall_at);
    stall_word  = u_scoreboard.words_out;
    stall_frame = frames_done;
    tb_info($sformatf(
            "sink stalls for %0d cycles after word %0d, %0d frames in",
            sink_stall,
            stall_word,
            stall_frame
            ));
    u_scoreboard.exempt_latency(stall_word, recover_words);
    u_sink.stall(sink_stall);
  endtask

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  task automatic report_measurements();
    real rate;
    int  worst_all;
    int  worst_clean;
    int  clean_words;
    int  recovered;

    tb_info($sformatf(
            "words %0d of %0d, beats out %0d, sink ready %0d of %0d cycles",
            u_scoreboard.words_out,
            u_scoreboard.word_count,
            u_sink.beats,
            u_sink.ready_cycles,
            u_sink.active_cycles
            ));
    tb_info($sformatf("latency max %0d cycles (bound %0d)", u_scoreboard.latency_max, LATENCY_MAX));
    if (u_scoreboard.exempt_count > 0)
      tb_info($sformatf(
              "latency max %0d cycles over the %0d words after the stall",
              u_scoreboard.exempt_max,
              u_scoreboard.exempt_count
              ));

    rate = u_scoreboard.throughput(tput_skip);
    if (rate < 0.0) tb_info("throughput not measured, too few words");
    else tb_info($sformatf("throughput %0.1f cycles per word (period %0d)", rate, WORD_PERIOD));
    if (tput_check) begin
      if (rate < 0.0) tb_error("throughput check requested but too few words to measure");
      else if (rate > real'(WORD_PERIOD))
        tb_error($sformatf("throughput %0.1f cycles per word, period %0d", rate, WORD_PERIOD));
    end

    u_scoreboard.interp_report(worst_all, worst_clean, clean_words);
    tb_info($sformatf(
            "interpolation max %0d cycles, error-free at ETA_MAX max %0d over %0d words (budget %0d)",
            worst_all,
            worst_clean,
            clean_words,
            INTERP_MAX
            ));
    if (interp_check) begin
      if (clean_words == 0)
        tb_error("interpolation check requested but no error-free word at ETA_MAX");
      if (u_scoreboard.interp_cycles.size() != u_scoreboard.words_out)
        tb_error($sformatf(
                 "%0d interpolation times for %0d words",
                 u_scoreboard.interp_cycles.size(),
                 u_scoreboard.words_out
                 ));
      if (worst_all > INTERP_MAX)
        tb_error($sformatf("interpolation took %0d cycles, budget %0d", worst_all, INTERP_MAX));
    end

    // correction of words with a vector within t
    if (cor_path != "") begin
      tb_info($sformatf(
              "correction %0d/%0d", u_scoreboard.correction_hits, u_scoreboard.correction_total));
      if (u_scoreboard.correction_total == 0)
        tb_error("no word of the correction list reached the output");
      if (u_scoreboard.correction_hits * 100 < u_scoreboard.correction_total * CORRECTION_PERCENT)
        tb_error($sformatf(
                 "%0d of %0d words with a vector within t corrected, below %0d%%",
                 u_scoreboard.correction_hits,
                 u_scoreboard.correction_total,
                 CORRECTION_PERCENT
                 ));
    end

    // recovery after a sink stall
    if (sink_stall > 0) begin
      if (stall_word < 0) tb_error("sink stall requested but never reached");
      recovered = -1;
      foreach (u_scoreboard.latency[i]) begin
        if (u_scoreboard.latency[i] > LATENCY_MAX) recovered = -1;
        else if (recovered < 0) recovered = i;
      end
      tb_info($sformatf(
              "latency within bound from word %0d, stall at word %0d", recovered, stall_word));
      recovered = -1;
      foreach (frame_lag[i]) begin
        if (frame_lag[i] > LAG_MARGIN) recovered = -1;
        else if (recovered < 0) recovered = i;
      end
      tb_info($sformatf(
              "input back on schedule from frame %0d, stall at frame %0d", recovered, stall_frame));
      if (src_mode == "rated" && (recovered < 0 || recovered > stall_frame + resync_words))
        tb_error($sformatf("input did not recover within %0d words of the stall", resync_words));
    end
  endtask

  task automatic report_settings_and_resets();
    if (cfg_mode != "between") begin
      tb_info($sformatf("%0d setting changes written inside frames (%s), %0d met a first beat",
                        cfg_moves, cfg_mode, cfg_meets));
      if (cfg_moves == 0) tb_error("no setting change was moved into a frame");
      if (cfg_mode == "first_beat" && cfg_meets != cfg_moves)
        tb_error($sformatf("%0d of %0d setting writes missed their first beat",
                           cfg_moves - cfg_meets, cfg_moves));
    end
    if (src_wobble) begin
      tb_info($sformatf("%0d cycles of a refused beat with a changed payload", u_source.wobble_cycles));
      if (u_source.wobble_cycles == 0) tb_error("no refused beat had its payload changed");
    end
    if (reset_snapshot) begin
      tb_info($sformatf("%0d resets after a snapshot of nonzero counters, %0d shadow checks after",
                        snapshot_resets, cleared_checks));
      if (cleared_checks == 0)
        tb_error("no shadow check followed a snapshot of nonzero counters and a reset");
    end
    if (reset_mode == "") return;
    tb_info($sformatf("%0d reset (%s), %0d words lost, %0d cut inside the output", resets_done,
                      reset_mode, u_scoreboard.words_lost, u_scoreboard.partial_drops));
    tb_info($sformatf("%0d first beats in the first cycle out of reset", first_beats));
    if (first_beats != first_beats_due
        || (first_beats == 0 && reset_mode != "rising" && reset_mode != "rising_full"))
      tb_error($sformatf("%0d first beats in the first cycle out of reset, %0d due", first_beats,
                         first_beats_due));
    if (reset_every == 0 && resets_done != 1)
      tb_error($sformatf("reset %s at frame %0d never happened", reset_mode, reset_frame));
    if (reset_every > 0 && resets_done < 2)
      tb_error($sformatf("%0d resets, every %0d frames from frame %0d", resets_done, reset_every,
                         reset_frame));
    if (reset_mode == "idle" && u_scoreboard.words_lost != 0)
      tb_error("words lost to a reset with the block idle");
    if (reset_mode != "idle" && u_scoreboard.words_lost == 0)
      tb_error("the reset lost no word");
    if (reset_mode == "output" && u_scoreboard.partial_drops == 0)
      tb_error("the reset did not cut an output packet");
    if (reset_mode == "full" && (full_statuses == 0 || u_scoreboard.words_lost < SLOT_COUNT))
      tb_error("the reset did not meet a full block");
    if (reset_mode == "mixed" && (full_statuses == 0 || u_scoreboard.partial_drops == 0))
      tb_error("the resets did not meet both a full block and an output packet");
    if (reset_mode == "rising" || reset_mode == "rising_full") begin
      tb_info($sformatf(
              "%0d resets with a first beat held, %0d offered and %0d refused before reset, %0d with %0d or more words in flight, %0d taken as i_rst_n rose, %0d checked as the first frame, %0d words of them out",
              rising_resets,
              rising_leads,
              rising_refused,
              rising_full,
              SLOT_COUNT,
              rising_beats,
              u_scoreboard.held_frames,
              u_scoreboard.held_out
              ));
      if (rising_beats != rising_resets || u_scoreboard.held_frames != rising_resets)
        tb_error("a first beat held through reset was not taken as i_rst_n rose");
      if (u_scoreboard.held_out == 0)
        tb_error("no word of a frame held through reset left the block");
    end
    if (reset_mode == "rising") begin
      if (rising_leads == 0) tb_error("no held first beat was offered before its reset");
      if (u_input_check.fill_resets == 0) tb_error("no reset met a frame being filled");
    end
    if (reset_mode == "rising_full"
        && (rising_refused != rising_resets || rising_full != rising_resets))
      tb_error("a held first beat went into reset without a full block refusing it");
    if (reset_mode == "held") begin
      tb_info($sformatf("%0d resets with a completing beat held, %0d of them inside the block",
                        held_resets, held_inside));
      if (held_resets == 0) tb_error("no reset met a held completing beat");
    end
  endtask

  function automatic void finish_test();
    finishing = 1'b1;
    if (u_scoreboard.mismatches > 0)
      $display(
          "ERROR %0d output beats or fields differ from the expected file", u_scoreboard.mismatches
      );
    if (tb_error_count == 0 && u_scoreboard.mismatches == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED errors %0d mismatches %0d", tb_error_count, u_scoreboard.mismatches);
      $fatal(1, "test failed");
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    read_knobs();
    void'($urandom(seed));
    if (!load_stim(stim_path) || !u_scoreboard.load(exp_path)) finish_test();
    if (cor_path != "" && !u_scoreboard.load_correctable(cor_path, seed)) finish_test();
    if (u_scoreboard.word_count == 0) begin
      tb_error("expected file holds no words");
      finish_test();
    end
    tb_info($sformatf(
            "build %s FCR %0d FIELD_POLY %03x, %0d words, source %s",
            BUILD_NAME,
            FCR,
            FIELD_POLY,
            u_scoreboard.word_count,
            src_mode
            ));

    if (!latency_check) u_scoreboard.set_latency_limit(0);
    if (sink_toggle) u_sink.set_toggle();
    else if (sink_pct < 100) u_sink.set_random(sink_pct);
    if (src_mode == "gaps") u_source.set_gaps(src_gap_pct, 4);
    if (src_garbage) u_source.set_garbage();
    if (src_wobble) u_source.set_wobble();

    @(posedge clk);
    #1;
    u_host.apply_reset(8, REG_ETA, 32'h0);
    check_identity();
    if (reg_test) begin
      register_test();
      register_map_test();
    end

    // reset in mid traffic, then the same stimulus from the start
    if (reset_after > 0) begin
      play(reset_after);
      tb_info($sformatf("reset after %0d beats in, %0d beats out", reset_after, u_sink.beats));
      u_host.apply_reset($urandom_range(6, 1), REG_ETA, 32'h0);
      current_eta = ETA_MAX;
      current_ns  = 255;
      u_scoreboard.clear();
      counted_word = 0;
      check_identity();
    end

    u_scoreboard.arm();
    if (sink_stall > 0) begin
      fork
        stall_sink();
      join_none
    end
    if (probe_every > 0) begin
      fork
        probe_counters();
      join_none
    end
    if (snap_align) begin
      fork
        align_status_beats();
      join_none
    end
    play(0);

    if (frames_started != u_scoreboard.word_count)
      tb_error($sformatf(
               "stimulus holds %0d frames, expected file %0d words",
               frames_started,
               u_scoreboard.word_count
               ));
    wait (u_scoreboard.words_out >= u_scoreboard.word_count);
    traffic_done = 1'b1;
    repeat (drain_cycles) @(posedge clk);
    #1;
    if (probe_every > 0) tb_info($sformatf("%0d counter probes under traffic", probes));
    if (probe_every > 0 && probes == 0) tb_error("counter probes requested but none ran");

    check_counters();
    report_measurements();
    u_input_check.report();
    report_settings_and_resets();
    report_edges();
    if (snap_align) report_alignment();
    finish_test();
  end

endmodule
`undef RBL_DUT
