// =============================================================================
// rbl_sova_tb_top.sv : top-level testbench of the soft-output Viterbi decoder
// =============================================================================

module rbl_sova_tb_top
  import rbl_sova_pkg::*;
  import rbl_tb_pkg::tb_error;
  import rbl_tb_pkg::tb_info;
();

  localparam int LANES           = 8;
  localparam int IN_DATA_W       = 2 * LLR_W;
  localparam int OUT_DATA_W      = LANES * LLR_W;
  localparam int OUT_USER_W      = 4;
  localparam int WATCHDOG_CYCLES = 4_000;
  localparam int QUIET_CYCLES    = 32;
  localparam int IDLE_POLLS      = 64;

  // Cycles allowed over one per step, per stream. A stream's span runs from
  // its first beat to its tlast beat, and at one step per cycle N steps fill
  // at most N cycles of it, because every step is formed after the beat that
  // completes it. One cycle is allowed at each end for a step taken from part
  // of a beat, as at a punctured rate or a one-symbol tlast beat.
  localparam int TPUT_END_CYCLES = 2;

  // A slip discards a received symbol, and at rate 1/2 a beat carries only
  // the two symbols of one step, so every applied slip may cost a cycle.
  localparam int TPUT_SLIP_CYCLES = 1;

  localparam logic [APB_DATA_W-1:0] BUILD_ID_VALUE =
      APB_DATA_W'(SURVIVOR_L) | (APB_DATA_W'(UPDATE_U) << 8) | (APB_DATA_W'(CONSTRAINT_K) << 16)
      | (APB_DATA_W'(DIFF_W) << 20) | (APB_DATA_W'(BUILD_VERSION) << 24);

  // A write held through every reset, which must not be taken
  localparam logic [APB_DATA_W-1:0] HELD_GAIN = APB_DATA_W'((1 << OUT_GAIN_W) - 1);

  // ===========================================================================
  // Clock, cycle count and reset
  // ===========================================================================
  logic        clk;
  logic        rst_n;
  int unsigned cycle;

  rbl_tb_clock u_clock (
    .o_clk   (clk),
    .o_cycle (cycle)
  );

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic                  s_tvalid;
  logic                  s_tready;
  logic [IN_DATA_W-1:0]  s_tdata;
  logic                  s_tuser;
  logic                  s_tlast;
  logic                  m_tvalid;
  logic                  m_tready;
  logic [OUT_DATA_W-1:0] m_tdata;
  logic [OUT_USER_W-1:0] m_tuser;
  logic                  m_tlast;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_STRB_W-1:0] pstrb;
  logic [APB_PROT_W-1:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;

  rbl_sova_top u_dut (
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

  // ===========================================================================
  // Bus-functional models and checkers
  // ===========================================================================
  rbl_axis_source #(
    .DATA_W (IN_DATA_W),
    .TAG_W  (1)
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
    .TAG_W  (OUT_USER_W)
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

  rbl_sova_scoreboard #(
    .LANES      (LANES),
    .OUT_DATA_W (OUT_DATA_W),
    .OUT_USER_W (OUT_USER_W)
  ) u_scoreboard (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_cycle    (cycle),
    .i_s_tvalid (s_tvalid),
    .i_s_tready (s_tready),
    .i_s_tlast  (s_tlast),
    .i_m_tvalid (m_tvalid),
    .i_m_tready (m_tready),
    .i_m_tdata  (m_tdata),
    .i_m_tuser  (m_tuser),
    .i_m_tlast  (m_tlast)
  );

  rbl_sova_input_check u_input_check (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_cycle    (cycle),
    .i_s_tvalid (s_tvalid),
    .i_s_tready (s_tready),
    .i_s_tlast  (s_tlast),
    .i_open     (u_scoreboard.in_open),
    .i_rate     (u_scoreboard.in_rate),
    .i_owed     (u_scoreboard.owed)
  );

  // ===========================================================================
  // Knobs
  // ===========================================================================
  string stim_path;
  string exp_path;
  string src_mode         = "always";
  int    seed             = 1;
  int    src_gap_pct      = 20;
  int    src_gap_max      = 8;
  int    sink_pct         = 100;
  int    sink_stall       = 0;
  int    sink_stall_every = 1500;
  bit    tput_check       = 1'b0;
  bit    reg_test         = 1'b0;

  task automatic read_knobs();
    if (!$value$plusargs("stim=%s", stim_path)) tb_error("no +stim= given");
    if (!$value$plusargs("exp=%s", exp_path)) tb_error("no +exp= given");
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("src_mode=%s", src_mode));
    void'($value$plusargs("src_gap_pct=%d", src_gap_pct));
    void'($value$plusargs("src_gap_max=%d", src_gap_max));
    void'($value$plusargs("sink_pct=%d", sink_pct));
    void'($value$plusargs("sink_stall=%d", sink_stall));
    void'($value$plusargs("sink_stall_every=%d", sink_stall_every));
    tput_check = $test$plusargs("tput_check");
    reg_test   = $test$plusargs("reg_test");

    if (!(src_mode inside {"always", "gaps"}))
      tb_error($sformatf("unknown +src_mode=%s", src_mode));
    if (sink_pct < 1 || sink_pct > 100 || sink_stall < 0 || sink_stall_every < 2)
      tb_error("sink percentage, stall length or stall spacing out of range");
    if (src_gap_pct < 0 || src_gap_pct > 100 || src_gap_max < 1)
      tb_error("source gap percentage or length out of range");
    if (tput_check && src_mode != "always") tb_error("+tput_check needs +src_mode=always");
  endtask

  // ===========================================================================
  // Stimulus file
  // ===========================================================================
  typedef enum int {
    ITEM_BEAT,
    ITEM_CONFIG,
    ITEM_WRITE,
    ITEM_READ,
    ITEM_SLIP,
    ITEM_RESET
  } item_kind_e;

  localparam int ARG_COUNT = 6;

  item_kind_e           item_kind[$];
  logic [IN_DATA_W-1:0] item_data[$];
  logic                 item_user[$];
  logic                 item_last[$];
  int                   item_arg[$];

  function automatic void push_item(item_kind_e kind, logic [IN_DATA_W-1:0] data, logic user,
                                    logic last, int args[ARG_COUNT]);
    item_kind.push_back(kind);
    item_data.push_back(data);
    item_user.push_back(user);
    item_last.push_back(last);
    foreach (args[i]) item_arg.push_back(args[i]);
  endfunction

  function automatic int arg(int item, int index);
    return item_arg[item*ARG_COUNT+index];
  endfunction

  function automatic bit load_stim(string path);
    rbl_tb_check_pkg::text_q_t lines;
    int                        args[ARG_COUNT];
    int                        fields;
    logic [IN_DATA_W-1:0]      data;
    logic [3:0]                user;
    logic [APB_ADDR_W-1:0]     addr;
    logic [APB_DATA_W-1:0]     value;

    if (!rbl_tb_check_pkg::tb_read_lines(path, "stimulus", lines)) return 1'b0;
    foreach (lines[i]) begin
      foreach (args[k]) args[k] = 0;
      case (lines[i].getc(0))
        "B": begin
          fields = $sscanf(lines[i], "B %h %h %d", data, user, args[0]);
          if (fields == 3 && user <= 1) push_item(ITEM_BEAT, data, user[0], args[0] != 0, args);
          else fields = 0;
        end
        "C": begin
          fields = $sscanf(lines[i], "C %d %d %d %d %d %d", args[0], args[1], args[2], args[3],
                           args[4], args[5]);
          if (fields == ARG_COUNT) push_item(ITEM_CONFIG, '0, 1'b0, 1'b0, args);
          else fields = 0;
        end
        "W", "Q": begin
          fields = $sscanf(lines[i].substr(2, lines[i].len() - 1), "%h %h %d", addr, value,
                           args[2]);
          args[0] = int'(addr);
          args[1] = int'(value);
          if (fields == 3)
            push_item(lines[i].getc(0) == "W" ? ITEM_WRITE : ITEM_READ, '0, 1'b0, 1'b0, args);
          else fields = 0;
        end
        "S": begin
          fields = 1;
          push_item(ITEM_SLIP, '0, 1'b0, 1'b0, args);
        end
        "R": begin
          fields = $sscanf(lines[i], "R %d %d", args[0], args[1]);
          if (fields == 2 && args[0] >= 0 && args[1] >= 1)
            push_item(ITEM_RESET, '0, 1'b0, 1'b0, args);
          else fields = 0;
        end
        default: fields = 0;
      endcase
      if (fields == 0) begin
        tb_error($sformatf("malformed line in stimulus file: %s", lines[i]));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================
  localparam int SETTING_COUNT = 6;

  localparam logic [APB_ADDR_W-1:0] SETTING_ADDR[SETTING_COUNT] = '{
      REG_RATE,
      REG_G2_INVERT,
      REG_OUT_GAIN,
      REG_SYNC_CTRL,
      REG_LOCK_WINDOW,
      REG_LOCK_THRESHOLD
  };
  localparam int SETTING_MASK[SETTING_COUNT] = '{
      (1 << RATE_W) - 1, 1, (1 << OUT_GAIN_W) - 1, 1, (1 << WINDOW_W) - 1, (1 << WINDOW_W) - 1
  };
  localparam int SETTING_RESET[SETTING_COUNT] = '{
      0, 1, OUT_GAIN_RESET, 1, LOCK_WINDOW_RESET, LOCK_THRESH_RESET
  };
  localparam string SETTING_NAME[SETTING_COUNT] = '{
      "RATE", "G2_INVERT", "OUT_GAIN", "SYNC_CTRL", "LOCK_WINDOW", "LOCK_THRESHOLD"
  };

  // Register contents as the testbench wrote them
  int setting[SETTING_COUNT];

  function automatic void reset_settings();
    foreach (setting[i]) setting[i] = SETTING_RESET[i];
  endfunction

  // A write that completes without PSLVERR changes the field it addresses
  function automatic void note_write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] value);
    foreach (SETTING_ADDR[i]) begin
      if (addr == SETTING_ADDR[i]) setting[i] = int'(value) & SETTING_MASK[i];
    end
  endfunction

  task automatic check_identity(input string when);
    foreach (SETTING_ADDR[i])
      u_host.reg_expect(SETTING_ADDR[i], APB_DATA_W'(SETTING_RESET[i]), 1'b0,
                        {SETTING_NAME[i], " ", when});
    u_host.reg_expect(REG_BUILD_ID, BUILD_ID_VALUE, 1'b0, {"BUILD_ID ", when});
    u_host.reg_expect(REG_STATUS, APB_DATA_W'(1), 1'b0, {"STATUS ", when});
    u_host.reg_expect(REG_SNAPSHOT, '0, 1'b0, {"SNAPSHOT ", when});
    u_host.reg_expect(REG_SLIP, '0, 1'b0, {"SLIP ", when});
    for (int index = 0; index < COUNTER_COUNT; index++) begin
      u_host.reg_expect(REG_COUNT_BASE + APB_ADDR_W'(4 * index), '0, 1'b0, {"counter ", when});
      u_host.reg_expect(REG_SHADOW_BASE + APB_ADDR_W'(4 * index), '0, 1'b0, {"shadow ", when});
    end
  endtask

  // Refused reads are checked for PSLVERR only, because their read data is
  // not specified
  task automatic expect_refused_read(input logic [APB_ADDR_W-1:0] addr);
    logic [APB_DATA_W-1:0] data;
    logic                  error;
    u_apb.read(addr, data, error);
    if (error !== 1'b1)
      tb_error($sformatf("read of unlisted address %03x gave err %0d", addr, error));
  endtask

  // Field ranges, refused writes, ignored strobes and PPROT, read-only and
  // unlisted addresses. SLIP is left alone, because a request would slip the
  // first stream.
  task automatic register_test();
    logic [APB_ADDR_W-1:0] read_only[2*COUNTER_COUNT+2];
    logic [APB_ADDR_W-1:0] unlisted[8];
    tb_info("register test");

    // every value of the narrow fields, the ends of the wide ones
    for (int rate = 0; rate < 8; rate++)
      u_host.reg_write(REG_RATE, APB_DATA_W'(rate), '1, 1'(rate >= RATE_COUNT), "RATE");
    u_host.reg_expect(REG_RATE, APB_DATA_W'(RATE_COUNT - 1), 1'b0, "RATE after refused writes");
    for (int gain = 0; gain < (1 << OUT_GAIN_W); gain += 21) begin
      u_host.reg_write(REG_OUT_GAIN, APB_DATA_W'(gain), '1, 1'b0, "OUT_GAIN");
      u_host.reg_expect(REG_OUT_GAIN, APB_DATA_W'(gain), 1'b0, "OUT_GAIN read back");
    end
    u_host.reg_write(REG_LOCK_WINDOW, APB_DATA_W'(LOCK_WINDOW_MIN), '1, 1'b0, "LOCK_WINDOW 32");
    u_host.reg_write(REG_LOCK_WINDOW, APB_DATA_W'(LOCK_WINDOW_MIN - 1), '1, 1'b1, "LOCK_WINDOW 31");
    u_host.reg_expect(REG_LOCK_WINDOW, APB_DATA_W'(LOCK_WINDOW_MIN), 1'b0, "LOCK_WINDOW kept");
    u_host.reg_write(REG_LOCK_WINDOW, 32'hFFF, '1, 1'b0, "LOCK_WINDOW 4095");
    u_host.reg_expect(REG_LOCK_WINDOW, 32'hFFF, 1'b0, "LOCK_WINDOW read back");
    u_host.reg_write(REG_LOCK_THRESHOLD, 32'h0, '1, 1'b0, "LOCK_THRESHOLD 0");
    u_host.reg_expect(REG_LOCK_THRESHOLD, 32'h0, 1'b0, "LOCK_THRESHOLD read back");
    u_host.reg_write(REG_LOCK_THRESHOLD, 32'hFFF, '1, 1'b0, "LOCK_THRESHOLD 4095");
    u_host.reg_expect(REG_LOCK_THRESHOLD, 32'hFFF, 1'b0, "LOCK_THRESHOLD read back");
    u_host.reg_write(REG_G2_INVERT, 32'h0, '1, 1'b0, "G2_INVERT 0");
    u_host.reg_expect(REG_G2_INVERT, 32'h0, 1'b0, "G2_INVERT read back");
    u_host.reg_write(REG_SYNC_CTRL, 32'h0, '1, 1'b0, "SYNC_CTRL 0");
    u_host.reg_expect(REG_SYNC_CTRL, 32'h0, 1'b0, "SYNC_CTRL read back");

    // strobes and PPROT are ignored
    for (int prot = 0; prot < 8; prot++) begin
      u_apb.prot_value = prot;
      u_host.reg_write(REG_OUT_GAIN, APB_DATA_W'(prot + 8), 4'b0000, 1'b0,
                       "OUT_GAIN without strobes");
      u_host.reg_expect(REG_OUT_GAIN, APB_DATA_W'(prot + 8), 1'b0, "OUT_GAIN read with PPROT");
    end
    u_apb.prot_value = -1;

    // read-only and unlisted addresses change nothing
    read_only[0] = REG_STATUS;
    read_only[1] = REG_BUILD_ID;
    for (int index = 0; index < COUNTER_COUNT; index++) begin
      read_only[2+index] = REG_COUNT_BASE + APB_ADDR_W'(4 * index);
      read_only[2+COUNTER_COUNT+index] = REG_SHADOW_BASE + APB_ADDR_W'(4 * index);
    end
    foreach (read_only[i]) u_host.reg_write(read_only[i], '1, '1, 1'b1, "read-only register");
    unlisted = '{12'h028, 12'h03C, 12'h058, 12'h07C, 12'h098, 12'h0FC, 12'h400, 12'hFFC};
    foreach (unlisted[i]) begin
      expect_refused_read(unlisted[i]);
      u_host.reg_write(unlisted[i], 32'h1, '1, 1'b1, "unlisted write");
    end
    u_host.reg_write(REG_SNAPSHOT, 32'h1, '1, 1'b0, "SNAPSHOT at rest");

    // back to the reset values, which the stimulus assumes
    foreach (SETTING_ADDR[i])
      u_host.reg_write(SETTING_ADDR[i], APB_DATA_W'(SETTING_RESET[i]), '1, 1'b0,
                       {SETTING_NAME[i], " to its reset value"});
    check_identity("after the register test");
  endtask

  // Writes the settings that differ from the registers
  task automatic configure(input int item);
    for (int i = 0; i < SETTING_COUNT; i++) begin
      if (arg(item, i) == setting[i]) continue;
      u_host.reg_write(SETTING_ADDR[i], APB_DATA_W'(arg(item, i)), '1, 1'b0,
                       {SETTING_NAME[i], " from stimulus"});
      setting[i] = arg(item, i);
    end
  endtask

  // One W or Q line
  task automatic access(input int item);
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] value;
    logic                  error;
    addr  = APB_ADDR_W'(arg(item, 0));
    value = APB_DATA_W'(arg(item, 1));
    error = arg(item, 2) != 0;
    if (item_kind[item] == ITEM_WRITE) begin
      u_host.reg_write(addr, value, '1, error, "W line");
      if (!error) note_write(addr, value);
    end else begin
      u_host.reg_expect(addr, value, error, "Q line");
    end
  endtask

  // ===========================================================================
  // Run state
  // ===========================================================================
  bit played          = 1'b0;
  bit traffic_done    = 1'b0;
  bit quiet           = 1'b0;
  int resets_done     = 0;
  int first_beats     = 0;
  int first_accesses  = 0;
  int slips_written   = 0;
  int stalls_at_tlast = 0;

  // ===========================================================================
  // Sink profile
  // ===========================================================================
  task automatic restore_sink();
    if (sink_pct < 100) u_sink.set_random(sink_pct);
    else u_sink.set_always();
  endtask

  // Stalls in mid-stream at random spacing, longer than the FIFO when asked
  task automatic stall_sink();
    while (!traffic_done) begin
      repeat ($urandom_range(3 * sink_stall_every / 2, sink_stall_every / 2)) @(posedge clk);
      #1;
      if (!traffic_done && !quiet) u_sink.stall(sink_stall);
    end
  endtask

  // ===========================================================================
  // Stimulus player
  // ===========================================================================
  // The first beat after a reset goes without a source gap
  // Set after reset and by a beat with tlast, cleared by any other beat
  bit stream_closed = 1'b1;
  bit stall_active = 1'b0;

  task automatic send_beat(input int item, input bit gapless, output int unsigned accepted);
    bit taken;
    if (gapless)
      u_source.send_within(item_data[item], item_user[item], item_last[item], WATCHDOG_CYCLES,
                           taken, accepted);
    else u_source.send(item_data[item], item_user[item], item_last[item], accepted);
    stream_closed = item_last[item];
    if (item_last[item] && sink_stall > 0 && !quiet) begin
      stalls_at_tlast++;
      u_sink.hold(1'b0);
      stall_active = 1'b1;
      fork
        begin
          u_sink.stall(sink_stall);
          stall_active = 1'b0;
        end
      join_none
    end
  endtask

  // The design forms every step it can from the symbols it holds while the
  // source is idle and the sink ready, and the slip then applies to the next
  // step that needs a further symbol. Between streams the write waits for
  // STATUS.idle, because a slip written before the last flush step of the
  // stream is dropped, and the model applies it to the next stream.
  task automatic request_slip();
    logic [APB_DATA_W-1:0] status;
    logic                  error;
    quiet = 1'b1;
    // A stall started at the last tlast would hold the sink during the polls
    wait (!stall_active);
    u_sink.hold(1'b0);
    u_sink.set_always();
    u_source.idle(QUIET_CYCLES);
    if (stream_closed) begin
      for (int poll = 0; poll < 4 * IDLE_POLLS; poll++) begin
        u_apb.read(REG_STATUS, status, error);
        if (!error && status[STATUS_IDLE_BIT]) break;
      end
      if (error || !status[STATUS_IDLE_BIT])
        tb_error($sformatf("STATUS %08x: not idle before a slip between streams", status));
    end
    u_host.reg_write(REG_SLIP, 32'h1, '1, 1'b0, "SLIP from stimulus");
    slips_written++;
    restore_sink();
    quiet = 1'b0;
  endtask

  // Resets after delay cycles. In the first cycle out of reset the next beat
  // is offered and the access that follows the R line is started, so that
  // the beat is taken in that cycle and the access completes in the next.
  task automatic reset_line(input int item, output int next_item);
    int unsigned first;
    int unsigned accepted;
    int          access_item;

    u_source.idle(arg(item, 0));
    tb_info($sformatf("reset in cycle %0d for %0d cycles, %0d beats out", cycle, arg(item, 1),
                      u_scoreboard.beats_out));
    u_host.apply_reset(arg(item, 1), REG_OUT_GAIN, HELD_GAIN);
    stream_closed = 1'b1;
    first = cycle;
    resets_done++;
    reset_settings();

    next_item   = item + 1;
    access_item = -1;
    if (next_item < item_kind.size() && item_kind[next_item] inside {ITEM_WRITE, ITEM_READ}) begin
      access_item = next_item;
      next_item++;
    end
    fork
      begin
        if (access_item >= 0) begin
          access(access_item);
          if (u_apb.last_cycle != first + 1)
            tb_error($sformatf("access after reset completed in cycle %0d, expected %0d",
                               u_apb.last_cycle, first + 1));
          else first_accesses++;
        end
      end
      begin
        if (next_item < item_kind.size() && item_kind[next_item] == ITEM_BEAT) begin
          send_beat(next_item, 1'b1, accepted);
          if (accepted != first)
            tb_error($sformatf("first beat after reset taken in cycle %0d, expected %0d",
                               accepted, first));
          else first_beats++;
          next_item++;
        end
      end
    join
  endtask

  task automatic play();
    int          item;
    int unsigned accepted;
    item = 0;
    while (item < item_kind.size()) begin
      case (item_kind[item])
        ITEM_BEAT: begin
          send_beat(item, 1'b0, accepted);
          item++;
        end
        ITEM_CONFIG: begin
          configure(item);
          item++;
        end
        ITEM_WRITE, ITEM_READ: begin
          access(item);
          item++;
        end
        ITEM_SLIP: begin
          request_slip();
          item++;
        end
        default: reset_line(item, item);
      endcase
    end
    u_source.idle(0);
  endtask

  // ===========================================================================
  // Watchdog
  // ===========================================================================
  // LLRs are owed from the beat holding their step's last symbol until they
  // leave, and a beat on offer is owed a tready. A reset drops the LLRs owed.
  // Once the stimulus has been played, every expected beat is owed.
  bit   finishing = 1'b0;
  logic busy;
  logic stop;

  assign busy = s_tvalid || u_scoreboard.owed > 0 || (played && !traffic_done);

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
    tb_info($sformatf("stopped in %0s, %0d beats out, %0d LLRs owed", u_port_check.stop_reason,
                      u_scoreboard.beats_out, u_scoreboard.owed));
    finish_test();
  end

  // ===========================================================================
  // End of the run
  // ===========================================================================
  // STATUS.idle follows the last beat out within a few cycles
  task automatic wait_idle(output logic [APB_DATA_W-1:0] status);
    logic error;
    for (int poll = 0; poll < IDLE_POLLS; poll++) begin
      u_apb.read(REG_STATUS, status, error);
      if (!error && status[STATUS_IDLE_BIT]) return;
    end
    tb_error($sformatf("STATUS %08x: not idle after %0d polls with every beat out", status,
                       IDLE_POLLS));
  endtask

  task automatic check_counters();
    logic [APB_DATA_W-1:0] data;
    logic                  error;
    string                 names[COUNTER_COUNT];
    names = '{"BEATS_IN", "BITS_OUT", "STREAMS", "DISAGREEMENTS", "SLIPS", "LOCK_LOSSES"};

    for (int index = 0; index < COUNTER_COUNT; index++) begin
      u_apb.read(REG_COUNT_BASE + APB_ADDR_W'(4 * index), data, error);
      if (error || data != APB_DATA_W'(u_scoreboard.exp_counters[index]))
        tb_error($sformatf("counter %s reads %0d err %0d, model %0d", names[index], data, error,
                           u_scoreboard.exp_counters[index]));
    end
    u_host.reg_write(REG_SNAPSHOT, 32'h1, '1, 1'b0, "SNAPSHOT at the end");
    for (int index = 0; index < COUNTER_COUNT; index++) begin
      u_apb.read(REG_SHADOW_BASE + APB_ADDR_W'(4 * index), data, error);
      if (error || data != APB_DATA_W'(u_scoreboard.exp_counters[index]))
        tb_error($sformatf("shadow %s reads %0d err %0d, model %0d", names[index], data, error,
                           u_scoreboard.exp_counters[index]));
    end
  endtask

  // ===========================================================================
  // Results
  // ===========================================================================
  task automatic report_measurements(input bit latency_checked);
    tb_info($sformatf("beats out %0d, LLRs owed max %0d, sink ready %0d of %0d cycles",
                      u_scoreboard.beats_out, u_scoreboard.owed_max, u_sink.ready_cycles,
                      u_sink.active_cycles));
    if (u_scoreboard.latency_max_gapless < 0)
      tb_info($sformatf("latency max %0d cycles, no stream gapless (bound %0d, not checked)",
                        u_scoreboard.latency_max, LATENCY_BOUND));
    else
      tb_info($sformatf("latency max %0d cycles on gapless streams, %0d on all (bound %0d, %0s)",
                        u_scoreboard.latency_max_gapless, u_scoreboard.latency_max, LATENCY_BOUND,
                        latency_checked ? "checked" : "not checked"));
    tb_info($sformatf("drain max %0d cycles after tlast (bound %0d, %0s)", u_scoreboard.drain_max,
                      DRAIN_BOUND, latency_checked ? "checked" : "not checked"));

    // Throughput of every rate in the case
    u_scoreboard.report_rates(TPUT_END_CYCLES, TPUT_SLIP_CYCLES, tput_check);

    if (resets_done > 0)
      tb_info($sformatf("%0d resets, %0d first beats and %0d accesses in the first cycles out",
                        resets_done, first_beats, first_accesses));
    if (slips_written > 0) tb_info($sformatf("%0d slips requested", slips_written));
    if (sink_stall > 0)
      tb_info($sformatf("sink stalls of %0d cycles, %0d of them at tlast", sink_stall,
                        stalls_at_tlast));
  endtask

  function automatic void finish_test();
    finishing = 1'b1;
    if (u_scoreboard.mismatches > 0)
      $display("ERROR %0d output beats differ from the expected file", u_scoreboard.mismatches);
    if (rbl_tb_pkg::tb_error_count == 0 && u_scoreboard.mismatches == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED errors %0d mismatches %0d", rbl_tb_pkg::tb_error_count,
               u_scoreboard.mismatches);
      $fatal(1, "test failed");
    end
  endfunction

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial begin
    logic [APB_DATA_W-1:0] status;
    bit                    latency_checked;

    read_knobs();
    void'($urandom(seed));
    if (rbl_tb_pkg::tb_error_count > 0 || !load_stim(stim_path) || !u_scoreboard.load(exp_path))
      finish_test();
    if (u_scoreboard.stream_count == 0) begin
      tb_error("expected file holds no streams");
      finish_test();
    end
    tb_info($sformatf("%0d streams, %0d beats expected, %0d resets, source %s, sink %0d%% ready%0s",
                      u_scoreboard.stream_count, u_scoreboard.exp_data.size(),
                      u_scoreboard.segment_count - 1, src_mode, sink_pct,
                      sink_stall > 0 ? $sformatf(", stalls of %0d", sink_stall) : ""));

    u_source.set_seed(seed);
    u_sink.set_seed(seed + 1);
    if (src_mode == "gaps") u_source.set_gaps(src_gap_pct, src_gap_max);
    if ($test$plusargs("src_garbage")) u_source.set_garbage();
    // The source moves the payload at the drive point of a refused beat,
    // which is also where reset ends, so wobble is kept to cases without R lines.
    if ($test$plusargs("src_wobble")) begin
      if (u_scoreboard.segment_count > 1) tb_error("+src_wobble needs a case without resets");
      u_source.set_wobble();
    end
    restore_sink();
    reset_settings();
    latency_checked = src_mode == "always" && sink_pct == 100 && sink_stall == 0;

    @(posedge clk);
    #1;
    u_host.apply_reset(8, REG_OUT_GAIN, HELD_GAIN);
    check_identity("after reset");
    if (reg_test) register_test();

    u_scoreboard.arm(latency_checked);
    if (sink_stall > 0) begin
      fork
        stall_sink();
      join_none
    end
    play();
    played = 1'b1;

    while (!u_scoreboard.done()) begin
      @(posedge clk);
      #1;
    end
    traffic_done = 1'b1;
    u_sink.hold(1'b0);
    restore_sink();
    wait_idle(status);
    check_counters();
    if (status !== u_scoreboard.exp_status)
      tb_error($sformatf("STATUS %08x at the end, model %08x", status, u_scoreboard.exp_status));

    u_scoreboard.check_streams();
    report_measurements(latency_checked);
    u_input_check.report();
    finish_test();
  end

  // ===========================================================================
  // Output port assertions
  // ===========================================================================
  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_tvalid |-> m_tuser >= OUT_USER_W'(1) && m_tuser <= OUT_USER_W'(LANES));

  a_short_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_tvalid && m_tuser != OUT_USER_W'(LANES) |-> m_tlast);

  a_nothing_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_tready && !m_tvalid && !pready);

  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_tvalid && !m_tready |=> m_tvalid && $stable(m_tdata) && $stable(m_tuser) && $stable(m_tlast));

endmodule
