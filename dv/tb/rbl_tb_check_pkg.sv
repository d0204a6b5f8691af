// =============================================================================
// rbl_tb_check_pkg.sv : shared scoreboard and input port checks
// =============================================================================

// The classes of the package are named for what they check, not for the file.
// verilator lint_off DECLFILENAME
package rbl_tb_check_pkg;

  import rbl_tb_pkg::tb_error;

  localparam int MISMATCH_PRINT_LIMIT = 12;
  localparam int VIOLATION_PRINT_LIMIT = 12;

  typedef string text_q_t[$];

  // ===========================================================================
  // Model files
  // ===========================================================================
  // Lines of a model file, comments and blank lines left out
  function automatic bit tb_read_lines(string path, string kind, ref text_q_t lines);
    int file;
    string line;
    lines.delete();
    file = $fopen(path, "r");
    if (file == 0) begin
      tb_error($sformatf("cannot open %s file %s", kind, path));
      return 1'b0;
    end
    forever begin
      if ($fgets(line, file) == 0) break;
      if (line.len() != 0 && line.getc(0) != "#" && line.getc(0) != "\n") lines.push_back(line);
    end
    $fclose(file);
    return 1'b1;
  endfunction

  // A K line holds exactly count decimal values
  function automatic bit tb_parse_counters(string line, int count, ref int unsigned values[$]);
    string token;
    byte character;
    bit ok;

    values.delete();
    token = "";
    ok    = line.len() > 1 && line.getc(0) == "K";
    for (int index = 1; index <= line.len() && ok; index++) begin
      character = index < line.len() ? line.getc(index) : " ";
      if (character inside {" ", "\t", "\n", "\r"}) begin
        if (token.len() != 0) values.push_back(token.atoi());
        token = "";
      end else if (character >= "0" && character <= "9") begin
        token = {token, string'(character)};
      end else begin
        ok = 1'b0;
      end
    end

    if (!ok || values.size() != count) begin
      tb_error($sformatf("malformed K line: %s", line));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // Mismatches and cycle bookkeeping
  // ===========================================================================
  function automatic void tb_mismatch(ref int count, input string text);
    count++;
    if (count <= MISMATCH_PRINT_LIMIT) $display("MISMATCH %0t: %s", $time, text);
    if (count == MISMATCH_PRINT_LIMIT) $display("MISMATCH further mismatches are counted only");
  endfunction

  // A limit of zero turns the bound off
  function automatic void tb_check_latency(string name, int wait_cycles, int limit, ref int worst);
    if (wait_cycles > worst) worst = wait_cycles;
    if (limit > 0 && wait_cycles > limit)
      tb_error($sformatf("%s latency %0d cycles, bound %0d", name, wait_cycles, limit));
  endfunction

  // Entries from cycle first up to but not including cycle last
  function automatic int tb_count_window(const ref int unsigned cycles[$], input int unsigned first,
                                         input int unsigned last);
    int count;
    count = 0;
    foreach (cycles[i]) if (cycles[i] >= first && cycles[i] < last) count++;
    return count;
  endfunction

  // Mean spacing of the events after the first skip, -1 with fewer than four
  // spans to measure
  function automatic real tb_period(const ref int unsigned cycles[$], input int skip);
    int spans;
    spans = cycles.size() - 1 - skip;
    if (spans < 4) return -1.0;
    return real'(cycles[cycles.size()-1] - cycles[skip]) / real'(spans);
  endfunction

  // ===========================================================================
  // Output beats
  // ===========================================================================
  class rbl_tb_beats #(
    int DATA_W = 16,
    int TAG_W  = 8
  );

    typedef logic [DATA_W-1:0] data_t;
    typedef logic [TAG_W-1:0] user_t;
    typedef data_t data_q_t[$];
    typedef user_t user_q_t[$];
    typedef logic last_q_t[$];

    static function string text(data_t data, user_t user, logic last);
      return $sformatf("%h/%h/%0d", data, user, last);
    endfunction

    // Expected file of the model. W lines open a unit and go back to the
    // caller, O lines are its beats and the K line holds the counters.
    static function bit load(string path, int counter_count, ref text_q_t records,
                             ref data_q_t data, ref user_q_t user, ref last_q_t last,
                             ref int first_beat[$], ref int beat_count[$],
                             ref int unsigned counters[$]);
      text_q_t lines;
      byte kind;
      data_t value;
      user_t tag;
      int flag;
      bit have_counters;

      if (!tb_read_lines(path, "expected", lines)) return 1'b0;
      have_counters = 1'b0;
      foreach (lines[i]) begin
        kind = lines[i].getc(0);
        case (kind)
          "W": begin
            records.push_back(lines[i]);
            first_beat.push_back(data.size());
            beat_count.push_back(0);
          end
          "O": begin
            if ($sscanf(lines[i], "O %h %h %d", value, tag, flag) != 3 || records.size() == 0) begin
              tb_error($sformatf("malformed O line: %s", lines[i]));
              return 1'b0;
            end
            data.push_back(value);
            user.push_back(tag);
            last.push_back(flag != 0);
            beat_count[records.size()-1]++;
          end
          "K": begin
            if (!tb_parse_counters(lines[i], counter_count, counters)) return 1'b0;
            have_counters = 1'b1;
          end
          default: begin
            tb_error($sformatf("unknown line in expected file: %s", lines[i]));
            return 1'b0;
          end
        endcase
      end

      if (!have_counters) tb_error("expected file has no K line");
      return have_counters;
    endfunction

    // One beat of a unit whose count expected beats start at position first
    static function void compare(string name, int beat, int first, int count,
                                 const ref data_q_t exp_data, const ref user_q_t exp_user,
                                 const ref last_q_t exp_last, input data_t data, input user_t user,
                                 input logic last, ref int mismatches);
      int position;
      string where;
      string seen;
      string expected;

      position = first + beat;
      where    = $sformatf("%s beat %0d", name, beat);
      seen     = text(data, user, last);
      if (beat >= count) begin
        tb_mismatch(mismatches, {where, ": no beat expected, seen ", seen});
      end else if (data !== exp_data[position] || user !== exp_user[position]
                   || last !== exp_last[position]) begin
        expected = text(exp_data[position], exp_user[position], exp_last[position]);
        tb_mismatch(mismatches, {where, ": expected ", expected, ", seen ", seen});
      end
      if (last === 1'b1 && beat + 1 != count)
        tb_mismatch(mismatches, $sformatf("%s: %0d beats, expected %0d", name, beat + 1, count));
    endfunction

    static function void check_tags(string name, const ref user_q_t seen, input user_t tag);
      foreach (seen[i]) begin
        if (seen[i] !== tag) begin
          tb_error($sformatf("%s beat %0d: tag %h, sent as %h", name, i, seen[i], tag));
          break;
        end
      end
    endfunction

  endclass

  // ===========================================================================
  // Input port
  // ===========================================================================
  typedef enum int {
    INPUT_IDLE,
    INPUT_BODY,
    INPUT_DROP
  } input_state_e;

  typedef enum int {
    FRAME_OPEN,
    FRAME_DROP_END,
    FRAME_FULL,
    FRAME_EARLY
  } frame_event_e;

  // Frame position, completion pacing and the tready rules that both blocks
  // share. A frame completes at its last position or at an early tlast, and
  // a completion by the last position may not come before the previous
  // completion plus the admission period. An early tlast that comes sooner
  // completes at that opening instead.
  class rbl_tb_input_port;

    local int admit_period;

    input_state_e state;
    int position;
    int length;
    int fill_left;
    int in_flight;
    int started;
    bit have_previous;
    int unsigned previous_done;

    logic ready_at_edge;
    logic reset_at_edge;
    logic ready_before;
    bit taken_before;
    bit reset_before;

    int unsigned violations;
    int unsigned completions;
    int unsigned early_completions;
    int unsigned pending;
    int unsigned window_hits;

    function new(int period, int frame_length);
      admit_period      = period;
      length            = frame_length;
      previous_done     = 0;
      ready_at_edge     = 1'b0;
      reset_at_edge     = 1'b1;
      ready_before      = 1'b0;
      taken_before      = 1'b0;
      violations        = 0;
      completions       = 0;
      early_completions = 0;
      pending           = 0;
      window_hits       = 0;
      reset();
    endfunction

    function void reset();
      state         = INPUT_IDLE;
      position      = 0;
      fill_left     = 0;
      in_flight     = 0;
      started       = 0;
      have_previous = 1'b0;
      reset_before  = 1'b1;
    endfunction

    function int unsigned opening();
      return previous_done + admit_period;
    endfunction

    function void violation(int unsigned cycle, string text);
      violations++;
      if (violations <= VIOLATION_PRINT_LIMIT)
        tb_error($sformatf(
                 "input cycle %0d: %s (beat %0d of %0d, state %s, %0d in flight, last completion %0d)",
                 cycle,
                 text,
                 position,
                 length,
                 state.name(),
                 in_flight,
                 have_previous ? int'(previous_done) : -1
                 ));
    endfunction

    // tready at the drive point, half a time unit after the rising edge
    function void capture(logic ready, logic in_reset);
      ready_at_edge = ready;
      reset_at_edge = in_reset;
    endfunction

    // A cycle with must_low needs tready low, one with may_low allows it low,
    // and any other cycle needs it high. A reset released at the drive point
    // moves tready inside the cycle, so that cycle is not checked for a change.
    function void check_ready(int unsigned cycle, logic ready, bit must_low, bit may_low,
                              string cause);
      if ($isunknown(ready)) violation(cycle, "tready unknown");
      if (!reset_at_edge && ready !== ready_at_edge)
        violation(cycle, "tready changed inside the cycle, after the inputs moved");
      if (!reset_before && ready_before === 1'b1 && !taken_before && ready !== 1'b1)
        violation(cycle, "tready fell without an accepted beat");
      if (ready !== 1'b1) begin
        if (!must_low && !may_low) violation(cycle, "tready low without a cause");
      end else if (must_low) begin
        violation(cycle, $sformatf("tready high in a cycle of %s", cause));
      end
    endfunction

    // Handshake of the cycle, before any status beat of the same cycle leaves.
    // The length applies to a frame that this beat starts.
    function frame_event_e advance(int unsigned cycle, logic valid, logic ready, logic last,
                                   int frame_length);
      if (fill_left > 0) fill_left--;
      taken_before = valid === 1'b1 && ready === 1'b1;
      if (!taken_before) return FRAME_OPEN;
      return take(cycle, last === 1'b1, frame_length);
    endfunction

    function void leave();
      in_flight--;
    endfunction

    function void end_cycle(logic ready);
      ready_before = ready;
      reset_before = 1'b0;
    endfunction

    local function frame_event_e take(int unsigned cycle, bit last, int frame_length);
      case (state)
        INPUT_IDLE: begin
          length   = frame_length;
          position = 0;
          in_flight++;
          started++;
        end
        INPUT_BODY: position++;
        default: begin
          if (!last) return FRAME_OPEN;
          state = INPUT_IDLE;
          return FRAME_DROP_END;
        end
      endcase
      state = INPUT_BODY;

      // last position
      if (position == length - 1) begin
        completions++;
        if (have_previous && cycle < opening())
          violation(cycle, $sformatf(
                    "beat %0d taken %0d cycles after the previous completion",
                    position,
                    cycle - previous_done
                    ));
        if (have_previous && cycle == opening()) window_hits++;
        previous_done = cycle;
        have_previous = 1'b1;
        state         = last ? INPUT_IDLE : INPUT_DROP;
        return FRAME_FULL;
      end
      if (!last) return FRAME_OPEN;

      // early tlast
      completions++;
      early_completions++;
      if (have_previous && cycle < opening()) begin
        pending++;
        previous_done = opening();
      end else begin
        previous_done = cycle;
      end
      have_previous = 1'b1;
      fill_left     = length - 1 - position;
      state         = INPUT_IDLE;
      return FRAME_EARLY;
    endfunction

  endclass

endpackage
// verilator lint_on DECLFILENAME
