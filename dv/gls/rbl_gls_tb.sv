// =============================================================================
// rbl_gls_tb.sv : gate-level testbench of the RS(255,239) netlist
// =============================================================================

`timescale 1ns / 1ps

module rbl_gls_tb;

  import rbl_gls_pkg::*;
  import rbl_gls_const_pkg::*;

  // The netlist keeps the default FCR, FIELD_POLY and TAG_W of rbl_lcc_255_239
  localparam int FCR        = 0;
  localparam int FIELD_POLY = 'h11D;
  localparam int TAG_W      = 8;

  localparam int ITEM_MAX = 16384;
  localparam int BEAT_MAX = 16384;
  localparam int GAP_MAX  = 4;

  // ---------------------------------------------------------------------------
  // Clock, cycle count and reset
  // ---------------------------------------------------------------------------
  logic        clk;
  logic        rst_n = 1'b0;
  int unsigned cycle;

  rbl_tb_clock u_clock (
    .o_clk   (clk),
    .o_cycle (cycle)
  );

  // ---------------------------------------------------------------------------
  // Netlist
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
  logic [APB_STRB_W-1:0] pstrb;
  logic [APB_PROT_W-1:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;

  rbl_lcc_255_239 u_dut (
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

  // ---------------------------------------------------------------------------
  // Bus-functional models
  // ---------------------------------------------------------------------------
  rbl_axis_source #(
    .DATA_W       (IN_DATA_W),
    .TAG_W        (TAG_W),
    .UNKNOWN_IDLE (1'b0)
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
    .ADDR_W       (APB_ADDR_W),
    .DATA_W       (APB_DATA_W),
    .UNKNOWN_IDLE (1'b0)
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

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------
  string stim_path;
  string exp_path;
  int    seed         = 1;
  int    reset_cycles = 16;
  int    sink_pct     = 75;
  int    src_gap_pct  = 10;
  int    drain_cycles = WORD_PERIOD;

  // ---------------------------------------------------------------------------
  // Stimulus, expected beats and progress
  // ---------------------------------------------------------------------------
  // A stimulus item is a beat, or a setting when item_setting is set
  logic                 item_setting [ITEM_MAX];
  logic [IN_DATA_W-1:0] item_data    [ITEM_MAX];
  logic [TAG_W-1:0]     item_user    [ITEM_MAX];
  logic                 item_last    [ITEM_MAX];
  int                   item_count = 0;

  logic [OUT_DATA_W-1:0] exp_data [BEAT_MAX];
  logic [TAG_W-1:0]      exp_user [BEAT_MAX];
  logic                  exp_last [BEAT_MAX];
  int                    exp_count  = 0;
  int                    word_count = 0;
  int unsigned           exp_counter [COUNTER_COUNT];
  bit                    exp_counters_seen = 1'b0;

  // ---------------------------------------------------------------------------
  // Passes, errors and the end of the run
  // ---------------------------------------------------------------------------
  // Pass 1 starts from the unknown state and pass 2 follows a second reset.
  // Both must be bit-exact, and an unknown bit counts as wrong.
  int          pass         = 0;
  int unsigned beats_seen   = 0;
  int unsigned words_in     = 0;
  int unsigned words_out    = 0;
  int unsigned words_exact  = 0;
  int unsigned word_wrong   = 0;
  int unsigned word_unknown = 0;
  int unsigned unknown_bits = 0;
  int unsigned first_words  = 0;
  int unsigned first_exact  = 0;
  bit          finished     = 1'b0;

  task automatic error(input string text);
    tb_error($sformatf("cycle %0d: %0s", cycle, text));
  endtask

  task automatic finish_test();
    if (finished) return;
    finished = 1'b1;
    if (pass == 1) begin
      first_words = words_out;
      first_exact = words_exact;
    end
    $display("gls: pass 1 from X: %0d of %0d words out, %0d bit-exact",
             first_words, word_count, first_exact);
    $display("gls: pass 2 after reset: %0d of %0d words checked bit-exact, %0d beats",
             pass == 2 ? words_exact : 0, word_count, pass == 2 ? beats_seen : 0);
    $display("gls: %0d unknown bits in outputs and register reads", unknown_bits);
    $display("gls: %0d cycles, %0d errors", cycle, tb_error_count);
    if (tb_error_count == 0 && pass == 2 && words_exact == word_count && first_words == word_count
        && first_exact == word_count && word_count > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "gate-level test failed");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus and expected files
  // ---------------------------------------------------------------------------
  task automatic load_stim(input string path, output bit ok);
    int                    file;
    int                    fields;
    int                    eta;
    int                    ns;
    int                    last;
    logic [IN_DATA_W-1:0]  data;
    logic [TAG_W-1:0]      user;
    gls_line_t             line;
    logic [7:0]            head;

    ok   = 1'b0;
    file = open_read(path);
    if (file == 0) return;
    forever begin
      read_line(file, path, line, head);
      if (head == 8'd0) break;
      if (item_count == ITEM_MAX) begin
        error("stimulus file too long");
        return;
      end
      if (head == "C") begin
        fields = $sscanf(line, "C %d %d", eta, ns);
        item_setting[item_count] = 1'b1;
        item_data[item_count]    = IN_DATA_W'(eta * 256 + ns);
        item_user[item_count]    = '0;
        item_last[item_count]    = 1'b0;
        if (fields != 2) error($sformatf("malformed stimulus line: %0s", line));
      end else if (head == "B") begin
        fields = $sscanf(line, "B %h %h %d", data, user, last);
        item_setting[item_count] = 1'b0;
        item_data[item_count]    = data;
        item_user[item_count]    = user;
        item_last[item_count]    = (last != 0);
        if (fields != 3) error($sformatf("malformed stimulus line: %0s", line));
      end else begin
        error($sformatf("unknown stimulus line: %0s", line));
      end
      item_count++;
    end
    $fclose(file);
    ok = (tb_error_count == 0);
  endtask

  task automatic load_expected(input string path, output bit ok);
    int                    file;
    int                    fields;
    int                    last;
    logic [OUT_DATA_W-1:0] data;
    logic [TAG_W-1:0]      user;
    gls_line_t             line;
    logic [7:0]            head;

    ok   = 1'b0;
    file = open_read(path);
    if (file == 0) return;
    forever begin
      read_line(file, path, line, head);
      if (head == 8'd0) break;
      if (head == "W") begin
        word_count++;
      end else if (head == "O") begin
        if (exp_count == BEAT_MAX) begin
          error("expected file too long");
          return;
        end
        fields = $sscanf(line, "O %h %h %d", data, user, last);
        exp_data[exp_count] = data;
        exp_user[exp_count] = user;
        exp_last[exp_count] = (last != 0);
        exp_count++;
        if (fields != 3) error($sformatf("malformed expected line: %0s", line));
      end else if (head == "K") begin
        fields = $sscanf(line, "K %d %d %d %d %d %d", exp_counter[0], exp_counter[1],
                         exp_counter[2], exp_counter[3], exp_counter[4], exp_counter[5]);
        exp_counters_seen = 1'b1;
        if (fields != COUNTER_COUNT) error($sformatf("malformed expected line: %0s", line));
      end else begin
        error($sformatf("unknown expected line: %0s", line));
      end
    end
    $fclose(file);
    if (!exp_counters_seen) error("expected file holds no counter line");
    if (word_count == 0) error("expected file holds no words");
    ok = (tb_error_count == 0);
  endtask

  // ---------------------------------------------------------------------------
  // Control outputs, reset and watchdog
  // ---------------------------------------------------------------------------
  // Control outputs are checked from the first cycle with i_rst_n high, and
  // the first unknown value ends the run. A word is owed once its last beat
  // has gone in.
  bit   control_armed = 1'b0;
  logic busy;
  logic stop;

  assign busy = s_tvalid === 1'b1 || words_in > words_out;

  rbl_tb_port_check #(
    .WATCHDOG           (4 * WORD_PERIOD),
    .MAX_CYCLES         (100_000),
    .READY_AT_RESET_END (1'b1)
  ) u_port_check (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_cycle    (cycle),
    .i_armed    (control_armed),
    .i_done     (finished),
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
    $display("gls: stopped in %0s, %0d of %0d words out", u_port_check.stop_reason, words_out,
             word_count);
    finish_test();
  end

  // ---------------------------------------------------------------------------
  // Output check
  // ---------------------------------------------------------------------------
  // Counts the bits of actual that differ from expected, unknown bits
  // included, and the unknown bits alone for the report.
  task automatic compare_bits(input logic [APB_DATA_W-1:0] actual,
                              input logic [APB_DATA_W-1:0] expected, output int wrong,
                              output int unknown_count);
    wrong         = 0;
    unknown_count = 0;
    for (int bit_index = 0; bit_index < APB_DATA_W; bit_index++) begin
      if (unknown(actual[bit_index])) unknown_count++;
      if (actual[bit_index] !== expected[bit_index]) wrong++;
    end
  endtask

  always @(negedge clk) begin
    int wrong;
    int unknown_count;
    if (rst_n === 1'b1 && m_tvalid === 1'b1 && m_tready === 1'b1 && !finished) begin
      if (beats_seen >= exp_count) begin
        error($sformatf("extra output beat %h/%h/%b", m_tdata, m_tuser, m_tlast));
      end else begin
        compare_bits(APB_DATA_W'({m_tdata, m_tuser}),
                     APB_DATA_W'({exp_data[beats_seen], exp_user[beats_seen]}), wrong, unknown_count);
        if (m_tlast !== exp_last[beats_seen]) wrong++;
        if (wrong > 0)
          error($sformatf("word %0d beat %0d is %h/%h/%b, expected %h/%h/%b", words_out,
                          beats_seen, m_tdata, m_tuser, m_tlast, exp_data[beats_seen],
                          exp_user[beats_seen], exp_last[beats_seen]));
        word_wrong   += wrong;
        word_unknown += unknown_count;
        unknown_bits += unknown_count;
        if (exp_last[beats_seen]) begin
          if (word_unknown > 0)
            $display("gls: pass %0d word %0d has %0d unknown data bits", pass, words_out,
                     word_unknown);
          if (word_wrong == 0) words_exact++;
          words_out++;
          word_wrong   = 0;
          word_unknown = 0;
        end
      end
      beats_seen++;
    end
  end

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task automatic reg_expect(input logic [APB_ADDR_W-1:0] addr,
                            input logic [APB_DATA_W-1:0] value, input string name);
    logic [APB_DATA_W-1:0] data;
    logic                  failed;
    int                    wrong;
    int                    unknown_count;
    u_apb.read(addr, data, failed);
    compare_bits(data, value, wrong, unknown_count);
    unknown_bits += unknown_count;
    if (unknown_count > 0)
      $display("gls: pass %0d %0s at %h has %0d unknown bits", pass, name, addr, unknown_count);
    if (failed !== 1'b0 || wrong > 0)
      error($sformatf("%0s: read %h gave %h error %b, expected %h", name, addr, data, failed,
                      value));
  endtask

  task automatic reg_write(input logic [APB_ADDR_W-1:0] addr,
                           input logic [APB_DATA_W-1:0] value, input string name);
    logic failed;
    u_apb.write(addr, value, '1, failed);
    if (failed !== 1'b0) error($sformatf("%0s: write %h = %h gave error %b", name, addr, value, failed));
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // A beat and an ETA write are offered throughout reset and must not be
  // taken. Both are withdrawn at the drive point in which i_rst_n rises, so the
  // next access has its access phase in the first cycle out of reset.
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
    rst_n         = 1'b1;
    control_armed = 1'b1;
  endtask

  task automatic check_identity(input string when);
    reg_expect(REG_STATUS, 32'h1, {"STATUS ", when});
    reg_expect(REG_ETA, 32'(ETA_MAX), {"ETA ", when});
    reg_expect(REG_NS, 32'd255, {"NS ", when});
    reg_expect(REG_BUILD_CODE, 32'(NSYM) | (32'(ETA_MAX) << 8) | (32'(FCR) << 16), "BUILD_CODE");
    reg_expect(REG_BUILD_FIELD, 32'(FIELD_POLY), "BUILD_FIELD");
  endtask

  // ---------------------------------------------------------------------------
  // One pass of the stimulus
  // ---------------------------------------------------------------------------
  // Settings are written between frames
  task automatic run_pass(input int number);
    int          setting;
    int unsigned accepted;
    pass        = number;
    beats_seen  = 0;
    words_in    = 0;
    words_out   = 0;
    words_exact = 0;

    for (int index = 0; index < item_count; index++) begin
      if (item_setting[index]) begin
        setting = int'(item_data[index]);
        reg_write(REG_ETA, 32'(setting / 256), "ETA from stimulus");
        reg_write(REG_NS, 32'(setting % 256), "NS from stimulus");
      end else begin
        u_source.send(item_data[index], item_user[index], item_last[index], accepted);
        if (item_last[index]) words_in++;
      end
    end
    if (words_in != word_count)
      error($sformatf("stimulus holds %0d frames, expected file %0d words", words_in, word_count));

    wait (beats_seen >= exp_count);
    repeat (drain_cycles) @(posedge clk);
    #1;

    for (int index = 0; index < COUNTER_COUNT; index++)
      reg_expect(REG_COUNT_BASE + APB_ADDR_W'(4 * index), 32'(exp_counter[index]), "counter");
    reg_expect(REG_STATUS, 32'h1, "STATUS at the end");
    $display("gls: pass %0d ends in cycle %0d, %0d of %0d words bit-exact", number, cycle,
             words_exact, word_count);
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    bit ok;

    if (!$value$plusargs("stim=%s", stim_path)) error("no +stim= given");
    if (!$value$plusargs("exp=%s", exp_path)) error("no +exp= given");
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($value$plusargs("sink_pct=%d", sink_pct));
    void'($value$plusargs("src_gap_pct=%d", src_gap_pct));
    if (tb_error_count > 0) finish_test();
    load_stim(stim_path, ok);
    if (ok) load_expected(exp_path, ok);
    if (!ok) finish_test();
    $display("gls: %0d words, %0d stimulus items, %0d expected beats, reset %0d cycles, sink %0d%%",
             word_count, item_count, exp_count, reset_cycles, sink_pct);

    u_source.set_seed(seed);
    u_source.set_gaps(src_gap_pct, GAP_MAX);
    u_sink.set_seed(seed + 1);
    u_sink.set_random(sink_pct);
    u_apb.prot_value = 0;

    // reset from the unknown initial state
    @(posedge clk);
    #1;
    apply_reset(reset_cycles);
    check_identity("after reset from X");
    run_pass(1);
    first_words = words_out;
    first_exact = words_exact;

    apply_reset(reset_cycles);
    check_identity("after the second reset");
    run_pass(2);
    finish_test();
  end

endmodule
