// Record path testbench: stimulus by clock, monitors and checks

  // Word stream of one sender, checked against the word rules
  class sender_monitor;
    string name;
    int length;
    bit numbered;
    int seq;
    int pos;
    longint first;
    logic [ContribWords-1:0][RecWidth-1:0] words;
    longint done_first[$];
    logic [ContribWords-1:0][RecWidth-1:0] done_words[$];

    function new(string name, int length);
      this.name = name;
      this.length = length;
      numbered = 1'b1;
      restart();
    endfunction

    function void restart();
      seq = 0;
      pos = 0;
      words = '0;
    endfunction

    function void clear();
      done_first.delete();
      done_words.delete();
    endfunction

    // Returns an error text, empty when the word keeps the rules
    function string take(logic valid, logic [RecWidth-1:0] word, longint clock);
      string problem = "";
      if ($isunknown(valid)) return $sformatf("%s valid unknown", name);
      if (!valid) begin
        if (pos != 0) begin
          problem = $sformatf("%s gap after word %0d of a record", name, pos - 1);
          pos = 0;
        end
        return problem;
      end
      if ($isunknown(word)) return $sformatf("%s word %h unknown", name, word);
      if (numbered && int'(word[RecSeqLsb+:RecSeqWidth]) != seq) begin
        problem = $sformatf("%s word %h has SEQ %0d, expected %0d", name, word,
                            word[RecSeqLsb+:RecSeqWidth], seq);
      end
      seq = (int'(word[RecSeqLsb+:RecSeqWidth]) + 1) % 8;
      if (word[RecStartBit]) begin
        if (pos != 0) problem = $sformatf("%s START after %0d words of a record", name, pos);
        pos = 0;
        first = clock;
        words = '0;
      end else if (pos == 0) begin
        return $sformatf("%s word %h outside a record", name, word);
      end
      words[pos] = word;
      pos++;
      if (pos == length) begin
        done_first.push_back(first);
        done_words.push_back(words);
        pos = 0;
      end
      return problem;
    endfunction
  endclass

  typedef struct {
    longint offered;
    longint taken;
    contrib_t record;
  } taken_t;

  typedef struct {
    longint clock;
    update_t record;
    index_t apply;
    logic late;
  } update_seen_t;

  typedef struct {
    longint clock;
    update_t record;
    index_t index;
  } decision_t;

  string test_name;
  int errors;
  longint cycle;
  longint max_cycles;
  bit debug;

  // Stimulus, keyed by the clock in which it is driven
  logic [RecWidth-1:0] in_words[longint];
  logic [RecWidth-1:0] ret_words[longint];
  contrib_t contribs[longint];
  update_t decisions[longint];
  bit frames[longint];

  index_t index_base;
  longint index_cycle;
  int ready_percent;
  bit auto_decide;
  int decide_delay;
  longint decide_next;
  int decide_draws;

  // Reset state as the specification gives it
  bit rejoined;
  longint rejoin_clock;
  longint reset_since;
  longint role_since;
  cas_role_e role_seen;

  // Outputs seen
  sender_monitor out_monitor;
  sender_monitor ret_monitor;
  taken_t taken[$];
  bit merged_waiting;
  contrib_t merged_held;
  longint merged_offered;
  update_seen_t updates_seen[$];
  decision_t decided_log[$];
  longint pulse_clocks[Pulses][$];
  int standalone_checks;

  function automatic void error(input string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic void note(input string text);
    if (debug) $display("cycle %0d: %s", cycle, text);
  endfunction

  function automatic index_t index_of(input longint clock);
    return index_base + index_t'(2 * (clock - index_cycle));
  endfunction

  // Index of the current clock from now on
  function automatic void set_index(input index_t value);
    index_base = value;
    index_cycle = cycle;
  endfunction

  function automatic void clear_seen();
    out_monitor.clear();
    ret_monitor.clear();
    taken.delete();
    updates_seen.delete();
    decided_log.delete();
    for (int k = 0; k < Pulses; k++) pulse_clocks[k].delete();
  endfunction

  // Drive

  function automatic void drive();
    index = index_of(cycle);
    frame = frames.exists(cycle);

    in_valid = in_words.exists(cycle);
    in_rec = in_valid ? in_words[cycle] : RecWidth'($urandom);
    ret_in_valid = ret_words.exists(cycle);
    ret_in_rec = ret_in_valid ? ret_words[cycle] : RecWidth'($urandom);

    contrib_valid = contribs.exists(cycle);
    if (contrib_valid) contrib = contribs[cycle];
    else contrib = contrib_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});

    decided_valid = decisions.exists(cycle);
    if (decided_valid) begin
      decided = decisions[cycle];
      decided_log.push_back('{cycle, decisions[cycle], index});
    end else begin
      decided = update_t'({$urandom, $urandom, $urandom});
    end

    merged_ready = ready_percent >= 100 ? 1'b1 : $urandom_range(0, 99) < ready_percent;
  endfunction

  // Sample

  // The engine's answer to a merged record, its content made up for the test
  function automatic update_t decide(input contrib_t record);
    update_t answer = '0;
    answer.beam = record.beam;
    answer.snap = record.snap;
    if (record.fault) answer.trip = 1'b1;
    else if (record.is_void) answer.is_void = 1'b1;
    else begin
      decide_draws++;
      answer.commit = 1'($urandom);
      answer.leak = 5'($urandom_range(0, 31));
      answer.shift = 6'($urandom_range(0, 63));
      answer.g_re = GainWidth'($urandom);
      answer.g_im = GainWidth'($urandom);
    end
    return answer;
  endfunction

  function automatic void sample_merged();
    if ($isunknown(merged_valid)) begin
      error("merged_valid unknown");
      return;
    end
    if (merged_waiting) begin
      if (!merged_valid) error("merged_valid fell before merged_ready");
      else if (merged !== merged_held) begin
        error($sformatf("merged record changed while waiting: %s, then %s",
                        contrib_text(merged_held), contrib_text(merged)));
      end
    end
    if (!merged_valid) begin
      merged_waiting = 1'b0;
      return;
    end
    if ($isunknown(merged)) error($sformatf("merged record unknown: %s", contrib_text(merged)));
    if (!merged_waiting) merged_offered = cycle;
    if (merged_ready) begin
      taken.push_back('{merged_offered, cycle, merged});
      note($sformatf("merged taken: %s", contrib_text(merged)));
      merged_waiting = 1'b0;
      if (auto_decide) begin
        longint clock = cycle + longint'(decide_delay);
        if (clock < decide_next) clock = decide_next;
        decisions[clock] = decide(merged);
        decide_next = clock + 1;
      end
    end else begin
      merged_waiting = 1'b1;
      merged_held = merged;
    end
  endfunction

  function automatic void sample_outputs_zero(input string why, input bit buses);
    if (out_valid !== 1'b0 || ret_out_valid !== 1'b0 || merged_valid !== 1'b0 ||
        update_valid !== 1'b0 || pulse !== '0) begin
      error($sformatf("%s: out %b ret_out %b merged %b update %b pulses %b", why, out_valid,
                      ret_out_valid, merged_valid, update_valid, pulse));
    end
    if (buses && (out_rec !== '0 || ret_out_rec !== '0 || merged !== '0 || update !== '0 ||
                  update_apply !== '0 || update_late !== 1'b0)) begin
      error($sformatf("%s: out_rec %h ret_out_rec %h merged %h update %h apply %h late %b", why,
                      out_rec, ret_out_rec, merged, update, update_apply, update_late));
    end
  endfunction

  function automatic void sample();
    string problem;

    if (!rst_n || soft_rst) begin
      if (reset_since < 0) reset_since = cycle;
      rejoined = 1'b0;
      out_monitor.restart();
      ret_monitor.restart();
      merged_waiting = 1'b0;
    end else begin
      reset_since = -1;
      if (!rejoined && frame) begin
        rejoined = 1'b1;
        rejoin_clock = cycle;
        note("rejoin");
      end
    end
    if (role !== role_seen) begin
      role_seen = role;
      role_since = cycle;
    end

    // Nothing leaves a unit in reset, the first clock aside, or a standalone one
    if (reset_since >= 0 && cycle > reset_since) begin
      sample_outputs_zero(rst_n ? "soft reset" : "rst_n", 1'b0);
      return;
    end
    if (rst_n && role == RoleStandalone && cycle > role_since) begin
      sample_outputs_zero("standalone", 1'b1);
      standalone_checks++;
      return;
    end
    if ((!rejoined || cycle == rejoin_clock) && (out_valid !== 1'b0 || ret_out_valid !== 1'b0))
    begin
      error($sformatf("record words before the rejoin point: out %b ret_out %b", out_valid,
                      ret_out_valid));
    end

    for (int k = 0; k < Pulses; k++) begin
      if ($isunknown(pulse[k])) error($sformatf("%s unknown", PulseName[k]));
      else if (pulse[k]) pulse_clocks[k].push_back(cycle);
    end

    problem = out_monitor.take(out_valid, out_rec, cycle);
    if (problem != "") error(problem);
    ret_monitor.numbered = role != RoleMiddle;
    problem = ret_monitor.take(ret_out_valid, ret_out_rec, cycle);
    if (problem != "") error(problem);

    sample_merged();

    if ($isunknown(update_valid)) error("update_valid unknown");
    else if (update_valid) begin
      if ($isunknown({update, update_apply, update_late})) begin
        error($sformatf("update record unknown: %s apply %h late %b", update_text(update),
                        update_apply, update_late));
      end
      updates_seen.push_back('{cycle, update, update_apply, update_late});
      note($sformatf("update: %s apply %0h late %b", update_text(update), update_apply,
                     update_late));
    end
  endfunction

  task automatic step();
    @(negedge clk);
    #0.25;
    drive();
    #0.25;
    sample();
    cycle++;
    if (cycle > max_cycles) begin
      error($sformatf("cycle limit %0d reached", max_cycles));
      finish_test();
    end
  endtask

  task automatic run_clocks(input int clocks);
    repeat (clocks) step();
  endtask

  task automatic run_until(input longint clock);
    while (cycle <= clock) step();
  endtask

  function automatic void finish_test();
    $display("cycles %0d, decisions drawn %0d", cycle, decide_draws);
    if (errors == 0) $display("TEST RESULT: PASS %s", test_name);
    else $display("TEST RESULT: FAIL %s (%0d errors)", test_name, errors);
    $finish;
  endfunction

  // Set-up

  function automatic void clear_stimulus();
    in_words.delete();
    ret_words.delete();
    contribs.delete();
    decisions.delete();
    frames.delete();
    decide_next = 0;
  endfunction

  // rst_n with a new role, then the rejoin at a frame-marked beat
  task automatic reset_unit(input cas_role_e new_role);
    clear_stimulus();
    rst_n = 1'b0;
    soft_rst = 1'b0;
    role = new_role;
    run_clocks(4);
    rst_n = 1'b1;
    run_clocks(3);
    frames[cycle] = 1'b1;
    run_clocks(4);
    if (!rejoined) error("no rejoin after rst_n");
    clear_seen();
  endtask

  task automatic soft_reset(input int clocks);
    soft_rst = 1'b1;
    run_clocks(clocks);
    soft_rst = 1'b0;
  endtask

  // Record words on a link: SEQ and START around each payload word
  function automatic logic [RecWidth-1:0] link_word(input int seq, input logic [RecWidth-1:0] payload);
    logic [RecWidth-1:0] word = payload;
    word[RecSeqLsb+:RecSeqWidth] = RecSeqWidth'(seq);
    return word;
  endfunction

  // Contribution record on in_rec from clock start, words of mask only
  function automatic void put_contrib(input longint start, input int seq, input contrib_t record,
                                      input int mask = 8'hFF);
    cwords_t words = contrib_words(record);
    for (int i = 0; i < ContribWords; i++) begin
      if (mask[i]) in_words[start+i] = link_word(seq + i, words[i]);
    end
  endfunction

  function automatic void put_update(input longint start, input int seq, input update_t record,
                                     input rec_index_t apply, input int mask = 5'h1F);
    uwords_t words = update_words(record, apply);
    for (int i = 0; i < UpdateWords; i++) begin
      if (mask[i]) ret_words[start+i] = link_word(seq + i, words[i]);
    end
  endfunction

  // Checks

  // A count below zero is not checked
  function automatic void expect_pulses(input int kind, input int count, input string where);
    if (count >= 0 && pulse_clocks[kind].size() != count) begin
      string clocks = "";
      foreach (pulse_clocks[kind][i]) clocks = {clocks, $sformatf(" %0d", pulse_clocks[kind][i])};
      error($sformatf("%s: %0d %s pulses, expected %0d (clocks%s)", where,
                      pulse_clocks[kind].size(), PulseName[kind], count, clocks));
    end
  endfunction

  // Every count of the test at once, others expected zero
  function automatic void expect_counts(input string where, input int seq_errs = 0,
                                        input int ret_seq_errs = 0, input int drops = 0,
                                        input int stales = 0, input int disagrees = 0,
                                        input int timeouts = 0, input int faults = 0);
    expect_pulses(PulseSeq, seq_errs, where);
    expect_pulses(PulseRetSeq, ret_seq_errs, where);
    expect_pulses(PulseDrop, drops, where);
    expect_pulses(PulseStale, stales, where);
    expect_pulses(PulseDisagree, disagrees, where);
    expect_pulses(PulseTimeout, timeouts, where);
    expect_pulses(PulseFault, faults, where);
  endfunction

  function automatic void expect_taken(input contrib_t expected[$], input string where);
    if (taken.size() != expected.size()) begin
      error($sformatf("%s: %0d merged records taken, expected %0d", where, taken.size(),
                      expected.size()));
    end
    for (int i = 0; i < taken.size() && i < expected.size(); i++) begin
      if (taken[i].record !== expected[i]) begin
        error($sformatf("%s: merged record %0d is %s, expected %s", where, i,
                        contrib_text(taken[i].record), contrib_text(expected[i])));
      end
    end
    if (taken.size() > expected.size()) begin
      for (int i = expected.size(); i < taken.size(); i++) begin
        error($sformatf("%s: extra merged record %s", where, contrib_text(taken[i].record)));
      end
    end
  endfunction

  // Records sent on out_rec, SEQ checked by the monitor
  function automatic void expect_sent(input contrib_t expected[$], input string where);
    if (out_monitor.done_words.size() != expected.size()) begin
      error($sformatf("%s: %0d records sent on out_rec, expected %0d", where,
                      out_monitor.done_words.size(), expected.size()));
    end
    for (int i = 0; i < out_monitor.done_words.size() && i < expected.size(); i++) begin
      cwords_t words = out_monitor.done_words[i];
      cwords_t want = contrib_words(expected[i]);
      for (int w = 0; w < ContribWords; w++) words[w][RecSeqLsb+:RecSeqWidth] = '0;
      if (words !== want) begin
        error($sformatf("%s: record %0d sent as %s, expected %s", where, i,
                        contrib_text(words_contrib(words)), contrib_text(expected[i])));
        for (int w = 0; w < ContribWords; w++) begin
          if (words[w] !== want[w]) error($sformatf("  word %0d %h, expected %h", w, words[w], want[w]));
        end
      end
    end
  endfunction

  function automatic void expect_updates(input update_seen_t expected[$], input string where);
    if (updates_seen.size() != expected.size()) begin
      error($sformatf("%s: %0d update records given to the engine, expected %0d", where,
                      updates_seen.size(), expected.size()));
    end
    for (int i = 0; i < updates_seen.size() && i < expected.size(); i++) begin
      update_seen_t seen = updates_seen[i];
      update_seen_t want = expected[i];
      if (seen.clock != want.clock || seen.record !== want.record || seen.apply !== want.apply ||
          seen.late !== want.late) begin
        error($sformatf("%s: update %0d in clock %0d: %s apply %0h late %b", where, i, seen.clock,
                        update_text(seen.record), seen.apply, seen.late));
        error($sformatf("%s:   expected in clock %0d: %s apply %0h late %b", where, want.clock,
                        update_text(want.record), want.apply, want.late));
      end
    end
  endfunction

  // Update records on ret_out, words in full
  function automatic void expect_returned(input uwords_t expected[$], input string where,
                                          input bit with_seq);
    if (ret_monitor.done_words.size() != expected.size()) begin
      error($sformatf("%s: %0d records sent on ret_out, expected %0d", where,
                      ret_monitor.done_words.size(), expected.size()));
    end
    for (int i = 0; i < ret_monitor.done_words.size() && i < expected.size(); i++) begin
      uwords_t words = uwords_t'(ret_monitor.done_words[i][UpdateWords-1:0]);
      uwords_t want = expected[i];
      rec_index_t apply, want_apply;
      if (!with_seq) for (int w = 0; w < UpdateWords; w++) words[w][RecSeqLsb+:RecSeqWidth] = '0;
      if (words !== want) begin
        error($sformatf("%s: update record %0d sent as %s apply %07h, expected %s apply %07h",
                        where, i, update_text(words_update(words, apply)), apply,
                        update_text(words_update(want, want_apply)), want_apply));
        for (int w = 0; w < UpdateWords; w++) begin
          if (words[w] !== want[w]) error($sformatf("  word %0d %h, expected %h", w, words[w], want[w]));
        end
      end
    end
  endfunction

  // Clock of the last word of each record seen on out_rec
  function automatic longint sent_last(input int i);
    return out_monitor.done_first[i] + ContribWords - 1;
  endfunction

  function automatic void check_bound(input longint seen, input longint low, input longint high,
                                      input string what);
    if (seen < low || seen > high) begin
      error($sformatf("%s in clock %0d, expected in clocks %0d to %0d", what, seen, low, high));
    end
  endfunction

  // Common set-up of every test
  task automatic start(input cas_role_e new_role, input bit link_aligned = 1'b1,
                       input index_t link_offset = '0);
    aligned = link_aligned;
    offset = link_offset;
    reset_unit(new_role);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    reset_since = -1;
    role_since = 0;
    rejoined = 1'b0;
    rejoin_clock = -1;
    index_base = 64'h0000_0001_2345_0000;
    index_cycle = 0;
    ready_percent = 100;
    auto_decide = 1'b1;
    decide_delay = 3;
    decide_next = 0;
    decide_draws = 0;
    merged_waiting = 1'b0;
    apply_lead = 16'd96;
    timeout_merge = 16'd112;
    aligned = 1'b1;
    offset = '0;
    rst_n = 1'b0;
    soft_rst = 1'b0;
    role = RoleStandalone;
    role_seen = RoleStandalone;
    out_monitor = new("out_rec", ContribWords);
    ret_monitor = new("ret_out_rec", UpdateWords);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "first_words";
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 200_000;
    debug = $test$plusargs("DEBUG");
    begin
      automatic int unsigned seed = 32'h5EED_0000;
      for (int i = 0; i < test_name.len(); i++) seed = seed * 31 + 32'(test_name[i]);
      void'($urandom(seed));
    end
    run_test();
    finish_test();
  end
