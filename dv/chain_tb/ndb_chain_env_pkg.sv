// Chain testbench environment: snapshot former, links, checks and the tests
package ndb_chain_env_pkg;
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
  import ndb_regmap_pkg::AddrWidth;
  import ndb_regmap_pkg::AddrPageCmd;
  import ndb_regmap_pkg::WinStagingBase;
  import ndb_chain_model_pkg::*;

  localparam int unsigned Chips = 4;
  localparam int unsigned NumElem = 16;
  localparam int unsigned NumBeam = 4;
  localparam int unsigned Entries = NumElem * StTaps;
  localparam int MaxAux = 63;
  localparam int ArrayEntries = Chips * 64;
  localparam realtime SamplePoint = 0.5ns;
  localparam int PageCmdLimit = 80;
  localparam int UpdateGapLimit = 400;
  localparam int MaxUpdates = 4096;
  localparam int MaxSnapshots = 12000;
  localparam int HoldUpdates = 1024;
  localparam int SettleUpdates = 640;
  localparam int FramePeriod = 512;
  localparam int StallLimit = 20000;
  localparam int GuardOff = -1;
  localparam int DefaultLead = 96;
  localparam int DefaultMerge = 112;
  localparam int DefaultHold = 224;

  // A snapshot's descriptor reaches the engine some clocks after its sample
  // was at the ingest output
  localparam int SnapLag = 40;

  // Index bases of the chips. Chip 0's low 28 bits wrap about 260,000
  // clocks into a test and chip 2 starts from a negative index.
  localparam longint IndexBase[Chips] = '{
      64'h0000_0001_0FFC_0000,
      64'h0000_0000_0000_1000,
      64'hFFFF_FFFF_F123_4560,
      64'h0000_0002_3456_7890
  };

  localparam int DropAny = 0;
  localparam int DropRealUpdate = 1;
  localparam int DropTrip = 2;
  localparam int DropPass = 3;

  typedef struct {
    int num_aux;
    int commit_period;
    int auto_swap;
    int acq_mu;
    int acq_leak;
    int trk_mu;
    int trk_leak;
    int smooth;
    int acq_len;
    int delta;
    int guard;
  } setting_t;

  typedef struct {
    int kind;
    int beam;
    int tripped;
    int guard;
    int swap;
    int num_aux;
    int snapshot;
    int wa_re[63];
    int wa_im[63];
    int w_re[64];
    int w_im[64];
  } expect_t;

  typedef struct {
    bit has_data;
    bit buffer;
    bit dropped;
    index_t index;
    logic [NumBeam-1:0] event_valid;
    ectl_t event_op[NumBeam];
  } desc_t;

  typedef struct {
    longint due;
    logic [RecWidth-1:0] word;
  } link_word_t;

  // One word of the first matching record on a link is not delivered
  typedef struct {
    bit ret;
    int hop;
    int beam;
    int kind;
    int word;
    bit armed;
    longint cycle;
  } drop_rule_t;

  typedef struct {
    longint due;
    index_t apply;
    update_t update;
  } decision_t;

  typedef struct {
    index_t apply;
    bit late;
  } trip_apply_t;

  typedef struct {
    update_t update;
    longint apply;
    int chip;
  } agreed_t;

  typedef virtual ndb_chain_tb_if tb_vif_t;

  class chain_env;
    tb_vif_t tb;
    string test_name;
    int unsigned seed;
    bit debug;
    longint cycle;
    longint max_cycles;
    longint debug_from;
    int merge_setting;
    int hold_setting;
    bit debug_words;
    longint debug_to;
    int errors;
    int reported;
    event step_done;

    int chips;
    int last;
    int hop_delay;
    longint base[Chips];
    setting_t setting[Chips][NumBeam];

    // snapshot former of every chip
    bit buffer_free[Chips][2];
    bit buffer_released[Chips][2];
    desc_t desc_queue[Chips][$];
    bit offering[Chips];
    bit taken[Chips];
    int drops[Chips];
    int snapshots;
    int mixed_drops;
    int common_drops;

    // faults of the next snapshot in the model
    int absent_mask;
    int plan_late[NumBeam];
    int plan_timeout[NumBeam];

    // links: hop h joins chip h and chip h + 1
    link_word_t cas_line[Chips][$];
    link_word_t ret_line[Chips][$];
    drop_rule_t rules[$];
    int cas_pos[Chips];
    int ret_pos[Chips];
    int cas_victim[Chips];
    int ret_victim[Chips];
    int words_dropped;

    // scoreboard
    expect_t update_queue[Chips][NumBeam][$];
    expect_t commit_queue[Chips][NumBeam][$];
    int checked_updates;
    int checked_commits;
    int updates_seen[Chips][NumBeam];
    int commits_seen[Chips][NumBeam];
    int guard_commits[Chips][NumBeam];
    int stat_update[Chips][NumBeam];
    int stat_commit[Chips][NumBeam];
    int stat_trip[Chips][NumBeam];
    int late_updates[Chips];
    int hold_timeouts[Chips];
    int seq_errs[Chips];
    int ret_seq_errs[Chips];
    int rec_drops[Chips];
    int stales[Chips];
    int disagrees[Chips];
    int merge_timeouts[Chips];
    int faults[Chips];
    int late_flags[Chips];
    int swaps_seen[Chips];
    longint commit_clock[string];
    int commit_groups;
    index_t apply_queue[Chips][NumBeam][$];
    trip_apply_t trip_queue[Chips][NumBeam][$];
    decision_t decisions[$];
    int decisions_checked;
    agreed_t agreed[string];
    int records_of_key[Chips][string];
    int agreements;
    int frozen_rise[Chips][NumBeam];
    bit frozen_seen[Chips][NumBeam];
    int last_w_re[Chips][NumBeam][64];
    int last_w_im[Chips][NumBeam][64];

    // update gaps and convergence
    bit gap_enable;
    longint last_update_cycle[Chips][NumBeam];
    int gap_max[Chips][NumBeam];
    bit track;
    int track_first;
    int track_base[NumBeam];
    real target_db;
    int reach_update[NumBeam];
    int last_commit_update[NumBeam];
    real last_sinr[NumBeam];
    real first_sinr[NumBeam];

    function new(tb_vif_t tb);
      this.tb = tb;
      cycle = 0;
      errors = 0;
      reported = 0;
      if (!$value$plusargs("TEST=%s", test_name)) test_name = "chain1_bitexact";
      debug = $test$plusargs("DEBUG");
      debug_words = $test$plusargs("DEBUG_WORDS");
      if (!$value$plusargs("MERGE=%d", merge_setting)) merge_setting = DefaultMerge;
      if (!$value$plusargs("HOLD=%d", hold_setting)) hold_setting = DefaultHold;
      if (!$value$plusargs("DEBUG_FROM=%d", debug_from)) debug_from = 0;
      if (!$value$plusargs("DEBUG_TO=%d", debug_to)) debug_to = 64'h7FFF_FFFF_FFFF_FFFF;
      if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 64'd5_000_000;
      seed = 32'h5EED_C0DE;
      for (int i = 0; i < test_name.len(); i++) seed = seed * 31 + 32'(test_name[i]);
    endfunction

    function void error(string text);
      errors++;
      if (reported < 30) $display("ERROR: cycle %0d: %s", cycle, text);
      else if (reported == 30) $display("ERROR: further errors not shown");
      reported++;
    endfunction

    // Every random number of a test comes from here
    function int rand_range(input int low, input int high);
      int unsigned value = $urandom;
      return low + int'(value % 32'(high - low + 1));
    endfunction

    function int rand_signed(input int bits);
      int unsigned value = $urandom;
      if (bits <= 0) return 0;
      return $signed(value) >>> (32 - bits);
    endfunction

    task tick(input int count = 1);
      repeat (count) @(step_done);
    endtask

    task wait_until(input longint target);
      while (cycle < target) @(step_done);
    endtask

    function longint index_of(input int c, input longint at_cycle);
      return base[c] + 2 * at_cycle;
    endfunction

    function bit live(input int c);
      return tb.rst_n[c] && !tb.soft_rst[c];
    endfunction

    // Clock loop
    task monitor();
      forever begin
        @(negedge tb.clk);
        cycle++;
        if (cycle > max_cycles) begin
          error($sformatf("cycle watchdog: %0d clocks", max_cycles));
          finish_test();
        end
        check_outputs();
        step_links();
        drive_clock_inputs();
        step_former();
        #(SamplePoint);
        for (int c = 0; c < Chips; c++) taken[c] = offering[c] && tb.snap_valid[c] && tb.snap_ready[c];
        ->step_done;
      end
    endtask

    function void drive_clock_inputs();
      for (int c = 0; c < Chips; c++) begin
        tb.index[c] = index_t'(index_of(c, cycle));
        tb.frame[c] = live(c) && (cycle % FramePeriod == 0);
      end
    endfunction

    // Snapshot former
    function void step_former();
      for (int c = 0; c < Chips; c++) begin
        if (taken[c]) begin
          void'(desc_queue[c].pop_front());
          offering[c] = 1'b0;
          taken[c] = 1'b0;
        end
        if (!offering[c] && desc_queue[c].size() != 0 && live(c)) begin
          desc_t d = desc_queue[c][0];
          tb.snap_valid[c] = 1'b1;
          tb.snap_has_data[c] = d.has_data;
          tb.snap_dropped[c] = d.dropped;
          tb.snap_buffer[c] = d.buffer;
          tb.snap_index[c] = d.index;
          tb.snap_event_valid[c] = d.event_valid;
          for (int b = 0; b < NumBeam; b++) begin
            tb.snap_event_op[c][b] = d.event_op[b];
            tb.snap_event_pages[c][b] = d.event_valid[b] ? 2'b01 << d.event_op[b].page : 2'b00;
          end
          offering[c] = 1'b1;
        end else if (!offering[c]) begin
          tb.snap_valid[c] = 1'b0;
          tb.snap_event_valid[c] = '0;
        end
      end
    endfunction

    function void former_clear(input int c);
      desc_queue[c].delete();
      offering[c] = 1'b0;
      taken[c] = 1'b0;
      buffer_free[c][0] = 1'b1;
      buffer_free[c][1] = 1'b1;
      buffer_released[c][0] = 1'b0;
      buffer_released[c][1] = 1'b0;
      tb.snap_valid[c] = 1'b0;
      tb.snap_event_valid[c] = '0;
    endfunction

    function ectl_t make_op(input run_e run, input bit clear, input bit page);
      ectl_t op;
      op.run = run;
      op.clear_wa = clear;
      op.page = page;
      return op;
    endfunction

    function void no_events(output logic [NumBeam-1:0] valid[Chips], output ectl_t ops[Chips][NumBeam]);
      for (int c = 0; c < Chips; c++) begin
        valid[c] = '0;
        for (int b = 0; b < NumBeam; b++) ops[c][b] = make_op(RUN_KEEP, 1'b0, 1'b0);
      end
    endfunction

    function void common_events(input logic [NumBeam-1:0] beams, input ectl_t op,
                                output logic [NumBeam-1:0] valid[Chips],
                                output ectl_t ops[Chips][NumBeam]);
      for (int c = 0; c < Chips; c++) begin
        valid[c] = c < chips ? beams : '0;
        for (int b = 0; b < NumBeam; b++) ops[c][b] = op;
      end
    endfunction

    // Events go to the model in the order the engines take them, ahead of
    // the snapshot they travel with
    function void model_events(input int c, input logic [NumBeam-1:0] valid,
                               input ectl_t ops[NumBeam]);
      for (int b = 0; b < NumBeam; b++) begin
        if (valid[b]) begin
          ndb_ch_event(1 << c, b, int'(ops[b].run), int'(ops[b].clear_wa), int'(ops[b].page));
        end
      end
    endfunction

    // One snapshot of the array on every chip in this clock. A chip whose
    // buffers are both still owned by its engine drops it, and in a cascade
    // role tells its engine with a dropped descriptor that carries the
    // snapshot's events.
    function void take_snapshot(input int x_re[ArrayEntries], input int x_im[ArrayEntries],
                                input logic [NumBeam-1:0] ev_valid[Chips],
                                input ectl_t ev_ops[Chips][NumBeam]);
      int dropped = 0;
      int present = 0;
      int empty[4] = '{0, 0, 0, 0};
      for (int c = 0; c < chips; c++) begin
        desc_t d;
        bit chosen;
        if (((absent_mask >> c) & 1) != 0) continue;
        if (!live(c)) error($sformatf("chip %0d in reset at a snapshot it should take", c));
        present |= 1 << c;
        model_events(c, ev_valid[c], ev_ops[c]);
        d.index = index_t'(index_of(c, cycle) - SnapLag);
        d.event_valid = ev_valid[c];
        for (int b = 0; b < NumBeam; b++) d.event_op[b] = ev_ops[c][b];
        d.dropped = 1'b0;
        if (!buffer_free[c][0] && !buffer_free[c][1]) begin
          dropped |= 1 << c;
          drops[c]++;
          d.has_data = 1'b0;
          d.buffer = 1'b0;
          d.dropped = 1'b1;
          desc_queue[c].push_back(d);
          continue;
        end
        chosen = buffer_free[c][0] ? 1'b0 : 1'b1;
        buffer_free[c][chosen] = 1'b0;
        for (int k = 0; k < Entries; k++) begin
          tb.snap_x[c][chosen][k] = {x_im[64*c+k][15:0], x_re[64*c+k][15:0]};
        end
        d.has_data = 1'b1;
        d.buffer = chosen;
        desc_queue[c].push_back(d);
      end
      if (dropped != 0 && dropped != present) mixed_drops++;
      if (dropped != 0 && dropped == present) common_drops++;
      if (debug && dropped != 0) $display("cycle %0d: snapshot %0d dropped on %b", cycle, snapshots, dropped);
      ndb_ch_snapshot(index_of(0, cycle) - SnapLag, x_re, x_im, dropped, absent_mask, plan_timeout,
                      plan_late);
      snapshots++;
      for (int b = 0; b < NumBeam; b++) begin
        plan_late[b] = 0;
        plan_timeout[b] = 0;
      end
      collect();
    endfunction

    function void take_plain_snapshot(input int x_re[ArrayEntries], input int x_im[ArrayEntries]);
      logic [NumBeam-1:0] valid[Chips];
      ectl_t ops[Chips][NumBeam];
      no_events(valid, ops);
      take_snapshot(x_re, x_im, valid, ops);
    endfunction

    // Lone events on every chip in this clock
    function void send_events(input logic [NumBeam-1:0] ev_valid[Chips],
                              input ectl_t ev_ops[Chips][NumBeam]);
      for (int c = 0; c < chips; c++) begin
        desc_t d;
        if (ev_valid[c] == '0 || ((absent_mask >> c) & 1) != 0) continue;
        model_events(c, ev_valid[c], ev_ops[c]);
        d.has_data = 1'b0;
        d.buffer = 1'b0;
        d.dropped = 1'b0;
        d.index = index_t'(index_of(c, cycle) - SnapLag);
        d.event_valid = ev_valid[c];
        for (int b = 0; b < NumBeam; b++) d.event_op[b] = ev_ops[c][b];
        desc_queue[c].push_back(d);
      end
    endfunction

    task send_common(input logic [NumBeam-1:0] beams, input run_e run, input bit clear,
                     input bit page);
      logic [NumBeam-1:0] valid[Chips];
      ectl_t ops[Chips][NumBeam];
      common_events(beams, make_op(run, clear, page), valid, ops);
      send_events(valid, ops);
    endtask

    function void collect();
      for (int c = 0; c < chips; c++) begin
        expect_t e;
        while (ndb_ch_pop(
            c,
            e.kind,
            e.beam,
            e.tripped,
            e.guard,
            e.swap,
            e.num_aux,
            e.snapshot,
            e.wa_re,
            e.wa_im,
            e.w_re,
            e.w_im
        ) != 0) begin
          if (e.kind == KindUpdate) update_queue[c][e.beam].push_back(e);
          else commit_queue[c][e.beam].push_back(e);
        end
      end
    endfunction

    // Links. A word leaves chip h in clock k and is at chip h + 1 in clock
    // k + hop_delay. A chip in reset sends and takes nothing.
    function bit link_drop(input bit ret, input int hop, input logic [RecWidth-1:0] word);
      int pos = ret ? ret_pos[hop] : cas_pos[hop];
      int victim = ret ? ret_victim[hop] : cas_victim[hop];
      bit drop = 1'b0;
      if (word[RecStartBit]) begin
        pos = 0;
        victim = -1;
        for (int i = 0; i < rules.size(); i++) begin
          bit is_void = word[2];
          bit special = ret ? word[3] : word[5];
          bit match_kind;
          if (!rules[i].armed || rules[i].ret != ret || rules[i].hop != hop) continue;
          if (rules[i].beam >= 0 && int'(word[1:0]) != rules[i].beam) continue;
          case (rules[i].kind)
            DropRealUpdate: match_kind = !is_void && !special;
            DropTrip: match_kind = special;
            DropPass: match_kind = !is_void;
            default: match_kind = 1'b1;
          endcase
          if (match_kind) begin
            victim = i;
            break;
          end
        end
      end else if (pos >= 0) begin
        pos++;
      end
      if (victim >= 0 && pos == rules[victim].word) begin
        drop = 1'b1;
        rules[victim].armed = 1'b0;
        rules[victim].cycle = cycle;
        words_dropped++;
        $display("cycle %0d: %s link hop %0d drops word %0d of a beam %0d record", cycle,
                 ret ? "return" : "partial-sum", hop, pos, rules[victim].beam);
        victim = -1;
      end
      if (ret) begin
        ret_pos[hop] = pos;
        ret_victim[hop] = victim;
      end else begin
        cas_pos[hop] = pos;
        cas_victim[hop] = victim;
      end
      return drop;
    endfunction

    function void arm_drop(input bit ret, input int hop, input int beam, input int kind,
                           input int word);
      drop_rule_t r;
      r.ret = ret;
      r.hop = hop;
      r.beam = beam;
      r.kind = kind;
      r.word = word;
      r.armed = 1'b1;
      r.cycle = -1;
      rules.push_back(r);
    endfunction

    function void step_links();
      for (int h = 0; h < Chips - 1; h++) begin
        bit hop_on = h + 1 < chips;
        if (hop_on && live(h) && tb.cas_out_valid[h]) begin
          if (!link_drop(1'b0, h, tb.cas_out_rec[h]))
            cas_line[h].push_back('{cycle + longint'(hop_delay), tb.cas_out_rec[h]});
        end
        if (cas_line[h].size() != 0 && cas_line[h][0].due <= cycle) begin
          link_word_t w = cas_line[h].pop_front();
          tb.cas_in_valid[h+1] = live(h + 1);
          tb.cas_in_rec[h+1] = w.word;
        end else begin
          tb.cas_in_valid[h+1] = 1'b0;
          tb.cas_in_rec[h+1] = '0;
        end
        if (hop_on && live(h + 1) && tb.ret_out_valid[h+1]) begin
          if (!link_drop(1'b1, h, tb.ret_out_rec[h+1]))
            ret_line[h].push_back('{cycle + longint'(hop_delay), tb.ret_out_rec[h+1]});
        end
        if (ret_line[h].size() != 0 && ret_line[h][0].due <= cycle) begin
          link_word_t w = ret_line[h].pop_front();
          tb.ret_in_valid[h] = live(h);
          tb.ret_in_rec[h] = w.word;
        end else begin
          tb.ret_in_valid[h] = 1'b0;
          tb.ret_in_rec[h] = '0;
        end
      end
      tb.cas_in_valid[0] = 1'b0;
      tb.cas_in_rec[0] = '0;
      tb.ret_in_valid[Chips-1] = 1'b0;
      tb.ret_in_rec[Chips-1] = '0;
      if (chips < Chips) begin
        tb.ret_in_valid[chips-1] = 1'b0;
        tb.ret_in_rec[chips-1] = '0;
      end
    endfunction

    // Checks of every clock
    function void check_outputs();
      for (int c = 0; c < chips; c++) begin
        if (!tb.outputs_live[c]) continue;
        for (int i = 0; i < 2; i++) begin
          if (buffer_released[c][i]) begin
            buffer_free[c][i] = 1'b1;
            buffer_released[c][i] = 1'b0;
          end
          if (tb.snap_release[c][i]) begin
            if (buffer_free[c][i]) error($sformatf("chip %0d buffer %0d released while free", c, i));
            buffer_released[c][i] = 1'b1;
          end
        end
        if (tb.rec_update_valid[c]) note_update_record(c);
        if (tb.update_valid[c]) check_update(c, int'(tb.update_beam[c]));
        if (tb.commit_valid[c]) check_commit(c, int'(tb.commit_beam[c]));
        for (int b = 0; b < NumBeam; b++) begin
          if (tb.stat[c].update[b]) stat_update[c][b]++;
          if (tb.stat[c].commit[b]) stat_commit[c][b]++;
          if (tb.stat[c].trip[b]) stat_trip[c][b]++;
          if (tb.stat[c].swap[b]) swaps_seen[c]++;
          if (tb.stat[c].frozen[b] && !frozen_seen[c][b]) frozen_rise[c][b] = commits_seen[c][b];
          frozen_seen[c][b] = tb.stat[c].frozen[b];
        end
        if (tb.stat[c].late_update) late_updates[c]++;
        if (tb.stat[c].hold_timeout) hold_timeouts[c]++;
        if (tb.seq_err[c]) seq_errs[c]++;
        if (tb.ret_seq_err[c]) ret_seq_errs[c]++;
        if (tb.rec_drop[c]) rec_drops[c]++;
        if (tb.stale[c]) stales[c]++;
        if (tb.disagree[c]) disagrees[c]++;
        if (tb.merge_timeout[c]) merge_timeouts[c]++;
        if (tb.fault[c]) faults[c]++;
      end
      check_decisions();
      if (debug && cycle >= debug_from && cycle <= debug_to) trace_records();
    endfunction

    function void trace_records();
      for (int c = 0; c < chips; c++) begin
        if (tb.contrib_valid[c]) begin
          contrib_t r = tb.contrib[c];
          $display("cycle %0d: chip %0d own beam %0d snap %0d void %0d frozen %0d fault %0d applied %0d",
                   cycle, c, r.beam, (longint'(r.snap) - base[c]) & 64'h0FFF_FFFF, r.is_void,
                   r.frozen, r.fault, r.applied);
        end
        if (tb.merged_valid[c] && tb.merged_ready[c]) begin
          contrib_t r = tb.merged[c];
          $display("cycle %0d: chip %0d merged beam %0d snap %0d void %0d frozen %0d timeout %0d fault %0d applied %0d",
                   cycle, c, r.beam, (longint'(r.snap) - base[c]) & 64'h0FFF_FFFF, r.is_void,
                   r.frozen, r.timeout, r.fault, r.applied);
        end
        if (tb.rec_update_valid[c]) begin
          update_t u = tb.rec_update[c];
          $display("cycle %0d: chip %0d update beam %0d snap %0d void %0d trip %0d commit %0d apply +%0d late %0d",
                   cycle, c, u.beam, (longint'(u.snap) - base[c]) & 64'h0FFF_FFFF, u.is_void,
                   u.trip, u.commit, (longint'(tb.rec_update_apply[c]) - index_of(c, cycle)) / 2,
                   tb.rec_update_late[c]);
        end
        if (tb.cas_in_valid[c] && debug_words)
          $display("cycle %0d: chip %0d cas_in seq %0d start %0d payload %07h", cycle, c,
                   tb.cas_in_rec[c][31:29], tb.cas_in_rec[c][28], tb.cas_in_rec[c][27:0]);
        if (tb.ret_in_valid[c] && debug_words)
          $display("cycle %0d: chip %0d ret_in seq %0d start %0d payload %07h", cycle, c,
                   tb.ret_in_rec[c][31:29], tb.ret_in_rec[c][28], tb.ret_in_rec[c][27:0]);
        if (tb.stat[c].hold_timeout) $display("cycle %0d: chip %0d hold time-out", cycle, c);
        if (tb.disagree[c]) $display("cycle %0d: chip %0d disagreement", cycle, c);
        if (tb.merge_timeout[c]) $display("cycle %0d: chip %0d merge time-out", cycle, c);
        if (tb.stale[c]) $display("cycle %0d: chip %0d stale record", cycle, c);
        if (tb.rec_drop[c]) $display("cycle %0d: chip %0d record drop", cycle, c);
      end
    endfunction

    // The last chip stamps each decision with A = I + 2·CAS_APPLY_LEAD and
    // hands it back in the next clock
    function void check_decisions();
      if (decisions.size() != 0 && decisions[0].due == cycle) begin
        decision_t d = decisions.pop_front();
        decisions_checked++;
        if (!tb.rec_update_valid[last]) begin
          error($sformatf("last chip: no update record in the clock after its decision"));
        end else begin
          if (tb.rec_update_apply[last] !== d.apply)
            error($sformatf("last chip: apply index %0d, decision clock gives %0d",
                            tb.rec_update_apply[last], d.apply));
          if (tb.rec_update[last] !== d.update)
            error($sformatf("last chip: update record %p differs from its decision %p",
                            tb.rec_update[last], d.update));
          if (tb.rec_update_late[last]) error("last chip: own update record flagged late");
        end
      end
      if (chips > 0 && tb.outputs_live[last] && tb.decided_valid[last]) begin
        decision_t d;
        d.due = cycle + 1;
        d.apply = index_t'(index_of(last, cycle) + 2 * longint'(tb.apply_lead[last]));
        d.update = tb.decided[last];
        decisions.push_back(d);
      end
    endfunction

    // Every chip must see the same update records for each key, with the
    // same fields and apply instants. Most keys have one record, but a stale
    // trip request popped at a merge adds a TRIP for a key that had one, so
    // trips are agreed apart from the others and in their order.
    function void note_update_record(input int c);
      update_t u = tb.rec_update[c];
      longint snap = (longint'(u.snap) - base[c]) & 64'h0FFF_FFFF;
      longint apply = longint'(tb.rec_update_apply[c]) - base[c];
      string beam_snap = $sformatf("%0d/%0d%s", u.beam, snap, u.trip ? " trip" : "");
      string key;
      update_t normal = u;
      normal.snap = '0;
      if (!records_of_key[c].exists(beam_snap)) records_of_key[c][beam_snap] = 0;
      key = $sformatf("%s#%0d", beam_snap, records_of_key[c][beam_snap]);
      records_of_key[c][beam_snap]++;
      if (tb.rec_update_late[c]) late_flags[c]++;
      if (agreed.exists(key)) begin
        if (agreed[key].update !== normal || agreed[key].apply != apply) begin
          error($sformatf(
                "chip %0d: update record of beam %0d differs from chip %0d's (%p at %0d against %p at %0d)",
                c, u.beam, agreed[key].chip, normal, apply, agreed[key].update,
                agreed[key].apply));
        end
      end else begin
        agreed[key] = '{normal, apply, c};
        agreements++;
      end
      if (u.trip) begin
        trip_queue[c][u.beam].push_back('{tb.rec_update_apply[c], tb.rec_update_late[c]});
      end else if (!u.is_void && u.commit && !tb.rec_update_late[c]) begin
        apply_queue[c][u.beam].push_back(tb.rec_update_apply[c]);
      end
    endfunction

    function void check_update(input int c, input int beam);
      expect_t e;
      if (update_queue[c][beam].size() == 0) begin
        error($sformatf("chip %0d: update of beam %0d not expected", c, beam));
        return;
      end
      e = update_queue[c][beam].pop_front();
      updates_seen[c][beam]++;
      checked_updates++;
      for (int l = 0; l < e.num_aux; l++) begin
        int re = int'($signed(tb.update_wa[c][l][23:0]));
        int im = int'($signed(tb.update_wa[c][l][47:24]));
        if (re != e.wa_re[l] || im != e.wa_im[l]) begin
          error($sformatf("chip %0d: beam %0d update %0d%s wa_%0d is (%0d,%0d), expected (%0d,%0d)", c,
                          beam, updates_seen[c][beam], e.tripped != 0 ? " (tripped)" : "", l + 1,
                          re, im, e.wa_re[l], e.wa_im[l]));
          break;
        end
      end
      if (gap_enable) begin
        if (last_update_cycle[c][beam] >= 0 && cycle - last_update_cycle[c][beam] > gap_max[c][beam])
          gap_max[c][beam] = int'(cycle - last_update_cycle[c][beam]);
        last_update_cycle[c][beam] = cycle;
      end
    endfunction

    function void check_commit(input int c, input int beam);
      expect_t e;
      string group;
      longint now_index = index_of(c, cycle);
      for (int k = 0; k < Entries; k++) begin
        last_w_re[c][beam][k] = int'($signed(tb.commit_weight[c][k][15:0]));
        last_w_im[c][beam][k] = int'($signed(tb.commit_weight[c][k][31:16]));
      end
      if (!tb.commit_owned[c][beam]) error($sformatf("chip %0d: commit of beam %0d while the shadow is not owned", c, beam));
      if (commit_queue[c][beam].size() == 0) begin
        error($sformatf("chip %0d: commit of beam %0d not expected", c, beam));
        return;
      end
      e = commit_queue[c][beam].pop_front();
      commits_seen[c][beam]++;
      checked_commits++;
      if (tb.commit_swap[c] !== e.swap[0])
        error($sformatf("chip %0d: beam %0d commit %0d swap %0d, expected %0d", c, beam,
                        commits_seen[c][beam], tb.commit_swap[c], e.swap));
      for (int k = 0; k < Entries; k++) begin
        if (last_w_re[c][beam][k] != e.w_re[k] || last_w_im[c][beam][k] != e.w_im[k]) begin
          error($sformatf("chip %0d: beam %0d commit %0d%s weight %0d is (%0d,%0d), expected (%0d,%0d)",
                          c, beam, commits_seen[c][beam], e.guard != 0 ? " (guard)" : "", k,
                          last_w_re[c][beam][k], last_w_im[c][beam][k], e.w_re[k], e.w_im[k]));
          break;
        end
      end

      // the same commit is written in one clock on every chip
      group = $sformatf("%0d/%0d/%0d", beam, e.snapshot, e.guard);
      if (commit_clock.exists(group)) begin
        if (commit_clock[group] != cycle)
          error($sformatf("chip %0d: beam %0d %scommit of model snapshot %0d written in clock %0d, another chip wrote it in clock %0d",
                          c, beam, e.guard != 0 ? "guard " : "", e.snapshot, cycle, commit_clock[group]));
      end else begin
        commit_clock[group] = cycle;
        commit_groups++;
      end

      // a commit is written in the clock of its apply index, a guard commit at or after it
      if (e.guard != 0) begin
        guard_commits[c][beam]++;
        if (trip_queue[c][beam].size() == 0) begin
          error($sformatf("chip %0d: guard commit of beam %0d without a trip update record", c, beam));
        end else begin
          trip_apply_t t = trip_queue[c][beam].pop_front();
          if (!t.late && longint'(t.apply) > now_index)
            error($sformatf("chip %0d: guard commit of beam %0d at index %0d, before its apply index %0d",
                            c, beam, now_index, t.apply));
        end
      end else begin
        bit found = 1'b0;
        while (apply_queue[c][beam].size() != 0) begin
          index_t a = apply_queue[c][beam].pop_front();
          if (longint'(a) == now_index) begin
            found = 1'b1;
            break;
          end
          if (longint'(a) > now_index) begin
            apply_queue[c][beam].push_front(a);
            break;
          end
        end
        if (!found) error($sformatf("chip %0d: commit of beam %0d at index %0d is not at the apply index of an update record",
                                    c, beam, now_index));
      end
      if (track && c == last) track_commit(beam, e.snapshot);
    endfunction

    // The update number of a commit is the count of updates its beam had
    // applied before it, so dropped snapshots do not count
    function void track_commit(input int beam, input int snapshot);
      int w_re[ArrayEntries];
      int w_im[ArrayEntries];
      int updates = updates_seen[last][beam] - track_base[beam];
      real sinr;
      if (updates < 0) return;
      for (int c = 0; c < Chips; c++) begin
        for (int k = 0; k < 64; k++) begin
          w_re[64*c+k] = c < chips ? last_w_re[c][beam][k] : 0;
          w_im[64*c+k] = c < chips ? last_w_im[c][beam][k] : 0;
        end
      end
      sinr = ndb_ch_uc1_sinr_db(w_re, w_im);
      if (last_commit_update[beam] < 0) first_sinr[beam] = sinr;
      last_sinr[beam] = sinr;
      last_commit_update[beam] = updates;
      if (sinr >= target_db - 3.0) begin
        if (reach_update[beam] < 0) reach_update[beam] = updates;
      end else begin
        reach_update[beam] = -1;
      end
    endfunction

    function void track_start();
      track = 1'b1;
      track_first = snapshots;
      for (int b = 0; b < NumBeam; b++) begin
        track_base[b] = updates_seen[last][b];
        reach_update[b] = -1;
        last_commit_update[b] = -1;
        last_sinr[b] = -999.0;
        first_sinr[b] = -999.0;
      end
    endfunction

    function void gap_start();
      gap_enable = 1'b1;
      for (int c = 0; c < Chips; c++) begin
        for (int b = 0; b < NumBeam; b++) begin
          last_update_cycle[c][b] = -1;
          gap_max[c][b] = 0;
        end
      end
    endfunction

    // Set-up
    function setting_t default_setting();
      setting_t s;
      s.num_aux = 63;
      s.commit_period = 0;
      s.auto_swap = 1;
      s.acq_mu = 3;
      s.acq_leak = 6;
      s.trk_mu = 7;
      s.trk_leak = 0;
      s.smooth = 4;
      s.acq_len = 128;
      s.delta = 32'h0010_0000;
      s.guard = 32'h0010_0000;
      return s;
    endfunction

    // Settings change only while the engines are idle
    function void apply_setting(input int c, input int beam, input setting_t s);
      setting[c][beam] = s;
      tb.cfg[c].beam[beam].num_aux = 6'(s.num_aux);
      tb.cfg[c].beam[beam].commit_period = 8'(s.commit_period);
      tb.cfg[c].beam[beam].auto_swap = s.auto_swap[0];
      tb.cfg[c].beam[beam].acq_mu = 4'(s.acq_mu);
      tb.cfg[c].beam[beam].acq_leak = 5'(s.acq_leak);
      tb.cfg[c].beam[beam].trk_mu = 4'(s.trk_mu);
      tb.cfg[c].beam[beam].trk_leak = 5'(s.trk_leak);
      tb.cfg[c].beam[beam].smooth = 4'(s.smooth);
      tb.cfg[c].beam[beam].acq_len = 16'(s.acq_len);
      tb.cfg[c].beam[beam].delta = 32'(s.delta);
      tb.cfg[c].beam[beam].guard = 32'(s.guard);
      ndb_ch_set_cfg(c, beam, s.num_aux, s.commit_period, s.auto_swap, s.acq_mu, s.acq_leak,
                     s.trk_mu, s.trk_leak, s.smooth, s.acq_len, s.delta, s.guard);
    endfunction

    function void apply_all(input setting_t s);
      for (int c = 0; c < chips; c++) for (int b = 0; b < NumBeam; b++) apply_setting(c, b, s);
    endfunction

    function cas_role_e role_of(input int c);
      if (c == last) return RoleLast;
      if (c == 0) return RoleFirst;
      return RoleMiddle;
    endfunction

    function void set_offset(input int c);
      tb.offset[c] = c == 0 ? '0 : index_t'(base[c-1] - base[c]);
      if (c > 0) ndb_ch_set_offset(c, base[c-1] - base[c]);
    endfunction

    function void drive_idle(input int c);
      tb.soft_rst[c] = 1'b0;
      tb.pending_pages[c] = '0;
      tb.cfg[c] = '0;
      tb.cfg[c].snap_interval = 16'd256;
      tb.role[c] = RoleStandalone;
      tb.apply_lead[c] = 16'(DefaultLead);
      tb.timeout_merge[c] = 16'(merge_setting);
      tb.timeout_hold[c] = 16'(hold_setting);
      tb.aligned[c] = 1'b0;
      tb.offset[c] = '0;
      tb.loop[c] = 1'b0;
      tb.loop_delay[c] = 1;
      tb.mem_req[c] = 1'b0;
      tb.mem_write[c] = 1'b0;
      tb.mem_addr[c] = '0;
      tb.mem_wdata[c] = '0;
      tb.mem_strb[c] = '0;
      tb.snap_x[c] = '0;
      tb.snap_has_data[c] = 1'b0;
      tb.snap_dropped[c] = 1'b0;
      tb.snap_buffer[c] = 1'b0;
      tb.snap_index[c] = '0;
      tb.snap_event_op[c] = '0;
      tb.snap_event_pages[c] = '0;
      former_clear(c);
    endfunction

    // A chain of n chips on hops of delay clocks, every beam frozen on page 0.
    // A chain of one is its engine looped on its own records, and delay is
    // then the loop's.
    task bring_up(input int n, input int delay);
      chips = n;
      last = n - 1;
      hop_delay = delay;
      for (int c = 0; c < Chips; c++) begin
        tb.rst_n[c] = 1'b0;
        drive_idle(c);
        base[c] = IndexBase[c];
        cas_pos[c] = -1;
        ret_pos[c] = -1;
        cas_victim[c] = -1;
        ret_victim[c] = -1;
      end
      for (int b = 0; b < NumBeam; b++) begin
        plan_late[b] = 0;
        plan_timeout[b] = 0;
      end
      absent_mask = 0;
      tick(8);
      if (ndb_ch_init(n, NumBeam) != 0) error("model init failed");
      for (int c = 0; c < n; c++) begin
        tb.role[c] = role_of(c);
        tb.loop[c] = n == 1;
        tb.loop_delay[c] = delay;
        tb.aligned[c] = c > 0;
        set_offset(c);
        for (int b = 0; b < NumBeam; b++) apply_setting(c, b, default_setting());
      end
      for (int c = 0; c < n; c++) tb.rst_n[c] = 1'b1;
      tick(8);

      // rst_n marks every beam, and a common clear-wa takes the marks away
      send_common('1, RUN_KEEP, 1'b1, 1'b0);
      tick(16);
      if (n == 1) $display("chain of one, records looped after %0d clocks, CAS_TIMEOUT.HOLD %0d", delay,
                           hold_setting);
      else $display("chain of %0d chips, hops of %0d clocks, CAS_TIMEOUT.MERGE %0d, HOLD %0d", n, delay,
                    merge_setting, hold_setting);
    endtask

    // Register bus, req held through the clock of done and one clock after
    task mem_write(input int c, input logic [AddrWidth-1:0] address, input logic [31:0] data,
                   output bit failed);
      int clocks = 0;
      tb.mem_req[c] = 1'b1;
      tb.mem_write[c] = 1'b1;
      tb.mem_addr[c] = address;
      tb.mem_wdata[c] = data;
      tb.mem_strb[c] = 4'hF;
      while (!tb.mem_done[c] && clocks <= 4 * PageCmdLimit) begin
        tick();
        clocks++;
      end
      if (!tb.mem_done[c]) error($sformatf("chip %0d: memory write to 0x%0h not done", c, address));
      failed = tb.mem_error[c];
      tick();
      tb.mem_req[c] = 1'b0;
      tb.mem_write[c] = 1'b0;
      tick();
    endtask

    task write_page_word(input int c, input int beam, input int page, input int word,
                         input int re[64], input int im[64]);
      bit failed;
      bit rejected;
      int blocked;
      for (int k = 0; k < Entries; k++) begin
        mem_write(c, WinStagingBase + AddrWidth'(4 * k), {im[k][15:0], re[k][15:0]}, failed);
        if (failed) error($sformatf("chip %0d: staging write %0d rejected", c, k));
      end
      mem_write(c, AddrPageCmd, 32'(word) | (32'(page) << 8) | (32'(beam) << 12), rejected);
      blocked = ndb_ch_write_page(c, beam, page, word, re, im);
      if (rejected != (blocked != 0))
        error($sformatf("chip %0d: page write beam %0d page %0d word %0d rejected %0d, expected %0d",
                        c, beam, page, word, rejected, blocked));
    endtask

    task random_pages(input int c, input int words);
      int re[64];
      int im[64];
      for (int b = 0; b < NumBeam; b++) begin
        for (int page = 0; page < 2; page++) begin
          for (int w = 0; w < words; w++) begin
            int bits = rand_range(12, 15);
            for (int k = 0; k < Entries; k++) begin
              re[k] = rand_signed(bits);
              im[k] = rand_signed(bits);
            end
            write_page_word(c, b, page, w, re, im);
          end
        end
      end
    endtask

    task uc1_pages(input int c);
      int re[64];
      int im[64];
      for (int b = 0; b < NumBeam; b++) begin
        for (int w = 0; w <= ndb_ch_uc1_aux(); w++) begin
          ndb_ch_uc1_page_word(c, w, re, im);
          write_page_word(c, b, 0, w, re, im);
          if (w == 0) ndb_ch_uc1_start_word(c, b, re, im);
          write_page_word(c, b, 1, w, re, im);
        end
      end
    endtask

    // Pages of all chips at once, each chip on its own register bus
    task all_uc1_pages();
      int finished = 0;
      for (int c = 0; c < chips; c++) begin
        fork
          automatic int chip = c;
          begin
            uc1_pages(chip);
            finished++;
          end
        join_none
      end
      // not wait fork, which would also wait for the clock loop
      while (finished < chips) tick();
    endtask

    function void random_array(input int bits, output int x_re[ArrayEntries],
                               output int x_im[ArrayEntries]);
      for (int k = 0; k < ArrayEntries; k++) begin
        x_re[k] = rand_signed(bits);
        x_im[k] = rand_signed(bits);
      end
    endfunction

    function bit idle();
      for (int c = 0; c < chips; c++) begin
        if (desc_queue[c].size() != 0 || !buffer_free[c][0] || !buffer_free[c][1]) return 0;
        for (int b = 0; b < NumBeam; b++) begin
          if (update_queue[c][b].size() != 0 || commit_queue[c][b].size() != 0) return 0;
        end
      end
      return 1;
    endfunction

    task wait_idle(input int settle = 600);
      longint start = cycle;
      while (!idle()) begin
        tick();
        if (cycle - start > longint'(StallLimit)) begin
          error("the chain did not finish its work");
          report_pending();
          break;
        end
      end
      tick(settle);
    endtask

    function void report_pending();
      for (int c = 0; c < chips; c++) begin
        $display("  chip %0d: descriptors %0d, buffers free %0d%0d", c, desc_queue[c].size(),
                 buffer_free[c][0], buffer_free[c][1]);
        for (int b = 0; b < NumBeam; b++) begin
          $display("    beam %0d: %0d updates and %0d commits outstanding", b,
                   update_queue[c][b].size(), commit_queue[c][b].size());
        end
      end
    endfunction

    // Status, owned shadow and counts against the model
    function void check_status(input string where);
      for (int c = 0; c < chips; c++) begin
        for (int b = 0; b < NumBeam; b++) begin
          int frozen, page, tripped, applied, updates, commits, trips, voids, late, fault_count, acq;
          ndb_ch_status(c, b, frozen, page, tripped, applied, updates, commits, trips, voids, late,
                        fault_count, acq);
          if (tb.stat[c].frozen[b] !== frozen[0] || tb.stat[c].page[b] !== page[0] ||
              tb.stat[c].tripped[b] !== tripped[0])
            error($sformatf("%s: chip %0d beam %0d frozen/page/tripped %0d%0d%0d, expected %0d%0d%0d",
                            where, c, b, tb.stat[c].frozen[b], tb.stat[c].page[b],
                            tb.stat[c].tripped[b], frozen, page, tripped));
          if (tb.commit_owned[c][b] !== !frozen[0])
            error($sformatf("%s: chip %0d beam %0d owned %0d, expected %0d", where, c, b,
                            tb.commit_owned[c][b], !frozen[0]));
          if (stat_update[c][b] != updates || stat_commit[c][b] != commits || stat_trip[c][b] != trips)
            error($sformatf("%s: chip %0d beam %0d update/commit/trip pulses %0d/%0d/%0d, model %0d/%0d/%0d",
                            where, c, b, stat_update[c][b], stat_commit[c][b], stat_trip[c][b],
                            updates, commits, trips));
        end
      end
    endfunction

    function int model_faults();
      int total = 0;
      for (int b = 0; b < NumBeam; b++) begin
        int frozen, page, tripped, applied, updates, commits, trips, voids, late, fault_count, acq;
        ndb_ch_status(last, b, frozen, page, tripped, applied, updates, commits, trips, voids, late,
                      fault_count, acq);
        total += fault_count;
      end
      return total;
    endfunction

    function int model_late(input int c);
      int total = 0;
      for (int b = 0; b < NumBeam; b++) begin
        int frozen, page, tripped, applied, updates, commits, trips, voids, late, fault_count, acq;
        ndb_ch_status(c, b, frozen, page, tripped, applied, updates, commits, trips, voids, late,
                      fault_count, acq);
        total += late;
      end
      return total;
    endfunction

    function void expect_count(input string name, input int c, input int seen, input int expected);
      if (seen != expected) error($sformatf("chip %0d: %s counted %0d, expected %0d", c, name, seen, expected));
    endfunction

    // Fault-free operation counts no record error, time-out, late update or fault
    function void expect_clean();
      for (int c = 0; c < chips; c++) begin
        expect_count("sequence errors", c, seq_errs[c], 0);
        expect_count("return sequence errors", c, ret_seq_errs[c], 0);
        expect_count("record drops", c, rec_drops[c], 0);
        expect_count("stale records", c, stales[c], 0);
        expect_count("disagreements", c, disagrees[c], 0);
        expect_count("merge time-outs", c, merge_timeouts[c], 0);
        expect_count("cascade faults", c, faults[c], 0);
        expect_count("late updates", c, late_updates[c], 0);
        expect_count("hold time-outs", c, hold_timeouts[c], 0);
      end
    endfunction

    function void report_counts();
      for (int c = 0; c < chips; c++) begin
        $display("chip %0d: updates %0d/%0d/%0d/%0d, commits %0d/%0d/%0d/%0d (guard %0d), trips %0d/%0d/%0d/%0d, drops %0d",
                 c, updates_seen[c][0], updates_seen[c][1], updates_seen[c][2], updates_seen[c][3],
                 commits_seen[c][0], commits_seen[c][1], commits_seen[c][2], commits_seen[c][3],
                 guard_commits[c][0] + guard_commits[c][1] + guard_commits[c][2] + guard_commits[c][3],
                 stat_trip[c][0], stat_trip[c][1], stat_trip[c][2], stat_trip[c][3], drops[c]);
        $display("  seq %0d ret-seq %0d rec-drop %0d stale %0d disagree %0d merge-timeout %0d fault %0d late %0d hold-timeout %0d",
                 seq_errs[c], ret_seq_errs[c], rec_drops[c], stales[c], disagrees[c],
                 merge_timeouts[c], faults[c], late_updates[c], hold_timeouts[c]);
      end
    endfunction

    function void finish_test();
      report_counts();
      $display("compared with the model: %0d updates, %0d commits; %0d commit groups, %0d update records agreed, %0d decisions, cycles %0d",
               checked_updates, checked_commits, commit_groups, agreements, decisions_checked, cycle);
      if (checked_updates == 0 && test_name != "") error("no update was compared");
      if (errors == 0) $display("TEST RESULT: PASS %s", test_name);
      else $display("TEST RESULT: FAIL %s (%0d errors)", test_name, errors);
      $finish;
    endfunction

    `include "ndb_chain_tests.svh"

    task run();
      void'($urandom(seed));
      case (test_name)
        "chain1_bitexact": test_chain1_bitexact();
        "chain2_uc1": test_uc1(2);
        "chain4_uc1": test_uc1(4);
        "chain4_snap64": test_snap64();
        "chain4_freeze_handover": test_freeze_handover();
        "chain4_sched_swap": test_sched_swap();
        "chain4_lost_update": test_lost_update();
        "chain4_leak_switch": test_leak_switch();
        "chain4_guard_trip": test_guard_trip();
        "chain4_soft_reset": test_chip_reset(1'b0);
        "chain4_chip_rst_n": test_chip_reset(1'b1);
        default: error($sformatf("unknown test %s", test_name));
      endcase
      finish_test();
    endtask
  endclass

endpackage
