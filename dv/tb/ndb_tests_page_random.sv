// Page locks under random engine-control events and PAGE_CMD traffic

class ndb_tests_page_random extends ndb_tests_adapt;
  localparam int Lookahead = 32;
  // Events of one beam in the schedule stay this many samples apart, so that
  // a head never waits for its own beam's slot and turns late
  localparam int BeamSpacing = 40;
  localparam int PushLead = 48;
  localparam int MaxSpread = 100;
  localparam int BurstSpread = 24;
  localparam int SnapClocks = 40;
  localparam int NumAux = 40;
  localparam int CommitPeriod = 2;
  localparam int StimulusClocks = 150000;
  localparam int SettleClocks = 3000;
  localparam int StageAmplitude = 30000;
  localparam int FullCheckEvery = 6;
  localparam int MaxReported = 12;
  localparam int WeightAmplitude = 12000;
  localparam int NumSoftResets = 6;
  localparam int SoftClocks = 240;
  localparam int SoftMaxDelay = 24;
  localparam int AlignMargin = 40;

  // Interface specification, Pages and Timed events at a soft reset: an
  // event is pending from c + 8, the write checks the lock of clock W - 3,
  // and the engine applies an event in c + 7 at the earliest
  localparam int PendingFrom = 8;
  localparam int CheckedBefore = 3;
  localparam int FirstShown = 8;

  // AD_STATUS FROZEN and PAGE as state = PAGE << 1 | FROZEN, after rst_n
  localparam int ResetState = 1;

  // Writes by what the rule says of their page in clock W - 3
  localparam int KindInUse = 0;
  localparam int KindEvent = 1;
  localparam int KindSeveral = 2;
  localparam int KindFrozen = 3;
  localparam int KindOtherPage = 4;
  localparam int KindOtherPending = 5;
  localparam int NumKinds = 6;

  // A run counts only with at least this many judged writes of every kind, of
  // writes locked by an older event alone, and of writes completing in c + 10
  // and in c + 11 of an event for their page
  localparam int MinKind = 10;
  localparam int MinOlderOnly = 3;
  localparam int MinEdge = 2;
  // and of writes in a soft reset to the free page of an event it cleared
  localparam int MinCleared = 3;

  typedef struct {
    int beam;
    longint index;
    longint clock;
    int page;
    bit clear;
    int run;
    bit immediate;
    int epoch;
  } lock_event_t;

  typedef struct {
    int beam;
    longint clock;
    int state;
  } status_read_t;

  typedef struct {
    int beam;
    int page;
    int word;
    longint done;
    bit err;
  } page_write_t;

  lock_event_t events[$];
  status_read_t reads[$];
  page_write_t writes[$];
  // Clocks S in which each soft reset starts and W of the CTRL write that ends it
  longint soft_starts[$];
  longint soft_ends[$];

  int mirror[MaxBeam][2][64][64];
  int staging[64];
  int entries;
  int serial;
  int idle_waits;
  int checks;
  longint last_push;
  longint last_index[MaxBeam];

  int decided[NumKinds];
  int older_only;
  int open_taken;
  int open_refused;
  int edge_before;
  int edge_from;
  int mismatches;
  int cleared_free;
  int cleared_in_use;

  function new(ndb_env env);
    super.new(env);
  endfunction

  static task automatic dispatch(input ndb_env env, input string name, output bit found);
    ndb_tests_page_random tests;
    found = 1;
    case (name)
      // one test under several seeds, since tests.txt keys a seed by its name
      "page_lock_random", "page_lock_random_2", "page_lock_random_3": begin
        tests = new(env);
        tests.page_lock_random();
      end
      default: found = 0;
    endcase
  endtask

  function int state_after(int state, lock_event_t e);
    int frozen;
    frozen = state & 1;
    if (e.run != 0) frozen = e.run == RunFreeze;
    return (e.page << 1) | frozen;
  endfunction

  // Strings chosen with if, since a conditional operator on two literals of
  // different lengths pads the shorter one
  function string state_name(int state);
    string run;
    if (state[0]) run = "frozen";
    else run = "running";
    return $sformatf("%s on page %0d", run, state >> 1);
  endfunction

  function string outcome(bit err);
    if (err) return "with PSLVERR";
    return "without PSLVERR";
  endfunction

  function string event_text(lock_event_t e);
    string run;
    string clear;
    string source;
    case (e.run)
      RunFreeze: run = "freeze";
      RunThaw: run = "thaw";
      default: run = "keep";
    endcase
    clear = "";
    if (e.clear) clear = " clear";
    source = "pushed";
    if (e.immediate) source = "IMM_EVENT";
    return $sformatf("%s page %0d%s at index %0d (c %0d, %s)", run, e.page, clear, e.index,
                     e.clock, source);
  endfunction

  // Status, staging and page words

  task automatic read_status(int beam);
    logic [31:0] value;
    status_read_t status;
    env.apb.rd(AddrAdStatus + 18'(BeamStride * beam), value);
    if (value[2])
      ndb_log::error($sformatf("AD_STATUS[%0d] 0x%08h has TRIPPED set with AD_GUARD at its maximum",
                               beam, value));
    status.beam = beam;
    status.clock = env.apb.last_done - 1;
    status.state = int'(value[1:0]);
    reads.push_back(status);
  endtask

  // A new tag in entry 0 and one random entry, so every staged word is unique
  task automatic stage_new(output int changed);
    int value;
    serial++;
    value = {16'(serial ^ 16'h5A5A), 16'(serial)};
    env.apb.wr(WinStagingBase, 32'(value));
    staging[0] = value;
    changed = env.rng.range(1, entries - 1);
    value = int'(env.rng.word(StageAmplitude));
    env.apb.wr(WinStagingBase + 18'(4 * changed), 32'(value));
    staging[changed] = value;
  endtask

  // PAGE_CMD read of one word, then the staging window against the mirror
  task automatic check_word(int beam, int page, int word, int changed, string what);
    bit err;
    bit full;
    logic [31:0] data;
    int picked[$];
    page_cmd(beam, page, word, 1, err);
    if (err) begin
      ndb_log::error($sformatf("%s: PAGE_CMD read of beam %0d page %0d word %0d got PSLVERR", what,
                               beam, page, word));
      return;
    end
    checks++;
    full = checks % FullCheckEvery == 0;
    if (full) for (int k = 0; k < entries; k++) picked.push_back(k);
    else begin
      picked.push_back(0);
      if (changed > 0) picked.push_back(changed);
      picked.push_back(env.rng.range(1, entries - 1));
    end
    foreach (picked[i]) begin
      env.apb.rd(WinStagingBase + 18'(4 * picked[i]), data);
      if (data != 32'(mirror[beam][page][word][picked[i]]))
        ndb_log::error($sformatf(
                       "%s: beam %0d page %0d word %0d entry %0d reads 0x%08h, expected 0x%08h",
                       what, beam, page, word, picked[i], data,
                       mirror[beam][page][word][picked[i]]));
    end
    for (int k = 0; k < entries; k++) staging[k] = mirror[beam][page][word][k];
  endtask

  // One PAGE_CMD write between two AD_STATUS reads of its beam, then read back
  task automatic page_write(int beam, int page, int word, longint start_at = -1);
    page_write_t write;
    int changed;
    string what;
    stage_new(changed);
    read_status(beam);
    if (start_at > ndb_log::cycle) env.clocks(int'(start_at - ndb_log::cycle));
    page_cmd(beam, page, word, 0, write.err);
    write.done = env.apb.last_done;
    read_status(beam);
    write.beam = beam;
    write.page = page;
    write.word = word;
    writes.push_back(write);
    if (!write.err) for (int k = 0; k < entries; k++) mirror[beam][page][word][k] = staging[k];
    what = $sformatf("write %0d in clock %0d %s", writes.size(), write.done, outcome(write.err));
    check_word(beam, page, word, changed, what);
  endtask

  // Engine-control events

  task automatic add_event(input int beam, input bit immediate, input longint at,
                           output longint index, input int page = -1);
    lock_event_t e;
    bit err;
    int op;
    e.beam = beam;
    e.page = page >= 0 ? page : env.rng.range(0, 1);
    e.epoch = soft_starts.size();
    e.clear = env.rng.chance(30);
    e.run = env.rng.chance(30) ? 0 : env.rng.chance(45) ? RunFreeze : RunThaw;
    e.immediate = immediate;
    op = engine_op(beam, e.page, e.clear, e.run);
    index = -1;
    if (immediate) begin
      env.imm_event(op, index, err);
      if (err) begin
        ndb_log::error($sformatf("IMM_EVENT 0x%08h got PSLVERR", op));
        return;
      end
    end else begin
      push(at, op, err);
      if (err) begin
        ndb_log::error($sformatf("engine-control push 0x%08h at %0d rejected", op, at));
        return;
      end
      if (ndb_dpi_event(at, op) != 0)
        ndb_log::error($sformatf("model refused the event 0x%08h at index %0d", op, at));
      index = at;
      last_push = at;
    end
    e.index = index;
    e.clock = env.sb.clock_of(index);
    events.push_back(e);
    last_index[beam] = index;
  endtask

  // The beam's own scheduled and immediate events have left their slots
  function bit immediate_free(int beam);
    return last_index[beam] < 0 || env.sb.clock_of(last_index[beam]) + 2 < ndb_log::cycle;
  endfunction

  function longint next_push(int beam);
    longint at;
    at = env.sb.index_at(ndb_log::cycle) + 2 * PushLead;
    if (at < last_push) at = last_push;
    if (last_index[beam] >= 0 && at < last_index[beam] + BeamSpacing)
      at = last_index[beam] + BeamSpacing;
    return at;
  endfunction

  // One to three events of one beam, the first sometimes immediate
  task automatic random_events();
    int beam;
    int count;
    longint at;
    longint index;
    beam  = env.rng.range(0, env.num_beam - 1);
    count = env.rng.chance(40) ? env.rng.range(2, 3) : 1;
    for (int i = 0; i < count; i++) begin
      if (i == 0 && env.rng.chance(30) && immediate_free(beam)) add_event(beam, 1, 0, index);
      else begin
        at = next_push(beam) + env.rng.range(0, 2 * (i == 0 ? MaxSpread : BurstSpread));
        add_event(beam, 0, at, index);
      end
    end
  endtask

  // Mostly the beam of the latest event, which is likely to have some pending
  function int recent_beam();
    if (events.size() > 0 && env.rng.chance(60)) return events[$].beam;
    return env.rng.range(0, env.num_beam - 1);
  endfunction

  // A pushed event and a write to its page timed to complete near c + 10
  task automatic edge_write();
    int beam;
    int page;
    longint at;
    longint index;
    longint planned;
    beam = env.rng.range(0, env.num_beam - 1);
    at = next_push(beam);
    add_event(beam, 0, at, index);
    if (index < 0) return;
    page = events[$].page;
    planned = events[$].clock + env.rng.range(8, 13);
    page_write(beam, page, env.rng.range(0, 63), planned - 1 - idle_waits);
  endtask

  // Soft reset

  // A soft reset while an event for the page a beam does not use is pending.
  // Writes in the soft reset then find the event cleared, and after it the
  // queue, the slots and the last pushed index are empty again.
  task automatic soft_reset_round();
    int beam;
    int page;
    int state;
    longint at;
    longint index;
    longint start;
    longint start_index;
    longint pulse;
    beam = env.rng.range(0, env.num_beam - 1);
    state = -1;
    foreach (reads[i]) if (reads[i].beam == beam) state = reads[i].state;
    page = state >= 0 && !state[0] ? 1 - (state >> 1) : env.rng.range(0, 1);
    at = next_push(beam);
    add_event(beam, 0, at, index, page);
    if (index < 0) return;
    at = env.sb.clock_of(index) + PendingFrom + env.rng.range(0, SoftMaxDelay);
    if (at > ndb_log::cycle) env.clocks(int'(at - ndb_log::cycle));

    env.sb.end_window = 1;
    env.apb.wr(AddrCtrl, ResetCtrl | 32'h1);
    start = env.apb.last_done;
    start_index = env.sb.index_at(start);
    soft_starts.push_back(start);
    for (int b = 0; b < env.num_beam; b++) read_status(b);
    page_write(beam, page, env.rng.range(0, 63));
    page_write(beam, 1 - page, env.rng.range(0, 63));
    page_write(beam, page, env.rng.range(0, 63));
    if (start + SoftClocks > ndb_log::cycle) env.clocks(int'(start + SoftClocks - ndb_log::cycle));
    for (int b = 0; b < env.num_beam; b++) read_status(b);
    env.sb.end_window = 0;
    env.apb.wr(AddrCtrl, ResetCtrl);
    soft_ends.push_back(env.apb.last_done);
    ndb_dpi_soft_reset(start_index);
    last_push = 0;
    for (int b = 0; b < MaxBeam; b++) last_index[b] = -1;
    env.align(pulse, AlignMargin);
    env.wait_aligned(pulse);
  endtask

  // Prediction

  // What the rule says of page p of the beam in clock t with n of its events applied
  function int lock_kind(lock_event_t beam_events[$], int states[$], int n, int page,
                         longint t, output bit older);
    int pending;
    int pending_page;
    int newest_page;
    int state;
    pending = 0;
    pending_page = 0;
    newest_page = -1;
    for (int k = n; k < beam_events.size(); k++) begin
      if (beam_events[k].clock + PendingFrom > t) break;
      pending++;
      if (beam_events[k].page == page) pending_page++;
      newest_page = beam_events[k].page;
    end
    state = states[n];
    older = pending_page > 0 && newest_page != page;
    if (pending_page > 0) return pending > 1 ? KindSeveral : KindEvent;
    if (!state[0] && state >> 1 == page) return KindInUse;
    if (pending > 0) return KindOtherPending;
    return state[0] ? KindFrozen : KindOtherPage;
  endfunction

  // Events of the beam with c + 8 at or before clock t. AD_STATUS in clock t
  // shows at most these applied.
  function int shown_limit(lock_event_t beam_events[$], longint t);
    int count;
    count = 0;
    foreach (beam_events[k]) if (beam_events[k].clock + FirstShown <= t) count++;
    return count;
  endfunction

  function string pending_text(lock_event_t beam_events[$], int low, int high, longint t);
    string text;
    text = "";
    for (int k = low; k < beam_events.size(); k++) begin
      if (beam_events[k].clock + PendingFrom > t) break;
      text = {text, $sformatf("\n    event %0d: %s", k, event_text(beam_events[k]))};
    end
    return text;
  endfunction

  // Allowed counts of applied events in clock t, from the reads around it
  function void counts_at(status_read_t beam_reads[$], int low[$], int high[$],
                          lock_event_t beam_events[$], longint t, output int low_t,
                          output int high_t);
    int bound;
    low_t = 0;
    high_t = beam_events.size();
    foreach (beam_reads[i]) begin
      if (beam_reads[i].clock <= t) low_t = low[i];
      if (beam_reads[i].clock >= t) begin
        high_t = high[i];
        break;
      end
    end
    bound = shown_limit(beam_events, t);
    if (high_t > bound) high_t = bound;
    if (high_t < low_t) high_t = low_t;
  endfunction

  // AD_STATUS reads bound the number of applied events in every clock, since
  // a read completing in R shows clock R - 1 and events apply in sample order.
  // A write is judged only when every count the reads allow in clock W - 3
  // gives the same lock, and is otherwise counted as open. An event that
  // leaves FROZEN and PAGE as they were widens the allowed counts, so writes
  // near it are often open rather than judged.
  //
  // Soft resets split the run into epochs. Epoch e holds the events pushed
  // after soft reset e - 1, the reads from its S on, and the writes that
  // check their lock after its S + 1. Its first state is the one read right
  // after S, and the events it cleared lock nothing in the next epoch.
  task automatic evaluate(input int beam, input int epoch, inout int cleared);
    lock_event_t beam_events[$];
    status_read_t beam_reads[$];
    int states[$];
    int low[$];
    int high[$];
    int bound;
    int j;
    int first;
    int kind;
    int kind_low;
    int low_t;
    int high_t;
    bit last_epoch;
    bit locked;
    bit same_lock;
    bit same_kind;
    bit older;
    bit all_older;
    bit consistent;
    longint from;
    longint ending;
    longint t;

    last_epoch = epoch == soft_starts.size();
    from = epoch == 0 ? -1 : soft_starts[epoch-1];
    ending = last_epoch ? 64'h7FFF_FFFF_FFFF_FFFF : soft_ends[epoch];
    foreach (events[i])
      if (events[i].beam == beam && events[i].epoch == epoch) beam_events.push_back(events[i]);
    foreach (reads[i])
      if (reads[i].beam == beam && reads[i].clock >= from && reads[i].clock < ending)
        beam_reads.push_back(reads[i]);
    for (int k = 1; k < beam_events.size(); k++)
      if (beam_events[k].index <= beam_events[k-1].index)
        ndb_log::error($sformatf("beam %0d: events %0d and %0d out of sample order", beam, k - 1, k));
    if (epoch == 0) states.push_back(ResetState);
    else if (beam_reads.size() > 0) states.push_back(beam_reads[0].state);
    else begin
      ndb_log::error($sformatf("beam %0d: no AD_STATUS read after soft reset %0d", beam, epoch));
      return;
    end
    foreach (beam_events[k]) states.push_back(state_after(states[k], beam_events[k]));

    // lowest and highest applied counts that each read allows
    consistent = 1;
    j = 0;
    foreach (beam_reads[i]) begin
      bound = shown_limit(beam_events, beam_reads[i].clock);
      first = j;
      while (j <= bound && states[j] != beam_reads[i].state) j++;
      if (j > bound) begin
        ndb_log::error($sformatf(
                       "beam %0d: AD_STATUS in clock %0d shows %s, which no count of applied events from %0d to %0d gives (epoch %0d)",
                       beam, beam_reads[i].clock, state_name(beam_reads[i].state), first, bound,
                       epoch));
        consistent = 0;
        j = first;
      end
      low.push_back(j);
    end
    j = beam_events.size();
    for (int i = beam_reads.size() - 1; i >= 0; i--) begin
      bound = shown_limit(beam_events, beam_reads[i].clock);
      if (bound > j) bound = j;
      while (bound >= low[i] && states[bound] != beam_reads[i].state) bound--;
      if (bound < low[i]) begin
        consistent = 0;
        bound = low[i];
      end
      high.push_front(bound);
      j = bound;
    end
    if (last_epoch && (beam_reads.size() == 0 || high[$] != beam_events.size())) begin
      ndb_log::error($sformatf("beam %0d: the last AD_STATUS read does not show all %0d events applied",
                               beam, beam_events.size()));
      consistent = 0;
    end
    if (!consistent) begin
      ndb_log::error($sformatf("beam %0d: writes of epoch %0d not judged, AD_STATUS inconsistent with the events",
                               beam, epoch));
      return;
    end

    foreach (writes[w]) begin
      t = writes[w].done - CheckedBefore;
      if (writes[w].beam != beam || t <= from + 1 || (!last_epoch && t > soft_starts[epoch] + 1))
        continue;
      counts_at(beam_reads, low, high, beam_events, t, low_t, high_t);

      same_lock = 1;
      same_kind = 1;
      all_older = 1;
      kind_low = lock_kind(beam_events, states, low_t, writes[w].page, t, older);
      locked = kind_low <= KindSeveral;
      for (int n = low_t; n <= high_t; n++) begin
        kind = lock_kind(beam_events, states, n, writes[w].page, t, older);
        if ((kind <= KindSeveral) != locked) same_lock = 0;
        if (kind != kind_low) same_kind = 0;
        if (!older) all_older = 0;
      end

      if (!same_lock) begin
        if (writes[w].err) open_refused++;
        else open_taken++;
        continue;
      end
      if (same_kind) decided[kind_low]++;
      if (locked && all_older) older_only++;
      if (epoch > 0 && writes[w].done <= soft_ends[epoch-1] && cleared[writes[w].page]) begin
        if (locked) cleared_in_use++;
        else cleared_free++;
      end
      foreach (beam_events[k]) begin
        if (beam_events[k].page != writes[w].page || k < high_t) continue;
        if (writes[w].done == beam_events[k].clock + PendingFrom + CheckedBefore - 1) edge_before++;
        if (writes[w].done == beam_events[k].clock + PendingFrom + CheckedBefore) edge_from++;
      end
      if (writes[w].err != locked) begin
        mismatches++;
        if (mismatches <= MaxReported)
          ndb_log::error($sformatf(
                         "beam %0d: PAGE_CMD write to page %0d word %0d completed in clock W = %0d %s, expected %s. In clock W - 3 the reads allow %0d to %0d of %0d events of epoch %0d applied, state %s; pending then:%s",
                         beam, writes[w].page, writes[w].word, writes[w].done,
                         outcome(writes[w].err), outcome(locked), low_t, high_t,
                         beam_events.size(), epoch, state_name(states[low_t]),
                         pending_text(beam_events, low_t, high_t, t)));
      end
    end

    // pages of the events surely pending in S, which the soft reset clears
    cleared = 0;
    if (!last_epoch) begin
      t = soft_starts[epoch];
      counts_at(beam_reads, low, high, beam_events, t, low_t, high_t);
      for (int k = high_t; k < beam_events.size(); k++)
        if (beam_events[k].clock + PendingFrom <= t) cleared[beam_events[k].page] = 1;
    end
  endtask

  // The test

  task automatic page_lock_random();
    longint pulse;
    longint index;
    longint stop;
    longint next_soft;
    longint latest;
    longint snap;
    logic [31:0] drops;
    bit err;
    int num_aux;
    int word_count;
    string kinds[NumKinds];
    env.max_cycles = 800000;
    start();
    entries = 4 * env.num_elem;
    num_aux = NumAux < entries - 1 ? NumAux : entries - 1;
    last_push = 0;
    for (int b = 0; b < MaxBeam; b++) last_index[b] = -1;

    // Commits stay in the shadow banks, so the beams keep the random weights
    // loaded here and the stream is checked against the model throughout
    for (int b = 0; b < env.num_beam; b++) begin
      env.apb.wr(AddrAdCfg + 18'(BeamStride * b), 32'(num_aux | (CommitPeriod << 8)));
      env.apb.wr(AddrAdGuard + 18'(BeamStride * b), 32'hFFFF_FFFF);
    end
    env.load_random_weights(env.all_beams(), WeightAmplitude);

    // every word of both pages of every beam, with all beams frozen
    for (int k = 0; k < entries; k++) begin
      staging[k] = int'(env.rng.word(StageAmplitude));
      env.apb.wr(WinStagingBase + 18'(4 * k), 32'(staging[k]));
    end
    word_count = 0;
    for (int b = 0; b < env.num_beam; b++)
      for (int p = 0; p < 2; p++)
        for (int w = 0; w < 64; w++) begin
          serial++;
          staging[0] = {16'(serial ^ 16'h5A5A), 16'(serial)};
          env.apb.wr(WinStagingBase, 32'(staging[0]));
          page_cmd(b, p, w, 0, err);
          if (err)
            ndb_log::error($sformatf("PAGE_CMD write of beam %0d page %0d word %0d refused at set-up",
                                     b, p, w));
          else for (int k = 0; k < entries; k++) mirror[b][p][w][k] = staging[k];
          word_count++;
        end
    idle_waits = env.apb.last_waits;
    for (int b = 0; b < env.num_beam; b++) read_status(b);

    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_banks(env.all_beams(), index);
    env.apb.wr(AddrSchedLookahead, Lookahead);

    // snapshots far closer together than the passes of the running beams
    future_slot(200, snap);
    env.apb.wr(AddrSnapInterval, SnapClocks);
    env.apb.wr(AddrSnapNextLo, snap[31:0]);
    env.apb.wr(AddrSnapNextHi, snap[63:32]);
    env.apb.wr(AddrEngCtrl, 32'h1);
    ndb_log::info($sformatf("%0d page words set up, %0d entries, L = %0d, snapshots every %0d clocks",
                            word_count, entries, num_aux, SnapClocks));

    // random events, writes and reads
    stop = ndb_log::cycle + StimulusClocks;
    next_soft = ndb_log::cycle + StimulusClocks / (NumSoftResets + 1);
    while (ndb_log::cycle < stop) begin
      int choice;
      if (ndb_log::cycle >= next_soft && soft_starts.size() < NumSoftResets) begin
        soft_reset_round();
        next_soft += StimulusClocks / (NumSoftResets + 1);
      end
      choice = env.rng.range(0, 99);
      if (choice < 22) random_events();
      else if (choice < 32) edge_write();
      else if (choice < 40) begin : read_only
        int beam;
        int page;
        int word;
        beam = env.rng.range(0, env.num_beam - 1);
        page = env.rng.range(0, 1);
        word = env.rng.range(0, 63);
        check_word(beam, page, word, 0, "PAGE_CMD read");
      end else if (choice < 46) read_status(env.rng.range(0, env.num_beam - 1));
      else page_write(recent_beam(), env.rng.range(0, 1), env.rng.range(0, 63));
      if (env.rng.chance(20)) env.clocks(env.rng.range(1, 40));
    end

    // every event applied, then one write to every page
    latest = 0;
    foreach (events[i]) if (events[i].clock > latest) latest = events[i].clock;
    if (latest > ndb_log::cycle) env.clocks(int'(latest - ndb_log::cycle));
    env.clocks(SettleClocks);
    env.apb.wr(AddrEngCtrl, 32'h0);
    env.clocks(SettleClocks);
    for (int b = 0; b < env.num_beam; b++) begin
      read_status(b);
      for (int p = 0; p < 2; p++) page_write(b, p, env.rng.range(0, 63));
    end

    for (int b = 0; b < env.num_beam; b++) begin
      int cleared;
      cleared = 0;
      for (int epoch = 0; epoch <= soft_starts.size(); epoch++) evaluate(b, epoch, cleared);
    end

    kinds[KindInUse] = "locked by the page in use";
    kinds[KindEvent] = "locked by the one pending event";
    kinds[KindSeveral] = "locked with several events of the beam pending";
    kinds[KindFrozen] = "free, beam frozen and nothing pending";
    kinds[KindOtherPage] = "free, beam running on the other page";
    kinds[KindOtherPending] = "free, only events for the other page pending";
    ndb_log::info($sformatf("%0d events, %0d writes, %0d AD_STATUS reads, %0d read-backs",
                            events.size(), writes.size(), reads.size(), checks));
    for (int k = 0; k < NumKinds; k++) begin
      ndb_log::info($sformatf("%0d writes %s", decided[k], kinds[k]));
      ndb_log::hit($sformatf("page_random_kind_%0d", k), decided[k]);
      if (decided[k] < MinKind)
        ndb_log::error($sformatf("only %0d writes %s, at least %0d needed", decided[k], kinds[k],
                                 MinKind));
    end
    ndb_log::info($sformatf("%0d writes locked only by an event older than the beam's newest",
                            older_only));
    ndb_log::info($sformatf("%0d writes completing in c + 10 and %0d in c + 11 of an event for their page",
                            edge_before, edge_from));
    ndb_log::info($sformatf("%0d writes in clocks the reads leave open, %0d taken and %0d refused",
                            open_taken + open_refused, open_taken, open_refused));
    ndb_log::info($sformatf("%0d soft resets, %0d writes in them to the page of a cleared event, %0d taken as free and %0d refused with the page in use",
                            soft_starts.size(), cleared_free + cleared_in_use, cleared_free,
                            cleared_in_use));
    ndb_log::info($sformatf("%0d writes against the rule", mismatches));
    if (cleared_free < MinCleared)
      ndb_log::error($sformatf("only %0d writes in a soft reset to the free page of a cleared event, at least %0d needed",
                               cleared_free, MinCleared));
    if (older_only < MinOlderOnly)
      ndb_log::error($sformatf("only %0d writes locked by an older event alone, at least %0d needed",
                               older_only, MinOlderOnly));
    if (edge_before < MinEdge || edge_from < MinEdge)
      ndb_log::error($sformatf("%0d writes at c + 10 and %0d at c + 11, at least %0d of each needed",
                               edge_before, edge_from, MinEdge));

    env.apb.rd(AddrSnapDropCnt, drops);
    ndb_log::info($sformatf("SNAP_DROP_CNT %0d", drops));
    if (drops == 0) ndb_log::error("no snapshot dropped, the engine was never kept busy");
    expect_reg(AddrLateCmdCnt, 0, "LATE_CMD_CNT");
    expect_reg(AddrPushRejectCnt, 0, "PUSH_REJECT_CNT");
    expect_reg(AddrEventCnt, 32'(ndb_dpi_count(CntEvent, 0)), "EVENT_CNT");
    finish_stream(20000);
  endtask
endclass
