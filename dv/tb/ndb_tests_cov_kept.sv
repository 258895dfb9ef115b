// Covariance restarts: a block kept over a second restart, latch requests at a restart

class ndb_tests_cov_kept extends ndb_tests_cov_switch;
  localparam int ExpShift = 3;
  localparam int OtherShift = 4;
  localparam int ExpCfg = 1 | 2 | (ExpShift << 8);
  localparam int ExpOtherCfg = 1 | 2 | (OtherShift << 8);
  // Calibrated blocks of eight snapshots, so the setup gives no result soon
  localparam int CalLongCfg = CalCfg | (3 << 4);
  // A calibrated snapshot of the raw block's sample, six clocks after it
  localparam int CalDelay = 6;
  // A WIN_COV read acts in clock W - 3
  localparam int ReadLag = 3;
  localparam int LatchClocks = 21;
  localparam int QuietClocks = 200;
  localparam int NumBlockCases = 7;
  localparam int NumLatchCases = 6;

  typedef struct {
    int switch_at;
    int second_at;
    int second_cfg;
    int read_lag;
  } block_case_t;

  typedef struct {
    int latch_at;
    int second_at;
    int restart_at;
    bit kept;
  } latch_case_t;

  function new(ndb_env env);
    super.new(env);
  endfunction

  static task automatic dispatch(input ndb_env env, input string name, output bit found);
    ndb_tests_cov_kept tests;
    tests = new(env);
    found = 1;
    case (name)
      "cov_restart_block": tests.cov_restart_block();
      "cov_restart_latch": tests.cov_restart_latch();
      default: found = 0;
    endcase
  endtask

  function block_case_t block_case(int switch_at, int second_at, int second_cfg, int read_lag);
    block_case_t c;
    c.switch_at = switch_at;
    c.second_at = second_at;
    c.second_cfg = second_cfg;
    c.read_lag = read_lag;
    return c;
  endfunction

  function latch_case_t latch_case(int latch_at, int second_at, int restart_at, bit kept);
    latch_case_t c;
    c.latch_at = latch_at;
    c.second_at = second_at;
    c.restart_at = restart_at;
    c.kept = kept;
    return c;
  endfunction

  // Writes a register so that the access completes in clock plan, or reports
  // the clock it did complete in
  task automatic write_at(input logic [17:0] addr, input int value, input longint plan,
                          inout int waits, output bit placed);
    env.clocks(int'(plan - 1 - waits - ndb_log::cycle));
    env.apb.wr(addr, value);
    placed = env.apb.last_done == plan;
    if (!placed) waits = env.apb.last_waits;
  endtask

  // Block mode: a raw block of one snapshot ends at t0, COV_CFG switches to
  // the calibrated source (still one snapshot a block) in t0 + switch_at, and
  // a second write in t0 + second_at restarts again while the calibrated
  // block of the same sample waits for the raw block's pass. The calibrated
  // block must still end in F = t0 + 42, so a read acting in F + 1 holds it
  // and a read acting in F holds the raw block and misses it.

  task automatic cov_restart_block();
    block_case_t cases[NumBlockCases];
    bit placed;
    cases = '{
        block_case(1, 9, CalLongCfg, ReadLag + 1),
        block_case(3, 14, CalLongCfg, ReadLag + 1),
        block_case(5, 20, RawCfg, ReadLag + 1),
        block_case(2, 0, 0, ReadLag + 1),
        block_case(4, 12, CalLongCfg, ReadLag),
        block_case(1, 0, 0, ReadLag),
        block_case(5, 0, 0, ReadLag + 1)
    };
    start_raw_blocks(80000);

    foreach (cases[i]) begin
      placed = 0;
      for (int attempt = 0; attempt < Attempts && !placed; attempt++)
        restart_block_case(cases[i], placed);
      if (!placed)
        ndb_log::error($sformatf("block case %0d could not be placed in %0d attempts", i, Attempts));
    end
    env.check_no_loss();
  endtask

  task automatic restart_block_case(input block_case_t c, output bit placed);
    logic [31:0] words[CovWords];
    logic [31:0] status;
    logic [31:0] missed;
    longint now;
    longint snap;
    longint t0;
    longint finish;
    longint read_plan;
    longint last;
    bit expect_cal;
    string source_name;
    string what;
    placed = 0;
    what = $sformatf("switch at t0 + %0d", c.switch_at);
    if (c.second_at > 0)
      what = {what, $sformatf(", second write 0x%0h at t0 + %0d", c.second_cfg, c.second_at)};
    what = {what, c.read_lag > ReadLag ? ", read acting in F + 1" : ", read acting in F"};

    env.apb.wr(AddrCovCfg, RawCfg);
    cfg_waits = env.apb.last_waits;
    index_now(now);
    snap = (now / Step + 3) * Step;
    t0 = env.sb.clock_of(snap);
    // F = max(t, F') + 21 with t = t0 + 6 and the raw block's F' = t0 + 21
    finish = t0 + ResultClocks + ResultClocks;
    read_plan = finish + c.read_lag;

    write_at(AddrCovCfg, CalCfg, t0 + c.switch_at, cfg_waits, placed);
    if (placed && c.second_at > 0)
      write_at(AddrCovCfg, c.second_cfg, t0 + c.second_at, cfg_waits, placed);
    if (!placed) begin
      ndb_log::info($sformatf("%s: a COV_CFG write missed its clock, tried again", what));
      return;
    end

    env.apb.wr(AddrCovMissedCnt, 0);
    env.clocks(int'(read_plan - 1 - read_waits - ndb_log::cycle));
    env.apb.rd(WinCovBase, words[0]);
    if (env.apb.last_done != read_plan) begin
      ndb_log::info($sformatf("%s: first WIN_COV read completed at t0 + %0d, tried again", what,
                              env.apb.last_done - t0));
      read_waits = env.apb.last_waits;
      release_cov();
      placed = 0;
      return;
    end
    ndb_log::hit($sformatf("cov_restart_block_lag_%0d", c.read_lag));

    // the result of F is missed only by a read that acts in F
    expect_cal = c.read_lag > ReadLag;
    source_name = expect_cal ? "calibrated" : "raw";
    env.apb.rd(AddrCovMissedCnt, missed);
    if (missed != (expect_cal ? 0 : 1))
      ndb_log::error($sformatf("%s: COV_MISSED_CNT %0d after the first WIN_COV read, expected %0d",
                               what, missed, expect_cal ? 0 : 1));
    env.apb.rd(AddrCovStatus, status);
    if (status[1:0] != 2'b11)
      ndb_log::error($sformatf("%s: COV_STATUS 0x%08h, expected HELD and VALID", what, status));
    env.apb.rd64(AddrCovIndexLo, last);
    if (last != snap)
      ndb_log::error($sformatf("%s: COV_INDEX %0d, expected %0d", what, last, snap));
    for (int w = 1; w < CovWords; w++) env.apb.rd(WinCovBase + 18'(4 * w), words[w]);
    if (ndb_cal_cov_block(expect_cal ? SourceCal : SourceRaw, Interval, 0, snap) != 0)
      ndb_log::error($sformatf("%s: the model has no record of snapshot %0d", what, snap));
    else if (compare_cov(words, what) == 0)
      ndb_log::info($sformatf("%s: %s block at %0d exact in all %0d words", what,
                              source_name, snap, CovWords));
    release_cov();
  endtask

  // Exponential mode: a latch whose pass has not started by the restart
  // clock R is dropped, one that started by then latches the old estimate.
  // The latch written in t0 + 2 waits for the pass of snapshot t0 and starts
  // in t0 + 19, so a restart in t0 + 18 drops it and one in t0 + 19 keeps it.
  // A second latch behind one in t0 + 26 waits for that pass to end in
  // t0 + 47, so a restart before then drops the second and keeps the first.

  task automatic cov_restart_latch();
    latch_case_t cases[NumLatchCases];
    bit placed;
    cases = '{
        latch_case(2, 0, 8, 0),
        latch_case(2, 0, 18, 0),
        latch_case(2, 0, 19, 1),
        latch_case(26, 0, 29, 1),
        latch_case(26, 29, 32, 1),
        latch_case(26, 29, 46, 1)
    };
    start_stream(60000);
    env.apb.wr(AddrCovInterval, Interval);
    env.apb.wr(AddrCovCfg, ExpOtherCfg);
    cfg_waits = env.apb.last_waits;
    foreach (cases[i]) begin
      placed = 0;
      for (int attempt = 0; attempt < Attempts && !placed; attempt++)
        restart_latch_case(cases[i], placed);
      if (!placed)
        ndb_log::error($sformatf("latch case %0d could not be placed in %0d attempts", i, Attempts));
    end
    env.check_no_loss();
  endtask

  task automatic restart_latch_case(input latch_case_t c, output bit placed);
    logic [31:0] words[CovWords];
    logic [31:0] irq;
    logic [31:0] missed;
    longint now;
    longint enabled;
    longint first;
    longint snap;
    longint t0;
    longint index_before;
    longint last;
    int latch_waits;
    string what;
    placed = 0;
    what = $sformatf("latch at t0 + %0d", c.latch_at);
    if (c.second_at > 0) what = {what, $sformatf(", second latch at t0 + %0d", c.second_at)};
    what = {what, $sformatf(", restart at t0 + %0d", c.restart_at)};

    // a fresh estimate, four snapshots before the one of the case
    env.apb.wr(AddrCovCfg, ExpCfg);
    enabled = env.apb.last_done;
    index_now(now);
    first = snap_from(enabled + 1);
    snap = first + 4 * Step;
    t0 = env.sb.clock_of(snap);
    env.apb.wr(AddrCovMissedCnt, 0);
    clear_irq(IrqCovReady);
    env.apb.rd64(AddrCovIndexLo, index_before);

    latch_waits = cfg_waits;
    write_at(AddrCmd, 32'h4, t0 + c.latch_at, latch_waits, placed);
    if (placed && c.second_at > 0) write_at(AddrCmd, 32'h4, t0 + c.second_at, latch_waits, placed);
    if (placed) write_at(AddrCovCfg, ExpOtherCfg, t0 + c.restart_at, cfg_waits, placed);
    if (!placed) begin
      ndb_log::info($sformatf("%s: a write missed its clock, tried again", what));
      env.clocks(QuietClocks);
      return;
    end
    ndb_log::hit($sformatf("cov_restart_latch_%s", c.kept ? "kept" : "dropped"));

    env.clocks(int'(t0 + c.latch_at + LatchClocks + QuietClocks - ndb_log::cycle));
    env.apb.rd(AddrIrqStatus, irq);
    env.apb.rd(AddrCovMissedCnt, missed);
    if (missed != 0) ndb_log::error($sformatf("%s: COV_MISSED_CNT %0d", what, missed));
    if (!c.kept) begin
      env.apb.rd64(AddrCovIndexLo, last);
      if (irq[IrqCovReady] || last != index_before)
        ndb_log::error($sformatf("%s: dropped latch gave a result, COV_READY %0d, COV_INDEX %0d (%0d before)",
                                 what, irq[IrqCovReady], last, index_before));
      else ndb_log::info($sformatf("%s: no result and none missed", what));
      return;
    end

    if (!irq[IrqCovReady]) begin
      ndb_log::error($sformatf("%s: kept latch gave no result", what));
      return;
    end
    read_cov(words, last);
    release_cov();
    if (last != snap)
      ndb_log::error($sformatf("%s: COV_INDEX %0d, expected %0d", what, last, snap));
    else if (ndb_cal_cov_exp(SourceRaw, Interval, ExpShift, first, snap) != 0)
      ndb_log::error($sformatf("%s: snapshots %0d to %0d not recorded", what, first, snap));
    else if (compare_cov(words, what) == 0)
      ndb_log::info($sformatf("%s: estimate of snapshots %0d to %0d exact", what, first, snap));
  endtask

  // First raw snapshot at the estimator input in clock from or later
  function longint snap_from(longint from);
    longint n;
    n = (env.sb.index_at(from) / Step) * Step;
    while (env.sb.clock_of(n) < from) n += Step;
    return n;
  endfunction
endclass
