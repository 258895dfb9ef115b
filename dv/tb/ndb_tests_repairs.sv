// Covariance source switch at a block result, engine events across a dropped snapshot, page locks
// of two pending events

class ndb_tests_cov_switch extends ndb_tests_cal;
  localparam int Interval = 5;
  localparam longint Step = 64'd1 << (Interval + 1);
  localparam int RawCfg = 1;
  localparam int CalCfg = 1 | (SourceCal << CovCfgSourceLsb);
  // Block result pass of the raw source at full size, from the snapshot's ingest clock
  localparam int ResultClocks = 21;
  // A WIN_COV read acts in clock W - 3, so the read that completes in F + 4
  // is the first to return the block
  localparam int ReadLag = 3;
  localparam int Attempts = 4;
  localparam int NumDelays = 10;
  localparam int Delays[NumDelays] = '{1, 2, 3, 4, 5, 6, 7, 8, 12, 16};

  int cfg_waits;
  int read_waits;

  function new(ndb_env env);
    super.new(env);
  endfunction

  // A COV_CFG write that only flips SOURCE to calibrated, completing k clocks
  // after the last raw snapshot of a block is at the ingest output. The raw
  // block must still give its exact result to a read acting in F + 1, whatever
  // the new estimate does afterwards.

  // Raw blocks of one snapshot each, and the wait states of a COV_CFG write
  // and of the holding WIN_COV read
  task automatic start_raw_blocks(input int cycles);
    logic [31:0] value;
    start_stream(cycles);
    env.apb.wr(AddrCovInterval, Interval);
    env.apb.wr(AddrCovCfg, RawCfg);
    cfg_waits = env.apb.last_waits;

    // wait states of the holding WIN_COV read
    clear_irq(IrqCovReady);
    wait_cov_ready(int'(8 * Step));
    env.apb.rd(WinCovBase, value);
    read_waits = env.apb.last_waits;
    release_cov();
  endtask

  task automatic cov_source_switch();
    bit placed;
    start_raw_blocks(60000);

    for (int i = 0; i < NumDelays; i++) begin
      placed = 0;
      for (int attempt = 0; attempt < Attempts && !placed; attempt++)
        switch_case(Delays[i], placed);
      if (!placed)
        ndb_log::error($sformatf(
                       "switch at c + %0d: the COV_CFG write and WIN_COV read could not be placed in %0d attempts",
                       Delays[i], Attempts));
    end
    env.check_no_loss();
  endtask

  task automatic switch_case(input int delay, output bit placed);
    logic [31:0] words[CovWords];
    logic [31:0] status;
    longint now;
    longint snap;
    longint snap_clock;
    longint write_plan;
    longint read_plan;
    longint last;
    string what;
    placed = 0;
    what = $sformatf("SOURCE switch at c + %0d", delay);

    // raw again, the estimate starts over two snapshots ahead of the one used
    env.apb.wr(AddrCovCfg, RawCfg);
    cfg_waits = env.apb.last_waits;
    index_now(now);
    snap = (now / Step + 3) * Step;
    snap_clock = env.sb.clock_of(snap);
    write_plan = snap_clock + delay;
    read_plan = snap_clock + ResultClocks + 1 + ReadLag;
    ndb_log::info($sformatf("%s: raw snapshot %0d at the ingest output in clock %0d", what, snap,
                            snap_clock));

    env.clocks(int'(write_plan - 1 - cfg_waits - ndb_log::cycle));
    env.apb.wr(AddrCovCfg, CalCfg);
    if (env.apb.last_done != write_plan) begin
      ndb_log::info($sformatf("%s: COV_CFG write completed at c + %0d, tried again", what,
                              env.apb.last_done - snap_clock));
      cfg_waits = env.apb.last_waits;
      return;
    end

    env.clocks(int'(read_plan - 1 - read_waits - ndb_log::cycle));
    env.apb.rd(WinCovBase, words[0]);
    if (env.apb.last_done != read_plan) begin
      ndb_log::info($sformatf("%s: first WIN_COV read completed at c + %0d, tried again", what,
                              env.apb.last_done - snap_clock));
      read_waits = env.apb.last_waits;
      release_cov();
      return;
    end
    placed = 1;
    ndb_log::hit($sformatf("cov_source_switch_at_%0d", delay));

    // the held copy, every word against the raw block of that snapshot
    env.apb.rd(AddrCovStatus, status);
    if (status[1:0] != 2'b11)
      ndb_log::error($sformatf("%s: COV_STATUS 0x%08h after the first WIN_COV read, expected HELD and VALID",
                               what, status));
    env.apb.rd64(AddrCovIndexLo, last);
    if (last != snap)
      ndb_log::error($sformatf("%s: COV_INDEX %0d, expected the raw snapshot %0d", what, last, snap));
    for (int w = 1; w < CovWords; w++) env.apb.rd(WinCovBase + 18'(4 * w), words[w]);
    if (ndb_cal_cov_block(SourceRaw, Interval, 0, snap) != 0)
      ndb_log::error($sformatf("%s: the model has no record of the raw snapshot %0d", what, snap));
    else if (compare_cov(words, what) == 0)
      ndb_log::info($sformatf("%s: raw block at %0d exact in all %0d words", what, snap, CovWords));
    release_cov();
  endtask
endclass


typedef class ndb_tests_page_lock;

// Engine-control events for one beam across a dropped snapshot. Beams 0 and
// 1 adapt at L = 56, so one snapshot keeps the engine in page reads for at
// least 2 * 57 clocks. With snapshots 32 clocks apart the first two find a
// free buffer and the third finds both owned and is dropped. An event just
// before the third goes on alone and waits for the engine, and a thaw and a
// second event for beam 0 then follow while it waits, so the former carries
// both with the next accepted snapshot. The block must end as if the three
// events were applied one by one in sample order, which is what the engine
// model does.

class ndb_tests_repairs extends ndb_tests_adapt;
  localparam int BusyInterval = 32;
  localparam longint BusyStep = 2 * BusyInterval;
  localparam int FarInterval = 1024;
  localparam longint FarOffset = 2800;
  localparam int CheckInterval = 256;
  localparam int CheckSnapshots = 4;
  localparam int Lookahead = 32;
  localparam int Settle = 1200;
  localparam int RunKeep = 0;
  localparam int IrqSnapDrop = 15;
  localparam int LockWord = 1;
  localparam int NumFixed = 7;
  localparam int NumRandom = 7;
  // Clocks from the dropped snapshot to the thaw, for the fixed rounds
  localparam int NumFixedDelays = 7;
  localparam int ThawDelays[NumFixedDelays] = '{1, 2, 4, 8, 16, 32, 3};
  // The second event of the pair follows the thaw by this many samples
  localparam int PairGap = 40;

  // Pages relative to the one beam 0 uses when a round starts
  localparam int Same = 0;
  localparam int Other = 1;

  typedef struct {
    int page;
    bit clear;
    int run;
  } event_t;

  longint busy_drops;
  int aux;

  function new(ndb_env env);
    super.new(env);
  endfunction

  static task automatic dispatch(input ndb_env env, input string name, output bit found);
    found = 1;
    case (name)
      "cov_source_switch": begin : cov
        ndb_tests_cov_switch tests;
        tests = new(env);
        tests.cov_source_switch();
      end
      "event_compose_dropped": begin : compose
        ndb_tests_repairs tests;
        tests = new(env);
        tests.event_compose_dropped();
      end
      "page_lock_two_events": begin : page_lock
        ndb_tests_page_lock tests;
        tests = new(env);
        tests.page_lock_two_events();
      end
      default: found = 0;
    endcase
  endtask

  function event_t make_event(int page, bit clear, int run);
    event_t e;
    e.page = page;
    e.clear = clear;
    e.run = run;
    return e;
  endfunction

  function event_t random_event();
    return make_event(env.rng.range(0, 1), env.rng.chance(30), env.rng.range(0, 2));
  endfunction

  function string event_name(event_t e);
    string name;
    case (e.run)
      RunFreeze: name = "freeze";
      RunThaw: name = "thaw";
      default: name = "keep";
    endcase
    name = {name, $sformatf(" page %0d", e.page)};
    if (e.clear) name = {name, " clear"};
    return name;
  endfunction

  // AD_STATUS FROZEN and PAGE after an event, from the state before it
  function int status_after(int status, event_t e);
    int frozen;
    frozen = status & 1;
    if (e.run != RunKeep) frozen = e.run == RunFreeze;
    return (e.page << 1) | frozen;
  endfunction

  task automatic event_compose_dropped();
    engine_setup_t setup;
    event_t lone[$];
    event_t first[$];
    event_t second[$];
    int delays[$];
    longint pulse;
    longint start;
    longint index;
    logic [31:0] status;
    int aux_other;
    env.max_cycles = 250000;
    busy_drops = 0;
    adapt_start();

    // beam 0 on two pages of one L, beam 1 on its own page
    build_page(0, 12.0, 4, 4, 0, 56, aux);
    load_page(0, 0, 0, aux + 1);
    build_page(1, -20.0, 4, 4, 0, 56, aux_other);
    if (aux_other != aux) ndb_log::error($sformatf("pages of %0d and %0d columns", aux, aux_other));
    load_page(0, 1, 1, aux + 1);
    build_page(2, -40.0, 4, 4, 0, 56, aux_other);
    load_page(1, 0, 2, aux + 1);

    // beam 0 commits every third pass and leaves acquisition after four
    // updates, so a lost clear-wa shows in its commits and in AD_STATUS
    setup = default_setup(aux);
    configure(1, setup);
    setup.commit_period = 2;
    setup.acq_len = 4;
    configure(0, setup);
    env.load_random_weights(env.all_beams() & 4'b1100, 12000);
    uc1_scene(29, 10.0);
    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_banks(env.all_beams(), index);
    scene_drive(220000);
    env.apb.wr(AddrSchedLookahead, Lookahead);
    env.apb.wr(AddrIrqStatus, 32'hFFFF_FFFF);

    // both beams adapting, then snapshots off and the engine idle
    future_slot(600, start);
    snap_start(start, CheckInterval);
    thaw_all(4'b0011, 1);
    wait_snapshots(6);
    stop_snapshots();

    // thaw then freeze first, with clear-wa and page changes on each of the
    // three events in turn, then pairs that leave the beam running, then
    // random ones
    lone.push_back(make_event(Same, 0, RunKeep));
    first.push_back(make_event(Other, 0, RunThaw));
    second.push_back(make_event(Other, 0, RunFreeze));
    lone.push_back(make_event(Same, 1, RunKeep));
    first.push_back(make_event(Same, 0, RunThaw));
    second.push_back(make_event(Other, 0, RunFreeze));
    lone.push_back(make_event(Same, 0, RunKeep));
    first.push_back(make_event(Other, 1, RunThaw));
    second.push_back(make_event(Same, 0, RunFreeze));
    lone.push_back(make_event(Same, 0, RunThaw));
    first.push_back(make_event(Other, 0, RunThaw));
    second.push_back(make_event(Other, 1, RunFreeze));
    lone.push_back(make_event(Same, 0, RunKeep));
    first.push_back(make_event(Other, 0, RunThaw));
    second.push_back(make_event(Other, 0, RunKeep));
    lone.push_back(make_event(Same, 0, RunThaw));
    first.push_back(make_event(Same, 0, RunThaw));
    second.push_back(make_event(Same, 0, RunKeep));
    lone.push_back(make_event(Other, 0, RunFreeze));
    first.push_back(make_event(Same, 0, RunFreeze));
    second.push_back(make_event(Same, 0, RunThaw));
    for (int r = 0; r < NumFixedDelays; r++) delays.push_back(ThawDelays[r]);
    for (int r = 0; r < NumRandom; r++) begin
      delays.push_back(env.rng.range(1, 40));
      lone.push_back(random_event());
      first.push_back(make_event(env.rng.range(0, 1), env.rng.chance(30), RunThaw));
      second.push_back(random_event());
    end
    foreach (lone[r]) round(r, lone[r], first[r], second[r], delays[r]);

    env.apb.rd(AddrIrqStatus, status);
    if (!status[IrqSnapDrop]) ndb_log::error("IRQ_STATUS.SNAP_DROP not set after the dropped snapshots");
    freeze_all(4'b0011, 0);
    check_live(4'b0011);
    for (int b = 0; b < 2; b++) check_engine(b, "at the end");
    env.check_active_weights(env.all_beams());
    check_counters("at the end");
    finish_stream(20000);
  endtask

  // SNAP_DROP_CNT holds the model's drops and the busy ones, which the model does not see
  task automatic check_counters(string when);
    expect_reg(AddrSnapDropCnt, 32'(ndb_adapt_snap_drops() + busy_drops),
               $sformatf("SNAP_DROP_CNT %s", when));
    expect_reg(AddrLateCmdCnt, 0, $sformatf("LATE_CMD_CNT %s", when));
    expect_reg(AddrPushRejectCnt, 0, $sformatf("PUSH_REJECT_CNT %s", when));
    expect_reg(AddrEventCnt, 32'(ndb_dpi_count(CntEvent, 0) - longint'(ndb_adapt_auto_swaps())),
               $sformatf("EVENT_CNT %s", when));
  endtask

  // Stops snapshots half-way to the next one and lets the engine finish
  task automatic stop_snapshots();
    longint now;
    longint next;
    longint at;
    index_now(now);
    next = snap_after(now + 1);
    if (next - now < longint'(interval) / 2) next += 2 * longint'(interval);
    wait_index_at(next - longint'(interval));
    snap_stop(at);
    env.clocks(Settle);
  endtask

  task automatic round(int r, event_t lone, event_t first, event_t second, int delay);
    longint now;
    longint snap[4];
    longint far_snap;
    longint lone_at;
    longint first_at;
    longint second_at;
    longint drop_clock;
    longint begun;
    longint landed;
    longint written;
    longint earliest_apply;
    longint index;
    int frozen, page, tripped, acquiring, updates, commits, trips;
    int current;
    int rule_frozen;
    int after_lone;
    int after_first;
    logic [31:0] status;
    bit lock_check;
    bit err;
    string held;
    string what;

    // pages from relative to absolute
    ndb_adapt_status(0, frozen, page, tripped, acquiring, updates, commits, trips);
    current = page;
    if (frozen) ndb_log::error($sformatf("round %0d: beam 0 frozen at the start", r));
    lone.page = lone.page ^ current;
    first.page = first.page ^ current;
    second.page = second.page ^ current;
    what = $sformatf("round %0d (%s alone, then %s %0d clocks after the drop and %s)", r,
                     event_name(lone), event_name(first), delay, event_name(second));

    // only the thaw locks the other page while it waits, so a write to that
    // page must be refused then
    lock_check = first.page != current && lone.page == current;
    if (lock_check) stage_slot_word(first.page, LockWord);

    // the busy grid and the events, all ahead of the first snapshot
    index_now(now);
    snap[0] = ((now + 1200) / 2) * 2;
    for (int i = 1; i < 4; i++) snap[i] = snap[0] + BusyStep * i;
    far_snap = snap[0] + FarOffset;
    lone_at = snap[1] + BusyStep / 2;
    first_at = snap[2] + 2 * delay;
    second_at = first_at + PairGap;
    engine_at(lone_at, 0, lone.page, lone.clear, lone.run);
    engine_at(first_at, 0, first.page, first.clear, first.run);
    engine_at(second_at, 0, second.page, second.clear, second.run);
    snap_start(snap[0], BusyInterval);
    ndb_adapt_snap(snap[1] + 2, 0, -1, 0, 0);

    // after the dropped snapshot, the far one becomes the next
    drop_clock = env.sb.clock_of(snap[2]);
    env.clocks(int'(drop_clock + 4 - ndb_log::cycle));
    env.apb.wr(AddrSnapInterval, FarInterval);
    begun = env.apb.last_done;
    env.apb.wr(AddrSnapNextLo, far_snap[31:0]);
    env.apb.wr(AddrSnapNextHi, far_snap[63:32]);
    landed = env.apb.last_done;
    if (begun <= drop_clock || landed > env.sb.clock_of(snap[3]) - 8)
      ndb_log::error($sformatf("%s: snapshot settings written in clocks %0d to %0d, snapshot %0d at %0d",
                               what, begun, landed, snap[2], drop_clock));
    ndb_adapt_snap(env.sb.index_at(landed), 1, far_snap, FarInterval, 0);
    interval = FarInterval;
    first_snap = far_snap;
    busy_drops++;

    // Interface specification, Pages: pending from c + 8, refused from c + 11.
    // The thaw cannot be applied before the passes of both earlier snapshots
    // have read their pages.
    if (lock_check) begin
      earliest_apply = env.sb.clock_of(snap[0]) + 4 * (aux + 1);
      env.clocks(int'(env.sb.clock_of(first_at) + 12 - ndb_log::cycle));
      page_cmd(0, first.page, LockWord, 0, err);
      written = env.apb.last_done;
      if (written >= earliest_apply)
        ndb_log::error($sformatf("%s: PAGE_CMD completed at %0d, after the thaw could have applied (%0d)",
                                 what, written, earliest_apply));
      else if (!err)
        ndb_log::error($sformatf("%s: PAGE_CMD write to page %0d of beam 0 taken at c + %0d of the pending thaw",
                                 what, first.page, written - env.sb.clock_of(first_at)));
      if (!err && ndb_adapt_model_word(0, first.page, first.page, LockWord) != 0)
        ndb_log::error($sformatf("%s: engine model refused the page write", what));
      ndb_log::hit("page_locked_by_pending_thaw");
    end

    // Where the thaw stands shortly before the far snapshot is not fixed by
    // the specification, since a lone event has no deadline. It only shows
    // whether the block held the pair for that snapshot.
    env.clocks(int'(env.sb.clock_of(far_snap) - 150 - ndb_log::cycle));
    env.apb.rd(AddrAdStatus, status);
    after_lone = status_after(current << 1, lone);
    after_first = status_after(after_lone, first);
    if (after_lone != after_first) begin
      if (int'(status[1:0]) == after_lone) held = "held_for_snapshot";
      else if (int'(status[1:0]) == after_first) held = "applied_alone";
      else held = "state_unexpected";
      ndb_log::hit({"thaw_of_pair_", held});
      ndb_log::info($sformatf("%s: AD_STATUS 0x%0h before the far snapshot, thaw %s", what,
                              status, held));
    end

    wait_model(far_snap + 64);
    stop_snapshots();
    wait_model(far_snap + 2 * Settle);
    ndb_log::hit("event_pair_after_lone_event");

    // the events in sample order, from the rule and from the model
    ndb_adapt_status(0, frozen, page, tripped, acquiring, updates, commits, trips);
    rule_frozen = 0;
    if (lone.run != RunKeep) rule_frozen = lone.run == RunFreeze;
    if (first.run != RunKeep) rule_frozen = first.run == RunFreeze;
    if (second.run != RunKeep) rule_frozen = second.run == RunFreeze;
    if (page != second.page || frozen != rule_frozen)
      ndb_log::error($sformatf("%s: model has beam 0 frozen %0d on page %0d, the rule %0d on %0d",
                               what, frozen, page, rule_frozen, second.page));
    for (int b = 0; b < 2; b++) check_engine(b, what);
    check_counters(what);

    // beam 0 runs on from there, its commits checked beat by beat
    if (frozen) engine_now(0, page, 0, RunThaw, index);
    future_slot(400, index);
    snap_start(index, CheckInterval);
    wait_snapshots(ndb_adapt_snapshots() + CheckSnapshots);
    stop_snapshots();
    wait_model(snap_at(CheckSnapshots) + 2 * Settle);
    for (int b = 0; b < 2; b++) check_engine(b, {what, ", then running"});
    env.check_active_weights(4'b0011);
    ndb_log::info($sformatf("%s: beam 0 on page %0d, %s", what, page,
                            frozen ? "frozen until thawed" : "running"));
  endtask
endclass


// Page locks of two engine-control events of one beam pending at once. Beam
// 0 runs on page 0. An older event freezes it on page 1 and a newer one, 8 to
// 40 clocks later, selects page 0 again, while the engine still works on an
// earlier snapshot. The older event goes on alone when the newer one
// arrives, with the engine on one snapshot or with a second one queued
// behind it, rides with a snapshot the engine has not taken yet, or goes
// alone with snapshots off. PAGE_CMD writes to page 1 follow the older event's
// pending window, each one followed by an AD_STATUS read.

class ndb_tests_page_lock extends ndb_tests_repairs;
  localparam int KindAlone = 0;
  localparam int KindSnapshot = 1;
  localparam int KindOff = 2;
  localparam int KindBehind = 3;
  localparam int NumKinds = 4;
  localparam int MinGap = 8;
  localparam int MaxGap = 40;
  localparam int NumOffsets = 9;
  localparam int MaxProbes = 12;
  localparam int Lead = 200;
  // ENG_CTRL write of the snapshots-off rounds, and the older event, from the
  // ingest clock of the last snapshot. The model wants 48 samples between a
  // snapshot and a change of the snapshot settings.
  localparam int StopAfter = 28;
  localparam int OffDelay = 44;
  // A snapshot 72 clocks before the one the older event rides with, or
  // follows, keeps a one-beam engine busy. SNAP_INTERVAL goes short 100
  // clocks before that snapshot and back 26 clocks after it.
  localparam int ShortInterval = 72;
  localparam int ShortBefore = 100;
  localparam int LongAfter = 26;
  localparam int StatusLimit = 4000;
  localparam int StageAmplitude = 30000;

  // Page 1 words: one for a write before the lock, two for writes that must
  // be taken, and one per probe
  localparam int EarlyWord = 1;
  localparam int FreeWord = 2;
  localparam int BothFreeWord = 3;
  localparam int FirstProbeWord = 4;

  // Interface specification, Pages: pending from c + 8 and checked in W - 3
  localparam int LockFrom = 11;

  // AD_STATUS FROZEN and PAGE of beam 0: running on page 0, frozen on page 1
  // after the older event, frozen on page 0 after both
  localparam logic [1:0] StateBefore = 2'b00;
  localparam logic [1:0] StateOlder = 2'b11;
  localparam logic [1:0] StateBoth = 2'b01;

  int write_waits;
  int refused_older[NumKinds];
  int refused_both[NumKinds];
  int taken_early[NumKinds];
  int taken_open[NumKinds];
  int refused_open[NumKinds];
  int free_taken[NumKinds];

  function new(ndb_env env);
    super.new(env);
  endfunction

  function string kind_name(int kind);
    case (kind)
      KindAlone: return "alone";
      KindSnapshot: return "with a snapshot";
      KindBehind: return "alone behind two snapshots";
      default: return "snapshots off";
    endcase
  endfunction

  // Random staging words, mirrored for the model's page writes
  task automatic stage_random();
    for (int k = 0; k < 4 * env.num_elem; k++) begin
      int unsigned value;
      value = env.rng.word(StageAmplitude);
      env.apb.wr(WinStagingBase + 18'(4 * k), value);
      ndb_adapt_stage(k, int'(value));
    end
  endtask

  task automatic write_taken(int word, string what);
    bit err;
    page_cmd(0, 1, word, 0, err);
    if (err)
      ndb_log::error($sformatf("%s: PAGE_CMD write to page 1 word %0d refused", what, word));
    else if (ndb_adapt_model_staged(0, 1, word) != 0)
      ndb_log::error($sformatf("%s: engine model refused the page write", what));
  endtask

  task automatic read_state(output logic [1:0] state, input string what);
    logic [31:0] status;
    env.apb.rd(AddrAdStatus, status);
    state = status[1:0];
    if (state != StateBefore && state != StateOlder && state != StateBoth)
      ndb_log::error($sformatf("%s: AD_STATUS[0] 0x%08h, neither before, between nor after the events",
                               what, status));
  endtask

  // Polls until FROZEN and PAGE equal wanted, or with leave set until they differ from it
  task automatic wait_state(input logic [1:0] wanted, input bit leave, output logic [1:0] state,
                            input string what);
    longint last;
    wait_state_from(wanted, leave, state, what, last);
  endtask

  // The same, giving the clock of the last read that still showed the old state
  task automatic wait_state_from(input logic [1:0] wanted, input bit leave,
                                 output logic [1:0] state, input string what, inout longint last);
    longint start_cycle;
    start_cycle = env.cycle;
    do begin
      read_state(state, what);
      if ((state == wanted) == leave) last = env.apb.last_done;
    end
    while ((state == wanted) == leave && env.cycle - start_cycle < StatusLimit);
    if ((state == wanted) == leave)
      ndb_log::error($sformatf("%s: AD_STATUS[0] FROZEN and PAGE 0b%02b after %0d clocks, %s 0b%02b",
                               what, state, StatusLimit, leave ? "still" : "expected", wanted));
  endtask

  // SNAP_INTERVAL written about the given clocks from a snapshot's ingest
  // clock. The model reports a write that lands too close to a snapshot.
  task automatic set_interval(longint snap, int from_snap, int clocks);
    env.clocks(int'(env.sb.clock_of(snap) + from_snap - 2 - ndb_log::cycle));
    env.apb.wr(AddrSnapInterval, 32'(clocks));
    ndb_adapt_snap(env.sb.index_at(env.apb.last_done), 1, -1, clocks, 48);
    interval = clocks;
  endtask

  task automatic page_lock_two_events();
    engine_setup_t setup;
    longint pulse;
    longint start;
    longint index;
    int num_look;
    int num_deriv;
    int aux_other;
    int number;
    env.max_cycles = 1000000;
    adapt_start();

    // Every beam adapts on page 0. A small build has one beam, which then
    // keeps the engine busy on its own at the largest L.
    num_look = env.num_elem == 16 ? 4 : 1;
    num_deriv = env.num_elem == 16 ? 4 : 0;
    for (int b = 0; b < env.num_beam; b++) begin
      build_page(b, -40.0 + 26.0 * b, num_look, num_deriv, 0, 56, aux_other);
      if (b == 0) aux = aux_other;
      else if (aux_other != aux) ndb_log::error($sformatf("pages of %0d and %0d columns", aux, aux_other));
      load_page(b, 0, b, aux + 1);
    end
    setup = default_setup(aux);
    for (int b = 0; b < env.num_beam; b++) configure(b, setup);

    // page 1 of beam 0 holds known words, and an idle write gives the wait
    for (int w = 0; w < FirstProbeWord + MaxProbes; w++) begin
      stage_random();
      write_taken(w, "page 1 set up");
    end
    write_waits = env.apb.last_waits;

    uc1_scene(31, 10.0);
    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_banks(env.all_beams(), index);
    scene_drive(960000);
    env.apb.wr(AddrSchedLookahead, 16);

    future_slot(600, start);
    snap_start(start, Interval);
    thaw_all(env.all_beams(), 1);
    wait_snapshots(4);

    // every gap on every kind, the first write moved by one clock per round
    number = 0;
    for (int gap = MinGap; gap <= MaxGap; gap++)
      for (int kind = 0; kind < NumKinds; kind++) begin
        lock_round(number, kind, gap, number % NumOffsets);
        number++;
      end

    for (int kind = 0; kind < NumKinds; kind++) begin
      ndb_log::info($sformatf(
                    "%s: %0d writes refused for the older event alone, %0d with both pending, %0d taken before the lock, %0d taken and %0d refused in the open clocks, %0d taken with page 1 free",
                    kind_name(kind), refused_older[kind], refused_both[kind], taken_early[kind],
                    taken_open[kind], refused_open[kind], free_taken[kind]));
      ndb_log::hit($sformatf("page_lock_both_pending_%0d", kind), refused_both[kind]);
      if (refused_older[kind] + refused_both[kind] == 0)
        ndb_log::error($sformatf("%s: no write completed while the older event was pending",
                                 kind_name(kind)));
    end
    if (refused_both.sum() == 0)
      ndb_log::error("no write completed while both events were pending");

    freeze_all(env.all_beams(), 0);
    check_live(env.all_beams());
    for (int b = 0; b < env.num_beam; b++) check_engine(b, "at the end");
    env.check_active_weights(env.all_beams());
    check_counters("at the end");
    finish_stream(20000);
  endtask

  task automatic lock_round(int number, int kind, int gap, int offset);
    event_t older;
    event_t newer;
    longint now;
    longint snap;
    longint older_at;
    longint newer_at;
    longint older_clock;
    longint newer_clock;
    longint stop_index;
    longint previous;
    longint last_before;
    longint changed;
    longint plan;
    longint written;
    longint index;
    int after;
    int word;
    int checked[$];
    logic [1:0] state;
    bit err;
    string what;

    older = make_event(1, env.rng.chance(30), RunFreeze);
    newer = make_event(0, env.rng.chance(30), env.rng.chance(50) ? RunFreeze : RunKeep);
    what = $sformatf("round %0d (%s, %s then %s %0d clocks later)", number, kind_name(kind),
                     event_name(older), event_name(newer), gap);
    read_state(state, what);
    if (state != StateBefore) ndb_log::error($sformatf("%s: beam 0 not running on page 0", what));
    stage_random();

    // placement from the next snapshot far enough ahead
    index_now(now);
    snap = snap_after(now + 2 * Lead);
    if (kind == KindSnapshot || kind == KindBehind) begin
      previous = snap;
      snap = previous + 2 * ShortInterval;
    end
    after = 1 + number % 4;
    case (kind)
      KindAlone, KindBehind: older_at = snap + 2 * after;
      KindSnapshot: older_at = snap - 2 * (gap - after);
      default: older_at = snap + 2 * OffDelay;
    endcase
    newer_at = older_at + 2 * gap;
    engine_at(older_at, 0, older.page, older.clear, older.run);
    engine_at(newer_at, 0, newer.page, newer.clear, newer.run);
    older_clock = env.sb.clock_of(older_at);
    newer_clock = env.sb.clock_of(newer_at);

    if (kind == KindSnapshot || kind == KindBehind) begin
      set_interval(previous, -ShortBefore, ShortInterval);
      set_interval(previous, LongAfter, Interval);
      first_snap = snap;
    end
    if (kind == KindOff) begin
      env.clocks(int'(env.sb.clock_of(snap) + StopAfter - ndb_log::cycle));
      snap_stop(stop_index);
      if (env.apb.last_done >= older_clock - 4)
        ndb_log::error($sformatf("%s: snapshots stopped in clock %0d, the older event at %0d",
                                 what, env.apb.last_done, older_clock));
    end

    // Writes from c + 9 on. AD_STATUS read in clock R shows the older event
    // not yet applied, so it was pending through R - 1 and every write before
    // that read that checked its lock from c + 8 on must be refused. The
    // write just before the read that shows it applied may come after the
    // apply clock, which the specification leaves open, so it is only counted.
    plan = older_clock + LockFrom - 2 + offset;
    if (plan - 1 - write_waits < ndb_log::cycle)
      ndb_log::info($sformatf("%s: first write planned at c + %0d starts late", what,
                              plan - older_clock));
    env.clocks(int'(plan - 1 - write_waits - ndb_log::cycle));
    state = StateBefore;
    last_before = -1;
    for (int probe = 0; probe < MaxProbes && state == StateBefore; probe++) begin
      word = ndb_log::cycle + 1 + write_waits < older_clock + LockFrom ? EarlyWord :
          FirstProbeWord + probe;
      page_cmd(0, 1, word, 0, err);
      written = env.apb.last_done;
      read_state(state, what);
      if (state == StateBefore) last_before = env.apb.last_done;
      checked.push_back(word);

      if (written < older_clock + LockFrom) begin
        if (err)
          ndb_log::error($sformatf("%s: PAGE_CMD write to page 1 refused at c + %0d, before the lock",
                                   what, written - older_clock));
        else begin
          void'(ndb_adapt_model_staged(0, 1, word));
          taken_early[kind]++;
        end
      end else if (state == StateBefore) begin
        if (!err)
          ndb_log::error($sformatf(
                         "%s: PAGE_CMD write to page 1 taken at c + %0d of the older event and c + %0d of the newer, the older one still pending",
                         what, written - older_clock, written - newer_clock));
        else if (written >= newer_clock + LockFrom) refused_both[kind]++;
        else refused_older[kind]++;
      end else begin
        if (err) refused_open[kind]++;
        else begin
          void'(ndb_adapt_model_staged(0, 1, word));
          taken_open[kind]++;
        end
      end
      ndb_log::info($sformatf("%s: write to word %0d at c + %0d, %s, AD_STATUS 0b%02b", what, word,
                              written - older_clock, err ? "refused" : "taken", state));
    end

    // page 1 is free once the older event is applied, and so after both
    if (state == StateBefore) wait_state_from(StateBefore, 1, state, what, last_before);
    changed = env.apb.last_done;
    if (last_before >= 0)
      ndb_log::info($sformatf("%s: older event applied in c + %0d to c + %0d, newer event at c + %0d",
                              what, last_before - 1 - older_clock, changed - 2 - older_clock,
                              newer_clock - older_clock));
    write_taken(FreeWord, {what, ", older event applied"});
    if (state == StateOlder) free_taken[kind]++;
    wait_state(StateBoth, 0, state, what);
    write_taken(BothFreeWord, {what, ", both applied"});
    free_taken[kind]++;
    checked.push_back(FreeWord);
    checked.push_back(BothFreeWord);

    // refused words unchanged and taken ones written, against the model
    foreach (checked[i]) check_page_word(0, 1, checked[i], what);
    index_now(now);
    wait_model(now);
    check_engine(0, what);

    // beam 0 back to running on page 0
    engine_now(0, 0, 0, RunThaw, index);
    if (kind == KindOff) begin
      future_slot(300, index);
      snap_start(index, Interval);
    end
    wait_state(StateBefore, 0, state, {what, ", thawed"});
  endtask
endclass
