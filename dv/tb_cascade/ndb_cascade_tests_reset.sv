// Multi-chip tests of rst_n of one chip against the frame phase and the record traffic
class ndb_cas_reset_tests extends ndb_cas_hop_tests;
  // Snapshots at this phase of each frame leave every update applied before
  // the next frame start, so the clocks after a marked beat carry no record
  localparam int QuietPhase = 64;
  localparam int QuietAfter = 440;
  localparam int PhaseClocks = 16;
  localparam int PathClocks = 32;
  localparam int ThawSnapshots = 1;
  localparam int TriggerLimit = 2 * FramePeriod;

  // record ports of a chip, as wait_word takes them
  localparam int PortCasIn = 0;
  localparam int PortCasOut = 1;
  localparam int PortRetIn = 2;
  localparam int PortRetOut = 3;

  typedef enum int {
    AtMarker,
    AtLinkMarker,
    ContributionInFlight,
    UpdateInFlight,
    MergeInFlight
  } reset_kind_t;

  typedef struct {
    int chip;
    reset_kind_t kind;
    int clocks;
    int delay;
  } reset_case_t;

  int period;
  reset_case_t cases[$];

  // word 0 of the record that the last trigger waited on
  logic [31:0] head;

  function new(ndb_cas_env env);
    super.new(env);
  endfunction

  task automatic run(string name);
    case (name)
      "cas_rst_phase": rst_phase();
      default: super.run(name);
    endcase
  endtask

  // Snapshot instants

  function longint quiet_snap_after(longint u);
    return snap_after(u, QuietPhase);
  endfunction

  function longint quiet_snap_before(longint u);
    longint frame;
    frame = u / FramePeriod * FramePeriod;
    return frame + QuietPhase <= u ? frame + QuietPhase : frame - FramePeriod + QuietPhase;
  endfunction

  // A clock after every update of the last snapshot has been applied
  task automatic quiet();
    while (env.cycle % FramePeriod != (QuietPhase + QuietAfter) % FramePeriod) env.clocks(1);
  endtask

  task automatic quiet_settle();
    quiet();
    ndb_casad_run(2 * (env.cycle - 300));
  endtask

  // Case list

  function string kind_name(reset_kind_t kind);
    case (kind)
      AtMarker: return "after the marked beat";
      AtLinkMarker: return "after the marked beat on cas_in";
      ContributionInFlight: return "with a contribution record in flight";
      UpdateInFlight: return "with an update record in flight";
      default: return "with a merge in flight";
    endcase
  endfunction

  function string case_name(int number);
    reset_case_t item;
    item = cases[number];
    return $sformatf("case %0d: chip %0d, clock %0d %s, %0d ps after the edge", number, item.chip, item.clocks,
                     kind_name(item.kind), item.delay);
  endfunction

  function void add_case(int chip, reset_kind_t kind, int clocks, int delay);
    reset_case_t item;
    item.chip = chip;
    item.kind = kind;
    item.clocks = clocks;
    item.delay = delay;
    cases.push_back(item);
  endfunction

  // The first, a middle and the last chip. Each clock after the marked beat
  // gets the assertion 1 ps before the next rising edge, and the first 16
  // also one of three points within the period. The sweep runs on past 16
  // clocks, beyond the 20 clocks from lane word to beam output of a first
  // chip, and a middle or last chip is swept again from the marked beat of
  // its partial-sum link.
  function void build_cases();
    int chips[$];
    int points[3];
    points = '{period / 4, period / 2 - 4, 3 * period / 4};
    chips = '{0, 1, env.num_chips - 1};
    foreach (chips[i]) begin
      int r;
      r = chips[i];
      for (int k = 0; k < PathClocks; k++) begin
        add_case(r, AtMarker, k, period - 1);
        if (k < PhaseClocks) add_case(r, AtMarker, k, points[k%3]);
      end
      if (r > 0)
        for (int k = 0; k < PhaseClocks; k++) add_case(r, AtLinkMarker, k, period - 1);
      add_case(r, ContributionInFlight, 0, period / 4);
      add_case(r, ContributionInFlight, 0, period - 1);
      add_case(r, UpdateInFlight, 0, period / 4);
      add_case(r, UpdateInFlight, 0, period - 1);
      add_case(r, MergeInFlight, 1, period / 4);
      add_case(r, MergeInFlight, 2, period - 1);
    end
  endfunction

  // Triggers

  // Waits for word `target` of a record on one of chip r's record ports, seen
  // between clocks. A word on an input is taken at the next rising edge, and
  // a word on an output was put there at the last one.
  task automatic wait_word(int r, int port, int target, output bit seen);
    virtual ndb_link_tb_if link;
    int word;
    longint limit;
    head = '0;
    link = env.chips[r].link_vif;
    word = -1;
    seen = 0;
    limit = env.cycle + TriggerLimit;
    while (!seen && env.cycle < limit) begin
      bit valid;
      logic [31:0] rec;
      env.clocks(1);
      case (port)
        PortCasIn: begin
          valid = link.in_rec_valid;
          rec = link.in_rec;
        end
        PortCasOut: begin
          valid = link.out_rec_valid;
          rec = link.out_rec;
        end
        PortRetIn: begin
          valid = link.ret_in_valid;
          rec = link.ret_in_rec;
        end
        default: begin
          valid = link.ret_out_valid;
          rec = link.ret_out_rec;
        end
      endcase
      if (!valid) begin
        word = -1;
        continue;
      end
      if (rec[28]) begin
        word = 0;
        head = rec;
      end else if (word >= 0) begin
        word++;
      end
      if (word == target) seen = 1;
    end
  endtask

  // rst_n of chip r `delay` ps after the next rising edge
  task automatic assert_reset(int r, int delay);
    @(posedge env.chips[r].link_vif.clk);
    #(delay);
    env.chips[r].lane_vif.rst_n = 1'b0;
  endtask

  // Brings the chain to the clock of the case and asserts rst_n there.
  // Returns the clock in which rst_n fell, counted before its rising edge.
  task automatic reset_at(int number, output longint reset_u, output bit done);
    reset_case_t item;
    int r;
    int last;
    bit seen;
    item = cases[number];
    r = item.chip;
    last = env.num_chips - 1;
    done = 0;
    seen = 1;
    case (item.kind)
      AtMarker: begin
        longint frame;
        frame = env.next_frame(env.cycle + 20);
        while (env.cycle < frame + item.clocks) env.clocks(1);
      end
      AtLinkMarker: begin
        longint arrived;
        logic [63:0] index;
        next_marker(r, arrived, index);
        while (env.cycle < arrived + item.clocks) env.clocks(1);
      end
      ContributionInFlight: wait_word(r, r == 0 ? PortCasOut : PortCasIn, 3, seen);
      UpdateInFlight: begin
        if (r == last) wait_word(r, PortRetOut, 1, seen);
        else wait_word(r, PortRetIn, 2, seen);
      end
      default: begin
        if (r == 0) begin
          // A first chip merges nothing. Its own record waits 4 clocks in
          // the FIFO and output register, so we take the clock of the next
          // record's first word, one frame on, and reset before it leaves.
          longint first_word;
          wait_word(r, PortCasOut, 0, seen);
          first_word = env.cycle - 1 + FramePeriod;
          if (seen) while (env.cycle < first_word - item.clocks - 1) env.clocks(1);
        end else begin
          wait_word(r, PortCasIn, 7, seen);
          if (seen) env.clocks(item.clocks);
        end
      end
    endcase
    if (!seen) begin
      ndb_log::error($sformatf("%s: the record to reset on never came", case_name(number)));
      return;
    end
    reset_u = env.cycle;
    assert_reset(r, item.delay);
    env.stop_chip(r);
    done = 1;
    if (item.kind != AtMarker && item.kind != AtLinkMarker)
      ndb_log::info($sformatf("%s: word 0 of the record 0x%08h", case_name(number), head));
  endtask

  // A whole update record among the return words that reached the end of
  // hop k from clock `from` on
  function automatic bit whole_update(int k, longint from, output bit is_void);
    ndb_cas_link link;
    link = env.links[k];
    is_void = 0;
    for (int i = 0; i + 4 < link.ret_seen.size(); i++) begin
      bit whole;
      if (link.ret_seen_at[i] < from || !link.ret_seen[i][28]) continue;
      whole = 1;
      for (int w = 1; w < 5; w++) begin
        if (link.ret_seen_at[i+w] != link.ret_seen_at[i] + w || link.ret_seen[i+w][28] ||
            link.ret_seen[i+w][31:29] != link.ret_seen[i][31:29] + 3'(w))
          whole = 0;
      end
      if (whole) begin
        is_void = link.ret_seen[i][2];
        return 1;
      end
    end
    return 0;
  endfunction

  // The snapshot before the reset in the model. At a quiet clock every chip
  // applied it. With its records in flight, the chips reached by its update
  // apply it and the rest miss it, and when no chip can be reached it is
  // void everywhere. The last chip's own update record is watched on the
  // hop before it, since the specification lets its link outputs run for
  // two more edges.
  task automatic model_reset(int number, longint reset_u);
    reset_case_t item;
    int r;
    int last;
    int late;
    longint snap;
    longint void_from;
    item = cases[number];
    r = item.chip;
    last = env.num_chips - 1;
    snap = quiet_snap_before(reset_u);
    late = 0;
    void_from = reset_u;
    if (item.kind != AtMarker && item.kind != AtLinkMarker) begin
      if (r == last) begin
        bit whole;
        bit is_void;
        string seen;
        while (env.cycle < reset_u + env.links[last].latency + 8) env.clocks(1);
        whole = whole_update(last, reset_u - 8 + env.links[last].latency, is_void);
        seen = "no whole";
        if (whole) seen = is_void ? "a whole void" : "a whole";
        ndb_log::info($sformatf("%s: %s update record reached chip %0d", case_name(number), seen, last - 1));
        if (whole) late = 1 << last;
        else void_from = snap;
      end else if (item.kind == UpdateInFlight) begin
        late = (1 << (r + 1)) - 1;
      end else begin
        void_from = snap;
      end
    end
    ndb_casad_void(2 * void_from, 2 * (reset_u + 100 * FramePeriod));
    if (late != 0) ndb_casad_late(2 * snap, late);
    ndb_casad_run(2 * reset_u);
    ndb_casad_reset_counts(r);
    for (int b = 0; b < env.num_beam; b++) ndb_casad_event(2 * reset_u, 1 << r, b, RunFreeze, 1, 0);
  endtask

  // Link counts of the chips after r: one run of incomplete beats from the
  // reset to the rejoin, and the index error and realignment on the next chip
  task automatic check_partials(string name, int r, longint reset_u, longint rejoin);
    for (int c = 0; c < r; c++) expect_clean(c);
    for (int c = r + 1; c < env.num_chips; c++) begin
      longint first;
      longint count;
      env.expect_counter(c, AddrCasIndexErrCnt, c == r + 1, {name, ": CAS_INDEX_ERR_CNT"});
      env.expect_counter(c, AddrCasAlignCnt, c == r + 1, {name, ": CAS_ALIGN_CNT"});
      env.expect_counter(c, AddrCasLateCnt, 0, {name, ": CAS_LATE_CNT"});
      env.expect_counter(c, AddrCasMarkerLostCnt, 0, {name, ": CAS_MARKER_LOST_CNT"});
      count = env.chips[c].incomplete_u.size();
      if (count == 0) begin
        ndb_log::error($sformatf("%s: chip %0d flagged no incomplete beat", name, c));
        continue;
      end
      first = env.chips[c].incomplete_u[0];
      env.check(env.chips[c].incomplete_u[$] == rejoin - 1, $sformatf(
                "%s: chip %0d last incomplete beat %0d, the reset chip rejoined at %0d", name, c,
                env.chips[c].incomplete_u[$], rejoin));
      env.check(first >= reset_u - 64 && first <= reset_u + 2, $sformatf(
                "%s: chip %0d first incomplete beat %0d, rst_n in clock %0d", name, c, first, reset_u));
      env.check(count == env.chips[c].incomplete_u[$] - first + 1, $sformatf(
                "%s: chip %0d incomplete beats not one run", name, c));
      env.expect_counter(c, AddrCasMissingCnt, count, {name, ": CAS_MISSING_CNT"});
      for (int b = 0; b < env.num_beam; b++)
        env.expect_counter(c, AddrCasIncompleteCnt + 18'(4 * b), count, $sformatf("%s: CAS_INCOMPLETE_CNT[%0d]",
                                                                               name, b));
    end
  endtask

  // Record counts: the reset chip's requests are trip requests, never
  // disagreements. The next chip voids its own records by time-out while
  // the reset chip is away, and the chips before it give up their passes.
  task automatic check_records(string name, int r, longint reset_u, longint rejoin);
    int last;
    longint missed;
    longint value;
    last = env.num_chips - 1;
    missed = 0;
    for (longint u = quiet_snap_after(reset_u + 1); u < rejoin; u += FramePeriod) missed++;
    for (int c = 0; c < env.num_chips; c++) begin
      env.expect_counter(c, AddrCasDisagreeCnt, 0, {name, ": CAS_DISAGREE_CNT"});
      env.expect_counter(c, AddrCasFaultCnt, c == last ? env.num_beam : 0, {name, ": CAS_FAULT_CNT"});
    end
    if (r < last) begin
      env.chips[r+1].read_counter(AddrCasMergeTimeoutCnt, value);
      env.check(value >= missed * env.num_beam, $sformatf(
                "%s: chip %0d CAS_MERGE_TIMEOUT_CNT %0d for %0d snapshots without the reset chip", name, r + 1,
                value, missed));
    end
    for (int c = 0; c < r; c++) begin
      env.chips[c].read_counter(AddrCasHoldTimeoutCnt, value);
      env.check(value >= missed * env.num_beam, $sformatf(
                "%s: chip %0d CAS_HOLD_TIMEOUT_CNT %0d for %0d snapshots without the reset chip", name, c, value,
                missed));
    end
    env.check(missed > 0, $sformatf("%s: no snapshot fell while the chip was away", name));
  endtask

  task automatic run_case(int number);
    reset_case_t item;
    string name;
    int r;
    int errors;
    int guard_before[MaxChips][MaxBeam];
    bit done;
    longint reset_u;
    longint rejoin;
    longint first_snap;
    longint thaw_u;
    item = cases[number];
    r = item.chip;
    name = case_name(number);
    errors = ndb_log::errors;

    case_clear(guard_before);
    reset_at(number, reset_u, done);
    if (!done) return;
    ndb_log::info($sformatf("%s: rst_n in clock %0d, %0d after the frame start", name, reset_u,
                            reset_u % FramePeriod));
    model_reset(number, reset_u);

    env.clocks(100 + number * 13 % 41);
    rejoin_chip(r, QuietPhase, rejoin, first_snap);
    ndb_log::info($sformatf("%s: rejoined at %0d, first snapshot at %0d", name, rejoin, first_snap));
    wait_status(all_chips(), StatusFrozen | StatusTripped, 12000, {name, ": every beam tripped"});
    env.wait_u(env.cycle + 600);
    ndb_casad_run(2 * (env.cycle - 200));
    check_trip(name, r);
    for (int c = 0; c < env.num_chips; c++)
      for (int b = 0; b < env.num_beam; b++)
        if (c != r)
          env.check(ndb_casad_guard_live(c, b) > guard_before[c][b], $sformatf(
                    "%s: chip %0d beam %0d put no guard commit live for this trip", name, c, b));
    check_partials(name, r, reset_u, rejoin);
    check_records(name, r, reset_u, rejoin);

    // common thaw, then a few snapshots of adaptation
    for (int c = 0; c < env.num_chips; c++) clear_adapt_counts(c);
    thaw_u = env.cycle + 400;
    common_thaw(thaw_u);
    env.wait_u(quiet_snap_after(thaw_u) + ThawSnapshots * Interval);
    quiet_settle();
    check_engines({name, ", after the thaw"}, 0);
    for (int c = 0; c < env.num_chips; c++) expect_counts(c, no_counts(), {name, ", after the thaw"});

    if (ndb_log::errors == errors) ndb_log::info($sformatf("%s: passed", name));
    else ndb_log::info($sformatf("%s: failed with %0d errors", name, ndb_log::errors - errors));
  endtask

  // Every case starts from cleared counters on chip and model, so that a
  // mismatch in one case does not carry into the next. The engine counts
  // are cleared first, well before the next snapshot's updates.
  task automatic case_clear(output int guard_before[MaxChips][MaxBeam]);
    quiet_settle();
    for (int c = 0; c < env.num_chips; c++) begin
      for (int b = 0; b < env.num_beam; b++) begin
        env.chips[c].apb.wr(AddrAdUpdateCnt + 18'(BeamStride * b), 0);
        env.chips[c].apb.wr(AddrAdCommitCnt + 18'(BeamStride * b), 0);
        env.chips[c].apb.wr(AddrAdTripCnt + 18'(BeamStride * b), 0);
      end
      ndb_casad_reset_counts(c);
    end
    for (int c = 0; c < env.num_chips; c++) begin
      env.clear_cascade(c);
      clear_adapt_counts(c);
    end
    for (int c = 0; c < env.num_chips; c++)
      for (int b = 0; b < env.num_beam; b++) guard_before[c][b] = ndb_casad_guard_live(c, b);
  endtask

  // Adapting chain for the reset sweeps, and the clock period
  task automatic sweep_start();
    longint t0;
    longint t1;
    env.max_cycles = 4000000;
    for (int c = 0; c < env.num_chips; c++)
      env.cas_timeout[c] = {16'(SpecHoldTimeout + 48 * env.num_chips),
                            16'(SpecMergeTimeout + 48 * (c > 0 ? c - 1 : 0))};
    adapt_start(QuietPhase);
    env.wait_u(snap_u + 4 * Interval);

    @(posedge env.chips[0].link_vif.clk);
    t0 = longint'($time);
    @(posedge env.chips[0].link_vif.clk);
    t1 = longint'($time);
    period = int'(t1 - t0);
    env.clocks(1);
  endtask

  // rst_n of the first, a middle and the last chip of an adapting chain at
  // each clock after a frame-marked beat and with records in flight. The
  // range +RST_FIRST to +RST_LAST runs part of the list.
  task automatic rst_phase();
    int first;
    int last_case;
    int failed;
    if (env.num_chips < 4) begin
      ndb_log::error("cas_rst_phase needs a middle chip, four chips");
      return;
    end
    sweep_start();
    build_cases();
    if (!$value$plusargs("RST_FIRST=%d", first)) first = 0;
    if (!$value$plusargs("RST_LAST=%d", last_case)) last_case = cases.size() - 1;
    ndb_log::info($sformatf("clock period %0d ps, cases %0d to %0d of %0d", period, first, last_case,
                            cases.size()));

    failed = 0;
    for (int number = first; number <= last_case && number < cases.size(); number++) begin
      int errors;
      errors = ndb_log::errors;
      run_case(number);
      if (ndb_log::errors != errors) failed++;
    end
    ndb_log::info($sformatf("%0d of %0d cases failed", failed, last_case - first + 1));
  endtask
endclass
