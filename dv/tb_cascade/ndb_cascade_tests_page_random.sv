// Multi-chip test of page locks under random engine-control events that queue behind held passes
class ndb_cas_page_random_tests extends ndb_cas_reset_pair_tests;
  localparam int OpsSmall = 420;
  localparam int OpsFull = 300;
  localparam int EventPercent = 35;
  localparam int ReadPercent = 8;
  localparam int MarkedPercent = 70;
  localparam int EdgePercent = 50;
  localparam int SettleOps = 60;

  // Least counts that make a run worth its name
  localparam int MinInUse = 10;
  localparam int MinPending = 10;
  localparam int MinBehind = 4;
  localparam int MinFree = 20;
  localparam int MinDroppedEvents = 8;
  localparam int MinTakenEvents = 3;
  localparam int MinQueued = 2;
  localparam int MinNear = 3;

  // AD_STATUS of one beam as page * 2 + frozen
  localparam int StateRunningPage0 = 0;

  typedef int list_t[$];

  typedef struct {
    int beam;
    int page;
    int run;
    bit clear;
    bit scheduled;
    longint index;
    longint sample_clock;
    longint low;
    longint high;
    int state;
  } lock_event_t;

  typedef struct {
    int beam;
    int page;
    int word;
    bit marked;
    bit near_event;
    int event_number;
    longint done;
    bit err;
    int seen;
  } lock_write_t;

  typedef enum int {
    RuleFree,
    RuleLocked,
    RuleOpen
  } rule_t;

  typedef enum int {
    ReasonInUse,
    ReasonPending,
    ReasonBehind,
    ReasonSeveral,
    ReasonNone
  } reason_t;

  lock_event_t events[$];
  lock_write_t writes[$];
  int confirmed[MaxBeam];
  int max_queued;
  int reads;
  longint last_scheduled;
  longint first_snapshot;

  function new(ndb_cas_env env);
    super.new(env);
  endfunction

  task automatic run(string name);
    case (name)
      "cas_page_lock_random": page_lock_random();
      default: super.run(name);
    endcase
  endtask

  task automatic lock_stop(string phase);
    longint stop;
    collecting = 0;
    env.clocks(2);
    env.chips[0].apb.wr(AddrEngCtrl, 0);
    stop = env.cycle + 1500;
    drop_run_until(stop, phase, 1);
    env.check(env.links[1].rec_seen.size() == drop_read, $sformatf("%s: %0d words of a record left over", phase,
                                                                    env.links[1].rec_seen.size() - drop_read));
  endtask

  // Scoreboard of the events

  function list_t beam_events(int b);
    list_t list;
    foreach (events[k]) if (events[k].beam == b) list.push_back(k);
    return list;
  endfunction

  // State of a beam once the first j of its events are applied
  function int state_at(list_t list, int j);
    return j == 0 ? StateRunningPage0 : events[list[j-1]].state;
  endfunction

  function string state_text(int state);
    return $sformatf("page %0d %s", state / 2, state % 2 ? "frozen" : "running");
  endfunction

  // AD_STATUS of beam b, read in clock R, shows the state of clock R - 1,
  // and an event applied in clock a shows from a + 1. So every event that
  // the state shows applied has a <= R - 2, and every later one a >= R - 1.
  task automatic poll(int b);
    logic [31:0] data;
    list_t list;
    longint at;
    int seen;
    int found;
    int queued;
    env.chips[0].apb.rd(AddrAdStatus + 18'(BeamStride * b), data);
    at = env.chips[0].apb.last_done;
    seen = int'(data[AdStatusPageLsb]) * 2 + int'(data[AdStatusFrozenLsb]);
    if (data[2]) ndb_log::error($sformatf("beam %0d tripped (AD_STATUS 0x%0h in clock %0d)", b, data, at));
    list = beam_events(b);
    found = -1;
    for (int j = confirmed[b]; j <= list.size(); j++)
      if (state_at(list, j) == seen) begin
        found = j;
        break;
      end
    if (found < 0) begin
      ndb_log::error($sformatf(
                     "beam %0d: AD_STATUS 0x%0h in clock %0d (%s) follows from none of the events since %s", b, data,
                     at, state_text(seen), state_text(state_at(list, confirmed[b]))));
      return;
    end
    queued = 0;
    foreach (list[j]) begin
      if (j < found) begin
        if (events[list[j]].high < 0 || events[list[j]].high > at - 2) events[list[j]].high = at - 2;
      end else begin
        if (events[list[j]].low < at - 1) events[list[j]].low = at - 1;
        if (events[list[j]].sample_clock + 8 <= at - 1) queued++;
      end
    end
    confirmed[b] = found;
    if (queued > max_queued) max_queued = queued;
  endtask

  task automatic poll_all();
    for (int b = 0; b < env.num_beam; b++) poll(b);
  endtask

  function bit all_applied();
    for (int b = 0; b < env.num_beam; b++) if (confirmed[b] != beam_events(b).size()) return 0;
    return 1;
  endfunction

  // Every event has left its slot and its lock has begun, so that no lock
  // can begin between a marked write and the write that undoes it
  function bit events_started();
    foreach (events[k]) if (events[k].sample_clock + 10 > env.cycle) return 0;
    return 1;
  endfunction

  // Page accesses

  function logic [31:0] page_entry(int word, int k);
    return 32'(ndb_casad_page_word(0, word, k));
  endfunction

  task automatic page_cmd(int b, int page, int word, bit read, output bit err, output longint done);
    logic [31:0] command;
    command = 32'(word | (page << PageCmdPageLsb) | (b << 12)) | (32'(read) << PageCmdReadLsb);
    env.chips[0].apb.write(AddrPageCmd, command, err, 4'hF, PageCmdWaitLimit);
    done = env.chips[0].apb.last_done;
  endtask

  // Staging window loaded from a page word
  task automatic load(int b, int page, int word);
    bit err;
    longint done;
    page_cmd(b, page, word, 1, err, done);
    if (err)
      ndb_log::error($sformatf("PAGE_CMD read of beam %0d page %0d word %0d got PSLVERR in clock %0d", b, page,
                               word, done));
  endtask

  // A page word read back: 0 as written at set-up, 1 with entry 0
  // complemented, 2 neither. The full build reads every entry of one read
  // back in four, and entry 0 with three others for the rest.
  task automatic read_word(int b, int page, int word, bit whole, output int seen);
    bit plain;
    bit marked;
    int picks[$];
    load(b, page, word);
    if (whole || env.num_elem <= 4) begin
      for (int k = 0; k < 4 * env.num_elem; k++) picks.push_back(k);
    end else begin
      picks.push_back(0);
      for (int i = 0; i < 3; i++) picks.push_back(env.rng.range(1, 4 * env.num_elem - 1));
    end
    plain = 1;
    marked = 1;
    foreach (picks[i]) begin
      logic [31:0] data;
      int k;
      k = picks[i];
      env.chips[0].apb.rd(WinStagingBase + 18'(4 * k), data);
      if (data != page_entry(word, k)) plain = 0;
      if (data != (k == 0 ? ~page_entry(word, k) : page_entry(word, k))) marked = 0;
    end
    seen = plain ? 0 : marked ? 1 : 2;
  endtask

  task automatic restore(int b, int page, int word, int seen);
    for (int attempt = 0; attempt < 4; attempt++) begin
      bit err;
      longint done;
      int now_seen;
      if (seen == 2)
        for (int k = 0; k < 4 * env.num_elem; k++) env.chips[0].apb.wr(WinStagingBase + 18'(4 * k), page_entry(word, k));
      else env.chips[0].apb.wr(WinStagingBase, page_entry(word, 0));
      page_cmd(b, page, word, 0, err, done);
      read_word(b, page, word, 1, now_seen);
      if (!err && now_seen == 0) return;
      ndb_log::error($sformatf(
                     "beam %0d page %0d word %0d not restored in clock %0d (PSLVERR %0b, read back %s), no event was placed since the marked write",
                     b, page, word, done, err, seen_text(now_seen)));
      seen = now_seen;
      env.clocks(200);
    end
  endtask

  // Targets lean towards the pages of events in flight and the page in use
  task automatic pick_target(output int b, output int page, output int word);
    list_t list;
    list_t busy;
    int choice;
    b = env.rng.range(0, env.num_beam - 1);
    for (int beam = 0; beam < env.num_beam; beam++)
      if (confirmed[beam] < beam_events(beam).size()) busy.push_back(beam);
    if (busy.size() > 0 && env.rng.chance(60)) b = busy[env.rng.range(0, busy.size() - 1)];
    list = beam_events(b);
    choice = env.rng.range(0, 99);
    if (choice < 50 && list.size() > confirmed[b]) page = events[list[env.rng.range(confirmed[b], list.size() - 1)]].page;
    else if (choice < 70) page = state_at(list, confirmed[b]) / 2;
    else page = env.rng.range(0, 1);
    word = env.rng.range(0, num_aux);
  endtask

  // One PAGE_CMD write with AD_STATUS of its beam read just before and
  // after. A marked write is read back and undone. A plain write carries
  // the word as it is, so only PSLVERR tells its outcome.
  task automatic write_attempt(int b, int page, int word, bit marked, bit near_event, longint at = -1);
    lock_write_t item;
    item.beam = b;
    item.page = page;
    item.word = word;
    item.marked = marked;
    item.near_event = near_event;
    item.event_number = near_event ? events.size() : -1;
    item.seen = -1;
    if (at < 0) load(b, page, word);
    if (marked) env.chips[0].apb.wr(WinStagingBase, ~page_entry(word, 0));
    if (at >= 0) wait_clock(at);
    poll(b);
    page_cmd(b, page, word, 0, item.err, item.done);
    poll(b);
    if (marked) begin
      read_word(b, page, word, env.rng.chance(25), item.seen);
      if (item.seen != 0) restore(b, page, word, item.seen);
    end
    writes.push_back(item);
  endtask

  task automatic write_op();
    int b;
    int page;
    int word;
    pick_target(b, page, word);
    write_attempt(b, page, word, events_started() && env.rng.chance(MarkedPercent), 0);
  endtask

  task automatic read_op();
    int b;
    int page;
    int word;
    int seen;
    pick_target(b, page, word);
    read_word(b, page, word, 1, seen);
    reads++;
    env.check(seen == 0, $sformatf("PAGE_CMD read of beam %0d page %0d word %0d read back %s", b, page, word,
                                   seen_text(seen)));
  endtask

  // Random PAGE, RUN and CLEAR_WA, drawn again until the state that the
  // event leaves differs from the state of every event of the beam not yet
  // seen applied. AD_STATUS then tells which events are applied, also when
  // several apply between two reads. An event that would change nothing
  // visible (RUN 0 on the page in use) is never placed for that reason.
  function bit draw_event(int b, output int page, output int run, output bit clear, output int state);
    list_t list;
    list = beam_events(b);
    for (int attempt = 0; attempt < 24; attempt++) begin
      bit used;
      page = env.rng.range(0, 1);
      run = env.rng.range(0, 2);
      clear = env.rng.chance(30);
      state = page * 2 + (run == 1 ? 1 : run == 2 ? 0 : state_at(list, list.size()) % 2);
      used = 0;
      for (int j = confirmed[b]; j <= list.size(); j++) if (state_at(list, j) == state) used = 1;
      if (!used) return 1;
    end
    return 0;
  endfunction

  // One event through IMM_EVENT or the schedule. Half of them get a plain
  // write to the event's page that completes near c + 8 to c + 14.
  task automatic event_op();
    lock_event_t item;
    int b;
    int op;
    int word;
    bit err;
    bit near_event;
    longint at;
    foreach (events[k])
      if (events[k].sample_clock + 2 >= env.cycle) begin
        write_op();
        return;
      end
    b = env.rng.range(0, env.num_beam - 1);
    if (!draw_event(b, item.page, item.run, item.clear, item.state)) begin
      write_op();
      return;
    end
    item.beam = b;
    item.high = -1;
    item.scheduled = env.rng.chance(50);
    op = int'(OpEngineCtl) | (b << CmdOpBeamLsb) | (item.page << CmdOpPageLsb) | (int'(item.clear) << 7) |
        (item.run << CmdOpRunLsb);
    near_event = env.rng.chance(EdgePercent);
    word = env.rng.range(0, num_aux);
    if (near_event) load(b, item.page, word);
    if (item.scheduled) begin
      item.index = env.chips[0].index_of(env.cycle) + 2 * longint'(env.rng.range(30, 150)) +
          longint'(env.rng.range(0, 1));
      if (item.index <= last_scheduled) item.index = last_scheduled + 1;
      env.chips[0].apb.wr(AddrCmdIndexLo, item.index[31:0]);
      env.chips[0].apb.wr(AddrCmdIndexHi, item.index[63:32]);
      env.chips[0].apb.write(AddrCmdOp, 32'(op), err);
      last_scheduled = item.index;
      at = ingest_clock(item.index) + env.rng.range(8, 14) - 9;
    end else begin
      // The sample lies about 8 clocks after the write completes, so the
      // plain write goes out before IMM_INDEX is read
      env.chips[0].apb.write(AddrImmEvent, 32'(op), err);
      if (near_event && !err) write_attempt(b, item.page, word, 0, 1, env.cycle + env.rng.range(3, 10));
      env.chips[0].apb.rd64(AddrImmIndexLo, item.index);
    end
    if (err) begin
      ndb_log::error($sformatf("engine-control event 0x%08h of beam %0d got PSLVERR", op, b));
      return;
    end
    item.sample_clock = ingest_clock(item.index);
    item.low = item.sample_clock + 8;
    events.push_back(item);
    if (ndb_cas_event(0, item.index, op) != 0) ndb_log::error("chip model refused the event");
    ndb_casad_event(item.index - env.chips[0].index_offset, 3, b, item.run, int'(item.clear), item.page);
    if (near_event && item.scheduled) begin
      write_attempt(b, item.page, word, 0, 1, at);
      writes[$].event_number = events.size() - 1;
    end
  endtask

  // Prediction

  // Applied by the end of clock t: 1 yes, 0 no, -1 not known
  function int applied_by(int k, longint t);
    if (events[k].high >= 0 && events[k].high <= t) return 1;
    if (events[k].low > t) return 0;
    return -1;
  endfunction

  // Pending in clock t: 1 yes, 0 no, -1 not known
  function int pending_in(int k, longint t);
    if (t < events[k].sample_clock + 8) return 0;
    if (events[k].high >= 0 && t > events[k].high) return 0;
    if (t <= events[k].low) return 1;
    return -1;
  endfunction

  // The write is judged by its page's lock in clock W - 3
  function void predict(lock_write_t item, output rule_t rule, output reason_t reason, output string why);
    list_t list;
    longint t;
    int first;
    int last;
    int in_use;
    bit pending_yes;
    bit pending_open;
    bit behind;
    t = item.done - 3;
    list = beam_events(item.beam);
    first = 0;
    last = 0;
    foreach (list[j]) begin
      int known;
      known = applied_by(list[j], t - 1);
      if (known == 1) first = j + 1;
      if (known != 0) last = j + 1;
    end
    in_use = -2;
    for (int j = first; j <= last; j++) begin
      int state;
      int uses;
      state = state_at(list, j);
      uses = state % 2 == 0 && state / 2 == item.page;
      if (in_use == -2) in_use = uses;
      else if (in_use != uses) in_use = -1;
    end
    pending_yes = 0;
    pending_open = 0;
    behind = 0;
    why = "";
    foreach (list[j]) begin
      int k;
      int known;
      k = list[j];
      if (events[k].page != item.page) continue;
      known = pending_in(k, t);
      if (known == 1) begin
        pending_yes = 1;
        why = {why, $sformatf(" event %0d pending (c %0d)", k, events[k].sample_clock)};
        for (int later = j + 1; later < list.size(); later++)
          if (events[list[later]].sample_clock + 8 <= t) begin
            behind = 1;
            why = {why, $sformatf(" behind event %0d", list[later])};
            break;
          end
      end else if (known == -1) begin
        pending_open = 1;
        why = {why, $sformatf(" event %0d maybe pending (c %0d, applied in %0d to %0d)", k, events[k].sample_clock,
                              events[k].low, events[k].high)};
      end
    end
    if (in_use == 1) why = {" in use", why};
    else if (in_use == -1) why = {" maybe in use", why};
    if (in_use == 1 || pending_yes) rule = RuleLocked;
    else if (in_use == -1 || pending_open) rule = RuleOpen;
    else rule = RuleFree;
    reason = ReasonNone;
    if (rule == RuleLocked) begin
      if (in_use == 0 && behind) reason = ReasonBehind;
      else if (in_use == 0) reason = ReasonPending;
      else if (in_use == 1 && !pending_yes && !pending_open) reason = ReasonInUse;
      else reason = ReasonSeveral;
    end
  endfunction

  function string write_text(int i);
    lock_write_t item;
    string kind;
    item = writes[i];
    kind = item.marked ? "marked" : "plain";
    if (item.event_number >= 0)
      kind = {kind, $sformatf(", c + %0d of event %0d", item.done - events[item.event_number].sample_clock,
                              item.event_number)};
    return $sformatf("write %0d (%s) to beam %0d page %0d word %0d completed in clock %0d", i, kind, item.beam,
                     item.page, item.word, item.done);
  endfunction

  function string rule_text(rule_t rule);
    if (rule == RuleLocked) return "locked";
    if (rule == RuleFree) return "free";
    return "open";
  endfunction

  function string snapshot_text(bit lone, longint snap);
    if (lone) return "(sent alone)";
    if (!drop_kind.exists(snap)) return "(no record)";
    if (drop_kind[snap]) return "dropped";
    return "taken";
  endfunction

  task automatic judge();
    int counts[5];
    int free;
    int open;
    int plain_open;
    int dropped_events;
    int taken_events;
    int lone_events;
    int near_free;
    int near_locked;
    foreach (counts[r]) counts[r] = 0;
    near_free = 0;
    near_locked = 0;
    free = 0;
    open = 0;
    plain_open = 0;
    dropped_events = 0;
    taken_events = 0;
    lone_events = 0;

    foreach (events[k]) begin
      longint snap;
      bit lone;
      env.check(events[k].high >= 0 && events[k].high >= events[k].low, $sformatf(
                "event %0d of beam %0d: AD_STATUS shows it applied in clock %0d at the latest, but it was pending from %0d and seen unapplied up to %0d",
                k, events[k].beam, events[k].high, events[k].sample_clock + 8, events[k].low));
      snap = snapshot_of(first_snapshot, events[k].index);
      lone = 0;
      for (int later = k + 1; later < events.size(); later++)
        if (events[later].beam == events[k].beam && events[later].index <= snap) lone = 1;
      if (lone) lone_events++;
      else if (drop_kind.exists(snap) && drop_kind[snap]) dropped_events++;
      else if (drop_kind.exists(snap)) taken_events++;
      ndb_log::info($sformatf(
                    "event %0d: beam %0d PAGE %0d RUN %0d CLEAR_WA %0b %s at index %0d, c %0d, snapshot %0d %s, applied in clock %0d to %0d",
                    k, events[k].beam, events[k].page, events[k].run, events[k].clear,
                    events[k].scheduled ? "scheduled" : "immediate", events[k].index, events[k].sample_clock, snap,
                    snapshot_text(lone, snap), events[k].low, events[k].high));
    end

    foreach (writes[i]) begin
      rule_t rule;
      reason_t reason;
      string why;
      lock_write_t item;
      item = writes[i];
      predict(item, rule, reason, why);
      ndb_log::info($sformatf("%s, PSLVERR %0b, read back %s, %s:%s", write_text(i), item.err,
                              item.seen < 0 ? "not" : seen_text(item.seen), rule_text(rule), why));
      if (item.event_number >= 0 && events[item.event_number].page == item.page) begin
        longint after;
        after = item.done - events[item.event_number].sample_clock;
        if (after <= 10 && rule == RuleFree) near_free++;
        if (after >= 11 && after <= 14 && rule == RuleLocked) near_locked++;
      end
      if (item.seen == 2) ndb_log::error($sformatf("%s: the word read back is neither as written nor marked", write_text(i)));
      case (rule)
        RuleLocked: begin
          counts[reason]++;
          env.check(item.err, $sformatf("%s without PSLVERR, page locked in clock %0d:%s", write_text(i),
                                        item.done - 3, why));
          if (item.seen >= 0)
            env.check(item.seen == 0, $sformatf("%s, page locked, read back %s", write_text(i), seen_text(item.seen)));
        end
        RuleFree: begin
          free++;
          env.check(!item.err, $sformatf("%s with PSLVERR, page free in clock %0d", write_text(i), item.done - 3));
          if (item.seen >= 0 && !item.err)
            env.check(item.seen == 1, $sformatf("%s, page free, read back %s", write_text(i), seen_text(item.seen)));
        end
        default: begin
          open++;
          if (item.seen < 0) plain_open++;
          else if (item.err != (item.seen == 0))
            ndb_log::error($sformatf("%s with PSLVERR %0b, read back %s", write_text(i), item.err,
                                     seen_text(item.seen)));
        end
      endcase
    end

    ndb_log::info($sformatf(
                  "%0d writes: %0d locked (%0d in use, %0d by one pending event, %0d by an event behind a newer one, %0d for several reasons), %0d free, %0d open (%0d of them plain)",
                  writes.size(), counts[ReasonInUse] + counts[ReasonPending] + counts[ReasonBehind] +
                  counts[ReasonSeveral], counts[ReasonInUse], counts[ReasonPending], counts[ReasonBehind],
                  counts[ReasonSeveral], free, open, plain_open));
    ndb_log::info($sformatf(
                  "%0d events: %0d with a dropped snapshot, %0d with a taken one, %0d sent alone, at most %0d pending at once on one beam, %0d page reads",
                  events.size(), dropped_events, taken_events, lone_events, max_queued, reads));
    env.check(counts[ReasonInUse] >= MinInUse, $sformatf("only %0d writes locked by the page in use alone, %0d needed",
                                                         counts[ReasonInUse], MinInUse));
    env.check(counts[ReasonPending] >= MinPending, $sformatf(
              "only %0d writes locked by one pending event alone, %0d needed", counts[ReasonPending], MinPending));
    env.check(counts[ReasonBehind] >= MinBehind, $sformatf(
              "only %0d writes locked by an event behind a newer pending one, %0d needed", counts[ReasonBehind],
              MinBehind));
    env.check(free >= MinFree, $sformatf("only %0d writes to a free page, %0d needed", free, MinFree));
    ndb_log::info($sformatf("writes near an event: %0d free up to c + 10, %0d locked from c + 11 to c + 14",
                            near_free, near_locked));
    env.check(near_free >= MinNear && near_locked >= MinNear, $sformatf(
              "writes near an event: %0d free and %0d locked, %0d of each needed", near_free, near_locked, MinNear));
    env.check(dropped_events >= MinDroppedEvents, $sformatf("only %0d events with a dropped snapshot, %0d needed",
                                                            dropped_events, MinDroppedEvents));
    env.check(taken_events >= MinTakenEvents, $sformatf("only %0d events with a taken snapshot, %0d needed",
                                                        taken_events, MinTakenEvents));
    env.check(max_queued >= MinQueued, $sformatf("at most %0d events pending at once on one beam, %0d needed",
                                                 max_queued, MinQueued));
  endtask

  // First chip with the chain played as in cas_page_lock_queued, then a
  // random stream of events and page accesses
  task automatic page_lock_random();
    int ops;
    int settle;
    longint thaw_u;
    bit thawed;
    env.max_cycles = env.num_beam == 1 ? 400000 : 600000;
    ops = env.num_beam == 1 ? OpsSmall : OpsFull;
    if ($value$plusargs("LOCK_OPS=%d", ops)) ndb_log::info($sformatf("%0d operations", ops));
    drop_lead = LockLead;
    drop_start(LockHold, 2, thaw_u);

    // every beam running on page 0 after the thaw
    wait_clock(thaw_u + 20);
    do begin
      thawed = 1;
      for (int b = 0; b < env.num_beam; b++) begin
        logic [31:0] status;
        env.chips[0].apb.rd(AddrAdStatus + 18'(BeamStride * b), status);
        if (status[AdStatusFrozenLsb] || status[AdStatusPageLsb]) thawed = 0;
      end
      if (!thawed) env.clocks(20);
    end while (!thawed && env.cycle < thaw_u + 2000);
    env.check(thawed, "the beams were not thawed on page 0");
    foreach (confirmed[b]) confirmed[b] = 0;
    max_queued = 0;
    reads = 0;
    last_scheduled = -1;

    drop_snapshots(env.cycle + 100, LockInterval);
    first_snapshot = drop_snap_index;
    collect_start("random", 1);
    wait_clock(ingest_clock(first_snapshot) + 200);

    for (int op = 0; op < ops; op++) begin
      int choice;
      poll_all();
      choice = env.rng.range(0, 99);
      if (choice < EventPercent) event_op();
      else if (choice < EventPercent + ReadPercent) read_op();
      else write_op();
      if (env.rng.chance(30)) env.clocks(env.rng.range(1, 80));
    end

    // writes go on until AD_STATUS shows every event applied
    settle = 0;
    poll_all();
    while (!all_applied() && settle < SettleOps) begin
      write_op();
      poll_all();
      settle++;
    end
    env.check(all_applied(), "AD_STATUS does not show every event applied");
    lock_stop("random");

    judge();
    env.clocks(2 * LockLead + 400);
    env.expect_counter(0, AddrSnapDropCnt, drop_dropped + drop_missing, "SNAP_DROP_CNT");
    expect_counts(0, no_counts(), "of the first chip");
    env.expect_counter(0, AddrCasRetSeqErrCnt, 0, "CAS_RET_SEQ_ERR_CNT");
    check_chip_engine(0, "after the run", 1);
    ndb_log::info($sformatf("%0d records, %0d snapshots taken, %0d dropped, %0d without a record", drop_records,
                            drop_taken, drop_dropped, drop_missing));
  endtask
endclass
