// Record path testbench: stimulus by clock, monitors, checks and the tests
package ndb_records_env_pkg;
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
  import ndb_records_tb_pkg::*;

  // Clocks from a record's hand-over, or a complete pair, to its first word
  localparam int SendDelay = 4;
  localparam int SlotClocks = 100;

  typedef virtual ndb_records_tb_if tb_vif_t;

  // Word stream of one sender, checked against the word rules
  class sender_monitor;
    string name;
    int length;
    bit numbered;
    bit framed;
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
      framed = 1'b1;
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
        if (pos != 0 && framed) problem = $sformatf("%s gap after word %0d of a record", name, pos - 1);
        pos = 0;
        return problem;
      end
      if ($isunknown(word)) return $sformatf("%s word %h unknown", name, word);
      if (numbered && int'(word[RecSeqLsb+:RecSeqWidth]) != seq) begin
        problem = $sformatf("%s word %h has SEQ %0d, expected %0d", name, word,
                            word[RecSeqLsb+:RecSeqWidth], seq);
      end
      seq = (int'(word[RecSeqLsb+:RecSeqWidth]) + 1) % 8;
      if (word[RecStartBit]) begin
        if (pos != 0 && framed) problem = $sformatf("%s START after %0d words of a record", name, pos);
        pos = 0;
        first = clock;
        words = '0;
      end else if (pos == 0) begin
        return framed ? $sformatf("%s word %h outside a record", name, word) : "";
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

  class records_env;
    tb_vif_t tb;
    int num_beam;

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
      index_t at_index;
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
    int decide_spacing;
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
    logic [RecWidth-1:0] ret_out_log[longint];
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
      ret_out_log.delete();
    endfunction

    // Drive

    function automatic void drive();
      tb.index = index_of(cycle);
      tb.frame = frames.exists(cycle);

      tb.in_valid = in_words.exists(cycle);
      tb.in_rec = tb.in_valid ? in_words[cycle] : RecWidth'($urandom);
      tb.ret_in_valid = ret_words.exists(cycle);
      tb.ret_in_rec = tb.ret_in_valid ? ret_words[cycle] : RecWidth'($urandom);

      tb.contrib_valid = contribs.exists(cycle);
      if (tb.contrib_valid) tb.contrib = contribs[cycle];
      else tb.contrib = contrib_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});

      tb.decided_valid = decisions.exists(cycle);
      if (tb.decided_valid) begin
        tb.decided = decisions[cycle];
        decided_log.push_back('{cycle, decisions[cycle], tb.index});
      end else begin
        tb.decided = update_t'({$urandom, $urandom, $urandom});
      end

      tb.merged_ready = ready_percent >= 100 ? 1'b1 : $urandom_range(0, 99) < ready_percent;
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
      if ($isunknown(tb.merged_valid)) begin
        error("merged_valid unknown");
        return;
      end
      if (merged_waiting) begin
        if (!tb.merged_valid) error("merged_valid fell before merged_ready");
        else if (tb.merged !== merged_held) begin
          error($sformatf("merged record changed while waiting: %s, then %s",
                          contrib_text(merged_held), contrib_text(tb.merged)));
        end
      end
      if (!tb.merged_valid) begin
        merged_waiting = 1'b0;
        return;
      end
      if ($isunknown(tb.merged)) error($sformatf("merged record unknown: %s", contrib_text(tb.merged)));
      if (!merged_waiting) merged_offered = cycle;
      if (tb.merged_ready) begin
        taken.push_back('{merged_offered, cycle, tb.merged});
        note($sformatf("merged taken: %s", contrib_text(tb.merged)));
        merged_waiting = 1'b0;
        if (auto_decide) begin
          longint clock = cycle + longint'(decide_delay);
          if (clock < decide_next) clock = decide_next;
          decisions[clock] = decide(tb.merged);
          decide_next = clock + longint'(decide_spacing);
        end
      end else begin
        merged_waiting = 1'b1;
        merged_held = tb.merged;
      end
    endfunction

    function automatic void sample_outputs_zero(input string why, input bit buses);
      if (tb.out_valid !== 1'b0 || tb.ret_out_valid !== 1'b0 || tb.merged_valid !== 1'b0 ||
          tb.update_valid !== 1'b0 || tb.pulse !== '0) begin
        error($sformatf("%s: out %b ret_out %b merged %b update %b pulses %b", why, tb.out_valid,
                        tb.ret_out_valid, tb.merged_valid, tb.update_valid, tb.pulse));
      end
      if (buses && (tb.out_rec !== '0 || tb.ret_out_rec !== '0 || tb.merged !== '0 || tb.update !== '0 ||
                    tb.update_apply !== '0 || tb.update_late !== 1'b0)) begin
        error($sformatf("%s: out_rec %h ret_out_rec %h merged %h update %h apply %h late %b", why,
                        tb.out_rec, tb.ret_out_rec, tb.merged, tb.update, tb.update_apply, tb.update_late));
      end
    endfunction

    function automatic void sample();
      string problem;

      if (!tb.rst_n || tb.soft_rst) begin
        if (reset_since < 0) reset_since = cycle;
        rejoined = 1'b0;
        out_monitor.restart();
        ret_monitor.restart();
        merged_waiting = 1'b0;
      end else begin
        reset_since = -1;
        if (!rejoined && tb.frame) begin
          rejoined = 1'b1;
          rejoin_clock = cycle;
          note("rejoin");
        end
      end
      if (tb.role !== role_seen) begin
        role_seen = tb.role;
        role_since = cycle;
      end

      // Nothing leaves a unit in reset, the first clock aside, or a standalone one
      if (reset_since >= 0 && cycle > reset_since) begin
        sample_outputs_zero(tb.rst_n ? "soft reset" : "rst_n", 1'b0);
        return;
      end
      if (tb.rst_n && tb.role == RoleStandalone && cycle > role_since) begin
        sample_outputs_zero("standalone", 1'b1);
        standalone_checks++;
        return;
      end
      if ((!rejoined || cycle == rejoin_clock) && (tb.out_valid !== 1'b0 || tb.ret_out_valid !== 1'b0))
      begin
        error($sformatf("record words before the rejoin point: out %b ret_out %b", tb.out_valid,
                        tb.ret_out_valid));
      end

      for (int k = 0; k < Pulses; k++) begin
        if ($isunknown(tb.pulse[k])) error($sformatf("%s unknown", PulseName[k]));
        else if (tb.pulse[k]) begin
          pulse_clocks[k].push_back(cycle);
          note(PulseName[k]);
        end
      end

      if (debug && tb.out_valid) note($sformatf("out_rec %h", tb.out_rec));
      if (debug && tb.ret_out_valid) note($sformatf("ret_out_rec %h", tb.ret_out_rec));
      if (debug && tb.in_valid) note($sformatf("in_rec %h", tb.in_rec));
      if (debug && tb.ret_in_valid) note($sformatf("ret_in_rec %h", tb.ret_in_rec));
      if (debug && tb.contrib_valid) note($sformatf("contrib %s", contrib_text(tb.contrib)));
      problem = out_monitor.take(tb.out_valid, tb.out_rec, cycle);
      if (problem != "") error(problem);
      // a middle chip forwards return words as they come, broken records too
      ret_monitor.numbered = tb.role != RoleMiddle;
      ret_monitor.framed = tb.role != RoleMiddle;
      if (tb.ret_out_valid === 1'b1) ret_out_log[cycle] = tb.ret_out_rec;
      problem = ret_monitor.take(tb.ret_out_valid, tb.ret_out_rec, cycle);
      if (problem != "") error(problem);

      sample_merged();

      if ($isunknown(tb.update_valid)) error("update_valid unknown");
      else if (tb.update_valid) begin
        if ($isunknown({tb.update, tb.update_apply, tb.update_late})) begin
          error($sformatf("update record unknown: %s apply %h late %b", update_text(tb.update),
                          tb.update_apply, tb.update_late));
        end
        updates_seen.push_back('{cycle, tb.update, tb.update_apply, tb.update_late});
        note($sformatf("update: %s apply %0h late %b", update_text(tb.update), tb.update_apply,
                       tb.update_late));
      end
    endfunction

    task automatic step();
      @(negedge tb.clk);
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
      tb.rst_n = 1'b0;
      tb.soft_rst = 1'b0;
      tb.role = new_role;
      run_clocks(4);
      tb.rst_n = 1'b1;
      run_clocks(3);
      frames[cycle] = 1'b1;
      run_clocks(4);
      if (!rejoined) error("no rejoin after rst_n");

      // first and middle chips discard return words for 256 clocks more
      run_clocks(260);
      clear_seen();
    endtask

    task automatic soft_reset(input int clocks);
      tb.soft_rst = 1'b1;
      run_clocks(clocks);
      tb.soft_rst = 1'b0;
    endtask

    // Record words on a link: SEQ and START around each payload word
    function automatic logic [RecWidth-1:0] link_word(input int seq, input logic [RecWidth-1:0] payload);
      logic [RecWidth-1:0] word = payload;
      word[RecSeqLsb+:RecSeqWidth] = RecSeqWidth'(seq);
      return word;
    endfunction

    // Contribution record on in_rec from clock start
    function automatic void put_contrib(input longint start, input int seq, input contrib_t record);
      cwords_t words = contrib_words(record);
      for (int i = 0; i < ContribWords; i++) in_words[start+i] = link_word(seq + i, words[i]);
    endfunction

    function automatic void put_update(input longint start, input int seq, input update_t record,
                                       input rec_index_t apply);
      uwords_t words = update_words(record, apply);
      for (int i = 0; i < UpdateWords; i++) ret_words[start+i] = link_word(seq + i, words[i]);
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

    function automatic void check_bound(input longint seen, input longint low, input longint high,
                                        input string what);
      if (seen < low || seen > high) begin
        error($sformatf("%s in clock %0d, expected in clocks %0d to %0d", what, seen, low, high));
      end
    endfunction

    // Common set-up of every test
    task automatic start(input cas_role_e new_role, input bit link_aligned = 1'b1,
                         input index_t link_offset = '0);
      tb.aligned = link_aligned;
      tb.offset = link_offset;
      reset_unit(new_role);
    endtask

    // Tests

    int in_seq;
    int ret_seq;

    function automatic rec_index_t hop_low();
      return rec_index_t'(tb.offset);
    endfunction

    // Key j of a run: num_beam beams per snapshot, snapshots 256 samples apart
    function automatic int key_beam(input int j);
      return j % num_beam;
    endfunction

    function automatic rec_index_t key_snap(input rec_index_t base, input int j);
      return base + rec_index_t'(256 * (j / num_beam));
    endfunction

    // Upstream record in this chip's index, sent in the upstream index from clock at
    function automatic longint put_up(input longint at, input contrib_t record);
      contrib_t sent = record;
      sent.snap = record.snap + hop_low();
      put_contrib(at, in_seq, sent);
      in_seq += ContribWords;
      return at + ContribWords - 1;
    endfunction

    // Update record as the next chip sends it, in this chip's index
    function automatic longint put_ret(input longint at, input update_t record, input rec_index_t apply);
      put_update(at, ret_seq, record, apply);
      ret_seq += UpdateWords;
      return at + UpdateWords - 1;
    endfunction

    // One payload word of a record on in_rec, with its own SEQ
    function automatic void put_in_word(input longint at, input int seq, input contrib_t record,
                                        input int position);
      contrib_t sent = record;
      cwords_t words;
      sent.snap = record.snap + hop_low();
      words = contrib_words(sent);
      in_words[at] = link_word(seq, words[position]);
    endfunction

    function automatic void put_ret_word(input longint at, input int seq, input update_t record,
                                         input rec_index_t apply, input int position);
      uwords_t words = update_words(record, apply);
      ret_words[at] = link_word(seq, words[position]);
    endfunction

    function automatic contrib_t random_pass(input int beam, input rec_index_t snap,
                                             input int applied);
      longint q = {$urandom, $urandom} & ((64'd1 << 53) - 1);
      longint norm = {$urandom, $urandom} & ((64'd1 << 53) - 1);
      int e_re = $signed($urandom) >>> 5;
      int e_im = $signed($urandom) >>> 5;
      return pass_record(beam, snap, applied, e_re, e_im, q, norm);
    endfunction

    function automatic update_t random_update(input int beam, input rec_index_t snap);
      update_t record = '0;
      record.beam = 2'(beam);
      record.snap = snap;
      case ($urandom_range(0, 3))
        0: record.is_void = 1'b1;
        1: record.trip = 1'b1;
        default: begin
          record.commit = 1'($urandom);
          record.leak = 5'($urandom);
          record.shift = 6'($urandom);
          record.g_re = GainWidth'($urandom);
          record.g_im = GainWidth'($urandom);
        end
      endcase
      return record;
    endfunction

    // The full index with these low bits nearest to the given one
    function automatic index_t nearest(input index_t close_to, input rec_index_t low);
      rec_index_t diff = low - rec_index_t'(close_to);
      return close_to + index_t'(longint'($signed(diff)));
    endfunction

    // What a first or middle chip gives its engine for an update record whose
    // last word came in clock last
    function automatic update_seen_t expected_update(input longint last, input update_t record,
                                                     input rec_index_t apply);
      update_seen_t want;
      want.clock = last + 1;
      want.record = record;
      want.apply = nearest(index_of(last - 2), apply);
      want.late = $signed(index_of(last) - want.apply) >= 0;
      return want;
    endfunction

    function automatic void expect_no_records(input string where);
      contrib_t none[$];
      update_seen_t no_updates[$];
      uwords_t no_words[$];
      expect_taken(none, where);
      expect_sent(none, where);
      expect_updates(no_updates, where);
      expect_returned(no_words, where, 1'b0);
    endfunction

    //
    // First chip
    //

    task automatic test_first_words();
      contrib_t sent[$];
      longint at[$];
      rec_index_t snap = 28'hABCDE00;
      longint t;
      start(RoleFirst);

      // one record of each kind, apart
      sent.push_back(pass_record(0, snap, 255, -1, 28'sh7FFFFFF, 64'h00FF_FFFF_FFFF_FFFF,
                                 64'h00AA_5555_AAAA_5555));
      sent.push_back(void_record(1 % num_beam, snap, 200, 1'b1));
      sent.push_back(void_record(2 % num_beam, snap, 17, 1'b0));
      sent.push_back(trip_record(3 % num_beam, snap, 0, 1'b1));
      t = cycle + 2;
      foreach (sent[i]) begin
        contribs[t] = sent[i];
        at.push_back(t);
        t += 12;
      end

      // a burst of every beam in consecutive clocks, the next snapshot
      t += 20;
      for (int b = 0; b < num_beam; b++) begin
        contrib_t record = random_pass(b, snap + 28'd256, 9);
        if (b == 1) record.e_re = -28'sd134217728;
        sent.push_back(record);
        contribs[t+b] = record;
        at.push_back(t + b);
      end

      // the partial-sum link in is ignored by a first chip
      for (longint c = cycle; c < t + 40; c += 3) in_words[c] = RecWidth'($urandom);
      put_contrib(cycle + 30, 2, sent[0]);

      run_until(t + 8 * num_beam + 30);
      expect_sent(sent, "first chip records");
      for (int i = 0; i < out_monitor.done_first.size() && i < at.size(); i++) begin
        longint low = at[i] + SendDelay;
        longint high = at[i] + SendDelay;
        if (i >= 4) high = at[4] + SendDelay + ContribWords * (i - 4);
        check_bound(out_monitor.done_first[i], low, high, $sformatf("first word of record %0d", i));
      end
      expect_counts("first chip");
      begin
        contrib_t none[$];
        update_seen_t no_updates[$];
        expect_taken(none, "first chip");
        expect_updates(no_updates, "first chip");
      end
    endtask

    //
    // Receive rules, last chip
    //

    // Own record of key j at the start of a slot, its upstream partner from clock +2
    function automatic contrib_t own_at(input longint at, input int j, input rec_index_t base);
      contrib_t record = random_pass(key_beam(j), key_snap(base, j), 33);
      contribs[at] = record;
      return record;
    endfunction

    task automatic test_rx_gap();
      contrib_t expected[$];
      rec_index_t base = 28'h0100000;
      longint t;
      start(RoleLast);
      tb.timeout_merge = 60;
      in_seq = 3;

      // gap after word 2: the record and the 5 words after the gap
      t = cycle + 4;
      begin
        contrib_t own = own_at(t, 0, base);
        contrib_t up = own;
        up.e_re = 1000;
        for (int i = 0; i < 8; i++) put_in_word(t + 2 + i + (i >= 3), in_seq + i, up, i);
        in_seq += 8;
        expected.push_back(model_timeout(own));
      end

      // intact
      t += SlotClocks;
      begin
        contrib_t own = own_at(t, 1, base);
        contrib_t up = random_pass(key_beam(1), key_snap(base, 1), 33);
        void'(put_up(t + 2, up));
        expected.push_back(model_merge(up, own));
      end

      // gap before the last word
      t += SlotClocks;
      begin
        contrib_t own = own_at(t, 2, base);
        contrib_t up = own;
        for (int i = 0; i < 8; i++) put_in_word(t + 2 + i + (i >= 7), in_seq + i, up, i);
        in_seq += 8;
        expected.push_back(model_timeout(own));
      end

      t += SlotClocks;
      begin
        contrib_t own = own_at(t, 3, base);
        contrib_t up = random_pass(key_beam(3), key_snap(base, 3), 33);
        void'(put_up(t + 2, up));
        expected.push_back(model_merge(up, own));
      end

      run_until(t + SlotClocks);
      expect_taken(expected, "gaps");
      expect_counts("gaps", .drops(6 + 2), .timeouts(2));
    endtask

    task automatic test_rx_seq_error();
      contrib_t expected[$];
      rec_index_t base = 28'h0200000;
      longint t;
      int seq;
      start(RoleLast);
      tb.timeout_merge = 60;
      in_seq = 6;

      // word 3 skips two numbers: the record, then words 4 to 7 outside any
      t = cycle + 4;
      begin
        contrib_t own = own_at(t, 0, base);
        seq = in_seq;
        for (int i = 0; i < 8; i++) put_in_word(t + 2 + i, seq + i + (i >= 3 ? 2 : 0), own, i);
        in_seq = seq + 10;
        expected.push_back(model_timeout(own));
      end

      // START out of sequence still opens a record
      t += SlotClocks;
      begin
        contrib_t own = own_at(t, 1, base);
        contrib_t up = random_pass(key_beam(1), key_snap(base, 1), 33);
        in_seq += 3;
        void'(put_up(t + 2, up));
        expected.push_back(model_merge(up, own));
      end

      // word 4 repeated: the record, then words 5 to 7
      t += SlotClocks;
      begin
        contrib_t own = own_at(t, 2, base);
        seq = in_seq;
        for (int i = 0; i < 5; i++) put_in_word(t + 2 + i, seq + i, own, i);
        put_in_word(t + 7, seq + 4, own, 4);
        for (int i = 5; i < 8; i++) put_in_word(t + 3 + i, seq + i, own, i);
        in_seq = seq + 8;
        expected.push_back(model_timeout(own));
      end

      t += SlotClocks;
      begin
        contrib_t own = own_at(t, 3, base);
        contrib_t up = random_pass(key_beam(3), key_snap(base, 3), 33);
        void'(put_up(t + 2, up));
        expected.push_back(model_merge(up, own));
      end

      run_until(t + SlotClocks);
      expect_taken(expected, "sequence errors");
      expect_counts("sequence errors", .seq_errs(3), .drops(5 + 4), .timeouts(2));
    endtask

    task automatic test_rx_early_start();
      contrib_t expected[$];
      rec_index_t base = 28'h0300000;
      longint t;
      start(RoleLast);
      tb.timeout_merge = 60;
      in_seq = 1;

      // record A cut by the START of B, in sequence: A's own record leaves
      // alone as a trip request when B's pair is at both heads
      t = cycle + 4;
      begin
        contrib_t own_a = own_at(t, 0, base);
        contrib_t own_b = own_at(t + 1, 1, base);
        contrib_t up_b = random_pass(key_beam(1), key_snap(base, 1), 33);
        for (int i = 0; i < 5; i++) put_in_word(t + 2 + i, in_seq + i, own_a, i);
        in_seq += 5;
        void'(put_up(t + 7, up_b));
        expected.push_back(disagree_alone(own_a));
        expected.push_back(model_merge(up_b, own_b));
      end

      // record C cut by a START that is out of sequence
      t += SlotClocks;
      begin
        contrib_t own_c = own_at(t, 2, base);
        contrib_t own_d = own_at(t + 1, 3, base);
        contrib_t up_d = random_pass(key_beam(3), key_snap(base, 3), 33);
        for (int i = 0; i < 3; i++) put_in_word(t + 2 + i, in_seq + i, own_c, i);
        in_seq += 3 + 4;
        void'(put_up(t + 5, up_d));
        expected.push_back(disagree_alone(own_c));
        expected.push_back(model_merge(up_d, own_d));
      end

      run_until(t + SlotClocks);
      expect_taken(expected, "early START");
      expect_counts("early START", .seq_errs(1), .drops(2), .disagrees(2), .faults(2));
    endtask

    task automatic test_rx_stray_words();
      contrib_t expected[$];
      rec_index_t base = 28'h0400000;
      longint t;
      start(RoleLast);
      tb.timeout_merge = 60;
      in_seq = 0;

      // three words without a record, then a record
      t = cycle + 4;
      begin
        contrib_t own = own_at(t + 10, 0, base);
        contrib_t up = random_pass(key_beam(0), key_snap(base, 0), 33);
        for (int i = 0; i < 3; i++) put_in_word(t + i, in_seq + i, up, 5 + i);
        in_seq += 3;
        void'(put_up(t + 12, up));
        expected.push_back(model_merge(up, own));
      end

      // two words right after a complete record
      t += SlotClocks;
      begin
        contrib_t own = own_at(t, 1, base);
        contrib_t up = random_pass(key_beam(1), key_snap(base, 1), 33);
        longint last = put_up(t + 2, up);
        put_in_word(last + 1, in_seq, up, 1);
        put_in_word(last + 2, in_seq + 1, up, 2);
        in_seq += 2;
        expected.push_back(model_merge(up, own));
      end

      // one word out of sequence and outside a record: counted once in each
      t += SlotClocks;
      begin
        contrib_t own = own_at(t + 10, 2, base);
        contrib_t up = random_pass(key_beam(2), key_snap(base, 2), 33);
        put_in_word(t, in_seq + 4, up, 3);
        in_seq += 5;
        void'(put_up(t + 12, up));
        expected.push_back(model_merge(up, own));
      end

      run_until(t + SlotClocks);
      expect_taken(expected, "stray words");
      expect_counts("stray words", .seq_errs(1), .drops(3 + 2 + 1));
    endtask

    task automatic test_rx_eight_lost();
      contrib_t expected[$];
      rec_index_t base = 28'h0500000;
      longint t;
      start(RoleLast);
      tb.timeout_merge = 60;
      in_seq = 2;

      // A and B back to back, the last 3 words of A and the first 5 of B lost:
      // the words that arrive follow on in SEQ but not in time
      t = cycle + 4;
      begin
        contrib_t own_a = own_at(t, 0, base);
        contrib_t own_b = own_at(t + 1, 1, base);
        contrib_t up_a = random_pass(key_beam(0), key_snap(base, 0), 33);
        contrib_t up_b = random_pass(key_beam(1), key_snap(base, 1), 33);
        for (int i = 0; i < 5; i++) put_in_word(t + 2 + i, in_seq + i, up_a, i);
        for (int i = 5; i < 8; i++) put_in_word(t + 10 + i, in_seq + 8 + i, up_b, i);
        in_seq += 16;
        expected.push_back(model_timeout(own_a));
        expected.push_back(model_timeout(own_b));
      end

      t += SlotClocks;
      begin
        contrib_t own = own_at(t, 2, base);
        contrib_t up = random_pass(key_beam(2), key_snap(base, 2), 33);
        void'(put_up(t + 2, up));
        expected.push_back(model_merge(up, own));
      end

      run_until(t + SlotClocks);
      expect_taken(expected, "eight words lost");
      expect_counts("eight words lost", .drops(1 + 3), .timeouts(2));
    endtask

    //
    // Receive rules, return link of a first chip
    //

    task automatic test_rx_return_rules();
      update_seen_t expected[$];
      rec_index_t snap = 28'h0600000;
      longint t;
      start(RoleFirst);
      ret_seq = 4;
      t = cycle + 4;

      // gap after word 1: the record and words 2 to 4
      begin
        update_t record = random_update(0, snap);
        rec_index_t apply = rec_index_t'(index_of(t) + 600);
        for (int i = 0; i < 5; i++) put_ret_word(t + i + (i >= 2), ret_seq + i, record, apply, i);
        ret_seq += 5;
      end

      // word 3 out of sequence: the record and word 4
      t += 20;
      begin
        update_t record = random_update(1 % num_beam, snap);
        rec_index_t apply = rec_index_t'(index_of(t) + 600);
        for (int i = 0; i < 5; i++) put_ret_word(t + i, ret_seq + i + (i >= 3 ? 3 : 0), record, apply, i);
        ret_seq += 8;
      end

      // a START before the record is complete
      t += 20;
      begin
        update_t cut = random_update(2 % num_beam, snap);
        update_t record = random_update(3 % num_beam, snap);
        rec_index_t apply = rec_index_t'(index_of(t) + 600);
        longint last;
        for (int i = 0; i < 3; i++) put_ret_word(t + i, ret_seq + i, cut, apply, i);
        ret_seq += 3;
        last = put_ret(t + 3, record, apply);
        expected.push_back(expected_update(last, record, apply));
      end

      // two words outside a record
      t += 20;
      begin
        update_t record = random_update(0, snap + 28'd256);
        put_ret_word(t, ret_seq, record, 0, 3);
        put_ret_word(t + 1, ret_seq + 1, record, 0, 4);
        ret_seq += 2;
      end

      // a START out of sequence opens a record
      t += 20;
      begin
        update_t record = random_update(1 % num_beam, snap + 28'd256);
        rec_index_t apply = rec_index_t'(index_of(t) + 600);
        longint last;
        ret_seq += 5;
        last = put_ret(t, record, apply);
        expected.push_back(expected_update(last, record, apply));
      end

      t += 20;
      begin
        update_t record = random_update(2 % num_beam, snap + 28'd256);
        rec_index_t apply = rec_index_t'(index_of(t) + 600);
        longint last = put_ret(t, record, apply);
        expected.push_back(expected_update(last, record, apply));
      end

      run_until(t + 20);
      expect_updates(expected, "return receive rules");
      expect_counts("return receive rules", .ret_seq_errs(2), .drops(4 + 2 + 1 + 2));
    endtask

    //
    // Hops, merge and decision of a last chip
    //

    // Update records that a last chip sends for the decisions it was given
    function automatic void expected_decisions(output update_seen_t updates[$],
                                               output uwords_t words[$]);
      updates.delete();
      words.delete();
      foreach (decided_log[i]) begin
        update_seen_t want;
        update_t sent = decided_log[i].record;
        index_t apply = decided_log[i].at_index + index_t'(2 * int'(tb.apply_lead));
        want.clock = decided_log[i].clock + 1;
        want.record = decided_log[i].record;
        want.apply = apply;
        want.late = 1'b0;
        updates.push_back(want);
        sent.snap = sent.snap + hop_low();
        words.push_back(update_words(sent, rec_index_t'(apply) + hop_low()));
      end
    endfunction

    function automatic void expect_decisions(input string where);
      update_seen_t updates[$];
      uwords_t words[$];
      expected_decisions(updates, words);
      if (decided_log.size() == 0) error($sformatf("%s: no decisions were made", where));
      expect_updates(updates, where);
      expect_returned(words, where, 1'b0);
    endfunction

    task automatic test_hop_translate();
      contrib_t expected[$];
      rec_index_t base = 28'hFFFFE00;
      longint t;
      // the hop's low bits wrap, and so do the keys and apply indices
      start(RoleLast, 1'b1, 64'h0123_4567_8FFF_FFC0);
      in_seq = 0;
      set_index(64'h0000_0005_0FFF_FE00);
      t = cycle + 4;
      for (int j = 0; j < 4 * num_beam; j++) begin
        contrib_t own = own_at(t, j, base);
        contrib_t up = random_pass(key_beam(j), key_snap(base, j), 33);
        void'(put_up(t + 1, up));
        expected.push_back(model_merge(up, own));
        t += 40;
      end
      run_until(t + 60);
      expect_taken(expected, "hop translation");
      expect_decisions("hop translation");
      expect_counts("hop translation");
    endtask

    task automatic test_merge_sums();
      contrib_t expected[$];
      contrib_t own[$];
      contrib_t up[$];
      rec_index_t base = 28'h0700000;
      longint t;
      start(RoleLast, 1'b1, 64'h0000_0000_0000_1000);
      in_seq = 0;

      for (int j = 0; j < 16; j++) begin
        int applied = $urandom_range(0, 255);
        own.push_back(random_pass(key_beam(j), key_snap(base, j), applied));
        up.push_back(random_pass(key_beam(j), key_snap(base, j), applied));
      end

      // saturation of E, and the three-chip example of the arithmetic
      own[0].e_re = 100_000_000;
      up[0].e_re = 100_000_000;
      own[0].e_im = -100_000_000;
      up[0].e_im = -100_000_000;
      own[1].e_re = -130_000_000;
      up[1].e_re = 134_217_727;
      own[1].e_im = 134_217_727;
      up[1].e_im = 1;
      own[2].e_re = -134_217_728;
      up[2].e_re = -1;
      own[2].e_im = 134_217_727;
      up[2].e_im = -134_217_728;
      own[3].q = (64'd1 << 53) - 1;
      up[3].q = (64'd1 << 53) - 1;
      own[3].norm = 64'd1 << 54;
      up[3].norm = (64'd1 << 54) - 1;

      t = cycle + 4;
      foreach (own[j]) begin
        contribs[t] = own[j];
        void'(put_up(t + 2, up[j]));
        expected.push_back(model_merge(up[j], own[j]));
        t += 16;
      end
      run_until(t + 40);
      if (expected[0].e_re != 28'sd134217727 || expected[0].e_im != -28'sd134217728 ||
          expected[1].e_re != 28'sd4217727) begin
        error($sformatf("model merge of the saturation cases: %s, %s", contrib_text(expected[0]),
                        contrib_text(expected[1])));
      end
      expect_taken(expected, "merge sums");
      expect_counts("merge sums");
    endtask

    typedef struct {
      string name;
      contrib_t up;
      contrib_t own;
      bit fault;
      bit is_void;
      bit timeout;
      bit disagree;
    } table_row_t;

    task automatic test_merge_table();
      table_row_t rows[$];
      contrib_t expected[$];
      rec_index_t base = 28'h0800000;
      longint t;
      int disagrees = 0;
      int faults = 0;
      start(RoleLast);
      in_seq = 0;

      // up, own, then the kind the table gives: fault, void, timeout, disagreement
      rows.push_back('{"trip request and pass", trip_record(0, 0, 4, 0), random_pass(0, 0, 4), 1, 1, 0, 0});
      rows.push_back('{"pass and trip request", random_pass(0, 0, 4), trip_record(0, 0, 4, 0), 1, 1, 0, 0});
      rows.push_back('{"trip request and frozen", trip_record(0, 0, 4, 1), void_record(0, 0, 4, 1), 1, 1, 0, 0});
      rows.push_back('{"time-out void and trip request", timeout_record(0, 0, 4, 0), trip_record(0, 0, 4, 0), 1, 1, 1, 0});
      rows.push_back('{"time-out void and pass", timeout_record(0, 0, 4, 0), random_pass(0, 0, 4), 0, 1, 1, 0});
      rows.push_back('{"time-out void and frozen", timeout_record(0, 0, 9, 1), void_record(0, 0, 4, 1), 0, 1, 1, 0});
      rows.push_back('{"time-out void and dropped", timeout_record(0, 0, 9, 1), void_record(0, 0, 4, 0), 0, 1, 1, 0});
      rows.push_back('{"pass and frozen", random_pass(0, 0, 4), void_record(0, 0, 4, 1), 1, 1, 0, 1});
      rows.push_back('{"pass and dropped", random_pass(0, 0, 4), void_record(0, 0, 4, 0), 1, 1, 0, 1});
      rows.push_back('{"frozen and dropped", void_record(0, 0, 4, 1), void_record(0, 0, 4, 0), 1, 1, 0, 1});
      rows.push_back('{"dropped and pass", void_record(0, 0, 4, 0), random_pass(0, 0, 4), 1, 1, 0, 1});
      rows.push_back('{"frozen and pass", void_record(0, 0, 4, 1), random_pass(0, 0, 4), 1, 1, 0, 1});
      rows.push_back('{"dropped and frozen", void_record(0, 0, 4, 0), void_record(0, 0, 4, 1), 1, 1, 0, 1});
      rows.push_back('{"pass records, APPLIED differs", random_pass(0, 0, 5), random_pass(0, 0, 6), 1, 1, 0, 1});
      rows.push_back('{"frozen records, APPLIED differs", void_record(0, 0, 3, 1), void_record(0, 0, 9, 1), 0, 1, 0, 0});
      rows.push_back('{"dropped records", void_record(0, 0, 3, 0), void_record(0, 0, 200, 0), 0, 1, 0, 0});
      rows.push_back('{"pass records", random_pass(0, 0, 77), random_pass(0, 0, 77), 0, 0, 0, 0});

      t = cycle + 4;
      foreach (rows[i]) begin
        contrib_t want;
        rows[i].up.beam = 2'(key_beam(i));
        rows[i].own.beam = 2'(key_beam(i));
        rows[i].up.snap = key_snap(base, i);
        rows[i].own.snap = key_snap(base, i);
        want = model_merge(rows[i].up, rows[i].own);
        if (want.fault != rows[i].fault || want.is_void != rows[i].is_void ||
            want.timeout != rows[i].timeout || want.frozen != rows[i].own.frozen ||
            want.applied != rows[i].own.applied) begin
          error($sformatf("merge table, %s: the model gives %s", rows[i].name, contrib_text(want)));
        end
        expected.push_back(want);
        if (rows[i].disagree) disagrees++;
        if (want.fault) faults++;
        contribs[t] = rows[i].own;
        void'(put_up(t + 2, rows[i].up));
        t += 16;
      end
      run_until(t + 40);
      expect_taken(expected, "merge table");
      expect_counts("merge table", .disagrees(disagrees), .faults(faults));
    endtask

    // Heads with different keys: the earlier one leaves alone as a trip request
    task automatic test_merge_order();
      contrib_t expected[$];
      longint t;
      start(RoleLast, 1'b1, 64'hFFFF_FFFF_FFFF_FF00);
      in_seq = 0;
      t = cycle + 4;

      // upstream head earlier
      begin
        contrib_t up_x = random_pass(0, 28'hFFFFC00, 1);
        contrib_t own_y = random_pass(1 % num_beam, 28'hFFFFC00 + (num_beam > 1 ? 0 : 256), 1);
        contrib_t up_y = random_pass(int'(own_y.beam), own_y.snap, 1);
        void'(put_up(t, up_x));
        contribs[t + 12] = own_y;
        void'(put_up(t + 14, up_y));
        expected.push_back(disagree_alone(up_x));
        expected.push_back(model_merge(up_y, own_y));
      end

      // own head earlier
      t += 40;
      begin
        contrib_t own_p = random_pass(0, 28'hFFFFE00, 1);
        contrib_t own_q = random_pass(1 % num_beam, 28'hFFFFE00 + (num_beam > 1 ? 0 : 256), 1);
        contrib_t up_q = random_pass(int'(own_q.beam), own_q.snap, 1);
        contribs[t] = own_p;
        contribs[t + 1] = own_q;
        void'(put_up(t + 3, up_q));
        expected.push_back(disagree_alone(own_p));
        expected.push_back(model_merge(up_q, own_q));
      end

      // keys on both sides of the wrap of the low 28 bits
      t += 40;
      begin
        contrib_t own_p = void_record(0, 28'hFFFFFF0, 1, 1'b1);
        contrib_t own_q = void_record(0, 28'h0000010, 1, 1'b1);
        contrib_t up_q = void_record(0, 28'h0000010, 1, 1'b1);
        contribs[t] = own_p;
        contribs[t + 1] = own_q;
        void'(put_up(t + 3, up_q));
        expected.push_back(disagree_alone(own_p));
        expected.push_back(model_merge(up_q, own_q));
      end
      t += 40;
      begin
        contrib_t up_x = random_pass(0, 28'h0000100, 1);
        contrib_t own_y = random_pass(0, 28'h0000200, 1);
        contrib_t up_y = random_pass(0, 28'h0000200, 1);
        void'(put_up(t, up_x));
        contribs[t + 12] = own_y;
        void'(put_up(t + 14, up_y));
        expected.push_back(disagree_alone(up_x));
        expected.push_back(model_merge(up_y, own_y));
      end

      run_until(t + 60);
      expect_taken(expected, "merge order");
      expect_counts("merge order", .disagrees(4), .faults(4));
    endtask

    task automatic test_stale_heads();
      contrib_t expected[$];
      rec_index_t base = 28'h0000080;
      longint t;
      start(RoleLast, 1'b1, 64'h0000_0000_0100_0000);
      tb.timeout_merge = 40;
      in_seq = 0;
      t = cycle + 4;

      // an upstream record alone after reset is not stale, it times out
      begin
        contrib_t up_z = random_pass(0, base - 28'd1024, 3);
        void'(put_up(t, up_z));
        expected.push_back(model_timeout(up_z));
      end

      // own A times out, then its partner and two earlier keys come in
      t += 60;
      begin
        contrib_t own_a = random_pass(0, base, 3);
        contribs[t] = own_a;
        expected.push_back(model_timeout(own_a));
        void'(put_up(t + 50, random_pass(0, base, 3)));
        void'(put_up(t + 70, random_pass(1 % num_beam, base - 28'd256, 3)));
        void'(put_up(t + 90, random_pass(0, base - 28'd512, 3)));
        void'(put_up(t + 98, random_pass(0, base - 28'd256, 3)));
      end

      // B after A merges as usual
      t += 130;
      begin
        contrib_t own_b = random_pass(1 % num_beam, num_beam > 1 ? base : base + 28'd256, 3);
        contrib_t up_b = random_pass(int'(own_b.beam), own_b.snap, 3);
        contribs[t] = own_b;
        void'(put_up(t + 2, up_b));
        expected.push_back(model_merge(up_b, own_b));
      end

      // an upstream record times out while the own FIFO is empty, then an own
      // record of an earlier key comes: the own head is stale
      t += 60;
      begin
        contrib_t up_u = random_pass(0, base + 28'd512, 3);
        contrib_t own_c = random_pass(0, base + 28'd768, 3);
        contrib_t up_c = random_pass(0, base + 28'd768, 3);
        void'(put_up(t, up_u));
        expected.push_back(model_timeout(up_u));
        contribs[t + 60] = random_pass(0, base + 28'd256, 3);
        contribs[t + 80] = own_c;
        void'(put_up(t + 82, up_c));
        expected.push_back(model_merge(up_c, own_c));
        t += 90;
      end

      run_until(t + 60);
      expect_taken(expected, "stale heads");
      expect_counts("stale heads", .stales(5), .timeouts(3));
    endtask

    task automatic test_stale_trip();
      contrib_t expected[$];
      rec_index_t base = 28'h0000C00;
      longint t;
      start(RoleLast, 1'b1, 64'h0000_0000_0200_0000);
      tb.timeout_merge = 40;
      in_seq = 0;
      t = cycle + 4;

      // own A times out, then upstream a trip request of an earlier key and
      // A's pass record: the trip request leaves as one, the pass is discarded
      // because the trip request leaves the key of the last pop at A
      begin
        contrib_t own_a = random_pass(0, base, 5);
        contrib_t up_trip = trip_record(0, base - 28'd256, 5, 1'b0);
        contribs[t] = own_a;
        expected.push_back(model_timeout(own_a));
        void'(put_up(t + 50, up_trip));
        expected.push_back(disagree_alone(up_trip));
        void'(put_up(t + 70, random_pass(0, base, 5)));
      end

      // an upstream record times out while the own FIFO is empty, then an own
      // trip request of an earlier key comes and leaves as one
      t += 130;
      begin
        contrib_t up_u = random_pass(0, base + 28'd512, 5);
        contrib_t own_trip = trip_record(0, base + 28'd256, 5, 1'b1);
        void'(put_up(t, up_u));
        expected.push_back(model_timeout(up_u));
        contribs[t + 60] = own_trip;
        expected.push_back(disagree_alone(own_trip));
      end

      // the next key merges as usual
      t += 90;
      begin
        contrib_t own_c = random_pass(0, base + 28'd768, 5);
        contrib_t up_c = random_pass(0, base + 28'd768, 5);
        contribs[t] = own_c;
        void'(put_up(t + 2, up_c));
        expected.push_back(model_merge(up_c, own_c));
      end

      run_until(t + 60);
      expect_taken(expected, "stale trip requests");
      expect_counts("stale trip requests", .stales(3), .timeouts(2), .faults(2));
    endtask

    //
    // Merge time-out
    //

    // A record that arrived in clock complete is popped alone in clock
    // complete + MERGE and offered from the output register in the next clock.
    // The count pulse may come with the pop or a clock later.
    function automatic void expect_timeout_pulse(input longint complete, input string where);
      longint pop = complete + longint'(tb.timeout_merge);
      expect_pulses(PulseTimeout, 1, where);
      if (pulse_clocks[PulseTimeout].size() == 1) begin
        check_bound(pulse_clocks[PulseTimeout][0], pop, pop + 1, {where, ": merge_timeout"});
      end
      if (taken.size() > 0) check_bound(taken[0].offered, pop + 1, pop + 1, {where, ": offered"});
    endfunction

    task automatic test_timeout_exact();
      rec_index_t base = 28'h0900000;
      longint t;
      start(RoleLast, 1'b1, 64'h0000_0000_0000_0200);
      tb.timeout_merge = 50;
      in_seq = 0;

      // own record alone
      t = cycle + 4;
      begin
        contrib_t own = own_at(t, 0, base);
        contrib_t expected[$] = '{model_timeout(own)};
        run_until(t + 80);
        expect_taken(expected, "own record alone");
        expect_timeout_pulse(t, "own record alone");
        expect_counts("own record alone", .timeouts(1));
        clear_seen();
      end

      // partner complete MERGE - 1 clocks after the own record
      t = cycle + 4;
      begin
        contrib_t own = own_at(t, 1, base);
        contrib_t up = random_pass(key_beam(1), key_snap(base, 1), 33);
        contrib_t expected[$] = '{model_merge(up, own)};
        void'(put_up(t + 50 - 1 - 7, up));
        run_until(t + 80);
        expect_taken(expected, "partner after MERGE - 1 clocks");
        expect_counts("partner after MERGE - 1 clocks");
        clear_seen();
      end

      // partner complete MERGE + 1 clocks after: too late, and stale
      t = cycle + 4;
      begin
        contrib_t own = own_at(t, 2, base);
        contrib_t up = random_pass(key_beam(2), key_snap(base, 2), 33);
        contrib_t expected[$] = '{model_timeout(own)};
        void'(put_up(t + 50 + 1 - 7, up));
        run_until(t + 80);
        expect_taken(expected, "partner after MERGE + 1 clocks");
        expect_timeout_pulse(t, "partner after MERGE + 1 clocks");
        expect_counts("partner after MERGE + 1 clocks", .stales(1), .timeouts(1));
        clear_seen();
      end

      // partner complete exactly MERGE clocks after: the FIFO was empty in the
      // clock before, so the own record leaves alone
      t = cycle + 4;
      begin
        contrib_t own = own_at(t, 3, base);
        contrib_t up = random_pass(key_beam(3), key_snap(base, 3), 33);
        contrib_t expected[$] = '{model_timeout(own)};
        void'(put_up(t + 50 - 7, up));
        run_until(t + 80);
        expect_taken(expected, "partner after MERGE clocks");
        expect_timeout_pulse(t, "partner after MERGE clocks");
        expect_counts("partner after MERGE clocks", .stales(1), .timeouts(1));
        clear_seen();
      end

      // upstream record alone
      t = cycle + 4;
      begin
        contrib_t up = random_pass(0, key_snap(base, 4 * num_beam), 33);
        contrib_t expected[$] = '{model_timeout(up)};
        longint last = put_up(t, up);
        run_until(t + 80);
        expect_taken(expected, "upstream record alone");
        expect_timeout_pulse(last, "upstream record alone");
        expect_counts("upstream record alone", .timeouts(1));
        clear_seen();
      end

      // at the reset value
      tb.timeout_merge = 512;
      t = cycle + 4;
      begin
        contrib_t own = own_at(t, 5 * num_beam, base);
        contrib_t expected[$] = '{model_timeout(own)};
        run_until(t + 540);
        expect_taken(expected, "own record alone, reset value");
        expect_timeout_pulse(t, "own record alone, reset value");
        expect_counts("own record alone, reset value", .timeouts(1));
      end
    endtask

    // A waiting trip request stays one, other kinds become time-out voids
    task automatic test_timeout_trip();
      contrib_t expected[$];
      rec_index_t base = 28'h0A00000;
      longint t;
      start(RoleLast, 1'b1, 64'h0000_0000_0000_4000);
      tb.timeout_merge = 30;
      in_seq = 0;
      t = cycle + 4;

      begin
        contrib_t own = trip_record(0, base, 12, 1'b0);
        contribs[t] = own;
        expected.push_back(model_timeout(own));
      end
      t += 50;
      begin
        contrib_t up = trip_record(1 % num_beam, base + (num_beam > 1 ? 0 : 256), 12, 1'b1);
        void'(put_up(t, up));
        expected.push_back(model_timeout(up));
      end
      t += 50;
      begin
        contrib_t own = void_record(0, base + 28'd512, 12, 1'b1);
        contribs[t] = own;
        expected.push_back(model_timeout(own));
      end
      t += 50;
      begin
        contrib_t up = void_record(0, base + 28'd768, 12, 1'b0);
        void'(put_up(t, up));
        expected.push_back(model_timeout(up));
      end
      run_until(t + 60);
      if (expected[0].fault != 1'b1 || expected[0].timeout != 1'b1 || expected[1].fault != 1'b1) begin
        error($sformatf("model time-out of a trip request: %s", contrib_text(expected[0])));
      end
      expect_taken(expected, "time-out kinds");
      expect_counts("time-out kinds", .timeouts(4), .faults(2));
    endtask

    //
    // Decisions of a last chip
    //

    task automatic test_last_decision();
      contrib_t expected[$];
      rec_index_t base = 28'h0B00000;
      longint t;
      start(RoleLast, 1'b1, 64'h0000_0000_0FFF_FF00);
      in_seq = 0;
      set_index(64'h0000_0009_0FFF_FE80);

      // random backpressure, a disagreement among the pairs
      ready_percent = 30;
      decide_delay = 2;
      t = cycle + 4;
      for (int j = 0; j < 3 * num_beam; j++) begin
        contrib_t own = own_at(t, j, base);
        contrib_t up = random_pass(key_beam(j), key_snap(base, j), j == 5 ? 34 : 33);
        void'(put_up(t + 1, up));
        expected.push_back(model_merge(up, own));
        t += 10;
      end
      run_until(t + 80);
      expect_taken(expected, "backpressure");
      expect_decisions("backpressure");
      expect_counts("backpressure", .disagrees(1), .faults(1));

      // num_beam merged records held back, then decided in consecutive clocks
      clear_seen();
      expected.delete();
      ready_percent = 0;
      auto_decide = 1'b0;
      tb.apply_lead = 7;
      t = cycle + 4;
      for (int j = 3 * num_beam; j < 4 * num_beam; j++) begin
        contrib_t own = own_at(t, j, base);
        contrib_t up = random_pass(key_beam(j), key_snap(base, j), 33);
        void'(put_up(t + 1, up));
        expected.push_back(model_merge(up, own));
        t += 9;
      end
      run_until(t + 40);
      ready_percent = 100;
      run_clocks(40);
      expect_taken(expected, "decisions in a row");
      begin
        longint first = cycle + 2;
        foreach (taken[i]) decisions[first+i] = decide(taken[i].record);
        run_clocks(5 * num_beam + 40);
        expect_decisions("decisions in a row");
        if (ret_monitor.done_first.size() > 0) begin
          check_bound(ret_monitor.done_first[0], first + 1, first + SendDelay, "update record 0");
        end
        for (int i = 1; i < ret_monitor.done_first.size(); i++) begin
          check_bound(ret_monitor.done_first[i], ret_monitor.done_first[i-1] + UpdateWords,
                      ret_monitor.done_first[i-1] + UpdateWords,
                      $sformatf("update record %0d, back to back", i));
        end
      end
      expect_counts("decisions in a row");

      // the longest lead
      clear_seen();
      auto_decide = 1'b1;
      tb.apply_lead = 16'hFFFF;
      t = cycle + 4;
      begin
        contrib_t own = own_at(t, 4 * num_beam, base);
        contrib_t up = random_pass(key_beam(4 * num_beam), key_snap(base, 4 * num_beam), 33);
        void'(put_up(t + 1, up));
        run_until(t + 40);
        expect_decisions("lead 65535");
      end
      expect_counts("lead 65535");
    endtask

    // No hop while the link is unaligned: upstream and update records are
    // dropped, the own updates still reach the engine
    task automatic test_last_unaligned();
      contrib_t expected[$];
      rec_index_t base = 28'h0C00000;
      longint t;
      update_seen_t updates[$];
      uwords_t words[$];
      uwords_t none[$];
      start(RoleLast, 1'b0, 64'h0000_0000_0000_0100);
      tb.timeout_merge = 40;
      in_seq = 0;
      t = cycle + 4;
      // the second upstream record skips numbers, which counts while unaligned too
      for (int j = 0; j < num_beam; j++) begin
        contrib_t own = own_at(t + 10 * j, j, base);
        if (j == 1) in_seq += 3;
        void'(put_up(t + 10 * j + 1, random_pass(key_beam(j), key_snap(base, j), 33)));
        expected.push_back(model_timeout(own));
      end
      run_until(t + 10 * num_beam + 80);
      expect_taken(expected, "unaligned");
      expected_decisions(updates, words);
      expect_updates(updates, "unaligned");
      expect_returned(none, "unaligned", 1'b0);
      expect_counts("unaligned", .seq_errs(1), .drops(2 * num_beam), .timeouts(num_beam));

      clear_seen();
      tb.aligned = 1'b1;
      t = cycle + 4;
      begin
        contrib_t own = own_at(t, num_beam, base);
        contrib_t up = random_pass(key_beam(num_beam), key_snap(base, num_beam), 33);
        contrib_t merged_pair[$] = '{model_merge(up, own)};
        void'(put_up(t + 1, up));
        run_until(t + 60);
        expect_taken(merged_pair, "aligned again");
        expect_decisions("aligned again");
      end
      expect_counts("aligned again");
    endtask

    //
    // Return path of first and middle chips
    //

    task automatic test_return_apply();
      update_seen_t expected[$];
      longint t;
      longint last;
      // A relative to the index of the clock of the last word, and the late
      // flag the specification gives. Near half the 28-bit range the nearest
      // A is taken from the index of the APPLY word, 4 samples earlier, so
      // 2^27 - 2 ahead of the last word is 2^27 + 2 ahead of it and lies behind.
      longint lead[$] = '{2, 0, -2, 192, 64'h2000, (64'd1 << 27) - 6, (64'd1 << 27) - 2,
                          -((64'd1 << 27) - 64)};
      bit late[$] = '{0, 1, 1, 0, 0, 0, 1, 1};
      start(RoleFirst);
      ret_seq = 7;
      set_index(64'h0000_0007_0FFF_F000);
      t = cycle + 4;
      foreach (lead[i]) begin
        update_t record = random_update(key_beam(i), key_snap(28'h0D00000, i));
        rec_index_t apply = rec_index_t'(index_of(t + 4) + index_t'(lead[i]));
        last = put_ret(t, record, apply);
        expected.push_back(expected_update(last, record, apply));
        if (expected[i].late != late[i]) error($sformatf("testbench: lateness of case %0d", i));
        t += 10;
      end
      if (expected[6].apply != index_of(last - 10) + index_t'(lead[6]) - (64'd1 << 28)) begin
        error("testbench: the case behind the half range");
      end

      // just after the wrap of the low 28 bits, A before it
      run_until(t);
      set_index(64'h0000_0007_1000_0100);
      t = cycle + 4;
      for (int i = 0; i < 6; i++) begin
        update_t record = random_update(key_beam(i), key_snap(28'h0E00000, i));
        rec_index_t apply = rec_index_t'(index_of(t + 4) - index_t'(64'h1000 + 2 * i));
        last = put_ret(t, record, apply);
        expected.push_back(expected_update(last, record, apply));
        t += 10;
      end
      run_until(t + 20);
      expect_updates(expected, "apply index");
      expect_counts("apply index");
    endtask

    task automatic test_middle_merge();
      contrib_t expected[$];
      longint complete[$];
      rec_index_t base = 28'h0F00000;
      longint t;
      start(RoleMiddle, 1'b1, 64'h0000_0000_0000_0340);
      tb.timeout_merge = 40;
      in_seq = 5;
      t = cycle + 4;

      // pairs, one disagreeing
      for (int j = 0; j < num_beam + 1; j++) begin
        contrib_t own = own_at(t, j, base);
        contrib_t up = random_pass(key_beam(j), key_snap(base, j), j == 2 ? 30 : 33);
        complete.push_back(put_up(t + 2, up));
        expected.push_back(model_merge(up, own));
        t += 16;
      end

      // an own record alone, then an upstream trip request alone
      begin
        contrib_t own = own_at(t, num_beam + 1, base);
        expected.push_back(model_timeout(own));
        complete.push_back(t + 40);
        t += 60;
      end
      begin
        contrib_t up = trip_record(key_beam(num_beam + 2), key_snap(base, num_beam + 2), 1, 1'b0);
        complete.push_back(put_up(t, up) + 40);
        expected.push_back(model_timeout(up));
        t += 60;
      end

      // heads with different keys
      begin
        contrib_t own_p = own_at(t, num_beam + 3, base);
        contrib_t own_q = own_at(t + 1, num_beam + 4, base);
        contrib_t up_q = random_pass(key_beam(num_beam + 4), key_snap(base, num_beam + 4), 33);
        longint last = put_up(t + 3, up_q);
        expected.push_back(disagree_alone(own_p));
        expected.push_back(model_merge(up_q, own_q));
        complete.push_back(last);
        complete.push_back(last);
      end

      run_until(t + 80);
      expect_sent(expected, "middle chip");
      for (int i = 0; i < num_beam + 1 && i < out_monitor.done_first.size(); i++) begin
        check_bound(out_monitor.done_first[i], complete[i] + SendDelay, complete[i] + SendDelay,
                    $sformatf("merged record %0d", i));
      end
      begin
        contrib_t none[$];
        expect_taken(none, "middle chip");
      end
      expect_counts("middle chip", .disagrees(2), .timeouts(2));
    endtask

    // A return word as a middle chip forwards it, from its position in the
    // record being received
    function automatic logic [RecWidth-1:0] forward_word(input logic [RecWidth-1:0] word,
                                                         input int position);
      logic [RecWidth-1:0] out = word;
      if (position == 1 || position == 2) out[RecPayloadWidth-1:0] = word[RecPayloadWidth-1:0] + hop_low();
      return out;
    endfunction

    // Every word on ret_out, clock by clock
    function automatic void expect_forwarded(input logic [RecWidth-1:0] want[longint],
                                             input string where);
      foreach (want[c]) begin
        if (!ret_out_log.exists(c)) error($sformatf("%s: no word on ret_out in clock %0d, expected %h", where, c, want[c]));
        else if (ret_out_log[c] !== want[c]) begin
          error($sformatf("%s: ret_out word %h in clock %0d, expected %h", where, ret_out_log[c], c,
                          want[c]));
        end
      end
      foreach (ret_out_log[c]) begin
        if (!want.exists(c)) error($sformatf("%s: ret_out word %h in clock %0d, expected none", where, ret_out_log[c], c));
      end
    endfunction

    // Expected forwarding of the return words driven in clocks first to last,
    // positions counted from each START
    function automatic void forward_all(input longint first, input longint last,
                                        inout logic [RecWidth-1:0] want[longint]);
      int position = 0;
      for (longint c = first; c <= last; c++) begin
        if (!ret_words.exists(c)) continue;
        if (ret_words[c][RecStartBit]) position = 0;
        want[c+1] = forward_word(ret_words[c], position);
        position++;
      end
    endfunction

    task automatic test_middle_return();
      update_seen_t expected[$];
      uwords_t forwarded[$];
      logic [RecWidth-1:0] words_out[longint];
      longint sent_at[$];
      longint t;
      longint first;
      start(RoleMiddle, 1'b1, 64'hFFFF_FFFF_FFFF_FF80);
      ret_seq = 6;
      set_index(64'h0000_0003_0FFF_FF00);
      t = cycle + 4;
      first = t;

      // forwarded with SNAP_INDEX and APPLY moved into the upstream index
      for (int i = 0; i < 2 * num_beam; i++) begin
        update_t record = random_update(key_beam(i), key_snap(28'hFFFFF80, i));
        rec_index_t apply = rec_index_t'(index_of(t + 4) + (i == 3 ? 0 : 96));
        int seq = ret_seq;
        longint last = put_ret(t, record, apply);
        uwords_t words;
        update_t up = record;
        expected.push_back(expected_update(last, record, apply));
        up.snap = record.snap + hop_low();
        words = update_words(up, apply + hop_low());
        for (int w = 0; w < UpdateWords; w++) words[w] = link_word(seq + w, words[w]);
        forwarded.push_back(words);
        sent_at.push_back(t);
        t += i % 2 == 0 ? 5 : 9;
      end
      run_until(t + 20);
      expect_updates(expected, "forwarding");
      expect_returned(forwarded, "forwarding", 1'b1);
      forward_all(first, t, words_out);
      expect_forwarded(words_out, "forwarding");
      foreach (ret_monitor.done_first[i]) begin
        longint seen = ret_monitor.done_first[i] - sent_at[i];
        if (seen != 1) error($sformatf("record %0d forwarded after %0d clocks", i, seen));
      end
      expect_counts("forwarding");

      // unaligned: given to the engine, not forwarded
      clear_seen();
      expected.delete();
      forwarded.delete();
      tb.aligned = 1'b0;
      t = cycle + 4;
      for (int i = 0; i < 2; i++) begin
        update_t record = random_update(key_beam(i), key_snap(28'h0000080, i));
        rec_index_t apply = rec_index_t'(index_of(t + 4) + 96);
        longint last = put_ret(t, record, apply);
        expected.push_back(expected_update(last, record, apply));
        t += 8;
      end
      run_until(t + 20);
      expect_updates(expected, "unaligned");
      expect_returned(forwarded, "unaligned", 1'b1);
      words_out.delete();
      expect_forwarded(words_out, "unaligned");
      expect_counts("unaligned", .drops(2));

      // aligned again
      clear_seen();
      expected.delete();
      tb.aligned = 1'b1;
      t = cycle + 4;
      begin
        update_t record = random_update(0, 28'h0000300);
        rec_index_t apply = rec_index_t'(index_of(t + 4) + 96);
        int seq = ret_seq;
        longint last = put_ret(t, record, apply);
        uwords_t words;
        update_t up = record;
        expected.push_back(expected_update(last, record, apply));
        up.snap = record.snap + hop_low();
        words = update_words(up, apply + hop_low());
        for (int w = 0; w < UpdateWords; w++) words[w] = link_word(seq + w, words[w]);
        forwarded.push_back(words);
        run_until(t + 20);
      end
      expect_updates(expected, "aligned again");
      expect_returned(forwarded, "aligned again", 1'b1);
      forward_all(t, t + 10, words_out);
      expect_forwarded(words_out, "aligned again");
      expect_counts("aligned again");
    endtask

    //
    // Standalone and rejoin
    //

    task automatic test_standalone();
      start(RoleStandalone);
      in_seq = 0;
      ret_seq = 0;
      for (longint c = cycle; c < cycle + 400; c++) begin
        if ($urandom_range(0, 3) == 0) contribs[c] = random_pass($urandom_range(0, num_beam - 1), 28'(c), 1);
        if ($urandom_range(0, 3) == 0) decisions[c] = random_update(0, 28'(c));
        if (c % 64 == 0) frames[c] = 1'b1;
      end
      for (int j = 0; j < 40; j++) begin
        void'(put_up(cycle + 8 * j, random_pass(0, 28'(j), 1)));
        void'(put_ret(cycle + 5 * j, random_update(0, 28'(j)), 28'(j)));
      end
      ready_percent = 50;
      standalone_checks = 0;
      run_clocks(400);
      if (standalone_checks < 390) begin
        error($sformatf("outputs checked as standalone in %0d clocks only", standalone_checks));
      end
      expect_no_records("standalone");
      expect_counts("standalone");
    endtask

    task automatic test_rejoin_reset();
      contrib_t sent[$];
      update_seen_t expected[$];
      longint t;
      longint release_clock;
      longint rejoin_at;
      start(RoleFirst);
      ret_seq = 3;

      // rst_n in the middle of a record on out_rec and of one on ret_in
      t = cycle + 4;
      contribs[t] = random_pass(0, 28'h1000000, 1);
      void'(put_ret(t + 2, random_update(0, 28'h1000000), 28'h0));
      run_until(t + 4);
      tb.rst_n = 1'b0;
      frames[cycle + 2] = 1'b1;
      run_clocks(6);
      tb.rst_n = 1'b1;
      release_clock = cycle;
      clear_seen();

      // before the rejoin point nothing is taken or sent
      void'(put_ret(release_clock + 5, random_update(1 % num_beam, 28'h1000100), 28'h0));
      rejoin_at = release_clock + 40;
      frames[rejoin_at] = 1'b1;

      // from it, records go out; return words wait 256 clocks more
      begin
        contrib_t record = random_pass(0, 28'h1000200, 0);
        contribs[rejoin_at + 5] = record;
        sent.push_back(record);
      end
      void'(put_ret(rejoin_at + 10, random_update(0, 28'h1000200), 28'h0));
      void'(put_ret(rejoin_at + 251, random_update(0, 28'h1000300), 28'h0));
      run_until(rejoin_at + 255);
      if (rejoin_clock != rejoin_at) error($sformatf("testbench rejoin in clock %0d", rejoin_clock));
      expect_sent(sent, "rejoin window");
      begin
        update_seen_t none[$];
        expect_updates(none, "rejoin window");
      end

      // one count for each START word that arrives while nothing is taken
      expect_counts("rejoin window", .drops(3));

      clear_seen();
      t = rejoin_at + 257;
      begin
        update_t record = random_update(0, 28'h1000400);
        rec_index_t apply = rec_index_t'(index_of(t + 4) + 192);
        longint last = put_ret(t, record, apply);
        expected.push_back(expected_update(last, record, apply));
      end
      run_until(t + 20);
      expect_updates(expected, "after the return discard");
      expect_counts("after the return discard");
    endtask

    // Soft reset in the middle of a record: the next one starts at SEQ 0
    task automatic test_rejoin_soft();
      contrib_t sent[$];
      update_seen_t expected[$];
      longint t;
      longint rejoin_at;
      start(RoleFirst);
      ret_seq = 1;

      t = cycle + 4;
      contribs[t] = random_pass(0, 28'h1100000, 1);
      void'(put_ret(t + 1, random_update(0, 28'h1100000), 28'h0));
      run_until(t + 4);
      soft_reset(8);
      clear_seen();
      void'(put_ret(cycle + 3, random_update(0, 28'h1100100), 28'h0));
      rejoin_at = cycle + 20;
      frames[rejoin_at] = 1'b1;
      begin
        contrib_t record = random_pass(1 % num_beam, 28'h1100200, 0);
        contribs[rejoin_at + 3] = record;
        sent.push_back(record);
      end
      void'(put_ret(rejoin_at + 100, random_update(0, 28'h1100300), 28'h0));
      run_until(rejoin_at + 255);
      expect_sent(sent, "after a soft reset");
      begin
        update_seen_t none[$];
        expect_updates(none, "after a soft reset");
      end
      expect_counts("after a soft reset", .drops(2));

      clear_seen();
      t = rejoin_at + 300;
      begin
        update_t record = random_update(0, 28'h1100400);
        rec_index_t apply = rec_index_t'(index_of(t + 4) + 192);
        longint last = put_ret(t, record, apply);
        expected.push_back(expected_update(last, record, apply));
      end
      run_until(t + 20);
      expect_updates(expected, "after the return discard");
      expect_counts("after the return discard");
    endtask

    // A middle chip's soft reset empties its FIFOs; from the rejoin point on
    // upstream records are taken again
    task automatic test_rejoin_middle();
      contrib_t sent[$];
      update_seen_t expected[$];
      uwords_t forwarded[$];
      rec_index_t base = 28'h1200000;
      longint t;
      longint rejoin_at;
      start(RoleMiddle, 1'b1, 64'h0000_0000_0000_0040);
      tb.timeout_merge = 40;
      in_seq = 0;
      ret_seq = 0;

      t = cycle + 4;
      void'(own_at(t, 0, base));
      run_until(t + 5);
      void'(put_up(cycle + 2, random_pass(key_beam(1), key_snap(base, 1), 3)));
      frames[cycle + 4] = 1'b1;
      soft_reset(10);
      clear_seen();

      // words before the rejoin point are discarded
      t = cycle;
      void'(put_up(t + 3, random_pass(key_beam(3), key_snap(base, 3), 3)));
      rejoin_at = t + 30;
      frames[rejoin_at] = 1'b1;

      // a record that starts in the rejoin clock is taken
      begin
        contrib_t up = random_pass(key_beam(2), key_snap(base, 2), 33);
        contrib_t own = own_at(rejoin_at + 2, 2, base);
        void'(put_up(rejoin_at, up));
        sent.push_back(model_merge(up, own));
      end
      begin
        contrib_t own = own_at(rejoin_at + 20, 3, base);
        sent.push_back(model_timeout(own));
      end
      void'(put_ret(rejoin_at + 100, random_update(0, base), 28'h0));
      run_until(rejoin_at + 255);
      expect_sent(sent, "middle rejoin");
      begin
        update_seen_t none[$];
        expect_updates(none, "middle rejoin");
      end
      expect_returned(forwarded, "middle rejoin", 1'b1);
      expect_counts("middle rejoin", .drops(2), .timeouts(1));

      clear_seen();
      t = rejoin_at + 270;
      begin
        update_t record = random_update(0, base + 28'd256);
        rec_index_t apply = rec_index_t'(index_of(t + 4) + 192);
        int seq = ret_seq;
        longint last = put_ret(t, record, apply);
        uwords_t words;
        update_t up = record;
        expected.push_back(expected_update(last, record, apply));
        up.snap = record.snap + hop_low();
        words = update_words(up, apply + hop_low());
        for (int w = 0; w < UpdateWords; w++) words[w] = link_word(seq + w, words[w]);
        forwarded.push_back(words);
      end
      run_until(t + 20);
      expect_updates(expected, "after the return discard");
      expect_returned(forwarded, "after the return discard", 1'b1);
      expect_counts("after the return discard");
    endtask

    // Both FIFOs filled to their 16 records before the partners come
    task automatic test_merge_depth();
      contrib_t own[$];
      contrib_t up[$];
      contrib_t expected[$];
      rec_index_t base = 28'h1300000;
      longint t;
      start(RoleLast, 1'b1, 64'h0000_0000_0000_0800);
      tb.timeout_merge = 400;

      // The update queue holds NumBeam records, and the specification's timing
      // keeps it from overflowing. The engine here decides at most once per
      // record time, so that the pairs can merge back to back.
      decide_spacing = UpdateWords;
      in_seq = 0;
      for (int j = 0; j < 2 * RecFifoDepth; j++) begin
        own.push_back(random_pass(key_beam(j), key_snap(base, j), 50));
        up.push_back(random_pass(key_beam(j), key_snap(base, j), 50));
        expected.push_back(model_merge(up[j], own[j]));
      end

      // upstream records first, then the own ones in consecutive clocks
      t = cycle + 4;
      for (int j = 0; j < RecFifoDepth; j++) void'(put_up(t + ContribWords * j, up[j]));
      t += ContribWords * RecFifoDepth + 10;
      for (int j = 0; j < RecFifoDepth; j++) contribs[t+j] = own[j];

      // own records first
      t += RecFifoDepth + 40;
      for (int j = RecFifoDepth; j < 2 * RecFifoDepth; j++) contribs[t+j-RecFifoDepth] = own[j];
      t += RecFifoDepth + 2;
      for (int j = RecFifoDepth; j < 2 * RecFifoDepth; j++) begin
        void'(put_up(t + ContribWords * (j - RecFifoDepth), up[j]));
      end
      run_until(t + ContribWords * RecFifoDepth + 60);
      run_clocks(UpdateWords * 2 * RecFifoDepth);
      expect_taken(expected, "full FIFOs");
      for (int i = 1; i < taken.size(); i++) begin
        if (taken[i].offered < taken[i-1].taken + 2) begin
          error($sformatf("full FIFOs: pops in clocks %0d and %0d, at most every other clock",
                          taken[i-1].taken, taken[i].offered));
        end
      end
      expect_decisions("full FIFOs");
      expect_counts("full FIFOs");

      // one upstream record more than the FIFO holds: the last is discarded,
      // and its own partner later leaves alone
      clear_seen();
      expected.delete();
      t = cycle + 4;
      for (int j = 0; j <= RecFifoDepth; j++) begin
        contrib_t own_j = random_pass(key_beam(100 + j), key_snap(base, 100 + j), 50);
        contrib_t up_j = random_pass(key_beam(100 + j), key_snap(base, 100 + j), 50);
        void'(put_up(t + ContribWords * j, up_j));
        contribs[t+ContribWords*(RecFifoDepth+1)+10+j] = own_j;
        if (j < RecFifoDepth) expected.push_back(model_merge(up_j, own_j));
        else expected.push_back(model_timeout(own_j));
      end
      run_until(t + ContribWords * (RecFifoDepth + 1) + 10 + 480);
      run_clocks(UpdateWords * (RecFifoDepth + 1));
      expect_taken(expected, "upstream FIFO overflow");
      expect_counts("upstream FIFO overflow", .drops(1), .timeouts(1));

      // one own record more than the FIFO holds
      clear_seen();
      expected.delete();
      t = cycle + 4;
      for (int j = 0; j <= RecFifoDepth; j++) begin
        contrib_t own_j = random_pass(key_beam(200 + j), key_snap(base, 200 + j), 50);
        contribs[t+j] = own_j;
        if (j < RecFifoDepth) expected.push_back(model_timeout(own_j));
      end
      run_until(t + 480);
      run_clocks(UpdateWords * (RecFifoDepth + 1));
      expect_taken(expected, "own FIFO overflow");
      expect_counts("own FIFO overflow", .drops(1), .timeouts(RecFifoDepth));
    endtask

    // Sequence checks of both links of a middle chip, in one clock
    task automatic test_middle_seq();
      contrib_t expected[$];
      update_seen_t updates[$];
      uwords_t forwarded[$];
      rec_index_t base = 28'h1400000;
      longint t;
      start(RoleMiddle, 1'b1, 64'h0000_0000_0000_0010);
      in_seq = 2;
      ret_seq = 6;
      t = cycle + 4;

      // in sequence, then both links skip numbers in the same clock
      for (int slot = 0; slot < 2; slot++) begin
        contrib_t own = own_at(t, slot, base);
        contrib_t up = random_pass(key_beam(slot), key_snap(base, slot), 33);
        update_t record = random_update(slot, base);
        rec_index_t apply = rec_index_t'(index_of(t + 6) + 192);
        int seq;
        longint last;
        uwords_t words;
        update_t sent;
        if (slot == 1) begin
          in_seq += 3;
          ret_seq += 2;
        end
        seq = ret_seq;
        void'(put_up(t + 2, up));
        last = put_ret(t + 2, record, apply);
        expected.push_back(model_merge(up, own));
        updates.push_back(expected_update(last, record, apply));
        sent = record;
        sent.snap = record.snap + hop_low();
        words = update_words(sent, apply + hop_low());
        for (int w = 0; w < UpdateWords; w++) words[w] = link_word(seq + w, words[w]);
        forwarded.push_back(words);
        t += 30;
      end
      run_until(t + 60);
      expect_sent(expected, "sequence errors of a middle chip");
      expect_updates(updates, "sequence errors of a middle chip");
      expect_returned(forwarded, "sequence errors of a middle chip", 1'b1);
      expect_counts("sequence errors of a middle chip", .seq_errs(1), .ret_seq_errs(1));
      if (pulse_clocks[PulseSeq].size() == 1 && pulse_clocks[PulseRetSeq].size() == 1 &&
          pulse_clocks[PulseSeq][0] != pulse_clocks[PulseRetSeq][0]) begin
        error($sformatf("sequence errors of one clock counted in clocks %0d and %0d",
                        pulse_clocks[PulseSeq][0], pulse_clocks[PulseRetSeq][0]));
      end
    endtask

    // A last chip's soft reset drops its queued update records and the key
    // of the last pop; after the rejoin it numbers its words from 0 again
    task automatic test_rejoin_last();
      contrib_t expected[$];
      rec_index_t base = 28'h1500000;
      longint t;
      longint rejoin_at;
      start(RoleLast, 1'b1, 64'h0000_0000_0000_0C00);
      tb.timeout_merge = 40;
      in_seq = 0;
      decide_delay = 1;
      t = cycle + 4;
      for (int j = 0; j < num_beam; j++) begin
        contrib_t own = random_pass(key_beam(j), key_snap(base, j + num_beam), 7);
        contribs[t+j] = own;
        void'(put_up(t + 1 + ContribWords * j, random_pass(key_beam(j), own.snap, 7)));
      end
      run_until(t + ContribWords * num_beam + 3);
      if (ret_monitor.done_first.size() + int'(ret_monitor.pos != 0) == 0) begin
        error("no update record on ret_out before the soft reset");
      end
      soft_reset(6);
      clear_seen();

      // no words until the rejoin point; the first word after it is taken as given
      rejoin_at = cycle + 30;
      frames[rejoin_at] = 1'b1;
      begin
        contrib_t own = random_pass(0, base, 7);
        contrib_t up = random_pass(0, base, 7);
        in_seq += 5;
        void'(put_up(rejoin_at + 1, up));
        contribs[rejoin_at + 3] = own;
        expected.push_back(model_merge(up, own));
      end
      run_until(rejoin_at + 60);
      expect_taken(expected, "last chip after a soft reset");
      expect_decisions("last chip after a soft reset");
      expect_counts("last chip after a soft reset");
    endtask

    // A middle chip forwards the words of broken records too, one clock later
    task automatic test_middle_forward_broken();
      update_seen_t expected[$];
      logic [RecWidth-1:0] words_out[longint];
      rec_index_t base = 28'h1600000;
      longint t;
      longint first;
      start(RoleMiddle, 1'b1, 64'h0000_0000_0001_0000);
      ret_seq = 0;
      t = cycle + 4;
      first = t;

      // a record cut by the START of the next
      begin
        update_t cut = random_update(0, base);
        update_t record = random_update(1 % num_beam, base);
        rec_index_t apply = rec_index_t'(index_of(t) + 400);
        longint last;
        for (int i = 0; i < 3; i++) put_ret_word(t + i, ret_seq + i, cut, apply, i);
        ret_seq += 3;
        last = put_ret(t + 3, record, apply);
        expected.push_back(expected_update(last, record, apply));
      end

      // a word out of sequence: the record and the word after it are discarded,
      // all five are forwarded
      t += 20;
      begin
        update_t record = random_update(0, base + 28'd256);
        rec_index_t apply = rec_index_t'(index_of(t) + 400);
        for (int i = 0; i < 5; i++) begin
          put_ret_word(t + i, ret_seq + i + (i >= 3 ? 2 : 0), record, apply, i);
        end
        ret_seq += 7;
      end

      // discards on both links in one clock count both
      t += 20;
      begin
        update_t record = random_update(0, base + 28'd384);
        put_ret_word(t, ret_seq, record, 0, 3);
        ret_seq += 1;
        put_in_word(t, 5, random_pass(0, base, 1), 2);
      end

      // an intact record after them
      t += 20;
      begin
        update_t record = random_update(0, base + 28'd512);
        rec_index_t apply = rec_index_t'(index_of(t) + 400);
        longint last = put_ret(t, record, apply);
        expected.push_back(expected_update(last, record, apply));
      end
      run_until(t + 20);
      forward_all(first, t + 10, words_out);
      expect_forwarded(words_out, "broken records");
      expect_updates(expected, "broken records");
      expect_counts("broken records", .ret_seq_errs(1), .drops(1 + 2 + 2));
    endtask

    // A last chip checks return words and drops them
    task automatic test_last_return_words();
      rec_index_t base = 28'h1700000;
      longint t;
      start(RoleLast);
      ret_seq = 3;
      t = cycle + 4;
      void'(put_ret(t, random_update(0, base), 28'h0));
      ret_seq += 2;
      void'(put_ret(t + 10, random_update(0, base), 28'h0));
      run_until(t + 40);
      expect_no_records("return words at a last chip");
      expect_counts("return words at a last chip", .ret_seq_errs(1), .drops(-1));
    endtask

    // More decisions in a row than the update queue holds: each is handed
    // back, and each that finds the queue full is counted instead of sent
    task automatic test_last_queue_full();
      rec_index_t base = 28'h1800000;
      int decisions_made = num_beam + 3;
      longint first;
      update_seen_t updates[$];
      uwords_t words[$];
      int next = 0;
      start(RoleLast, 1'b1, 64'h0000_0000_0000_0020);
      auto_decide = 1'b0;
      first = cycle + 4;
      for (int i = 0; i < decisions_made; i++) begin
        decisions[first+i] = random_update(key_beam(i), key_snap(base, i));
      end
      run_until(first + UpdateWords * decisions_made + 20);
      expected_decisions(updates, words);
      expect_updates(updates, "queue full");
      if (ret_monitor.done_words.size() < num_beam) begin
        error($sformatf("queue full: %0d update records sent, the queue holds %0d",
                        ret_monitor.done_words.size(), num_beam));
      end
      if (ret_monitor.done_words.size() + pulse_clocks[PulseDrop].size() != decisions_made) begin
        error($sformatf("queue full: %0d sent and %0d counted of %0d decisions",
                        ret_monitor.done_words.size(), pulse_clocks[PulseDrop].size(),
                        decisions_made));
      end

      // the records sent are decisions in their order
      foreach (ret_monitor.done_words[i]) begin
        uwords_t seen = uwords_t'(ret_monitor.done_words[i][UpdateWords-1:0]);
        for (int w = 0; w < UpdateWords; w++) seen[w][RecSeqLsb+:RecSeqWidth] = '0;
        while (next < words.size() && words[next] !== seen) next++;
        if (next == words.size()) begin
          error($sformatf("queue full: update record %0d sent is no decision in order", i));
        end
        next++;
      end
      expect_counts("queue full", .drops(-1));
    endtask

    // A pair of records of key j in one of the kinds the merge table covers
    function automatic void random_pair(input int j, input rec_index_t base, output contrib_t up,
                                        output contrib_t own);
      int beam = key_beam(j);
      rec_index_t snap = key_snap(base, j);
      int applied = $urandom_range(0, 255);
      case ($urandom_range(0, 9))
        0: begin
          up = random_pass(beam, snap, applied);
          own = random_pass(beam, snap, applied + 1);
        end
        1: begin
          up = void_record(beam, snap, applied, 1'b1);
          own = void_record(beam, snap, $urandom_range(0, 255), 1'b1);
        end
        2: begin
          up = void_record(beam, snap, applied, 1'b0);
          own = void_record(beam, snap, applied, 1'b0);
        end
        3: begin
          up = random_pass(beam, snap, applied);
          own = void_record(beam, snap, applied, $urandom_range(0, 1));
        end
        4: begin
          up = trip_record(beam, snap, applied, $urandom_range(0, 1));
          own = random_pass(beam, snap, applied);
        end
        5: begin
          up = timeout_record(beam, snap, applied, $urandom_range(0, 1));
          own = random_pass(beam, snap, applied);
        end
        6: begin
          up = random_pass(beam, snap, applied);
          own = trip_record(beam, snap, applied, 1'b0);
        end
        default: begin
          up = random_pass(beam, snap, applied);
          own = random_pass(beam, snap, applied);
        end
      endcase
    endfunction

    // Keys one after another, each pair with its own kinds, timing and damage
    // on the link. Slots are longer than a time-out, so every key's outcome
    // follows from the rules alone.
    task automatic test_random_slots(input cas_role_e chip_role, input int slots);
      contrib_t expected[$];
      rec_index_t base = 28'h1900000;
      int seq_errs = 0;
      int drops = 0;
      int disagrees = 0;
      int timeouts = 0;
      int faults = 0;
      longint t;
      start(chip_role, 1'b1, {$urandom, $urandom});
      tb.timeout_merge = 60;
      in_seq = $urandom_range(0, 7);
      t = cycle + 4;
      for (int j = 0; j < slots; j++) begin
        contrib_t up, own, want;
        int damage = $urandom_range(0, 9);
        longint own_at_clock = t + $urandom_range(0, 20);
        longint up_at_clock = t + $urandom_range(0, 20);
        bit own_there = damage != 3;
        bit up_intact = damage == 0 || damage >= 6;
        random_pair(j, base, up, own);
        if (own_there) contribs[own_at_clock] = own;
        case (damage)
          1: begin
            // clock without a word after word g
            int g = $urandom_range(0, 6);
            for (int i = 0; i < 8; i++) put_in_word(up_at_clock + i + (i > g), in_seq + i, up, i);
            in_seq += 8;
            drops += 1 + 7 - g;
          end
          2: begin
            // word w skips numbers
            int w = $urandom_range(1, 7);
            int skip = $urandom_range(1, 6);
            for (int i = 0; i < 8; i++) put_in_word(up_at_clock + i, in_seq + i + (i >= w ? skip : 0), up, i);
            in_seq += 8 + skip;
            seq_errs++;
            drops += 1 + 7 - w;
          end
          3: void'(put_up(up_at_clock, up));
          4: begin
            // the upstream record is lost whole
          end
          5: begin
            // its first words are lost, the rest come as strays after a jump in
            // SEQ, unless they are the first words after the reset
            int lost = $urandom_range(1, 7);
            for (int i = lost; i < 8; i++) put_in_word(up_at_clock + i, in_seq + i, up, i);
            in_seq += 8;
            if (in_words.size() > 8 - lost) seq_errs++;
            drops += 8 - lost;
          end
          6: begin
            // strays before an intact record
            int strays = $urandom_range(1, 3);
            for (int i = 0; i < strays; i++) put_in_word(up_at_clock + i, in_seq + i, up, 4 + i);
            in_seq += strays;
            drops += strays;
            void'(put_up(up_at_clock + strays + $urandom_range(0, 2), up));
          end
          default: void'(put_up(up_at_clock, up));
        endcase

        if (own_there && up_intact) begin
          want = model_merge(up, own);
          if (want.fault && !up.fault && !own.fault) disagrees++;
        end else if (own_there) begin
          want = model_timeout(own);
          timeouts++;
        end else begin
          want = model_timeout(up);
          timeouts++;
        end
        expected.push_back(want);
        if (want.fault) faults++;
        t += 110;
      end
      run_until(t + 100);
      if (chip_role == RoleLast) begin
        expect_taken(expected, "random slots");
        expect_decisions("random slots");
        expect_counts("random slots", .seq_errs(seq_errs), .drops(drops), .disagrees(disagrees),
                      .timeouts(timeouts), .faults(faults));
      end else begin
        contrib_t none[$];
        expect_sent(expected, "random slots");
        expect_taken(none, "random slots");
        expect_counts("random slots", .seq_errs(seq_errs), .drops(drops), .disagrees(disagrees),
                      .timeouts(timeouts));
      end
      $display("random slots: %0d keys, %0d disagreements, %0d time-outs, %0d discards",
               slots, disagrees, timeouts, drops);
    endtask

    // rst_n on a last chip around the clock of a decision. At the top level
    // the register file resets the role to standalone at the first edge after
    // rst_n falls and the unit's own reset follows two edges later, so here
    // the role changes at an edge and rst_n falls after the next one. The
    // role at the decision's edge decides whether its update record leaves.
    task automatic test_rst_role_decision();
      for (int lead = 0; lead < 3; lead++) begin
        longint at;
        update_t answer;
        reset_unit(RoleLast);
        answer = '0;
        answer.beam = 2'(lead);
        answer.is_void = 1'b1;
        at = cycle + 10;
        decisions[at] = answer;
        run_until(at + longint'(lead) - 1);
        @(posedge tb.clk);
        #0.1;
        tb.role = RoleStandalone;
        step();
        @(posedge tb.clk);
        #0.1;
        tb.rst_n = 1'b0;
        run_clocks(4);

        if (lead == 0 && updates_seen.size() != 0) begin
          error($sformatf("role standalone at the decision's edge: %0d update records",
                          updates_seen.size()));
        end
        if (lead > 0 && (updates_seen.size() != 1 || updates_seen[0].clock != at + 1 ||
                         updates_seen[0].record !== answer)) begin
          error($sformatf("role standalone %0d edges after the decision's: %0d update records, expected one in clock %0d",
                          lead, updates_seen.size(), at + 1));
        end
        $display("role standalone %0d edges after the decision's, %0d update records", lead,
                 updates_seen.size());
      end
    endtask

    // rst_n on a last chip while a merged record waits for the engine. At the
    // top level rst_n clears the synchronizer at once, the register file and
    // the engine on the first edge and the unit on the third, so here
    // block_rst_n falls, the role turns standalone at the next edge and the
    // unit's rst_n falls after the one after. The engine in reset takes
    // nothing, and the unit takes a new pair once it is back.
    task automatic test_rst_merged_held();
      rec_index_t base = 28'h0C00000;
      contrib_t expected[$];
      contrib_t own;
      contrib_t up;
      longint t;
      start(RoleLast);
      in_seq = 0;
      ready_percent = 0;
      auto_decide = 1'b0;
      t = cycle + 4;
      own = own_at(t, 0, base);
      up = random_pass(key_beam(0), key_snap(base, 0), 33);
      void'(put_up(t + 1, up));
      run_until(t + 40);
      if (!merged_waiting || !tb.merged_valid || tb.merged_ready) begin
        error("no merged record waiting for the engine before rst_n");
      end

      // rst_n, the role and the unit's own reset on consecutive edges
      @(posedge tb.clk);
      #0.1;
      tb.block_rst_n = 1'b0;
      step();
      @(posedge tb.clk);
      #0.1;
      tb.role = RoleStandalone;
      merged_waiting = 1'b0;
      step();
      @(posedge tb.clk);
      #0.1;
      tb.rst_n = 1'b0;
      run_clocks(4);
      if (taken.size() != 0) error($sformatf("%0d merged records taken by the engine in reset", taken.size()));

      // release, rejoin and one more pair
      tb.block_rst_n = 1'b1;
      ready_percent = 100;
      start(RoleLast);
      in_seq = 0;
      t = cycle + 4;
      own = own_at(t, 1, base);
      up = random_pass(key_beam(1), key_snap(base, 1), 33);
      void'(put_up(t + 1, up));
      expected.push_back(model_merge(up, own));
      run_until(t + 60);
      expect_taken(expected, "pair after rst_n");
      expect_counts("pair after rst_n");
      $display("merged record held at rst_n, %0d taken after the rejoin", taken.size());
    endtask

    task automatic run_test();
      case (test_name)
        "first_words": test_first_words();
        "rx_gap": test_rx_gap();
        "rx_seq_error": test_rx_seq_error();
        "rx_early_start": test_rx_early_start();
        "rx_stray_words": test_rx_stray_words();
        "rx_eight_lost": test_rx_eight_lost();
        "rx_return_rules": test_rx_return_rules();
        "hop_translate": test_hop_translate();
        "merge_sums": test_merge_sums();
        "merge_table": test_merge_table();
        "merge_order": test_merge_order();
        "stale_heads": test_stale_heads();
        "stale_trip": test_stale_trip();
        "timeout_exact": test_timeout_exact();
        "timeout_trip": test_timeout_trip();
        "last_decision": test_last_decision();
        "last_unaligned": test_last_unaligned();
        "return_apply": test_return_apply();
        "middle_merge": test_middle_merge();
        "middle_return": test_middle_return();
        "standalone": test_standalone();
        "rejoin_reset": test_rejoin_reset();
        "rejoin_soft": test_rejoin_soft();
        "rejoin_middle": test_rejoin_middle();
        "merge_depth": test_merge_depth();
        "middle_seq": test_middle_seq();
        "rejoin_last": test_rejoin_last();
        "middle_forward_broken": test_middle_forward_broken();
        "last_return_words": test_last_return_words();
        "last_queue_full": test_last_queue_full();
        "random_last": test_random_slots(RoleLast, 200);
        "random_middle": test_random_slots(RoleMiddle, 200);
        "rst_role_decision": test_rst_role_decision();
        "rst_merged_held": test_rst_merged_held();
        default: error($sformatf("unknown test %s", test_name));
      endcase
    endtask

    function new(tb_vif_t tb, int num_beam);
      this.tb = tb;
      this.num_beam = num_beam;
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
      decide_spacing = 1;
      decide_next = 0;
      decide_draws = 0;
      merged_waiting = 1'b0;
      tb.apply_lead = 16'd96;
      tb.timeout_merge = 16'd512;
      tb.aligned = 1'b1;
      tb.offset = '0;
      tb.rst_n = 1'b0;
      tb.soft_rst = 1'b0;
      tb.role = RoleStandalone;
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
    endfunction

    task main();
      run_test();
      finish_test();
    endtask
  endclass

endpackage
