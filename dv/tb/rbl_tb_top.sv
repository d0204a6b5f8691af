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

  localparam real CLOCK_HALF_NS = 6.25;
  localparam int LAG_MARGIN = 16;

  // ---------------------------------------------------------------------------
  // Clock, cycle count and reset
  // ---------------------------------------------------------------------------
  logic        clk;
  logic        rst_n;
  int unsigned cycle;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
    forever #(CLOCK_HALF_NS) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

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

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------
  string stim_path;
  string exp_path;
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
  int    watchdog       = 20_000;
  int    drain_cycles   = 2_000;

  task automatic read_knobs();
    int flag;
    if (!$value$plusargs("stim=%s", stim_path)) tb_error("no +stim= given");
    if (!$value$plusargs("exp=%s", exp_path)) tb_error("no +exp= given");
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
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("drain=%d", drain_cycles));
    if ($value$plusargs("latency_check=%d", flag)) latency_check = (flag != 0);
    sink_toggle    = $test$plusargs("sink_toggle");
    tput_check     = $test$plusargs("tput_check");
    interp_check   = $test$plusargs("interp_check");
    reg_test       = $test$plusargs("reg_test");
    skip_frames_in = $test$plusargs("probe_skip_frames_in");
    if (src_mode != "always" && src_mode != "gaps" && src_mode != "stall" && src_mode != "rated")
      tb_error($sformatf("unknown +src_mode=%s", src_mode));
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
  // Reset
  // ---------------------------------------------------------------------------
  // Offers a first beat and an ETA write throughout reset, neither of which
  // may be taken. Returns at the drive point in which i_rst_n rises, so an
  // access started by the caller has its access phase in the first cycle out
  // of reset.
  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    u_source.offer({IN_DATA_W{1'b1}}, '1, 1'b0);
    u_apb.hold_write(REG_ETA, 32'h0);
    repeat (cycles) begin
      @(posedge clk);
      #1;
    end
    u_source.idle(0);
    u_apb.release_bus();
    rst_n = 1'b1;
  endtask

  always @(negedge clk) begin
    if (!rst_n && cycle > 0) begin
      if (s_tready !== 1'b0) tb_error("input tready not low in reset");
      if (m_tvalid !== 1'b0) tb_error("output tvalid not low in reset");
      if (pready !== 1'b0) tb_error("pready not low in reset");
    end
  end

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  int          current_eta = ETA_MAX;
  int          current_ns  = 255;

  task automatic reg_expect(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] value,
                            input logic error, input string name);
    logic [31:0] data;
    logic        seen_error;
    u_apb.read(addr, data, seen_error);
    if (seen_error !== error || (!error && data !== value) || (error && data !== '0))
      tb_error($sformatf(
               "%s: read %03x gave %08x err %0d, expected %08x err %0d",
               name,
               addr,
               data,
               seen_error,
               value,
               error
               ));
  endtask

  task automatic reg_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] value,
                           input logic [3:0] strb, input logic error, input string name);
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

  function automatic logic [31:0] build_code();
    return 32'(NSYM) | (32'(ETA_MAX) << 8) | (32'(FCR & 'hFF) << 16);
  endfunction

  task automatic check_identity();
    reg_expect(REG_STATUS, 32'h1, 1'b0, "status after reset");
    reg_expect(REG_ETA, 32'(ETA_MAX), 1'b0, "ETA after reset");
    reg_expect(REG_NS, 32'd255, 1'b0, "NS after reset");
    reg_expect(REG_BUILD_CODE, build_code(), 1'b0, "build code");
    reg_expect(REG_BUILD_FIELD, 32'(FIELD_POLY), 1'b0, "build field");
  endtask

  task automatic register_test();
    tb_info("register test");
    reg_expect(REG_ETA, 32'(ETA_MAX), 1'b0, "ETA reset value");
    reg_expect(REG_NS, 32'd255, 1'b0, "NS reset value");
    reg_expect(REG_SNAPSHOT, 32'h0, 1'b0, "SNAPSHOT reads zero");
    for (int index = 0; index < COUNTER_COUNT; index++) begin
      reg_expect(REG_COUNT_BASE + 12'(4 * index), 32'h0, 1'b0, "counter reset value");
      reg_expect(REG_SHADOW_BASE + 12'(4 * index), 32'h0, 1'b0, "shadow reset value");
    end

    // range checks leave the register unchanged
    reg_write(REG_ETA, 32'(ETA_MAX + 1), 4'hF, 1'b1, "ETA above ETA_MAX");
    reg_write(REG_ETA, 32'h7, 4'h1, 1'b1, "ETA above ETA_MAX by strobe");
    reg_expect(REG_ETA, 32'(ETA_MAX), 1'b0, "ETA after refused writes");
    reg_write(REG_NS, 32'(NSYM), 4'hF, 1'b1, "NS at NSYM");
    reg_write(REG_NS, 32'h0, 4'hF, 1'b1, "NS zero");
    reg_expect(REG_NS, 32'd255, 1'b0, "NS after refused writes");

    // strobes
    reg_write(REG_NS, 32'hFFFF_FF00 | 32'(NSYM + 1), 4'h1, 1'b0, "NS low byte");
    reg_expect(REG_NS, 32'(NSYM + 1), 1'b0, "NS after low-byte write");
    reg_write(REG_NS, 32'h0000_00FF, 4'h0, 1'b0, "NS without strobes");
    reg_expect(REG_NS, 32'(NSYM + 1), 1'b0, "NS after strobeless write");
    reg_write(REG_ETA, 32'h0, 4'hF, 1'b0, "ETA zero");
    reg_expect(REG_ETA, 32'h0, 1'b0, "ETA after zero write");

    // read-only and unmapped offsets
    reg_write(REG_STATUS, 32'h0, 4'hF, 1'b1, "write STATUS");
    reg_write(REG_BUILD_CODE, 32'h0, 4'hF, 1'b1, "write BUILD_CODE");
    reg_write(REG_COUNT_BASE, 32'h5, 4'hF, 1'b1, "write FRAMES_IN");
    reg_write(REG_SHADOW_BASE + 12'h14, 32'h5, 4'hF, 1'b1, "write SHADOW_5");
    reg_expect(REG_BUILD_CODE, build_code(), 1'b0, "BUILD_CODE after refused write");
    reg_expect(REG_COUNT_BASE, 32'h0, 1'b0, "FRAMES_IN after refused write");
    reg_expect(12'h018, 32'h0, 1'b1, "unmapped 0x018");
    reg_expect(12'h058, 32'h0, 1'b1, "unmapped 0x058");
    reg_expect(12'hFFC, 32'h0, 1'b1, "unmapped 0xFFC");
    reg_write(12'h100, 32'h1, 4'hF, 1'b1, "write unmapped 0x100");
    reg_write(REG_SNAPSHOT, 32'h1, 4'hF, 1'b0, "SNAPSHOT at rest");
    reg_expect(REG_SHADOW_BASE, 32'h0, 1'b0, "shadow after idle snapshot");

    // back to reset values
    reg_write(REG_ETA, 32'(ETA_MAX), 4'hF, 1'b0, "ETA restore");
    reg_write(REG_NS, 32'd255, 4'hF, 1'b0, "NS restore");
    current_eta = ETA_MAX;
    current_ns  = 255;
  endtask

  task automatic check_counters();
    logic [31:0] data;
    logic        error;
    string       names[COUNTER_COUNT];
    names = '{"FRAMES_IN", "FRAMES_OUT", "SUCCESSES", "FALLBACKS", "CORRECTED", "LEN_ERRORS"};
    if (!u_scoreboard.exp_counters_valid) return;

    for (int index = 0; index < COUNTER_COUNT; index++) begin
      u_apb.read(REG_COUNT_BASE + 12'(4 * index), data, error);
      if (error || data != 32'(u_scoreboard.exp_counters[index]))
        tb_error($sformatf(
                 "counter %s reads %0d err %0d, expected %0d",
                 names[index],
                 data,
                 error,
                 u_scoreboard.exp_counters[index]
                 ));
    end

    reg_write(REG_SNAPSHOT, 32'h1, 4'hF, 1'b0, "SNAPSHOT");
    for (int index = 0; index < COUNTER_COUNT; index++) begin
      u_apb.read(REG_SHADOW_BASE + 12'(4 * index), data, error);
      if (error || data != 32'(u_scoreboard.exp_counters[index]))
        tb_error($sformatf(
                 "shadow %s reads %0d err %0d, expected %0d",
                 names[index],
                 data,
                 error,
                 u_scoreboard.exp_counters[index]
                 ));
    end
    reg_expect(REG_STATUS, 32'h1, 1'b0, "status at the end");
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
      reg_write(REG_SNAPSHOT, 32'h1, 4'hF, 1'b0, "SNAPSHOT under traffic");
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
  // Stimulus player
  // ---------------------------------------------------------------------------
  typedef enum int {
    FRAME_IDLE,
    FRAME_BODY,
    FRAME_DROP
  } frame_state_e;

  int          frames_started;
  int          frames_done;
  int          frame_lag[$];
  int unsigned frame_due;

  task automatic configure(input int eta, input int ns);
    reg_write(REG_ETA, 32'(eta), 4'hF, 1'b0, "ETA from stimulus");
    reg_write(REG_NS, 32'(ns), 4'hF, 1'b0, "NS from stimulus");
    current_eta = eta;
    current_ns  = ns;
  endtask

  // Plays the stimulus from the start, stopping after beat_limit beats when it
  // is nonzero.
  task automatic play(input int beat_limit);
    frame_state_e state;
    int           beats;
    int           frame_beat;
    int           stall_beat;
    int unsigned  accepted;
    int unsigned  start_cycle;
    bit           completing;

    state          = FRAME_IDLE;
    beats          = 0;
    frame_beat     = 0;
    stall_beat     = -1;
    frames_started = 0;
    frames_done    = 0;
    start_cycle    = cycle;
    frame_lag.delete();

    foreach (item_kind[i]) begin
      if (beat_limit > 0 && beats >= beat_limit) break;

      if (item_kind[i] == ITEM_CONFIG) begin
        configure(item_value[i] / 256, item_value[i] % 256);
        continue;
      end

      // first beat of a frame
      if (state == FRAME_IDLE) begin
        if (src_mode == "rated") begin
          frame_due = start_cycle + int'(frames_started) * src_period;
          if (cycle < frame_due) u_source.idle(frame_due - cycle);
        end
        stall_beat = -1;
        if (src_mode == "stall" && $urandom_range(99) < stall_pct)
          stall_beat = $urandom_range(current_ns - 2, 1);
      end
      if (state == FRAME_BODY && frame_beat + 1 == stall_beat)
        u_source.idle($urandom_range(stall_max, stall_min));

      u_source.send(item_data[i], item_user[i], item_last[i], accepted);
      beats++;

      completing = 1'b0;
      case (state)
        FRAME_IDLE: begin
          u_scoreboard.note_frame_start(item_user[i], current_eta, current_ns, accepted);
          frames_started++;
          frame_beat = 0;
          state      = FRAME_BODY;
          completing = item_last[i];
        end
        FRAME_BODY: begin
          frame_beat++;
          completing = item_last[i] || frame_beat == current_ns - 1;
        end
        default: if (item_last[i]) state = FRAME_IDLE;
      endcase

      if (completing) begin
        u_scoreboard.note_frame_done(accepted);
        if (src_mode == "rated") frame_lag.push_back(int'(accepted - frame_due) - frame_beat);
        frames_done++;
        state = item_last[i] ? FRAME_IDLE : FRAME_DROP;
      end
    end
    u_source.idle(0);
  endtask

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  int unsigned last_progress = 0;
  bit          finishing     = 1'b0;

  always @(negedge clk) begin
    if (!rst_n || (s_tvalid && s_tready) || (m_tvalid && m_tready) || (psel && penable)) begin
      last_progress = cycle;
    end else if (!finishing && cycle - last_progress > watchdog) begin
      tb_error($sformatf(
               "watchdog: no transfer for %0d cycles, %0d of %0d words out, %0d frames in",
               watchdog,
               u_scoreboard.words_out,
               u_scoreboard.word_count,
               frames_done
               ));
      finish_test();
    end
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

    @(posedge clk);
    #1;
    apply_reset(8);
    check_identity();
    if (reg_test) register_test();

    // reset in mid traffic, then the same stimulus from the start
    if (reset_after > 0) begin
      play(reset_after);
      tb_info($sformatf("reset after %0d beats in, %0d beats out", reset_after, u_sink.beats));
      apply_reset($urandom_range(6, 1));
      current_eta = ETA_MAX;
      current_ns  = 255;
      u_scoreboard.clear();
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
    finish_test();
  end

endmodule
`undef RBL_DUT
