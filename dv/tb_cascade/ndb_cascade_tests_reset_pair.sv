// Multi-chip tests of rst_n of two neighbouring chips
class ndb_cas_reset_pair_tests extends ndb_cas_page_tests;
  // Clocks from the later assertion to the first release of a long hold,
  // and between the two releases
  localparam int PairHold = 60;
  localparam int PairGap = 30;
  localparam int PairWindow = 1000;

  // The first rising edge after the assertion at which every link output
  // must be zero, one later when rst_n falls this close before an edge
  localparam int SetupWindow = 10;

  typedef enum int {
    EarlierFirst,
    LaterFirst,
    Together,
    ShortPulse
  } release_kind_t;

  typedef struct {
    int chip;
    reset_kind_t kind;
    int frame_clock;
    int offset;
    int delay[2];
    release_kind_t release_kind;
    int pulse;
    int rejoin_order;
  } pair_case_t;

  pair_case_t pairs[$];

  // Assertion watch of each chip, filled by assert_and_watch
  bit watching[MaxChips];
  bit asserted[MaxChips];
  longint asserted_u[MaxChips];
  int watch_errors[MaxChips];
  int busy_edge[MaxChips];

  // Record words put on the later chip's cas_in_rec while it is in rst_n
  bit injecting;
  int injected;

  // Release of each chip, and its soft reset set after it
  bit released[MaxChips];
  bit soft_set[MaxChips];

  function new(ndb_cas_env env);
    super.new(env);
  endfunction

  task automatic run(string name);
    case (name)
      "cas_rst_pair": rst_pair();
      default: super.run(name);
    endcase
  endtask

  // Case list

  function string release_name(release_kind_t kind);
    case (kind)
      EarlierFirst: return "earlier chip released first";
      LaterFirst: return "later chip released first";
      Together: return "both released in one clock";
      default: return "later chip in a short pulse";
    endcase
  endfunction

  function string order_name(int order);
    if (order > 0) return "earlier chip rejoins a frame ahead";
    if (order < 0) return "later chip rejoins a frame ahead";
    return "both rejoin together";
  endfunction

  function string pair_name(int number);
    pair_case_t item;
    item = pairs[number];
    return $sformatf("pair %0d: chips %0d and %0d, clock %0d %s, then %0d clocks on, %0d and %0d ps, %s%s, %s",
                     number, item.chip, item.chip + 1, item.frame_clock, kind_name(item.kind), item.offset,
                     item.delay[0], item.delay[1], release_name(item.release_kind),
                     item.release_kind == ShortPulse ? $sformatf(" of %0d clocks", item.pulse) : "",
                     order_name(item.rejoin_order));
  endfunction

  function void add_pair(int chip, reset_kind_t kind, int frame_clock, int offset, int delay_earlier,
                         int delay_later, release_kind_t release_kind, int pulse, int rejoin_order);
    pair_case_t item;
    item.chip = chip;
    item.kind = kind;
    item.frame_clock = frame_clock;
    item.offset = offset;
    item.delay[0] = delay_earlier;
    // in one clock the later assertion must not come first
    item.delay[1] = offset == 0 && delay_later < delay_earlier ? delay_earlier : delay_later;
    item.release_kind = release_kind;
    item.pulse = pulse;
    item.rejoin_order = rejoin_order;
    pairs.push_back(item);
  endfunction

  // A middle chip and the chip after it, the later one asserted 0 to 4
  // clocks after the earlier one, 0 to 4 clocks after the earlier chip's
  // last link words reach it (the hop latency plus the three edges), and
  // later. Release and rejoin orders rotate through the offsets.
  function void build_pairs();
    int points[4];
    points = '{period / 4, period / 2 - 4, 3 * period / 4, period - 1};
    for (int k = 1; k + 1 < env.num_chips; k++) begin
      int arrival;
      int offsets[$];
      int shorts[$];
      arrival = env.links[k+1].latency + ResetZeroEdge;
      offsets = '{0, 1, 2, 3, 4};
      for (int i = 0; i <= 4; i++) offsets.push_back(arrival + i);
      offsets = {offsets, arrival + 12, 40, 200};
      foreach (offsets[i]) begin
        release_kind_t release_kind;
        release_kind = release_kind_t'(i % 3);
        add_pair(k, AtMarker, (5 * i + 3 * k) % 24, offsets[i], points[i%4], points[(i+k)%4], release_kind, 0,
                 (i / 3) % 3 - 1);
      end
      shorts = '{0, 2, arrival - 1, arrival, arrival + 1};
      foreach (shorts[i])
        add_pair(k, AtMarker, (7 * i + k) % 24, shorts[i], points[(i+1)%4], points[(i+2)%4], ShortPulse, 1 + i % 3,
                 i % 3 - 1);
      add_pair(k, ContributionInFlight, 0, 1, period / 4, period / 2 - 4, EarlierFirst, 0, 0);
      add_pair(k, MergeInFlight, 1, arrival, period - 1, period / 4, LaterFirst, 0, 1);
    end
  endfunction

  // Assertion and link watch

  function automatic int zero_edge(int delay);
    return delay >= period - SetupWindow ? ResetZeroEdge + 1 : ResetZeroEdge;
  endfunction

  function void watch_error(int c, string name, string text);
    watch_errors[c]++;
    if (watch_errors[c] <= 4) ndb_log::error($sformatf("%s: chip %0d %s", name, c, text));
  endfunction

  // Asserts rst_n of chip c `delay` ps after the rising edge that follows
  // `edges` more edges, then watches every link output at each edge, half
  // a clock after it and just before the next, until the test clears
  // watching[c] ahead of the end of the chip's soft reset
  task automatic assert_and_watch(int c, int edges, int delay, string name);
    virtual ndb_link_tb_if link;
    link_bits_t held;
    link_bits_t now;
    int edge_count;
    int first_zero;
    link = env.chips[c].link_vif;
    first_zero = zero_edge(delay);
    @(posedge link.clk);
    repeat (edges) @(posedge link.clk);
    #1;
    held = link_bits(c);
    #(delay - 1);
    now = link_bits(c);
    if (now !== held) watch_error(c, name, "link outputs changed between the edge and the assertion");
    env.chips[c].lane_vif.rst_n = 1'b0;
    asserted_u[c] = env.cycle;
    if (held !== '0) busy_edge[c] = 0;
    env.stop_chip(c);
    asserted[c] = 1;
    if (period - delay > 2) begin
      #1;
      now = link_bits(c);
      if (now !== held) watch_error(c, name, $sformatf("link outputs changed at the assertion, %0d ps after the edge",
                                                      delay));
      #(period - delay - 2);
      now = link_bits(c);
      if (now !== held) watch_error(c, name, "link outputs changed between the assertion and the next edge");
    end
    edge_count = 0;
    while (watching[c]) begin
      @(posedge link.clk);
      edge_count++;
      #1;
      held = link_bits(c);
      if (held !== '0) busy_edge[c] = edge_count;
      if (edge_count >= first_zero && held !== '0)
        watch_error(c, name, $sformatf("link outputs not zero after rising edge %0d from the assertion",
                                       edge_count));
      #(period / 2);
      now = link_bits(c);
      if (now !== held) watch_error(c, name, $sformatf("link outputs changed between rising edges %0d and %0d",
                                                      edge_count, edge_count + 1));
      #(period / 2 - 3);
      now = link_bits(c);
      if (now !== held) watch_error(c, name, $sformatf("link outputs changed before rising edge %0d",
                                                      edge_count + 1));
    end
  endtask

  // START words on chip c's cas_in_rec every fourth clock from `from` on,
  // while injecting is set, and on its ret_in when it is the last chip. The
  // chip before is in rst_n or standalone then, and nothing drives the last
  // chip's ret_in, so the words meet no other traffic.
  task automatic inject_words(int c, longint from);
    int seq;
    seq = 0;
    injected = 0;
    while (injecting) begin
      longint at;
      at = env.cycle + 1;
      if (at >= from && at % 4 == 0) begin
        env.links[c].rec_at[at] = {3'(seq), 1'b1, 28'(env.rng.next())};
        if (c == env.num_chips - 1) env.ret_inject[at] = {3'(seq), 1'b1, 28'(env.rng.next())};
        seq++;
        injected++;
      end
      env.clocks(1);
    end
  endtask

  // Releases rst_n of chip c in the current clock and sets its soft reset
  // once APB answers, well before the frame pulses that the ingest ignores
  // after rst_n have passed, so that no stream starts before the rejoin
  task automatic release_chip(int c);
    env.chips[c].lane_vif.rst_n = 1'b1;
    env.chips[c].release_cycle = env.cycle;
    released[c] = 1;
    soft_set[c] = 0;
    fork
      begin
        automatic int chip_id = c;
        env.clocks(4);
        env.chips[chip_id].soft_reset(1);
        soft_set[chip_id] = 1;
      end
    join_none
  endtask

  // After rst_n a chip is standalone with every cascade register cleared,
  // and takes nothing from its links in the meantime
  task automatic expect_cleared(int c, string name);
    logic [31:0] data;
    longint offset;
    logic [17:0] counters[$];
    counters = '{AddrCasMissingCnt, AddrCasLateCnt, AddrCasIndexErrCnt, AddrCasMarkerLostCnt, AddrCasAlignCnt,
                 AddrCasSeqErrCnt, AddrCasRetSeqErrCnt, AddrCasRecDropCnt, AddrCasStaleCnt, AddrCasDisagreeCnt,
                 AddrCasMergeTimeoutCnt, AddrCasLateUpdateCnt, AddrCasHoldTimeoutCnt, AddrCasFaultCnt};
    for (int b = 0; b < env.num_beam; b++) counters.push_back(AddrCasIncompleteCnt + 18'(4 * b));
    env.chips[c].apb.rd(AddrCasCtrl, data);
    env.check(data == 32'(RoleStandalone), $sformatf("%s: chip %0d CAS_CTRL 0x%0h after rst_n", name, c, data));
    env.chips[c].apb.rd(AddrCasLag, data);
    env.check(data == 0, $sformatf("%s: chip %0d CAS_LAG %0d after rst_n", name, c, data));
    env.chips[c].apb.rd(AddrCasStatus, data);
    env.check(data == 0, $sformatf("%s: chip %0d CAS_STATUS 0x%08h after rst_n", name, c, data));
    env.chips[c].read_offset(offset);
    env.check(offset == 0, $sformatf("%s: chip %0d CAS_OFFSET %0d after rst_n", name, c, offset));
    foreach (counters[i])
      env.expect_counter(c, counters[i], 0, $sformatf("%s: counter 0x%05h after rst_n", name, counters[i]));
    env.chips[c].apb.rd(AddrIrqStatus, data);
    env.check(!data[IrqStatusCasLinkErrLsb] && !data[IrqStatusCasFaultLsb], $sformatf(
              "%s: chip %0d IRQ_STATUS 0x%08h after rst_n, a cascade bit set", name, c, data));
  endtask

  // The beats in a chip's pipeline at rst_n never come out. Its stream
  // stops after the last beat it put out, which may still wait for the
  // scoreboard behind the index of the chip before, and would otherwise
  // be taken for a gap once the chip has rejoined.
  function void trim_range(int c);
    ndb_cas_chip chip;
    longint last_cycle;
    chip = env.chips[c];
    if (chip.outs[0].size() > 0) last_cycle = chip.outs[0][$].cycle;
    else last_cycle = chip.last_u + chip.latency;
    if (chip.ranges.size() > 0 && chip.ranges[$].stop > last_cycle - chip.latency + 1)
      chip.ranges[$].stop = last_cycle - chip.latency + 1;
  endfunction

  // Brings chip k's rst_n down at the case's clock, then chip k + 1's
  task automatic assert_pair(int number, output bit done);
    pair_case_t item;
    string name;
    int k;
    bit seen;
    item = pairs[number];
    name = pair_name(number);
    k = item.chip;
    done = 0;
    seen = 1;
    case (item.kind)
      AtMarker: begin
        longint frame;
        frame = env.next_frame(env.cycle + 20);
        while (env.cycle < frame + item.frame_clock) env.clocks(1);
      end
      ContributionInFlight: wait_word(k, PortCasIn, 3, seen);
      default: begin
        wait_word(k, PortCasIn, 7, seen);
        if (seen) env.clocks(item.frame_clock);
      end
    endcase
    if (!seen) begin
      ndb_log::error($sformatf("%s: the record to reset on never came", name));
      return;
    end
    for (int c = k; c <= k + 1; c++) begin
      watching[c] = 1;
      asserted[c] = 0;
      watch_errors[c] = 0;
      busy_edge[c] = -1;
    end
    fork
      assert_and_watch(k, 0, item.delay[0], name);
      assert_and_watch(k + 1, item.offset, item.delay[1], name);
    join_none
    while (!asserted[k] || !asserted[k+1]) env.clocks(1);
    trim_range(k);
    trim_range(k + 1);
    done = 1;
    if (item.kind != AtMarker) ndb_log::info($sformatf("%s: word 0 of the record 0x%08h", name, head));
  endtask

  // The chain model across both resets. Every snapshot from the first
  // reset until both chips are back is void, and a record in flight at the
  // first reset voids its snapshot too, as in cas_rst_phase.
  task automatic model_pair(int number);
    pair_case_t item;
    longint void_from;
    item = pairs[number];
    void_from = asserted_u[item.chip];
    if (item.kind != AtMarker) void_from = quiet_snap_before(void_from);
    ndb_casad_void(2 * void_from, 2 * (asserted_u[item.chip] + 100 * FramePeriod));
    for (int c = item.chip; c <= item.chip + 1; c++) begin
      ndb_casad_run(2 * asserted_u[c]);
      ndb_casad_reset_counts(c);
      for (int b = 0; b < env.num_beam; b++) ndb_casad_event(2 * asserted_u[c], 1 << c, b, RunFreeze, 1, 0);
    end
  endtask

  // Releases both rst_n in the case's order while START words arrive at
  // the later chip, then reads what rst_n left in both
  task automatic release_pair(int number);
    pair_case_t item;
    string name;
    int k;
    longint first_release;
    longint later_release;
    longint inject_from;
    item = pairs[number];
    name = pair_name(number);
    k = item.chip;
    first_release = asserted_u[k+1] + PairHold + number * 13 % 41;
    case (item.release_kind)
      EarlierFirst: later_release = first_release + PairGap;
      LaterFirst: later_release = first_release - PairGap;
      Together: later_release = first_release;
      default: later_release = asserted_u[k+1] + item.pulse + 1;
    endcase

    // chip k's last words have reached chip k + 1 once the hop has carried
    // its third edge after the assertion
    inject_from = asserted_u[k] + env.links[k+1].latency + ResetZeroEdge + 3;
    if (inject_from < asserted_u[k+1] + 1) inject_from = asserted_u[k+1] + 1;
    injecting = 1;
    fork
      inject_words(k + 1, inject_from);
    join_none
    released[k] = 0;
    released[k+1] = 0;
    while (!released[k] || !released[k+1]) begin
      env.clocks(1);
      if (!released[k] && env.cycle >= first_release) release_chip(k);
      if (!released[k+1] && env.cycle >= later_release) release_chip(k + 1);
    end
    while (env.cycle < later_release + 3) env.clocks(1);
    injecting = 0;
    while (!soft_set[k] || !soft_set[k+1]) env.clocks(1);
    ndb_log::info($sformatf(
                  "%s: rst_n in clocks %0d and %0d, released in %0d and %0d, %0d START words on its link inputs, link outputs last busy at edge %0d and %0d",
                  name, asserted_u[k], asserted_u[k+1], first_release, later_release, injected, busy_edge[k],
                  busy_edge[k+1]));
    expect_cleared(k, name);
    expect_cleared(k + 1, name);
  endtask

  // First beam beat of chip c after its rejoin, which must carry the
  // stream position of the rejoin
  task automatic first_beat(int c, longint start, string name);
    longint limit;
    limit = start + 2000;
    while (env.chips[c].axis_vif.tvalid[0] !== 1'b1 && env.cycle < limit) env.clocks(1);
    env.check(env.cycle - env.chips[c].latency == start, $sformatf(
              "%s: chip %0d first beam beat after the rejoin at stream position %0d, the rejoin at %0d", name, c,
              env.cycle - env.chips[c].latency, start));
  endtask

  // Firmware brings both chips back in a soft reset, one frame apart or
  // together, reads their new index bases and starts their snapshots
  task automatic rejoin_pair(int number, output longint start[MaxChips]);
    pair_case_t item;
    string name;
    int k;
    int order[$];
    int mask;
    longint first_snap;
    item = pairs[number];
    name = pair_name(number);
    k = item.chip;
    mask = 3 << k;
    for (int c = k; c <= k + 1; c++) begin
      env.configure(c, env.chips[c].lag);
      env.chips[c].apb.wr(AddrIrqEnable, 32'(1) << IrqStatusCasFaultLsb);
    end
    setup_engines(mask, 0);
    if (item.rejoin_order > 0) order = '{k, k + 1};
    else if (item.rejoin_order < 0) order = '{k + 1, k};
    foreach (order[i]) begin
      automatic int chip_id = order[i];
      automatic longint chip_start;
      env.away_from_frame();
      watching[chip_id] = 0;
      env.release_all(1 << chip_id, 0);
      chip_start = env.chips[chip_id].ranges[$].start;
      start[chip_id] = chip_start;
      fork
        first_beat(chip_id, chip_start, name);
      join_none
      learn_base(chip_id);
    end
    if (order.size() == 0) begin
      env.away_from_frame();
      watching[k] = 0;
      watching[k+1] = 0;
      env.release_all(mask, 0);
      for (int c = k; c <= k + 1; c++) begin
        automatic int chip_id = c;
        automatic longint chip_start = env.chips[c].ranges[$].start;
        start[c] = chip_start;
        fork
          first_beat(chip_id, chip_start, name);
        join_none
      end
      learn_base(k);
      learn_base(k + 1);
    end
    learn_offsets();
    first_snap = quiet_snap_after(env.cycle + 200);
    snap_start(mask, first_snap);
    ndb_casad_void_end(2 * first_snap);
    ndb_log::info($sformatf("%s: chip %0d rejoined at %0d, chip %0d at %0d, first snapshot at %0d", name, k,
                            start[k], k + 1, start[k+1], first_snap));
  endtask

  // FRAME_INDEX within the frame of the rejoin gives the chip's new base
  task automatic learn_base(int c);
    ndb_cas_chip chip;
    longint frame_index;
    longint start;
    chip = env.chips[c];
    start = chip.ranges[$].start;
    while (env.cycle < start + 64) env.clocks(1);
    chip.apb.rd64(AddrFrameIndexLo, frame_index);
    chip.index_offset = frame_index - 2 * start;
    chip.fed_u = start - 1;
    chip.index_known = 1;
  endtask

  // Link counts after both chips are back. Chip k aligns on its first
  // beat. Chip k + 1 has no partial from chip k before chip k's rejoin,
  // and aligns at it. The chip after the pair counts one run of missing
  // beats from the first reset to the later rejoin, one index error and
  // one alignment.
  task automatic check_pair_links(string name, int k, longint start[MaxChips]);
    longint later;
    longint beats[$];
    longint cut_beats[$];
    logic [31:0] status;
    later = start[k] > start[k+1] ? start[k] : start[k+1];
    for (int c = 0; c < k; c++) expect_clean(c);
    for (int c = k; c < env.num_chips; c++) begin
      longint expected;
      longint count;
      longint first;
      bit after;
      after = c > k + 1;
      env.expect_counter(c, AddrCasIndexErrCnt, after && c == k + 2, {name, ": CAS_INDEX_ERR_CNT"});
      env.expect_counter(c, AddrCasAlignCnt, c <= k + 2, {name, ": CAS_ALIGN_CNT"});
      env.expect_counter(c, AddrCasLateCnt, 0, {name, ": CAS_LATE_CNT"});
      env.expect_counter(c, AddrCasMarkerLostCnt, 0, {name, ": CAS_MARKER_LOST_CNT"});
      // A reset chip's beats before its rst_n are held apart. Chip k + 1
      // flags its own from chip k's reset on, until its own rst_n cuts them.
      beats.delete();
      cut_beats.delete();
      foreach (env.chips[c].incomplete_u[i]) begin
        if (c <= k + 1 && env.chips[c].incomplete_u[i] < start[c]) cut_beats.push_back(env.chips[c].incomplete_u[i]);
        else beats.push_back(env.chips[c].incomplete_u[i]);
      end
      if (cut_beats.size() > 0) begin
        env.check(c == k + 1, $sformatf("%s: chip %0d flagged %0d incomplete beats before its rst_n, the first at %0d",
                                        name, c, cut_beats.size(), cut_beats[0]));
        env.check(cut_beats[0] >= asserted_u[k] - 64 && cut_beats[0] <= asserted_u[k] + 2 &&
                  cut_beats[$] < asserted_u[c] && cut_beats.size() == cut_beats[$] - cut_beats[0] + 1, $sformatf(
                  "%s: chip %0d incomplete beats before its rst_n from %0d to %0d, %0d of them, rst_n in clocks %0d and %0d",
                  name, c, cut_beats[0], cut_beats[$], cut_beats.size(), asserted_u[k], asserted_u[c]));
      end
      if (c == k + 1 && asserted_u[c] > asserted_u[k] + 3 + env.chips[c].latency) begin
        longint stop;
        stop = env.chips[c].ranges[env.chips[c].ranges.size()-2].stop;
        if (cut_beats.size() == 0)
          ndb_log::error($sformatf("%s: chip %0d flagged no incomplete beat between the two assertions", name, c));
        else
          env.check(cut_beats[$] == stop - 1, $sformatf(
                    "%s: chip %0d last incomplete beat before its rst_n %0d, its last beat out %0d", name, c,
                    cut_beats[$], stop - 1));
      end
      count = beats.size();
      if (c == k) expected = 0;
      else if (c == k + 1) expected = start[k] > start[k+1] ? start[k] - start[k+1] : 0;
      else expected = -1;
      if (expected == 0) begin
        env.check(count == 0, $sformatf("%s: chip %0d flagged %0d incomplete beats after its rejoin, the first at %0d",
                                        name, c, count, count ? beats[0] : -1));
        env.expect_counter(c, AddrCasMissingCnt, 0, {name, ": CAS_MISSING_CNT"});
        for (int b = 0; b < env.num_beam; b++)
          env.expect_counter(c, AddrCasIncompleteCnt + 18'(4 * b), 0, $sformatf("%s: CAS_INCOMPLETE_CNT[%0d]",
                                                                             name, b));
        continue;
      end
      if (count == 0) begin
        ndb_log::error($sformatf("%s: chip %0d flagged no incomplete beat", name, c));
        continue;
      end
      first = beats[0];
      if (c == k + 1) begin
        env.check(first == start[k+1], $sformatf("%s: chip %0d first incomplete beat %0d, its rejoin at %0d", name,
                                                 c, first, start[k+1]));
        env.check(count == expected, $sformatf("%s: chip %0d flagged %0d incomplete beats, expected %0d", name, c,
                                               count, expected));
      end else begin
        env.check(first >= asserted_u[k] - 64 && first <= asserted_u[k] + 2, $sformatf(
                  "%s: chip %0d first incomplete beat %0d, chip %0d took rst_n in clock %0d", name, c, first, k,
                  asserted_u[k]));
      end
      env.check(beats[$] == later - 1, $sformatf(
                "%s: chip %0d last incomplete beat %0d, the later rejoin at %0d", name, c,
                beats[$], later));
      env.check(count == beats[$] - first + 1, $sformatf(
                "%s: chip %0d incomplete beats not one run", name, c));

      // chip k + 1 is unaligned until chip k's first beat, so nothing is missing there
      env.expect_counter(c, AddrCasMissingCnt, c == k + 1 ? 0 : count, {name, ": CAS_MISSING_CNT"});
      for (int b = 0; b < env.num_beam; b++)
        env.expect_counter(c, AddrCasIncompleteCnt + 18'(4 * b), count, $sformatf("%s: CAS_INCOMPLETE_CNT[%0d]",
                                                                               name, b));
      env.chips[c].apb.rd(AddrIrqStatus, status);
      env.check(status[IrqStatusCasLinkErrLsb] == 1'b1, $sformatf(
                "%s: chip %0d IRQ_STATUS.CAS_LINK_ERR not set with %0d incomplete beats", name, c, count));
    end
  endtask

  // Record counts, as check_records gives them for one chip, with both
  // chips away from the first reset to the earlier rejoin
  task automatic check_pair_records(string name, int k, longint start[MaxChips]);
    int last;
    longint earlier;
    longint missed;
    longint value;
    last = env.num_chips - 1;
    earlier = start[k] < start[k+1] ? start[k] : start[k+1];
    missed = 0;
    for (longint u = quiet_snap_after(asserted_u[k] + 1); u < earlier; u += FramePeriod) missed++;
    env.check(missed > 0, $sformatf("%s: no snapshot fell while the chips were away", name));
    for (int c = 0; c < env.num_chips; c++) begin
      env.expect_counter(c, AddrCasDisagreeCnt, 0, {name, ": CAS_DISAGREE_CNT"});
      env.expect_counter(c, AddrCasFaultCnt, c == last ? env.num_beam : 0, {name, ": CAS_FAULT_CNT"});
    end
    if (k + 2 < env.num_chips) begin
      env.chips[k+2].read_counter(AddrCasMergeTimeoutCnt, value);
      env.check(value >= missed * env.num_beam, $sformatf(
                "%s: chip %0d CAS_MERGE_TIMEOUT_CNT %0d for %0d snapshots without the pair", name, k + 2, value,
                missed));
    end
    for (int c = 0; c < k; c++) begin
      env.chips[c].read_counter(AddrCasHoldTimeoutCnt, value);
      env.check(value >= missed * env.num_beam, $sformatf(
                "%s: chip %0d CAS_HOLD_TIMEOUT_CNT %0d for %0d snapshots without the pair", name, c, value,
                missed));
    end
  endtask

  // check_trip with both reset chips frozen, so neither writes a guard commit
  task automatic check_pair_trip(string name, int k, int guard_before[MaxChips][MaxBeam]);
    int last;
    last = env.num_chips - 1;
    check_engines(name);
    for (int c = 0; c < env.num_chips; c++) begin
      logic [31:0] status;
      bit reset_chip;
      reset_chip = c == k || c == k + 1;
      env.chips[c].apb.rd(AddrIrqStatus, status);
      env.check(int'(status[IrqStatusGuardTripLsb+:4]) == all_beams(), $sformatf(
                "%s: chip %0d IRQ_STATUS.GUARD_TRIP 0x%0h, expected 0x%0h", name, c, status[IrqStatusGuardTripLsb+:4],
                all_beams()));
      expect_fault_irq(c, c == last, name);
      for (int b = 0; b < env.num_beam; b++) begin
        if (reset_chip)
          env.check(ndb_casad_guard_live(c, b) == 0, $sformatf(
                    "%s: chip %0d beam %0d, frozen by rst_n, put a guard commit live", name, c, b));
        else
          env.check(ndb_casad_guard_live(c, b) > guard_before[c][b], $sformatf(
                    "%s: chip %0d beam %0d put no guard commit live for this trip", name, c, b));
      end
    end
    env.check(env.chips[last].apb_vif.irq == 1'b1, $sformatf("%s: irq of the last chip low with CAS_FAULT enabled",
                                                            name));
  endtask

  task automatic run_pair(int number);
    pair_case_t item;
    string name;
    int k;
    int last;
    int errors;
    int guard_before[MaxChips][MaxBeam];
    bit done;
    longint start[MaxChips];
    longint later;
    longint thaw_u;
    longint checked_from;
    longint position_from;
    ndb_cas_chip last_chip;
    item = pairs[number];
    k = item.chip;
    last = env.num_chips - 1;
    name = pair_name(number);
    errors = ndb_log::errors;

    case_clear(guard_before);
    checked_from = env.last().checked;
    position_from = env.last().last_u;

    assert_pair(number, done);
    if (!done) return;
    model_pair(number);
    release_pair(number);
    rejoin_pair(number, start);
    later = start[k] > start[k+1] ? start[k] : start[k+1];

    wait_status(all_chips(), StatusFrozen | StatusTripped, 12000, {name, ": every beam tripped"});
    env.wait_u(later + PairWindow);
    ndb_casad_run(2 * (env.cycle - 200));
    check_links();
    check_pair_trip(name, k, guard_before);
    check_pair_links(name, k, start);
    check_pair_records(name, k, start);
    last_chip = env.last();
    foreach (last_chip.incomplete_u[i])
      env.check(last_chip.incomplete_u[i] < later, $sformatf(
                "%s: last chip beat %0d incomplete, both chips rejoined by %0d", name, last_chip.incomplete_u[i],
                later));

    // a last chip that ran through sees every position once, complete or not
    if (k + 1 < last)
      env.check(env.last().checked - checked_from == env.last().last_u - position_from, $sformatf(
                "%s: last chip checked %0d beats from position %0d to %0d", name, env.last().checked - checked_from,
                position_from, env.last().last_u));

    // common thaw, then a clean chain
    for (int c = 0; c < env.num_chips; c++) begin
      clear_adapt_counts(c);
      env.clear_cascade(c);
    end
    thaw_u = env.cycle + 400;
    common_thaw(thaw_u);
    env.wait_u(quiet_snap_after(thaw_u) + ThawSnapshots * Interval);
    quiet_settle();
    check_engines({name, ", after the thaw"}, 0);
    for (int c = 0; c < env.num_chips; c++) begin
      expect_counts(c, no_counts(), {name, ", after the thaw"});
      expect_clean(c);
    end

    if (ndb_log::errors == errors) ndb_log::info($sformatf("%s: passed", name));
    else ndb_log::info($sformatf("%s: failed with %0d errors", name, ndb_log::errors - errors));
  endtask

  // rst_n of a middle chip and then of the chip after it in an adapting
  // chain. The range +PAIR_FIRST to +PAIR_LAST runs part of the list.
  task automatic rst_pair();
    int first;
    int last_case;
    int failed;
    if (env.num_chips < 4) begin
      ndb_log::error("cas_rst_pair needs two middle chips, four chips");
      return;
    end
    sweep_start();
    build_pairs();
    if (!$value$plusargs("PAIR_FIRST=%d", first)) first = 0;
    if (!$value$plusargs("PAIR_LAST=%d", last_case)) last_case = pairs.size() - 1;
    ndb_log::info($sformatf("clock period %0d ps, hop latencies %0d, %0d and %0d, cases %0d to %0d of %0d", period,
                            env.links[1].latency, env.links[2].latency, env.links[3].latency, first, last_case,
                            pairs.size()));

    failed = 0;
    for (int number = first; number <= last_case && number < pairs.size(); number++) begin
      int errors;
      errors = ndb_log::errors;
      run_pair(number);
      if (ndb_log::errors != errors) failed++;
    end
    ndb_log::info($sformatf("%0d of %0d cases failed", failed, last_case - first + 1));
  endtask
endclass
