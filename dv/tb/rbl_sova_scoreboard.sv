// =============================================================================
// rbl_sova_scoreboard.sv : SOVA output comparison, invariants and measurements
// =============================================================================

module rbl_sova_scoreboard
  import rbl_sova_pkg::*;
  import rbl_tb_pkg::tb_error;
  import rbl_tb_pkg::tb_info;
  import rbl_tb_check_pkg::*;
#(
  parameter int LANES      = 8,
  parameter int OUT_DATA_W = LANES * LLR_W,
  parameter int OUT_USER_W = 4
) (
  input logic                  i_clk,
  input logic                  i_rst_n,
  input int unsigned           i_cycle,
  input logic                  i_s_tvalid,
  input logic                  i_s_tready,
  input logic                  i_s_tlast,
  input logic                  i_m_tvalid,
  input logic                  i_m_tready,
  input logic [OUT_DATA_W-1:0] i_m_tdata,
  input logic [OUT_USER_W-1:0] i_m_tuser,
  input logic                  i_m_tlast
);

  typedef rbl_tb_beats#(OUT_DATA_W, OUT_USER_W) beats_t;

  // LLRs owed at the ports: steps in the symbol buffer, steps whose LLR is
  // not yet pushed out of the reliability unit, the credited FIFO, and the
  // beat being packed with the beat on the port.
  localparam int OWED_BOUND = SYMBOL_SLOTS + CREDIT_LAG + FIFO_DEPTH + 2 * LANES;
  localparam int TPUT_MIN_STEPS = 256;

  localparam string RATE_TEXT[RATE_COUNT] = '{"1/2", "2/3", "3/4", "5/6", "7/8"};

  // ===========================================================================
  // Expected file
  // ===========================================================================
  int stream_count = 0;
  int stream_llrs[$];
  int stream_rate[$];
  int stream_g2_invert[$];
  int stream_out_gain[$];
  int stream_slips[$];
  bit stream_cut[$];
  int stream_segment[$];
  int stream_map_first[$];
  int stream_map_count[$];

  // Global input beat index holding the last symbol of every mapped step
  int step_beat[$];
  int steps_at_beat[int];

  logic [OUT_DATA_W-1:0] exp_data[$];
  logic [OUT_USER_W-1:0] exp_user[$];
  logic exp_last[$];
  int exp_stream[$];
  int exp_step[$];

  // First expected beat of every segment, a segment ending at each reset
  int seg_first[$];
  int segment_count = 1;

  int unsigned exp_counters[COUNTER_COUNT];
  logic [31:0] exp_status;

  // Deltas of an M line, one hex digit per further step
  function automatic bit load_map(int stream, int first, string deltas);
    int beat;
    int digit;
    beat = first;
    stream_map_first.push_back(step_beat.size());
    step_beat.push_back(beat);
    if (deltas != "-") begin
      for (int index = 0; index < deltas.len(); index++) begin
        digit = rbl_tb_pkg::tb_hex_digit(deltas.getc(index));
        if (digit < 0) return 1'b0;
        beat += digit;
        step_beat.push_back(beat);
      end
    end
    stream_map_count.push_back(step_beat.size() - stream_map_first[stream]);
    return 1'b1;
  endfunction

  function automatic bit load(string path);
    text_q_t lines;
    int unsigned counters[$];
    int values[7];
    int first;
    string deltas;
    logic [OUT_DATA_W-1:0] data;
    logic [OUT_USER_W-1:0] user;
    int last;
    int stream;
    int step;
    int valid_sum;
    bit have_counters;
    bit have_status;

    if (!tb_read_lines(path, "expected", lines)) return 1'b0;
    seg_first.push_back(0);
    stream        = -1;
    step          = 0;
    have_counters = 1'b0;
    have_status   = 1'b0;

    foreach (lines[i]) begin
      case (lines[i].getc(0))
        "T": begin
          if ($sscanf(lines[i], "T %d %d %d %d %d %d %d", values[0], values[1], values[2],
                      values[3], values[4], values[5], values[6]) != 7 || values[0] != stream_count
              || values[2] < 0 || values[2] >= RATE_COUNT) begin
            tb_error($sformatf("malformed T line: %s", lines[i]));
            return 1'b0;
          end
          stream = values[0];
          step   = 0;
          stream_llrs.push_back(values[1]);
          stream_rate.push_back(values[2]);
          stream_g2_invert.push_back(values[3]);
          stream_out_gain.push_back(values[4]);
          stream_slips.push_back(values[5]);
          stream_cut.push_back(values[6] != 0);
          stream_segment.push_back(segment_count - 1);
          stream_count++;
        end
        "M": begin
          if ($sscanf(lines[i], "M %d %d %s", values[0], first, deltas) != 3 || values[0] != stream
              || stream_map_first.size() != stream || !load_map(stream, first, deltas)) begin
            tb_error($sformatf("malformed M line: %s", lines[i].substr(0, 40)));
            return 1'b0;
          end
        end
        "O": begin
          if ($sscanf(lines[i], "O %h %h %d", data, user, last) != 3 || stream < 0) begin
            tb_error($sformatf("malformed O line: %s", lines[i]));
            return 1'b0;
          end
          exp_data.push_back(data);
          exp_user.push_back(user);
          exp_last.push_back(last != 0);
          exp_stream.push_back(stream);
          exp_step.push_back(step);
          step += int'(user);
        end
        "R": begin
          seg_first.push_back(exp_data.size());
          segment_count++;
        end
        "K": begin
          if (!tb_parse_counters(lines[i], COUNTER_COUNT, counters)) return 1'b0;
          foreach (exp_counters[c]) exp_counters[c] = counters[c];
          have_counters = 1'b1;
        end
        "Z": begin
          if ($sscanf(lines[i], "Z %h", exp_status) != 1) begin
            tb_error($sformatf("malformed Z line: %s", lines[i]));
            return 1'b0;
          end
          have_status = 1'b1;
        end
        default: begin
          tb_error($sformatf("unknown line in expected file: %s", lines[i]));
          return 1'b0;
        end
      endcase
    end
    seg_first.push_back(exp_data.size());
    if (!have_counters || !have_status) begin
      tb_error("expected file has no K or no Z line");
      return 1'b0;
    end

    // Every stream that the last segment delivers whole gives one LLR per step
    for (int s = 0; s < stream_count; s++) begin
      if (stream_map_first.size() <= s) begin
        tb_error($sformatf("stream %0d has no M line", s));
        return 1'b0;
      end
      valid_sum = 0;
      foreach (exp_stream[b]) if (exp_stream[b] == s) valid_sum += int'(exp_user[b]);
      if (stream_segment[s] == segment_count - 1 && !stream_cut[s]
          && (valid_sum != stream_llrs[s] || stream_map_count[s] != stream_llrs[s])) begin
        tb_error($sformatf("stream %0d: %0d LLRs in O lines and %0d steps mapped, T line %0d", s,
                           valid_sum, stream_map_count[s], stream_llrs[s]));
        return 1'b0;
      end
    end

    foreach (step_beat[i]) begin
      if (steps_at_beat.exists(step_beat[i])) steps_at_beat[step_beat[i]]++;
      else steps_at_beat[step_beat[i]] = 1;
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // Run state
  // ===========================================================================
  bit armed = 1'b0;
  int seen_file = 0;
  bit latency_check = 1'b0;
  int mismatches = 0;
  int stream_mismatches[int];
  int stream_first_mismatch[int];

  // input side. A stream has a gap when the source is idle between its first
  // beat and its tlast, and only gapless streams meet the condition of the
  // latency bounds and the throughput target.
  int unsigned accept_cycle[$];
  int in_stream = 0;
  bit in_open = 1'b0;
  int in_rate = 0;
  bit stream_gap[int];
  int unsigned stream_first_cycle[int];
  int unsigned stream_tlast_cycle[int];

  // output side
  int segment = 0;
  int position = 0;
  int llrs_out[int];
  int beats_out = 0;
  int steps_in = 0;
  int llrs_out_segment = 0;
  int owed = 0;
  int owed_max = 0;
  int latency_max = 0;
  int latency_max_gapless = -1;
  int drain_max = 0;
  int resets_seen = 0;
  logic rst_n_before = 1'b0;

  // Beats seen are written to +seen_file=<path> in the O line format, with an
  // R line at each reset, for comparison outside the testbench
  function automatic void arm(bit check_latency);
    string path;
    if ($value$plusargs("seen_file=%s", path)) begin
      seen_file = $fopen(path, "w");
      if (seen_file == 0) tb_error($sformatf("cannot write %s", path));
    end
    armed         = 1'b1;
    latency_check = check_latency;
    in_rate       = stream_count > 0 ? stream_rate[0] : 0;
  endfunction

  function automatic int segment_end();
    return seg_first[segment+1];
  endfunction

  // Every beat of the last segment has left
  function automatic bit done();
    return segment == segment_count - 1 && position >= segment_end();
  endfunction

  // ===========================================================================
  // Port rules of an output beat
  // ===========================================================================
  // These hold whatever the model says: the valid count, tlast on a short
  // beat, zero unused lanes and no LLR of -16.
  function automatic void check_rules(logic [OUT_DATA_W-1:0] data, logic [OUT_USER_W-1:0] user,
                                      logic last);
    logic [LLR_W-1:0] lane;
    if (user < 1 || user > LANES)
      tb_error($sformatf("output beat %0d: tuser %0d outside 1 .. %0d", beats_out, user, LANES));
    if (user != LANES && last !== 1'b1)
      tb_error($sformatf("output beat %0d: %0d valid LLRs without tlast", beats_out, user));
    for (int b = 0; b < LANES; b++) begin
      lane = data[LLR_W*b+:LLR_W];
      if (b < LANES - int'(user) && lane != '0)
        tb_error($sformatf("output beat %0d: unused lane %0d holds %0d", beats_out, b, lane));
      if (lane == {1'b1, {(LLR_W - 1) {1'b0}}})
        tb_error($sformatf("output beat %0d: lane %0d holds -16", beats_out, b));
    end
  endfunction

  // ===========================================================================
  // Input side
  // ===========================================================================
  function automatic void take_input(logic last);
    int beat;
    beat = accept_cycle.size();
    accept_cycle.push_back(i_cycle);
    if (steps_at_beat.exists(beat)) steps_in += steps_at_beat[beat];
    if (!in_open) begin
      in_open = 1'b1;
      stream_first_cycle[in_stream] = i_cycle;
      if (in_stream < stream_count) in_rate = stream_rate[in_stream];
    end
    if (last) begin
      stream_tlast_cycle[in_stream] = i_cycle;
      in_open = 1'b0;
      in_stream++;
    end
  endfunction

  // ===========================================================================
  // Output side
  // ===========================================================================
  function automatic void take_output();
    int stream;
    int step;
    int wait_cycles;
    string where;

    check_rules(i_m_tdata, i_m_tuser, i_m_tlast);
    if (seen_file != 0) $fdisplay(seen_file, "O %h %h %0d", i_m_tdata, i_m_tuser, i_m_tlast);
    beats_out++;
    if (position >= segment_end()) begin
      tb_mismatch(mismatches, $sformatf(
                  "output beat %0d in segment %0d: no beat expected, seen %s",
                  beats_out - 1,
                  segment,
                  beats_t::text(i_m_tdata, i_m_tuser, i_m_tlast)
                  ));
      return;
    end

    stream = exp_stream[position];
    step   = exp_step[position];
    where  = $sformatf("stream %0d beat %0d (steps %0d ..)", stream, step / LANES, step);
    if ({i_m_tdata, i_m_tuser, i_m_tlast} !== {exp_data[position], exp_user[position],
                                               exp_last[position]}) begin
      tb_mismatch(mismatches, $sformatf(
                  "%s: expected %s, seen %s",
                  where,
                  beats_t::text(exp_data[position], exp_user[position], exp_last[position]),
                  beats_t::text(i_m_tdata, i_m_tuser, i_m_tlast)
                  ));
      if (stream_mismatches.exists(stream)) begin
        stream_mismatches[stream]++;
      end else begin
        stream_mismatches[stream]     = 1;
        stream_first_mismatch[stream] = step / LANES;
      end
    end

    if (llrs_out.exists(stream)) llrs_out[stream] += int'(i_m_tuser);
    else llrs_out[stream] = int'(i_m_tuser);
    llrs_out_segment += int'(i_m_tuser);

    // Latency of the earliest LLR of the beat, whose step arrived first
    if (step < stream_map_count[stream] && step_beat[stream_map_first[stream]+step] < accept_cycle.size())
    begin
      wait_cycles = int'(i_cycle - accept_cycle[step_beat[stream_map_first[stream]+step]]);
      if (wait_cycles > latency_max) latency_max = wait_cycles;
      if (!stream_gap.exists(stream) && wait_cycles > latency_max_gapless)
        latency_max_gapless = wait_cycles;
      if (latency_check && !stream_gap.exists(stream) && wait_cycles > LATENCY_BOUND)
        tb_error($sformatf("%s: latency %0d cycles, bound %0d", where, wait_cycles, LATENCY_BOUND));
    end

    // Last LLR after the beat with tlast
    if (exp_last[position] && stream_tlast_cycle.exists(stream)) begin
      wait_cycles = int'(i_cycle - stream_tlast_cycle[stream]);
      if (wait_cycles > drain_max) drain_max = wait_cycles;
      if (latency_check && !stream_gap.exists(stream) && wait_cycles > DRAIN_BOUND)
        tb_error($sformatf("stream %0d: last LLR %0d cycles after tlast, bound %0d", stream,
                           wait_cycles, DRAIN_BOUND));
    end
    position++;
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================
  // The beats of the ended segment were compared in order, so they form a
  // prefix of its expected beats. Comparison goes on at the next segment.
  function automatic void take_reset();
    resets_seen++;
    if (seen_file != 0) $fdisplay(seen_file, "R");
    if (segment + 1 >= segment_count) begin
      tb_error($sformatf("reset %0d has no R line in the expected file", resets_seen));
    end else begin
      tb_info($sformatf("reset %0d in cycle %0d: %0d of %0d beats of segment %0d out", resets_seen,
                        i_cycle, position - seg_first[segment], segment_end() - seg_first[segment],
                        segment));
      segment++;
      position = seg_first[segment];
    end
    if (in_open) begin
      in_open = 1'b0;
      in_stream++;
    end
    steps_in         = 0;
    llrs_out_segment = 0;
  endfunction

  // ===========================================================================
  // Monitor
  // ===========================================================================
  always @(negedge i_clk) begin
    if (armed) begin
      if (i_rst_n !== 1'b1) begin
        if (rst_n_before === 1'b1) take_reset();
      end else begin
        if (in_open && i_s_tvalid !== 1'b1) stream_gap[in_stream] = 1'b1;
        if (i_s_tvalid === 1'b1 && i_s_tready === 1'b1) take_input(i_s_tlast === 1'b1);
        if (i_m_tvalid === 1'b1 && i_m_tready === 1'b1) take_output();
      end
      owed = steps_in - llrs_out_segment;
      if (owed > owed_max) owed_max = owed;
      if (owed > OWED_BOUND)
        tb_error($sformatf("%0d LLRs owed in cycle %0d, more than the credit allows (%0d)", owed,
                           i_cycle, OWED_BOUND));
    end
    rst_n_before = i_rst_n;
  end

  // ===========================================================================
  // Results
  // ===========================================================================
  // Streams of the last segment deliver exactly their steps
  function automatic void check_streams();
    int seen;
    if (seen_file != 0) $fclose(seen_file);
    foreach (stream_mismatches[s])
      tb_info($sformatf(
              "stream %0d (rate %s, G2_INVERT %0d, OUT_GAIN %0d, %0d slips): %0d beats differ, the first at beat %0d",
              s,
              RATE_TEXT[stream_rate[s]],
              stream_g2_invert[s],
              stream_out_gain[s],
              stream_slips[s],
              stream_mismatches[s],
              stream_first_mismatch[s]
              ));
    for (int s = 0; s < stream_count; s++) begin
      seen = llrs_out.exists(s) ? llrs_out[s] : 0;
      if (stream_segment[s] == segment_count - 1 && seen != stream_llrs[s])
        tb_error($sformatf("stream %0d: %0d LLRs out, %0d steps in", s, seen, stream_llrs[s]));
    end
    if (resets_seen != segment_count - 1)
      tb_error($sformatf("%0d resets seen, expected file has %0d", resets_seen, segment_count - 1));
    if (in_stream != stream_count)
      tb_error($sformatf("%0d input streams sent, expected file has %0d", in_stream,
                         stream_count));
  endfunction

  // Cycles from a stream's first beat to its tlast beat, both counted, or -1
  // when the stream is cut, has a source gap or is short
  function automatic int span_cycles(int stream);
    if (stream_cut[stream] || stream_gap.exists(stream) || stream_map_count[stream] < TPUT_MIN_STEPS
        || !stream_first_cycle.exists(stream) || !stream_tlast_cycle.exists(stream))
      return -1;
    return int'(stream_tlast_cycle[stream] - stream_first_cycle[stream]) + 1;
  endfunction

  function automatic string rate_names(bit mask[RATE_COUNT]);
    string text;
    text = "";
    foreach (mask[r]) begin
      if (!mask[r]) continue;
      if (text.len() > 0) text = {text, ", "};
      text = {text, RATE_TEXT[r]};
    end
    if (text.len() == 0) text = "none";
    return text;
  endfunction

  // Every measurable stream against its steps plus the allowances for its ends
  // and its slips. With check set, a stream over its bound and a rate of the
  // case without a measured stream are errors.
  function automatic void report_rates(int end_cycles, int slip_cycles, bit check);
    bit  present [RATE_COUNT];
    bit  measured[RATE_COUNT];
    bit  checked [RATE_COUNT];
    int  steps;
    int  cycles;
    int  bound;
    int  margin;
    int  least_margin;
    real value;
    real worst;
    foreach (present[r]) begin
      present[r]  = 1'b0;
      measured[r] = 1'b0;
    end
    worst        = -1.0;
    least_margin = 0;

    for (int s = 0; s < stream_count; s++) begin
      present[stream_rate[s]] = 1'b1;
      cycles = span_cycles(s);
      if (cycles < 0) continue;
      steps  = stream_map_count[s];
      bound  = steps + end_cycles + slip_cycles * stream_slips[s];
      margin = bound - cycles;
      value  = real'(steps) / real'(cycles);
      tb_info($sformatf(
              "stream %0d rate %s: %0d steps and %0d slips in %0d cycles, first to tlast beat, %0.4f steps per cycle, bound %0d, margin %0d",
              s,
              RATE_TEXT[stream_rate[s]],
              steps,
              stream_slips[s],
              cycles,
              value,
              bound,
              margin
              ));
      if (check && margin < 0)
        tb_error($sformatf("stream %0d rate %s: %0d steps took %0d cycles, at most %0d allowed", s,
                           RATE_TEXT[stream_rate[s]], steps, cycles, bound));
      if (worst < 0.0 || margin < least_margin) least_margin = margin;
      if (worst < 0.0 || value < worst) worst = value;
      measured[stream_rate[s]] = 1'b1;
    end

    foreach (present[r]) begin
      checked[r] = check && present[r];
      if (checked[r] && !measured[r])
        tb_error($sformatf("throughput check requested but no stream of rate %s measurable",
                           RATE_TEXT[r]));
    end
    tb_info($sformatf("throughput measured at rates %s, checked at rates %s", rate_names(measured),
                      rate_names(checked)));
    if (worst >= 0.0)
      tb_info($sformatf("throughput %0.4f steps per cycle, least margin %0d cycles", worst,
                        least_margin));
  endfunction

endmodule
