// Covariance estimator at a restart of its estimate

class ndb_tests_restart_rules extends ndb_tests_cal;
  // Snapshots 32 clocks apart for blocks, 128 for latches, so that a latch
  // delayed by a snapshot pass still ends before the next snapshot
  localparam int BlockInterval = 5;
  localparam int LatchInterval = 7;
  localparam int CalLag = 6;
  localparam int ModeBlock = 0;
  localparam int ModeExp = 1;
  localparam int ExpShift = 3;
  localparam int OtherShift = 5;
  localparam int Attempts = 4;
  localparam int MaxGap = 20;
  localparam int MaxSwitch = 16;

  // A WIN_COV read acts three clocks before it completes, so a result that
  // ends in clock F is first read by an access completing in F + 4
  localparam int ShowLag = 4;

  // Latches this many clocks after a snapshot is at the estimator input find
  // no pass in the way
  localparam int LatchGap = 24;

  // Entries read when only a sample of the copy is checked, every ninth
  // from (0, 0), which takes in one entry of every row
  localparam int SampleStride = 9;

  int interval;
  longint step;
  int step_clocks;
  int cfg;
  longint restart;
  int cfg_waits;
  int read_waits;
  int cmd_waits;
  int skipped;
  bit sampled;

  function new(ndb_env env);
    super.new(env);
  endfunction

  static task automatic dispatch(input ndb_env env, input string name, output bit found);
    ndb_tests_restart_rules tests;
    tests = new(env);
    found = 1;
    case (name)
      "cov_restart_pending_raw0": tests.cov_restart_pending(ModeBlock, SourceRaw, 0);
      "cov_restart_pending_raw2": tests.cov_restart_pending(ModeBlock, SourceRaw, 2);
      "cov_restart_pending_cal0": tests.cov_restart_pending(ModeBlock, SourceCal, 0);
      "cov_restart_pending_cal2": tests.cov_restart_pending(ModeBlock, SourceCal, 2);
      "cov_restart_pending_exp_raw": tests.cov_restart_pending(ModeExp, SourceRaw, 0);
      "cov_restart_pending_exp_cal": tests.cov_restart_pending(ModeExp, SourceCal, 2);
      "cov_restart_timing": tests.cov_restart_timing();
      "cov_latch_restart": tests.cov_latch_restart();
      default: found = 0;
    endcase
  endtask

  virtual function bit mapped(int entry);
    return !sampled || entry % SampleStride == 0;
  endfunction

  // Clocks and indices

  function int result_clocks();
    return env.num_elem / 2 + 13;
  endfunction

  // A snapshot pass under way delays a latch by at most this many clocks
  function int latch_delay();
    return env.num_elem / 2 + 10;
  endfunction

  function int cfg_word(int mode, int source, int log2_block, int shift);
    return 1 | (mode << 1) | (source << CovCfgSourceLsb) | (log2_block << 4) | (shift << 8);
  endfunction

  function longint input_clock(longint n, int source);
    return env.sb.clock_of(n) + (source == SourceCal ? CalLag : 0);
  endfunction

  // First snapshot at the estimator input in clock from or later
  function longint first_snapshot(longint from, int source);
    longint n;
    n = env.sb.index_at(from - (source == SourceCal ? CalLag : 0));
    n = (n + step - 1) / step * step;
    while (input_clock(n, source) < from) n += step;
    while (n >= step && input_clock(n - step, source) >= from) n -= step;
    return n;
  endfunction

  // Last snapshot of the first block whose snapshots all reach the input in clock from or later
  function longint first_block_end(longint from, int source, int log2_block);
    longint samples;
    longint n;
    samples = step << log2_block;
    n = first_snapshot(from, source);
    return (n + samples - 1) / samples * samples + samples - step;
  endfunction

  // APB accesses that must complete in a planned clock

  task automatic write_at(logic [17:0] addr, logic [31:0] data, longint plan, inout int waits,
                          output bit written, output bit placed);
    written = 0;
    placed = 0;
    if (plan - 1 - waits < ndb_log::cycle) return;
    env.clocks(int'(plan - 1 - waits - ndb_log::cycle));
    env.apb.wr(addr, data);
    waits = env.apb.last_waits;
    written = 1;
    placed = env.apb.last_done == plan;
  endtask

  // The first WIN_COV read holds the copy, so a read that missed its clock
  // still holds it and the caller releases
  task automatic read_copy_at(longint plan, output bit placed, output logic [31:0] words[CovWords],
                              output longint last, output logic [31:0] status);
    foreach (words[w]) words[w] = '0;
    last = -1;
    status = '0;
    placed = 0;
    if (plan - 1 - read_waits < ndb_log::cycle) return;
    env.clocks(int'(plan - 1 - read_waits - ndb_log::cycle));
    env.apb.rd(WinCovBase, words[0]);
    read_waits = env.apb.last_waits;
    placed = env.apb.last_done == plan;
    if (!placed) return;
    env.apb.rd(AddrCovStatus, status);
    env.apb.rd64(AddrCovIndexLo, last);
    for (int w = 1; w < CovWords; w++)
      if (mapped(w / 2)) env.apb.rd(WinCovBase + 18'(4 * w), words[w]);
  endtask

  task automatic release_copy();
    env.apb.wr(AddrCmd, 32'(1) << CmdCovReleaseLsb);
  endtask

  // Restarts the estimate with config now, unless it runs with it already
  task automatic ensure_cfg(int value);
    if (cfg == value) return;
    env.apb.wr(AddrCovCfg, value);
    cfg_waits = env.apb.last_waits;
    cfg = value;
    restart = env.apb.last_done;
  endtask

  // Comparisons against the model

  task automatic check_block(logic [31:0] words[CovWords], int source, int log2_block,
                             longint last, string what);
    env.wait_u(env.sb.u_of(last) + 8);
    if (ndb_cal_cov_block(source, interval, log2_block, last) != 0)
      ndb_log::error($sformatf("%s: the model has no record of the block ending at %0d", what, last));
    else if (compare_cov(words, what) != 0) explain(words, log2_block, last, what);
  endtask

  // Names the block that a wrong copy holds, for the failure report
  function void explain(logic [31:0] words[CovWords], int log2_block, longint last, string what);
    longint samples;
    samples = step << log2_block;
    for (int j = 0; j < 4; j++) begin
      for (int source = SourceRaw; source <= SourceCal; source++) begin
        if (ndb_cal_cov_block(source, interval, log2_block, last - j * samples) == 0 &&
            compare_cov(words, what, 0) == 0) begin
          ndb_log::info($sformatf("%s: the copy holds the %s block ending at %0d", what,
                                  source ? "calibrated" : "raw", last - j * samples));
          return;
        end
      end
    end
    ndb_log::info($sformatf("%s: the copy matches no recent raw or calibrated block", what));
  endfunction

  task automatic check_exp(logic [31:0] words[CovWords], int source, int shift, longint first,
                           longint last, string what);
    env.wait_u(env.sb.u_of(last) + 8);
    if (ndb_cal_cov_exp(source, interval, shift, first, last) != 0)
      ndb_log::error($sformatf("%s: the model has no record of snapshots %0d to %0d", what, first,
                               last));
    else void'(compare_cov(words, what));
  endtask

  task automatic expect_copy(longint index, logic [31:0] status, longint expected, string what);
    if (status[1:0] != 2'b11)
      ndb_log::error($sformatf("%s: COV_STATUS 0x%08h after the first WIN_COV read, expected HELD and VALID",
                               what, status));
    if (index != expected)
      ndb_log::error($sformatf("%s: COV_INDEX %0d, expected %0d", what, index, expected));
  endtask

  // Results counted in COV_MISSED_CNT by a read completing in clock done,
  // for the blocks ending at last and every block after it. A pass still
  // under way at a block's last snapshot delays that block's pass, so each
  // result ends in max(t, F of the one before) + NumElem/2 + 13.
  function int missed_by(longint done, longint last, int source, int log2_block,
                         longint in_way = -1);
    longint samples;
    longint t;
    longint result;
    int count;
    samples = step << log2_block;
    count = 0;
    result = in_way;
    forever begin
      t = input_clock(last, source);
      result = (result > t ? result : t) + result_clocks();
      if (result + 2 > done - 1) break;
      count++;
      last += samples;
    end
    return count;
  endfunction

  task automatic expect_missed(int expected, string what);
    logic [31:0] missed;
    env.apb.rd(AddrCovMissedCnt, missed);
    if (missed != 32'(expected))
      ndb_log::error($sformatf("%s: COV_MISSED_CNT %0d in clock %0d, expected %0d", what, missed,
                               env.apb.last_done, expected));
  endtask

  // COV_MISSED_CNT while the copy is held, for the blocks from last on
  task automatic expect_missed_blocks(longint last, int source, int log2_block, longint in_way,
                                      string what);
    logic [31:0] missed;
    int expected;
    env.apb.rd(AddrCovMissedCnt, missed);
    expected = missed_by(env.apb.last_done, last, source, log2_block, in_way);
    if (missed != 32'(expected))
      ndb_log::error($sformatf("%s: COV_MISSED_CNT %0d in clock %0d, expected %0d", what, missed,
                               env.apb.last_done, expected));
  endtask

  task automatic setup(int max_cycles, int snap_interval);
    logic [31:0] value;
    interval = snap_interval;
    step = 64'd1 << (interval + 1);
    step_clocks = int'(step / 2);
    start_stream(max_cycles);
    skipped = 0;
    env.apb.wr(AddrCovInterval, interval);
    env.apb.wr(AddrCovCfg, 0);
    cfg = 0;
    cfg_waits = env.apb.last_waits;
    env.apb.wr(AddrCmd, 0);
    cmd_waits = env.apb.last_waits;
    env.apb.rd(WinCovBase, value);
    read_waits = env.apb.last_waits;
    release_copy();
  endtask

  // Two COV_CFG writes after the last snapshot of a block: the first flips
  // SOURCE, the second puts it back. The block completes and latches at
  // F = t + 21, and the estimate starts over from the second write.

  task automatic cov_restart_pending(int mode, int source, int log2_block);
    bit placed;
    int cases;
    if (mode == ModeBlock) setup(800000, BlockInterval);
    else setup(800000, LatchInterval);
    cases = 0;
    for (int k1 = 1; k1 < MaxGap; k1++) begin
      for (int k2 = k1 + 1; k2 <= MaxGap; k2++) begin
        // one APB master cannot complete two writes closer than this
        if (k2 - k1 < 2 + cfg_waits) begin
          skipped++;
          continue;
        end
        // in exponential mode both variants check where the average starts
        for (int variant = 0; variant < 2; variant++) begin
          if (mode == ModeExp && variant != (k1 + k2) % 2) continue;
          placed = 0;
          for (int attempt = 0; attempt < Attempts && !placed; attempt++)
            pending_case(mode, source, log2_block, k1, k2, variant, placed);
          if (!placed)
            ndb_log::error($sformatf("%s: not placed in %0d attempts",
                                     pending_name(mode, source, log2_block, k1, k2, variant),
                                     Attempts));
          cases++;
        end
      end
    end
    ndb_log::hit($sformatf("cov_restart_pending_%s_%s_n%0d", mode ? "exp" : "block",
                           source ? "cal" : "raw", log2_block));
    ndb_log::info($sformatf("%0d cases, %0d pairs closer than %0d clocks left out", cases, skipped,
                            2 + cfg_waits));
    env.check_no_loss();
  endtask

  function string pending_name(int mode, int source, int log2_block, int k1, int k2, int variant);
    return $sformatf("%s %s N %0d, COV_CFG at t + %0d and t + %0d, %s", mode ? "exponential" : "block",
                     source ? "calibrated" : "raw", log2_block, k1, k2,
                     variant ? "new estimate read" : "old block read");
  endfunction

  task automatic pending_case(int mode, int source, int log2_block, int k1, int k2, int variant,
                              output bit placed);
    logic [31:0] words[CovWords];
    logic [31:0] status;
    longint samples;
    longint n;
    longint t;
    longint result;
    longint next;
    longint next_result;
    longint in_way;
    longint between;
    longint between_result;
    longint from;
    longint first;
    longint last;
    longint latch_plan;
    longint seen;
    longint first_write;
    int main;
    int other;
    int missed;
    bit written;
    bit ok;
    string what;
    placed = 0;
    what = pending_name(mode, source, log2_block, k1, k2, variant);
    samples = step << log2_block;
    main = cfg_word(mode, source, log2_block, ExpShift);
    other = main ^ (1 << CovCfgSourceLsb);
    ensure_cfg(main);
    env.apb.wr(AddrCovMissedCnt, 0);
    env.apb.rd64(AddrCovIndexLo, seen);

    // a block wholly inside the running estimate, far enough ahead to place both writes
    n = first_block_end(restart + 1, source, log2_block);
    while (input_clock(n, source) < ndb_log::cycle + 30) n += samples;
    t = input_clock(n, source);
    result = t + result_clocks();

    write_at(AddrCovCfg, other, t + k1, cfg_waits, written, ok);
    if (written) begin
      cfg = other;
      restart = env.apb.last_done;
    end
    if (!ok) return;
    first_write = restart;
    write_at(AddrCovCfg, main, t + k2, cfg_waits, written, ok);
    if (written) begin
      cfg = main;
      restart = env.apb.last_done;
    end
    if (!ok) return;

    // With LOG2_BLOCK 0 a snapshot of the other source between the writes is
    // a complete block of the middle setup. Its pass waits for the old block,
    // it delays the first block after the second write, and while it waits
    // it holds off the new setup up to the clock its pass starts.
    between = -1;
    between_result = -1;
    in_way = result;
    from = restart + 1;
    if (mode == ModeBlock && log2_block == 0) begin
      for (longint m = n; m <= n + step; m += step)
        if (input_clock(m, 1 - source) >= first_write + 1 && input_clock(m, 1 - source) <= restart - 1)
          between = m;
      if (between >= 0) begin
        between_result = input_clock(between, 1 - source);
        if (result > between_result) between_result = result;
        between_result += result_clocks();
        in_way = between_result;
        if (between_result - result_clocks() + 1 >= from) from = between_result - result_clocks() + 2;
      end
    end
    next = first_block_end(from, source, log2_block);
    if (next != n + samples)
      ndb_log::error($sformatf("%s: first block of the new estimate ends at %0d, planned %0d", what,
                               next, n + samples));

    if (mode == ModeBlock) begin
      next_result = input_clock(next, source);
      if (in_way > next_result) next_result = in_way;
      next_result += result_clocks();
      if (variant == 0) begin
        // the old block, held from its first readable clock
        read_copy_at(result + ShowLag, ok, words, last, status);
        if (!ok) begin
          release_copy();
          return;
        end
        placed = 1;
        expect_copy(last, status, n, what);
        check_block(words, source, log2_block, n, what);
        env.apb.rd(AddrCovMissedCnt, status);
        missed = missed_by(env.apb.last_done, next, source, log2_block, in_way);
        if (between >= 0 && between_result + 2 <= env.apb.last_done - 1) missed++;
        if (status != 32'(missed))
          ndb_log::error($sformatf("%s: COV_MISSED_CNT %0d in clock %0d, expected %0d", what,
                                   status, env.apb.last_done, missed));
        release_copy();
      end else if (between >= 0) begin
        // the old block latched, then the block of the middle setup held
        env.clocks(int'(result + ShowLag - ndb_log::cycle));
        env.apb.rd64(AddrCovIndexLo, last);
        if (last != n)
          ndb_log::error($sformatf("%s: COV_INDEX %0d after F + 1 of the block ending at %0d", what,
                                   last, n));
        read_copy_at(between_result + ShowLag, ok, words, last, status);
        if (!ok) begin
          release_copy();
          return;
        end
        placed = 1;
        expect_copy(last, status, between, what);
        check_block(words, 1 - source, 0, between, {what, ", block between the writes"});
        expect_missed_blocks(next, source, log2_block, between_result, what);
        ndb_log::hit("cov_restart_block_between_writes");
        release_copy();
      end else begin
        // The old block latched, then the first new one held from its first
        // readable clock. A sample of its words keeps the run short, and
        // cov_restart_timing reads every word of a first block.
        env.clocks(int'(result + ShowLag - ndb_log::cycle));
        env.apb.rd64(AddrCovIndexLo, last);
        if (last != n)
          ndb_log::error($sformatf("%s: COV_INDEX %0d after F + 1 of the block ending at %0d", what,
                                   last, n));
        sampled = 1;
        read_copy_at(next_result + ShowLag, ok, words, last, status);
        if (!ok) begin
          sampled = 0;
          release_copy();
          return;
        end
        placed = 1;
        expect_copy(last, status, next, what);
        check_block(words, source, log2_block, next, {what, ", first new block"});
        sampled = 0;
        expect_missed_blocks(next + samples, source, log2_block, next_result, what);
        release_copy();
      end
    end else begin
      // no result without a latch, then the average from the first new snapshot
      env.clocks(int'(result + 4 - ndb_log::cycle));
      env.apb.rd64(AddrCovIndexLo, last);
      if (last != seen)
        ndb_log::error($sformatf("%s: COV_INDEX %0d without a latch, before it %0d", what, last,
                                 seen));
      first = first_snapshot(restart + 1, source);
      last = first + (variant == 0 ? 2 * step : 0);
      latch_plan = input_clock(last, source) + LatchGap;
      write_at(AddrCmd, 32'(1) << CmdCovLatchLsb, latch_plan, cmd_waits, written, ok);
      if (!ok) return;
      read_copy_at(latch_plan + result_clocks() + ShowLag, ok, words, seen, status);
      if (!ok) begin
        release_copy();
        return;
      end
      placed = 1;
      expect_copy(seen, status, last, what);
      check_exp(words, source, ExpShift, first, last, what);
      expect_missed(0, what);
      release_copy();
    end
  endtask

  // A COV_CFG write that switches the source of a block estimate with
  // LOG2_BLOCK 0 and completes in clock R = c + k, where c is the clock of a
  // snapshot sample at the ingest output. The old block is complete when its
  // snapshot reached the estimator input by R - 1, and the new setup takes
  // its first snapshot from R + 1 on. A result pass still under way at that
  // snapshot delays the new block to max(t, F') + 21. The first read in
  // F + 4 shows the new block, and a first read in F + 3 holds the old copy,
  // so the new block is missed.

  task automatic cov_restart_timing();
    bit placed;
    setup(400000, BlockInterval);
    for (int from = SourceRaw; from <= SourceCal; from++) begin
      for (int k = 1; k <= MaxSwitch; k++) begin
        for (int variant = 0; variant < 2; variant++) begin
          placed = 0;
          for (int attempt = 0; attempt < Attempts && !placed; attempt++)
            timing_case(from, k, variant, placed);
          if (!placed)
            ndb_log::error($sformatf("switch from source %0d at c + %0d: not placed in %0d attempts",
                                     from, k, Attempts));
        end
      end
    end
    env.check_no_loss();
  endtask

  task automatic timing_case(int from, int k, int variant, output bit placed);
    logic [31:0] words[CovWords];
    logic [31:0] status;
    longint n;
    longint c;
    longint prev_block;
    longint old_result;
    longint first;
    longint result;
    longint last;
    int to;
    int old_cfg;
    int new_cfg;
    bit old_kept;
    bit written;
    bit ok;
    string what;
    placed = 0;
    to = 1 - from;
    old_cfg = cfg_word(ModeBlock, from, 0, 0);
    new_cfg = cfg_word(ModeBlock, to, 0, 0);
    what = $sformatf("%s to %s at c + %0d, first read in F + %0d", from ? "calibrated" : "raw",
                     to ? "calibrated" : "raw", k, ShowLag - variant);
    ensure_cfg(old_cfg);
    env.apb.wr(AddrCovMissedCnt, 0);

    // a snapshot with one complete block of the old source before it
    n = first_snapshot(restart + 1, from) + step;
    while (env.sb.clock_of(n) < ndb_log::cycle + 30) n += step;
    c = env.sb.clock_of(n);
    write_at(AddrCovCfg, new_cfg, c + k, cfg_waits, written, ok);
    if (written) begin
      cfg = new_cfg;
      restart = env.apb.last_done;
    end
    if (!ok) return;

    old_kept = input_clock(n, from) <= restart - 1;
    prev_block = old_kept ? n : n - step;
    old_result = old_kept ? input_clock(n, from) + result_clocks() : -1;
    first = first_snapshot(restart + 1, to);
    result = input_clock(first, to);
    if (old_result > result) result = old_result;
    result += result_clocks();
    read_copy_at(result + ShowLag - variant, ok, words, last, status);
    if (!ok) begin
      release_copy();
      return;
    end
    placed = 1;
    ndb_log::info($sformatf("%s: old block %s, new block at %0d ends in c + %0d", what,
                            old_kept ? "kept" : "incomplete", first, result - c));
    if (variant == 0) begin
      expect_copy(last, status, first, what);
      check_block(words, to, 0, first, what);
      expect_missed_blocks(first + step, to, 0, result, what);
      ndb_log::hit($sformatf("cov_restart_timing_%s_%0d", from ? "cal_raw" : "raw_cal", k));
    end else begin
      expect_copy(last, status, prev_block, what);
      check_block(words, from, 0, prev_block, what);
      expect_missed_blocks(first, to, 0, old_result, what);
    end
    release_copy();
  endtask

  // CMD.COV_LATCH in exponential mode and a COV_CFG write that restarts the
  // estimate in clock R, 3 to 25 clocks after the latch. A latch pass that
  // has started by R completes with the old average, and a request still
  // waiting in R is dropped without a trace. Without a pass in the way the
  // latch starts in W + 1, so it is kept. A snapshot pass in the way may
  // hold it for up to NumElem/2 + 10 clocks, so either outcome stands below
  // that. A second latch right behind a first waits for the first pass to
  // end and is dropped by an earlier restart. The next latch then gives the
  // average of the new setup from its first snapshot after R.

  localparam int KindAlone = 0;
  localparam int KindInPass = 1;
  localparam int KindSecond = 2;

  task automatic cov_latch_restart();
    bit placed;
    int kinds;
    setup(1200000, LatchInterval);
    for (int source = SourceRaw; source <= SourceCal; source++) begin
      for (int kind = KindAlone; kind <= KindSecond; kind++) begin
        for (int gap = 3; gap <= 25; gap++) begin
          placed = 0;
          for (int attempt = 0; attempt < Attempts && !placed; attempt++)
            latch_case(source, kind, gap, (gap + kind) % 2, placed);
          if (!placed)
            ndb_log::error($sformatf("latch kind %0d, restart %0d clocks later, source %0d: not placed",
                                     kind, gap, source));
        end
      end
    end
    env.check_no_loss();
  endtask

  task automatic latch_case(int source, int kind, int gap, bit flip_source, output bit placed);
    logic [31:0] words[CovWords];
    logic [31:0] status;
    logic [31:0] missed;
    longint copy_before;
    longint first;
    longint last;
    longint seen;
    longint latch;
    longint second;
    longint latch_done;
    longint read_plan;
    longint next_first;
    int old_cfg;
    int new_cfg;
    int new_source;
    int new_shift;
    int lead;
    bit kept;
    bit either;
    bit second_kept;
    bit written;
    bit ok;
    string what;
    placed = 0;
    old_cfg = cfg_word(ModeExp, source, 0, ExpShift);
    new_source = flip_source ? 1 - source : source;
    new_shift = flip_source ? ExpShift : OtherShift;
    new_cfg = cfg_word(ModeExp, new_source, 0, new_shift);
    lead = kind == KindInPass ? 2 : LatchGap;
    what = $sformatf("%s latch at input + %0d of a %s snapshot, COV_CFG %0d clocks later to %s",
                     kind == KindSecond ? "second" : "one", lead, source ? "calibrated" : "raw", gap,
                     flip_source ? "the other source" : "another EXP_SHIFT");
    ensure_cfg(old_cfg);
    env.apb.wr(AddrCovMissedCnt, 0);
    env.apb.rd64(AddrCovIndexLo, copy_before);

    // a few snapshots into the average
    first = first_snapshot(restart + 1, source);
    last = first + 2 * step;
    while (input_clock(last, source) < ndb_log::cycle + 30) last += step;
    latch = input_clock(last, source) + lead;
    write_at(AddrCmd, 32'(1) << CmdCovLatchLsb, latch, cmd_waits, written, ok);
    if (!ok) return;
    second = latch;
    if (kind == KindSecond) begin
      second = latch + 2 + cmd_waits;
      write_at(AddrCmd, 32'(1) << CmdCovLatchLsb, second, cmd_waits, written, ok);
      if (!ok) return;
    end
    write_at(AddrCovCfg, new_cfg, second + gap, cfg_waits, written, ok);
    if (written) begin
      cfg = new_cfg;
      restart = env.apb.last_done;
    end
    if (!ok) return;

    // what the spec fixes
    kept = 1;
    either = 0;
    second_kept = 0;
    if (kind == KindInPass) either = restart < latch + 1 + latch_delay();
    // the second pass can start in F + 1 of the first at the earliest
    if (kind == KindSecond) begin
      second_kept = restart > latch + result_clocks() + 1;
      either = restart == latch + result_clocks() + 1;
    end

    // the copy from the first clock that shows the first latch at the latest
    read_plan = latch + result_clocks() + ShowLag;
    if (kind == KindInPass) read_plan += latch_delay();
    if (read_plan < restart + 2 + read_waits) read_plan = restart + 2 + read_waits;
    read_copy_at(read_plan, ok, words, seen, status);
    if (!ok) begin
      release_copy();
      return;
    end
    placed = 1;
    if (kind == KindInPass && seen == copy_before && either) begin
      ndb_log::hit("cov_latch_waiting_dropped");
      ndb_log::info($sformatf("%s: latch dropped", what));
    end else begin
      expect_copy(seen, status, last, what);
      check_exp(words, source, ExpShift, first, last, what);
      if (kind == KindInPass && either) ndb_log::hit("cov_latch_waiting_kept");
    end
    env.apb.rd(AddrCovMissedCnt, missed);
    if (kind == KindSecond && !either && missed != 32'(second_kept))
      ndb_log::error($sformatf("%s: COV_MISSED_CNT %0d, the second latch %s", what, missed,
                               second_kept ? "kept" : "dropped"));
    if (kind != KindSecond && missed != 0)
      ndb_log::error($sformatf("%s: COV_MISSED_CNT %0d after one latch", what, missed));
    if (kind == KindSecond && !either) ndb_log::hit(second_kept ? "cov_second_latch_kept" :
                                                    "cov_second_latch_dropped");
    release_copy();

    // the new average runs from the first snapshot after the restart
    next_first = first_snapshot(restart + 1, new_source);
    last = next_first;
    while (input_clock(last, new_source) < ndb_log::cycle + 30) last += step;
    latch = input_clock(last, new_source) + LatchGap;
    write_at(AddrCmd, 32'(1) << CmdCovLatchLsb, latch, cmd_waits, written, ok);
    if (!written) begin
      ndb_log::error($sformatf("%s: no time left for the latch after the restart", what));
      return;
    end
    latch_done = env.apb.last_done;
    read_copy_at(latch_done + result_clocks() + ShowLag, ok, words, seen, status);
    if (!ok) begin
      release_copy();
      ndb_log::error($sformatf("%s: the read after the next latch missed its clock", what));
      return;
    end
    expect_copy(seen, status, last, {what, ", next latch"});
    check_exp(words, new_source, new_shift, next_first, last, {what, ", next latch"});
    release_copy();
  endtask
endclass
