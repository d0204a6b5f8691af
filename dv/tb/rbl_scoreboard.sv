// =============================================================================
// rbl_scoreboard.sv : output comparison, invariants and measurements
// =============================================================================

module rbl_scoreboard
  import rbl_gf_pkg::*;
  import rbl_types_pkg::*;
  import rbl_tb_pkg::*;
  import rbl_tb_check_pkg::*;
#(
  parameter int       FCR        = 0,
  parameter gf_poly_t FIELD_POLY = 9'h11D,
  parameter int       TAG_W      = 8
) (
  input logic                    i_clk,
  input logic                    i_rst_n,
  input int unsigned             i_cycle,
  input logic                    i_tvalid,
  input logic                    i_tready,
  input logic        [     15:0] i_tdata,
  input logic        [TAG_W-1:0] i_tuser,
  input logic                    i_tlast,
  input logic                    i_interp_start,
  input logic                    i_select_done
);

  typedef rbl_tb_beats#(OUT_DATA_W, TAG_W) beats_t;

  // ---------------------------------------------------------------------------
  // Expected words
  // ---------------------------------------------------------------------------
  int word_count = 0;
  int exp_index[$];
  int exp_ns[$];
  int exp_success[$];
  int exp_selected[$];
  int exp_vec[$];
  string exp_hard[$];
  string exp_rbar[$];
  string exp_q1[$];
  int exp_first_beat[$];
  int exp_beat_count[$];

  logic [15:0] exp_data[$];
  logic [TAG_W-1:0] exp_user[$];
  logic exp_last[$];

  int unsigned exp_counters[COUNTER_COUNT];
  bit exp_counters_valid = 1'b0;

  function automatic bit load(string path);
    string records[$];
    int unsigned counters[$];
    string hard;
    string rbar;
    string q1;
    int values[5];

    if (!beats_t::load(
        path,
        COUNTER_COUNT,
        records,
        exp_data,
        exp_user,
        exp_last,
        exp_first_beat,
        exp_beat_count,
        counters
      ))
      return 1'b0;
    foreach (exp_counters[i]) exp_counters[i] = counters[i];
    exp_counters_valid = 1'b1;

    foreach (records[i]) begin
      if ($sscanf(
          records[i],
          "W %d %d %d %d %d %s %s %s",
          values[0],
          values[1],
          values[2],
          values[3],
          values[4],
          hard,
          rbar,
          q1
        ) != 8) begin
        tb_error($sformatf("malformed W line: %s", records[i]));
        return 1'b0;
      end
      exp_index.push_back(values[0]);
      exp_ns.push_back(values[1]);
      exp_success.push_back(values[2]);
      exp_selected.push_back(values[3]);
      exp_vec.push_back(values[4]);
      exp_hard.push_back(hard);
      exp_rbar.push_back(rbar);
      exp_q1.push_back(q1);
    end
    word_count = records.size();
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Words with a test vector within t
  // ---------------------------------------------------------------------------
  int correctable_errors[int];
  int correction_seed = 0;
  int correction_hits = 0;
  int correction_total = 0;

  function automatic bit load_correctable(string path, int seed);
    string lines[$];
    int fields;
    int index;
    int best;

    correction_seed = seed;
    if (!tb_read_lines(path, "correction", lines)) return 1'b0;
    foreach (lines[i]) begin
      fields = $sscanf(lines[i], "%d %d", index, best);
      if (fields != 2 || index < 0 || index >= word_count || correctable_errors.exists(index)) begin
        tb_error($sformatf("malformed line in correction file: %s", lines[i]));
        return 1'b0;
      end
      correctable_errors[index] = best;
    end
    return 1'b1;
  endfunction

  function automatic void check_correction(int word, status_beat_t status);
    int index;
    index = exp_index[word];
    if (!correctable_errors.exists(index)) return;
    correction_total++;
    if (status.success) begin
      correction_hits++;
      return;
    end
    $display("MISS seed %0d word %0d: best vector has %0d errors, status selected %0d vector %0d",
             correction_seed, index, correctable_errors[index], status.selected, status.vec_index);
  endfunction

  // ---------------------------------------------------------------------------
  // Input side, filled by the stimulus player
  // ---------------------------------------------------------------------------
  logic [TAG_W-1:0] input_tag[$];
  int unsigned input_start_cycle[$];
  int input_eta[$];
  int input_ns[$];
  int unsigned input_done_cycle[$];

  task automatic note_frame_start(input logic [TAG_W-1:0] tag, input int eta, input int ns,
                                  input int unsigned cycle);
    if (input_tag.size() == held_word) check_held_frame(cycle);
    input_tag.push_back(tag);
    input_start_cycle.push_back(cycle);
    input_eta.push_back(eta);
    input_ns.push_back(ns);
  endtask

  // Cycle of the beat that ended the frame, from which latency is counted.
  // Pacing is checked by rbl_input_check, because an early tlast may be
  // taken before the window opens and its completion then follows later.
  task automatic note_frame_done(input int unsigned cycle);
    input_done_cycle.push_back(cycle);
  endtask

  // ---------------------------------------------------------------------------
  // Reset under traffic
  // ---------------------------------------------------------------------------
  // A reset loses every word whose status beat has not been transferred. Each
  // beat of a word cut inside its output has already been compared, and the
  // word is then dropped without its word checks. Pacing and the counter model
  // restart in first_cycle, the first cycle out of reset, or the cycle in
  // which i_rst_n rose when a first beat was held through the reset.
  int unsigned count_from = 0;
  int words_lost = 0;
  int partial_drops = 0;
  int held_word = -1;
  int unsigned held_cycle = 0;
  int held_frames = 0;
  int held_out = 0;
  bit held_index[int];

  task automatic drop_for_reset(input int next_word, input int unsigned first_cycle,
                                input bit beat_held = 1'b0);
    held_word  = beat_held ? next_word : -1;
    held_cycle = first_cycle;
    if (beat_held && input_tag.size() != next_word)
      tb_error($sformatf("reset with a held beat after %0d frames, %0d noted", next_word,
                         input_tag.size()));
    if (beat_held && next_word >= word_count)
      tb_error("first beat held through reset, but no word left to expect");
    if (beat_index > 0) partial_drops++;
    words_lost += next_word - words_out;
    words_out  = next_word;
    beat_index = 0;
    seen_data.delete();
    seen_user.delete();
    while (input_done_cycle.size() < next_word) input_done_cycle.push_back(0);
    count_from = first_cycle;
    interp_start_cycle.delete();
  endtask

  // The frame after a reset whose first beat was held through it must be
  // accepted in the cycle in which i_rst_n rose.
  function automatic void check_held_frame(input int unsigned cycle);
    held_index[input_tag.size()] = 1'b1;
    held_word = -1;
    held_frames++;
    if (cycle != held_cycle)
      tb_error($sformatf("word %0d held through reset taken in cycle %0d, i_rst_n rose in %0d",
                         input_tag.size(), cycle, held_cycle));
  endfunction

  // ---------------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------------
  bit armed = 1'b0;
  int words_out = 0;
  int beat_index = 0;
  int mismatches = 0;
  int extra_beats = 0;
  int unsigned status_cycle[$];
  status_beat_t status_seen[$];
  int latency[$];
  int latency_max = 0;
  int exempt_max = 0;
  int latency_limit = LATENCY_MAX;
  int exempt_first = -1;
  int exempt_count = 0;

  logic [15:0] seen_data[$];
  logic [TAG_W-1:0] seen_user[$];

  int unsigned interp_start_cycle[$];
  int interp_cycles[$];

  task automatic clear();
    armed      = 1'b0;
    words_out  = 0;
    beat_index = 0;
    seen_data.delete();
    seen_user.delete();
    status_cycle.delete();
    status_seen.delete();
    latency.delete();
    latency_max = 0;
    exempt_max  = 0;
    input_tag.delete();
    input_start_cycle.delete();
    input_eta.delete();
    input_ns.delete();
    input_done_cycle.delete();
    interp_start_cycle.delete();
    interp_cycles.delete();
  endtask

  task automatic arm();
    armed = 1'b1;
  endtask

  task automatic set_latency_limit(input int limit);
    latency_limit = limit;
  endtask

  // Words in this window are exempt from the latency bound
  task automatic exempt_latency(input int first_word, input int count);
    exempt_first = first_word;
    exempt_count = count;
  endtask

  // ---------------------------------------------------------------------------
  // Beat comparison
  // ---------------------------------------------------------------------------
  always @(negedge i_clk) begin
    if (i_rst_n && armed && i_tvalid && i_tready) take_beat();
    if (i_rst_n && armed && i_interp_start) interp_start_cycle.push_back(i_cycle);
    if (i_rst_n && armed && i_select_done) begin
      if (interp_start_cycle.size() == 0) tb_error("select_done without interp_start");
      else interp_cycles.push_back(int'(i_cycle - interp_start_cycle.pop_front()));
    end
  end

  function automatic void take_beat();
    if (words_out >= word_count) begin
      extra_beats++;
      if (extra_beats == 1)
        tb_error({"beat ", beats_t::text(i_tdata, i_tuser, i_tlast), " after the last word"});
      return;
    end

    beats_t::compare($sformatf("word %0d", exp_index[words_out]), beat_index,
                     exp_first_beat[words_out], exp_beat_count[words_out], exp_data, exp_user,
                     exp_last, i_tdata, i_tuser, i_tlast, mismatches);
    seen_data.push_back(i_tdata);
    seen_user.push_back(i_tuser);
    beat_index++;
    if (!i_tlast) return;

    status_cycle.push_back(i_cycle);
    status_seen.push_back(status_beat_t'(i_tdata));
    check_word(words_out);
    words_out++;
    beat_index = 0;
    seen_data.delete();
    seen_user.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Word invariants
  // ---------------------------------------------------------------------------
  function automatic void check_word(int word);
    status_beat_t status;
    byte_queue_t symbols;
    byte_queue_t hard;
    byte_queue_t rbar;
    byte_queue_t q1;
    int ns;
    int symbol_count;
    int changed;
    int wait_cycles;
    int e;
    bit in_rbar;
    bit is_root;
    string name;

    name         = $sformatf("word %0d", exp_index[word]);
    ns           = exp_ns[word];
    symbol_count = seen_data.size() - 1;
    status       = status_beat_t'(seen_data[symbol_count]);

    // order and tags
    if (word >= input_tag.size()) begin
      tb_error($sformatf("%s left before its first beat went in", name));
    end else begin
      beats_t::check_tags(name, seen_user, input_tag[word]);
      if (input_ns[word] != ns)
        tb_error($sformatf("%s: N_s %0d in stimulus, %0d expected", name, input_ns[word], ns));
    end

    // latency from the completing input beat
    if (word >= input_done_cycle.size()) begin
      tb_error($sformatf("%s status beat before its input completed", name));
    end else begin
      wait_cycles = int'(i_cycle - input_done_cycle[word]);
      latency.push_back(wait_cycles);
      if (word >= exempt_first && word < exempt_first + exempt_count) begin
        if (wait_cycles > exempt_max) exempt_max = wait_cycles;
      end else begin
        tb_check_latency(name, wait_cycles, latency_limit, latency_max);
      end
    end

    check_correction(word, status);

    // a one-beat frame is always short of N_s
    if (held_index.exists(word)) begin
      held_out++;
      if (!status.len_err) tb_error($sformatf("%s: one-beat frame without len_err", name));
    end

    // status against the W line
    if (status.success != exp_success[word][0] || status.selected != exp_selected[word][0]
        || (exp_selected[word] != 0 && status.vec_index != vec_t'(exp_vec[word])))
      tb_mismatch(mismatches, $sformatf(
                  "%s status: expected success %0d selected %0d vector %0d, seen %0d %0d %0d",
                  name,
                  exp_success[word],
                  exp_selected[word],
                  exp_vec[word],
                  status.success,
                  status.selected,
                  status.vec_index
                  ));

    if (symbol_count != ns) begin
      tb_error($sformatf("%s has %0d symbol beats, N_s is %0d", name, symbol_count, ns));
      return;
    end
    if (!tb_parse_hex_string(exp_hard[word], hard) || hard.size() != ns) begin
      tb_error($sformatf("%s: bad hard-decision string", name));
      return;
    end
    if (!tb_parse_hex_list(exp_rbar[word], rbar) || rbar.size() != NSYM) begin
      tb_error($sformatf("%s: bad R-bar list", name));
      return;
    end
    if (!tb_parse_hex_list(exp_q1[word], q1)) begin
      tb_error($sformatf("%s: bad q1 list", name));
      return;
    end

    for (int index = 0; index < ns; index++) begin
      if (seen_data[index][15:8] != 8'h00)
        tb_error($sformatf("%s beat %0d: upper byte %02x", name, index, seen_data[index][15:8]));
      symbols.push_back(seen_data[index][7:0]);
    end

    changed = 0;
    foreach (symbols[i]) if (symbols[i] != hard[i]) changed++;

    // status fields
    if (status.success == status.fallback)
      tb_error($sformatf("%s: success and fallback both %0d", name, status.success));
    if (!status.selected && status.vec_index != '0)
      tb_error($sformatf("%s: vector %0d without selection", name, status.vec_index));
    if (status.success && !status.selected)
      tb_error($sformatf("%s: success without selection", name));
    if (status.count != count_t'(changed))
      tb_error($sformatf("%s: count %0d, %0d symbols changed", name, status.count, changed));
    if (status.fallback && changed != 0)
      tb_error($sformatf("%s: fallback word differs from the hard decisions", name));

    // success implies a codeword
    if (status.success && !tb_syndromes_zero(symbols, FCR, NSYM, FIELD_POLY))
      tb_error($sformatf("%s: success with a nonzero syndrome", name));

    // reliable changes are the roots of q1
    if (status.success) begin
      if (q1.size() == 0) begin
        tb_error($sformatf("%s: success but the model selected no q1", name));
      end else begin
        for (int index = 0; index < ns; index++) begin
          e       = ns - 1 - index;
          in_rbar = 1'b0;
          foreach (rbar[i]) if (int'(rbar[i]) == e) in_rbar = 1'b1;
          if (in_rbar) continue;
          is_root = (tb_poly_eval(q1, tb_alpha_pow(e, FIELD_POLY), FIELD_POLY) == '0);
          if (is_root != (symbols[index] != hard[index]))
            tb_error($sformatf(
                     "%s e %0d: changed %0d but q1 root %0d",
                     name,
                     e,
                     symbols[index] != hard[index],
                     is_root
                     ));
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Counter model
  // ---------------------------------------------------------------------------
  // Counter values as seen by an access in the given cycle, which must not
  // yet include an increment of that same cycle
  // Last counted events up to the given cycle, for failure messages
  function automatic string recent_events(int unsigned cycle);
    int unsigned last_in;
    int unsigned last_out;
    last_in  = 0;
    last_out = 0;
    foreach (input_done_cycle[i]) if (input_done_cycle[i] <= cycle) last_in = input_done_cycle[i];
    foreach (status_cycle[i]) if (status_cycle[i] <= cycle) last_out = status_cycle[i];
    return $sformatf(
      "last completing beat in cycle %0d, last status beat in cycle %0d", last_in, last_out
    );
  endfunction

  function automatic int words_in_flight(int unsigned cycle);
    return tb_count_window(input_start_cycle, count_from, cycle) -
      tb_count_window(status_cycle, count_from, cycle);
  endfunction

  function automatic void counters_before(int unsigned cycle,
                                          output int unsigned values[COUNTER_COUNT]);
    foreach (values[i]) values[i] = 0;
    values[CNT_FRAMES_IN] = tb_count_window(input_done_cycle, count_from, cycle);
    foreach (status_cycle[i]) begin
      if (status_cycle[i] >= cycle) break;
      if (status_cycle[i] < count_from) continue;
      values[CNT_FRAMES_OUT]++;
      if (status_seen[i].success) values[CNT_SUCCESSES]++;
      if (status_seen[i].fallback) values[CNT_FALLBACKS]++;
      values[CNT_CORRECTED] += int'(status_seen[i].count);
      if (status_seen[i].len_err) values[CNT_LEN_ERRORS]++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Measurements
  // ---------------------------------------------------------------------------
  // Returns the steady-state output period in cycles per word, or -1 when too
  // few words were seen to measure it.
  function automatic real throughput(int skip);
    return tb_period(status_cycle, skip);
  endfunction

  function automatic bit error_free(int word);
    int position;
    byte_queue_t hard;
    if (exp_success[word] == 0) return 1'b0;
    if (!tb_parse_hex_string(exp_hard[word], hard)) return 1'b0;
    for (int index = 0; index < exp_ns[word]; index++) begin
      position = exp_first_beat[word] + index;
      if (exp_data[position][7:0] != hard[index]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Largest interpolation time over all words, and over error-free words at ETA_MAX
  function automatic void interp_report(output int worst_all, output int worst_clean,
                                        output int clean_words);
    worst_all   = -1;
    worst_clean = -1;
    clean_words = 0;
    foreach (interp_cycles[i]) begin
      if (interp_cycles[i] > worst_all) worst_all = interp_cycles[i];
      if (i < word_count && i < input_eta.size() && input_eta[i] == ETA_MAX && error_free(i)) begin
        clean_words++;
        if (interp_cycles[i] > worst_clean) worst_clean = interp_cycles[i];
      end
    end
  endfunction

endmodule
