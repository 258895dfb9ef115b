// Multi-chip tests of the distributed adaptation
class ndb_cas_adapt_tests extends ndb_cas_tests;
  localparam int PageCmdWaitLimit = 80;
  localparam int RunFreeze = 1;
  localparam int RunThaw = 2;
  localparam int AcqLen = 32;
  localparam int Delta = 32'h0010_0000;
  localparam int GuardOff = 32'hFFFF_FFFF;
  localparam int FullAux = 31;
  localparam int StatusFrozen = 1;
  localparam int StatusTripped = 4;

  // reset values of the new registers, from the register table of the specification
  localparam int SpecApplyLead = 96;
  localparam int SpecMergeTimeout = 112;
  localparam int SpecHoldTimeout = 224;

  // snapshots every 512 clocks, one per frame, 320 clocks after the frame start
  localparam int Interval = 512;
  localparam int SnapPhase = 320;

  int num_aux;
  real look_deg;
  longint cas_offset[MaxChips];
  longint snap_u;
  longint freeze_u;

  function new(ndb_cas_env env);
    super.new(env);
  endfunction

  task automatic run(string name);
    case (name)
      "cas_adapt": adapt();
      "cas_adapt_reset": adapt_reset();
      "cas_adapt_regs": adapt_regs();
      default: super.run(name);
    endcase
  endtask

  function int all_chips();
    return (1 << env.num_chips) - 1;
  endfunction

  function int all_beams();
    return (1 << env.num_beam) - 1;
  endfunction

  // Firmware's index of an instant on chip c, from the first chip's index and CAS_OFFSET
  function longint chip_index(int c, longint u);
    longint index;
    index = env.chips[0].index_of(u);
    for (int k = 1; k <= c; k++) index -= cas_offset[k];
    return index;
  endfunction

  // The next snapshot instant at or after u, at a phase of the frame
  function longint snap_after(longint u, longint phase = SnapPhase);
    longint frame;
    frame = u / FramePeriod * FramePeriod;
    return frame + phase >= u ? frame + phase : frame + FramePeriod + phase;
  endfunction

  task automatic learn_offsets();
    for (int k = 1; k < env.num_chips; k++) begin
      env.chips[k].read_offset(cas_offset[k]);
      ndb_casad_offset(k, cas_offset[k]);
    end
    for (int c = 0; c < env.num_chips; c++) begin
      ndb_casad_base(c, env.chips[c].index_offset);
      env.check(chip_index(c, env.cycle) == env.chips[c].index_of(env.cycle), $sformatf(
                "chip %0d: index %0d from CAS_OFFSET, %0d from FRAME_INDEX", c, chip_index(c, env.cycle),
                env.chips[c].index_of(env.cycle)));
    end
  endtask

  // Engine set-up

  function int commit_period(int b);
    return env.num_beam == 1 ? 1 : b;
  endfunction

  task automatic configure_engine(int c);
    for (int b = 0; b < env.num_beam; b++) begin
      logic [17:0] offset;
      offset = 18'(BeamStride * b);
      env.chips[c].apb.wr(AddrAdCfg + offset, 32'(num_aux | (commit_period(b) << 8) | (1 << 16)));
      env.chips[c].apb.wr(AddrAdStep + offset, 32'(3 | (6 << 4) | (7 << 12) | (0 << 16) | (4 << 24)));
      env.chips[c].apb.wr(AddrAdAcqLen + offset, 32'(AcqLen));
      env.chips[c].apb.wr(AddrAdDelta + offset, 32'(Delta));
      env.chips[c].apb.wr(AddrAdGuard + offset, 32'(GuardOff));
      ndb_casad_cfg(c, b, num_aux, commit_period(b), 3, 6, 7, 0, 4, AcqLen, Delta, GuardOff);
    end
  endtask

  task automatic write_pages(int c, bit mirror, int page = 0);
    for (int b = 0; b < env.num_beam; b++) begin
      for (int word = 0; word <= num_aux; word++) begin
        bit err;
        for (int k = 0; k < 4 * env.num_elem; k++)
          env.chips[c].apb.wr(WinStagingBase + 18'(4 * k), 32'(ndb_casad_page_word(c, word, k)));
        env.chips[c].apb.write(AddrPageCmd, 32'(word | (page << 8) | (b << 12)), err, 4'hF, PageCmdWaitLimit);
        if (err)
          ndb_log::error($sformatf("chip %0d: PAGE_CMD write of beam %0d page %0d word %0d got PSLVERR", c, b,
                                   page, word));
        else if (mirror && ndb_casad_model_page(c, b, page, word) != 0)
          ndb_log::error($sformatf("chip %0d: model refused the page write of beam %0d page %0d word %0d", c,
                                   b, page, word));
      end
    end
  endtask

  // Pages and engine registers of every chip, written on all chips at once
  task automatic setup_engines(int chips, bit mirror = 1);
    fork
      begin
        for (int c = 0; c < env.num_chips; c++) begin
          automatic int chip_id = c;
          if (chips[c])
            fork
              begin
                configure_engine(chip_id);
                write_pages(chip_id, mirror);
              end
            join_none
        end
        wait fork;
      end
    join
  endtask

  // Engine control of one beam at instant u on every chip in the mask
  task automatic engine_at(longint u, int chips, int beam, bit clear, int run);
    int op;
    op = int'(OpEngineCtl) | (beam << 4) | (int'(clear) << 7) | (run << 8);
    for (int c = 0; c < env.num_chips; c++) begin
      longint index;
      bit err;
      if (!chips[c]) continue;
      index = chip_index(c, u);
      env.chips[c].apb.wr(AddrCmdIndexLo, index[31:0]);
      env.chips[c].apb.wr(AddrCmdIndexHi, index[63:32]);
      env.chips[c].apb.write(AddrCmdOp, 32'(op), err);
      if (err) ndb_log::error($sformatf("chip %0d: engine-control push 0x%08h at %0d rejected", c, op, index));
      else if (ndb_cas_event(c, index, op) != 0)
        ndb_log::error($sformatf("chip %0d: chip model refused the event at %0d", c, index));
    end
    ndb_casad_event(2 * u, chips, beam, run, int'(clear), 0);
  endtask

  // SNAP_NEXT of the same instant and SNAP_INTERVAL on every chip in the mask
  task automatic snap_start(int chips, longint u);
    for (int c = 0; c < env.num_chips; c++) begin
      longint index;
      if (!chips[c]) continue;
      index = chip_index(c, u);
      env.chips[c].apb.wr(AddrSnapInterval, 32'(Interval));
      env.chips[c].apb.wr(AddrSnapNextLo, index[31:0]);
      env.chips[c].apb.wr(AddrSnapNextHi, index[63:32]);
      env.chips[c].apb.wr(AddrEngCtrl, 32'h1);
    end
  endtask

  // Common thaw with clear-wa of every beam on every chip at instant u
  task automatic common_thaw(longint u);
    for (int b = 0; b < env.num_beam; b++) engine_at(u, all_chips(), b, 1, RunThaw);
  endtask

  task automatic common_freeze(longint u);
    for (int b = 0; b < env.num_beam; b++) engine_at(u, all_chips(), b, 0, RunFreeze);
  endtask

  // Every beam of every chip in the mask shows the status bits, within limit clocks
  task automatic wait_status(int chips, int bits, int limit, string what);
    longint start_cycle;
    bit done;
    start_cycle = env.cycle;
    do begin
      done = 1;
      for (int c = 0; c < env.num_chips; c++) begin
        if (!chips[c]) continue;
        for (int b = 0; b < env.num_beam; b++) begin
          logic [31:0] status;
          env.chips[c].apb.rd(AddrAdStatus + 18'(BeamStride * b), status);
          if ((int'(status) & bits) != bits) done = 0;
        end
      end
      if (!done) env.clocks(16);
    end while (!done && env.cycle - start_cycle < limit);
    if (!done) ndb_log::error($sformatf("%s: not every beam shows status 0x%0h after %0d clocks", what, bits,
                                        limit));
    else ndb_log::info($sformatf("%s after %0d clocks", what, env.cycle - start_cycle));
  endtask

  // Bring-up, pages, random start weights, offsets, snapshots and the common thaw
  task automatic adapt_start(longint phase = SnapPhase);
    longint swap;
    longint thaw_u;
    look_deg = real'(env.rng.range(-300, 300)) / 10.0;
    num_aux = env.num_elem == 16 ? FullAux : 4 * env.num_elem - 1;
    if (ndb_casad_init(env.num_chips, env.num_elem, env.num_beam) != 0)
      ndb_log::error("adaptation model not built");
    if (ndb_casad_page(look_deg, num_aux) != num_aux) ndb_log::error("pages not built");
    start(-1);
    check_links();
    for (int c = 0; c < env.num_chips; c++) begin
      env.clear_cascade(c);
      env.chips[c].apb.wr(AddrIrqEnable, 32'(1) << IrqStatusCasFaultLsb);
    end
    learn_offsets();
    setup_engines(all_chips());
    swap = 0;
    env.load_weights(swap);
    thaw_u = swap + 200;
    snap_u = snap_after(thaw_u + 100, phase);
    snap_start(all_chips(), snap_u);
    ndb_casad_snap(2 * snap_u, Interval);
    common_thaw(thaw_u);
    ndb_log::info($sformatf("look %0.1f deg, %0d aux, thaw at %0d, first snapshot at %0d", look_deg, num_aux,
                            thaw_u, snap_u));
  endtask

  // Freezes every beam at a common instant and waits for it on every chip
  task automatic adapt_stop();
    freeze_u = env.cycle + 400;
    common_freeze(freeze_u);
    wait_status(all_chips(), StatusFrozen, 4000, "every beam frozen");
    env.wait_u(snap_after(freeze_u) + 600);
    ndb_casad_run(2 * (env.cycle - 200));
  endtask

  // Engine registers, AD_SWAP_INDEX and the active bank against the model,
  // read on every chip at once. Between snapshots the counters hold still
  // for about 290 clocks, too short for the active banks, which are read
  // only once the beams are frozen.
  task automatic check_engines(string when, bit weights = 1);
    fork
      begin
        for (int c = 0; c < env.num_chips; c++) begin
          automatic int chip_id = c;
          fork
            check_chip_engine(chip_id, when, weights);
          join_none
        end
        wait fork;
      end
    join
  endtask

  task automatic check_chip_engine(int c, string when, bit weights);
    for (int b = 0; b < env.num_beam; b++) begin
      int status, updates, commits, trips, faults, applied;
      int mask;
      logic [17:0] offset;
      logic [31:0] data;
      longint swap;
      offset = 18'(BeamStride * b);
      ndb_casad_status(c, b, status, updates, commits, trips, faults, applied);
      // the acquisition setting is the last chip's alone
      mask = c == env.num_chips - 1 ? 'hF : 'h7;
      env.chips[c].apb.rd(AddrAdStatus + offset, data);
      env.check((int'(data) & mask) == (status & mask), $sformatf(
                "chip %0d beam %0d %s: AD_STATUS 0x%0h, model 0x%0h", c, b, when, data, status));
      env.expect_counter(c, AddrAdUpdateCnt + offset, updates, $sformatf("AD_UPDATE_CNT[%0d] %s", b, when));
      env.expect_counter(c, AddrAdCommitCnt + offset, commits, $sformatf("AD_COMMIT_CNT[%0d] %s", b, when));
      env.expect_counter(c, AddrAdTripCnt + offset, trips, $sformatf("AD_TRIP_CNT[%0d] %s", b, when));
      env.check(ndb_casad_pending(c, b) == 0, $sformatf("chip %0d beam %0d %s: %0d model commits not live", c, b,
                                                      when, ndb_casad_pending(c, b)));
      env.check(ndb_casad_live(c, b) == commits, $sformatf(
                "chip %0d beam %0d %s: %0d commits went live, the model made %0d", c, b, when,
                ndb_casad_live(c, b), commits));
      if (ndb_casad_live(c, b) == 0) continue;
      env.chips[c].apb.rd64(AddrAdSwapIndexLo + offset, swap);
      env.check(swap == ndb_casad_last_swap(c, b), $sformatf(
                "chip %0d beam %0d %s: AD_SWAP_INDEX %0d, the last swap seen %0d", c, b, when, swap,
                ndb_casad_last_swap(c, b)));
      if (!weights) continue;
      for (int k = 0; k < 4 * env.num_elem; k++) begin
        env.chips[c].apb.rd(WinWeightActiveBase + 18'(4 * (64 * b + k)), data);
        if (data != 32'(ndb_casad_live_word(c, b, k))) begin
          ndb_log::error($sformatf("chip %0d beam %0d %s: active weight %0d 0x%08h, last commit 0x%08h", c, b,
                                   when, k, data, ndb_casad_live_word(c, b, k)));
          break;
        end
      end
    end
  endtask

  // Waits for the quiet clocks after a snapshot's updates and brings the model up to them
  task automatic settle();
    wait_quiet();
    ndb_casad_run(2 * (env.cycle - 300));
  endtask

  typedef struct {
    longint drop;
    longint stale;
    longint disagree;
    longint merge_timeout;
    longint late_update;
    longint hold_timeout;
    longint fault;
  } counts_t;

  function counts_t no_counts();
    counts_t counts;
    counts = '{0, 0, 0, 0, 0, 0, 0};
    return counts;
  endfunction

  task automatic expect_counts(int c, counts_t counts, string when, bit skip_drop = 0);
    if (!skip_drop) env.expect_counter(c, AddrCasRecDropCnt, counts.drop, {"CAS_REC_DROP_CNT ", when});
    env.expect_counter(c, AddrCasStaleCnt, counts.stale, {"CAS_STALE_CNT ", when});
    env.expect_counter(c, AddrCasDisagreeCnt, counts.disagree, {"CAS_DISAGREE_CNT ", when});
    env.expect_counter(c, AddrCasMergeTimeoutCnt, counts.merge_timeout, {"CAS_MERGE_TIMEOUT_CNT ", when});
    env.expect_counter(c, AddrCasLateUpdateCnt, counts.late_update, {"CAS_LATE_UPDATE_CNT ", when});
    env.expect_counter(c, AddrCasHoldTimeoutCnt, counts.hold_timeout, {"CAS_HOLD_TIMEOUT_CNT ", when});
    env.expect_counter(c, AddrCasFaultCnt, counts.fault, {"CAS_FAULT_CNT ", when});
  endtask

  task automatic expect_fault_irq(int c, bit expected, string when);
    logic [31:0] status;
    env.chips[c].apb.rd(AddrIrqStatus, status);
    env.check(status[IrqStatusCasFaultLsb] == expected, $sformatf(
              "chip %0d %s: IRQ_STATUS.CAS_FAULT %0b, expected %0b", c, when, status[IrqStatusCasFaultLsb],
              expected));
  endtask

  task automatic clear_adapt_counts(int c);
    env.chips[c].apb.wr(AddrCasRecDropCnt, 0);
    env.chips[c].apb.wr(AddrCasStaleCnt, 0);
    env.chips[c].apb.wr(AddrCasDisagreeCnt, 0);
    env.chips[c].apb.wr(AddrCasMergeTimeoutCnt, 0);
    env.chips[c].apb.wr(AddrCasLateUpdateCnt, 0);
    env.chips[c].apb.wr(AddrCasHoldTimeoutCnt, 0);
    env.chips[c].apb.wr(AddrCasFaultCnt, 0);
    env.chips[c].apb.wr(AddrIrqStatus, (32'(1) << IrqStatusCasFaultLsb) | (32'hF << IrqStatusGuardTripLsb));
  endtask

  task automatic wait_snapshots(longint count);
    env.wait_u(snap_u + count * Interval + 600, int'(count * Interval) + 20000);
  endtask

  function void report_run();
    for (int b = 0; b < env.num_beam; b++)
      ndb_log::info($sformatf("beam %0d: K = %0d, %0d commits live on chip 0", b, commit_period(b) + 1,
                              ndb_casad_live(0, b)));
    ndb_log::info($sformatf("%0d model snapshots, commits live %0d to %0d samples after their snapshot",
                            ndb_casad_snapshots(), ndb_casad_lead(0), ndb_casad_lead(1)));
  endfunction

  // Every chip adapts through the links from a random start, with every beat,
  // commit and swap instant checked against the chained model
  task automatic adapt();
    localparam int Snapshots = 40;
    env.max_cycles = 400000;
    adapt_start();
    wait_snapshots(Snapshots);
    adapt_stop();

    check_engines("after the run");
    for (int c = 0; c < env.num_chips; c++) begin
      expect_clean(c);
      expect_counts(c, no_counts(), "after a clean run");
      expect_fault_irq(c, 0, "after a clean run");
      env.expect_counter(c, AddrSnapDropCnt, 0, "SNAP_DROP_CNT");
      env.expect_counter(c, AddrLateCmdCnt, 0, "LATE_CMD_CNT");
      for (int b = 0; b < env.num_beam; b++)
        env.check(ndb_casad_live(c, b) >= Snapshots / (commit_period(b) + 1) - 2, $sformatf(
                  "chip %0d beam %0d: only %0d commits live in %0d snapshots", c, b, ndb_casad_live(c, b),
                  Snapshots));
      env.check(env.chips[c].checked > Snapshots * Interval / 2, $sformatf(
                "chip %0d: only %0d beats checked", c, env.chips[c].checked));
    end
    report_run();
  endtask

  // Soft reset and then rst_n of one chip during adaptation: every adapting
  // beam trips on every chip, and the chain adapts again after a common thaw
  task automatic adapt_reset();
    localparam int Before = 10;
    localparam int After = 8;
    int r;
    int last;
    longint reset_u;
    longint rejoin;
    longint thaw_u;
    longint voids;
    counts_t counts[MaxChips];
    env.max_cycles = 600000;

    // each merge waits 48 clocks longer than the one before, so that a
    // time-out void from the chip before reaches it before its own time-out.
    // HOLD covers the last chip's MERGE plus CAS_APPLY_LEAD on every chip.
    for (int c = 0; c < env.num_chips; c++)
      env.cas_timeout[c] = {16'(SpecHoldTimeout + 48 * env.num_chips),
                            16'(SpecMergeTimeout + 48 * (c > 0 ? c - 1 : 0))};
    adapt_start();
    last = env.num_chips - 1;
    r = env.num_chips == 2 ? 0 : 1;
    wait_snapshots(Before);
    for (int c = 0; c < env.num_chips; c++) clear_adapt_counts(c);
    settle();
    check_engines("before the soft reset", 0);

    // soft reset between two snapshots, once every update is written back
    voids = ndb_casad_voids();
    wait_quiet();
    reset_u = env.cycle;
    ndb_casad_void(2 * reset_u, 2 * (reset_u + 100 * FramePeriod));
    env.soft_reset_all(1 << r);
    env.clocks(600);
    env.release_all(1 << r, 0);
    rejoin = env.chips[r].ranges[$].start;
    ndb_casad_void_end(2 * rejoin);
    ndb_casad_trip(2 * rejoin, 2 * (rejoin + 4 * FramePeriod), r);
    ndb_log::info($sformatf("chip %0d: soft reset at %0d, rejoined at %0d", r, reset_u, rejoin));
    wait_status(all_chips(), StatusFrozen | StatusTripped, 8000, "every beam tripped after the soft reset");
    env.wait_u(env.cycle + 600);
    ndb_casad_run(2 * (env.cycle - 200));
    voids = ndb_casad_voids() - voids;
    ndb_log::info($sformatf("%0d snapshots void while chip %0d was away", voids, r));
    check_trip("after the soft reset");

    // the records of the void snapshots time out at the next merge, and the
    // chip before the reset one gives up its passes of them
    for (int c = 0; c < env.num_chips; c++) counts[c] = no_counts();
    counts[last].fault = env.num_beam;
    counts[r + 1].merge_timeout = voids * env.num_beam;
    if (r > 0) counts[r - 1].hold_timeout = voids * env.num_beam;
    for (int c = 0; c < env.num_chips; c++) expect_counts(c, counts[c], "after the soft reset", c == r);

    // common thaw, then adaptation again
    for (int c = 0; c < env.num_chips; c++) clear_adapt_counts(c);
    thaw_u = env.cycle + 400;
    common_thaw(thaw_u);
    env.wait_u(snap_after(thaw_u) + After * Interval + 600);
    settle();
    check_engines("after the thaw", 0);
    for (int c = 0; c < env.num_chips; c++) expect_counts(c, no_counts(), "after the thaw");

    // rst_n of the same chip: its beams are frozen and marked, so its
    // records are trip requests, which no merge counts as a disagreement
    reset_hard(r);
    wait_status(all_chips(), StatusFrozen | StatusTripped, 12000, "every beam tripped after rst_n");
    env.wait_u(env.cycle + 600);
    ndb_casad_run(2 * (env.cycle - 200));
    check_trip("after rst_n", r);
    for (int c = 0; c < env.num_chips; c++)
      env.expect_counter(c, AddrCasDisagreeCnt, 0, "CAS_DISAGREE_CNT after rst_n of a chip");
    env.expect_counter(last, AddrCasFaultCnt, env.num_beam, "CAS_FAULT_CNT after rst_n of a chip");
    ndb_log::info("after rst_n only the disagreement and fault counts are checked, the time-outs depend on where the reset chip's first snapshot falls");

    thaw_u = env.cycle + 400;
    common_thaw(thaw_u);
    env.wait_u(snap_after(thaw_u) + After * Interval + 600);
    adapt_stop();
    check_engines("after the thaw that follows rst_n");
    report_run();
  endtask

  // A clock between two snapshots, well after every update of the earlier one
  task automatic wait_quiet();
    while (env.cycle % FramePeriod != (SnapPhase + 440) % FramePeriod) env.clocks(1);
  endtask

  // Every beam of every chip tripped, the cascade fault raised on the last
  // chip, and a guard commit live on every chip but one whose beams were
  // already frozen, whose shadow belongs to firmware
  task automatic check_trip(string when, int frozen_chip = -1);
    int last;
    last = env.num_chips - 1;
    check_engines(when);
    for (int c = 0; c < env.num_chips; c++) begin
      logic [31:0] status;
      env.chips[c].apb.rd(AddrIrqStatus, status);
      env.check(int'(status[IrqStatusGuardTripLsb+:4]) == all_beams(), $sformatf(
                "chip %0d %s: IRQ_STATUS.GUARD_TRIP 0x%0h, expected 0x%0h", c, when,
                status[IrqStatusGuardTripLsb+:4], all_beams()));
      expect_fault_irq(c, c == last, when);
      for (int b = 0; b < env.num_beam; b++) begin
        if (c == frozen_chip)
          env.check(ndb_casad_guard_live(c, b) == 0, $sformatf(
                    "chip %0d beam %0d %s: a guard commit went live on a frozen beam", c, b, when));
        else
          env.check(ndb_casad_guard_live(c, b) > 0, $sformatf("chip %0d beam %0d %s: no guard commit went live",
                                                             c, b, when));
      end
    end
    env.check(env.chips[last].apb_vif.irq == 1'b1, $sformatf(
              "%s: irq of the last chip low with CAS_FAULT enabled", when));
    if (frozen_chip < 0)
      env.check(ndb_casad_trip_snapshots() > 0, $sformatf("%s: the model saw no tripping snapshot", when));
  endtask

  // rst_n of chip r while the others adapt, and its rejoin
  task automatic reset_hard(int r);
    ndb_cas_chip chip;
    longint rejoin;
    longint reset_u;
    longint first_snap;
    chip = env.chips[r];
    wait_quiet();
    reset_u = env.cycle;
    ndb_casad_void(2 * reset_u, 2 * (reset_u + 100 * FramePeriod));
    chip.lane_vif.rst_n = 1'b0;
    chip.feed_to(env.cycle);
    chip.stop_range(env.cycle);
    chip.index_known = 0;
    ndb_cas_reset_chip(r);
    ndb_casad_reset_counts(r);

    // rst_n leaves every beam frozen on page 0 with wa cleared
    for (int b = 0; b < env.num_beam; b++) ndb_casad_event(2 * reset_u, 1 << r, b, RunFreeze, 1, 0);
    env.clocks(100);
    rejoin_chip(r, SnapPhase, rejoin, first_snap);
    ndb_log::info($sformatf("chip %0d: rst_n at %0d, rejoined at %0d, first snapshot at %0d", r, reset_u,
                            rejoin, first_snap));
  endtask

  // Firmware brings chip r back from rst_n in a soft reset with its role,
  // lag, engine registers and pages, and starts its snapshots at the given
  // phase of the chain's frames once the hops have learnt its offset
  task automatic rejoin_chip(int r, longint phase, output longint rejoin, output longint first_snap);
    ndb_cas_chip chip;
    longint frame_index;
    chip = env.chips[r];
    chip.lane_vif.rst_n = 1'b1;
    chip.release_cycle = env.cycle;
    env.clocks(4);
    env.configure(r, chip.lag);
    chip.apb.wr(AddrIrqEnable, 32'(1) << IrqStatusCasFaultLsb);
    // the model's pages of the chip are the ones written here
    setup_engines(1 << r, 0);
    env.release_all(1 << r, 0);
    rejoin = chip.ranges[$].start;
    while (env.cycle < rejoin + 64) env.clocks(1);
    chip.apb.rd64(AddrFrameIndexLo, frame_index);
    chip.index_offset = frame_index - 2 * rejoin;
    chip.fed_u = rejoin - 1;
    chip.index_known = 1;
    learn_offsets();

    first_snap = snap_after(env.cycle + 200, phase);
    snap_start(1 << r, first_snap);
    ndb_casad_void_end(2 * first_snap);
  endtask

  // Reset values, read-back, counters, interrupt bit and counter clear of the
  // new registers. A trip request put on the last chip's cas_in times out
  // alone at its merge and trips the beam, which raises CAS_FAULT.
  task automatic adapt_regs();
    int delay[MaxChips];
    int last;
    longint at;
    logic [31:0] data;
    logic [31:0] words[8];
    last = env.num_chips - 1;
    foreach (delay[c]) delay[c] = 0;
    env.power_on(delay);

    for (int c = 0; c < env.num_chips; c++) begin
      env.chips[c].apb.rd(AddrCasApplyLead, data);
      env.check(data == 32'(SpecApplyLead) && data == ResetCasApplyLead, $sformatf(
                "chip %0d: CAS_APPLY_LEAD resets to 0x%08h, expected %0d", c, data, SpecApplyLead));
      env.chips[c].apb.rd(AddrCasTimeout, data);
      env.check(data == {16'(SpecHoldTimeout), 16'(SpecMergeTimeout)} && data == ResetCasTimeout, $sformatf(
                "chip %0d: CAS_TIMEOUT resets to 0x%08h, expected HOLD %0d and MERGE %0d", c, data,
                SpecHoldTimeout, SpecMergeTimeout));
      expect_counts(c, no_counts(), "after rst_n");
      env.chips[c].apb.rd(AddrIrqStatus, data);
      env.check(data[IrqStatusCasFaultLsb] == 1'b0, $sformatf("chip %0d: IRQ_STATUS.CAS_FAULT set after rst_n", c));
      env.chips[c].apb.rd(AddrIrqEnable, data);
      env.check(data == 32'(ResetIrqEnable), $sformatf("chip %0d: IRQ_ENABLE 0x%08h after rst_n", c, data));
    end

    // read-back of random values in soft reset, reserved bits of
    // CAS_APPLY_LEAD read zero, and a change outside soft reset is refused
    for (int c = 0; c < env.num_chips; c++) env.chips[c].soft_reset(1);
    for (int i = 0; i < 8; i++) begin
      int c;
      logic [31:0] lead;
      logic [31:0] timeout;
      c = env.rng.range(0, env.num_chips - 1);
      lead = env.rng.next();
      timeout = env.rng.next();
      env.chips[c].apb.wr(AddrCasApplyLead, lead);
      env.chips[c].apb.wr(AddrCasTimeout, timeout);
      env.chips[c].apb.rd(AddrCasApplyLead, data);
      env.check(data == {16'h0, lead[15:0]}, $sformatf("chip %0d: CAS_APPLY_LEAD wrote 0x%08h, read 0x%08h", c,
                                                      lead, data));
      env.chips[c].apb.rd(AddrCasTimeout, data);
      env.check(data == timeout, $sformatf("chip %0d: CAS_TIMEOUT wrote 0x%08h, read 0x%08h", c, timeout, data));
    end
    for (int c = 0; c < env.num_chips; c++) begin
      bit err;
      env.chips[c].apb.wr(AddrCasApplyLead, 32'(SpecApplyLead));
      env.chips[c].apb.wr(AddrCasTimeout, {16'(SpecHoldTimeout), 16'(SpecMergeTimeout)});
      env.chips[c].soft_reset(0);
      env.chips[c].apb.write(AddrCasApplyLead, 32'(SpecApplyLead + 1), err);
      env.check(err, $sformatf("chip %0d: CAS_APPLY_LEAD changed outside soft reset without PSLVERR", c));
      env.chips[c].apb.write(AddrCasTimeout, {16'(SpecHoldTimeout), 16'(SpecMergeTimeout + 1)}, err);
      env.check(err, $sformatf("chip %0d: CAS_TIMEOUT changed outside soft reset without PSLVERR", c));
      env.chips[c].apb.rd(AddrCasApplyLead, data);
      env.check(data == 32'(SpecApplyLead), $sformatf("chip %0d: CAS_APPLY_LEAD 0x%08h after a refused write", c,
                                                      data));
      env.chips[c].apb.rd(AddrCasTimeout, data);
      env.check(data == {16'(SpecHoldTimeout), 16'(SpecMergeTimeout)}, $sformatf(
                "chip %0d: CAS_TIMEOUT 0x%08h after a refused write", c, data));
    end

    // a chain with every beam frozen, then a trip request for beam 0 at the last chip
    env.bring_up();
    env.scoring = 0;
    for (int c = 0; c < env.num_chips; c++) env.clear_cascade(c);
    trip_request(0, 28'h0123_456, words);
    at = env.cycle + 10;
    for (int i = 0; i < 8; i++) put_rec(last, at + i, {3'(i), words[i][28:0]});
    env.clocks(SpecMergeTimeout + 2 * SpecApplyLead + 400);

    env.expect_counter(last, AddrCasFaultCnt, 1, "CAS_FAULT_CNT after a trip request");
    env.expect_counter(last, AddrCasMergeTimeoutCnt, 1, "CAS_MERGE_TIMEOUT_CNT after a record alone");
    env.chips[last].apb.rd(AddrIrqStatus, data);
    env.check(data[IrqStatusCasFaultLsb] == 1'b1, "last chip: IRQ_STATUS.CAS_FAULT not set by a trip request");
    env.check(env.chips[last].apb_vif.irq == 1'b0, "last chip: irq high with IRQ_ENABLE zero");
    for (int c = 0; c < last; c++) begin
      env.expect_counter(c, AddrCasFaultCnt, 0, "CAS_FAULT_CNT of a chip that is not last");
      expect_fault_irq(c, 0, "a chip that is not last");
    end
    // the beam is frozen on every chip, so the trip writes no guard commit
    for (int c = 0; c < env.num_chips; c++) begin
      longint swap;
      env.expect_counter(c, AddrAdTripCnt, 1, "AD_TRIP_CNT[0] after the trip update");
      env.expect_counter(c, AddrAdCommitCnt, 0, "AD_COMMIT_CNT[0] after a trip of a frozen beam");
      env.chips[c].apb.rd64(AddrAdSwapIndexLo, swap);
      env.check(swap == -1, $sformatf("chip %0d: AD_SWAP_INDEX[0] %0d after a trip of a frozen beam, no swap expected",
                                      c, swap));
      env.chips[c].apb.rd(AddrAdStatus, data);
      env.check(data[2] == 1'b1 && data[0] == 1'b1, $sformatf("chip %0d: AD_STATUS[0] 0x%0h after the trip update",
                                                             c, data));
    end

    // enable, W1C, and a write of zero that changes nothing
    env.chips[last].apb.wr(AddrIrqEnable, 32'(1) << IrqStatusCasFaultLsb);
    env.clocks(2);
    env.check(env.chips[last].apb_vif.irq == 1'b1, "last chip: irq low with CAS_FAULT pending and enabled");
    env.chips[last].apb.rd(AddrIrqEnable, data);
    env.check(data == 32'(1) << IrqStatusCasFaultLsb, $sformatf("last chip: IRQ_ENABLE read 0x%08h", data));
    env.chips[last].apb.wr(AddrIrqStatus, ~(32'(1) << IrqStatusCasFaultLsb));
    env.chips[last].apb.rd(AddrIrqStatus, data);
    env.check(data[IrqStatusCasFaultLsb] == 1'b1, "last chip: IRQ_STATUS.CAS_FAULT not set after a write of zero to it");
    env.chips[last].apb.wr(AddrIrqStatus, 32'(1) << IrqStatusCasFaultLsb);
    env.chips[last].apb.rd(AddrIrqStatus, data);
    env.check(data[IrqStatusCasFaultLsb] == 1'b0, "last chip: IRQ_STATUS.CAS_FAULT not cleared by W1C");
    env.clocks(2);
    env.check(env.chips[last].apb_vif.irq == 1'b0, "last chip: irq high after CAS_FAULT was cleared");

    // a damaged word counts in CAS_REC_DROP_CNT, then every counter clears on a write
    put_rec(last, env.cycle + 10, {3'd0, 1'b0, 28'h5});
    env.clocks(40);
    env.expect_counter(last, AddrCasRecDropCnt, 1, "CAS_REC_DROP_CNT after a word outside a record");
    env.chips[last].apb.wr(AddrCasFaultCnt, 32'hFFFF_FFFF);
    env.chips[last].apb.wr(AddrCasMergeTimeoutCnt, 0);
    env.chips[last].apb.wr(AddrCasRecDropCnt, 32'h1);
    expect_counts(last, no_counts(), "after clearing by write");
    env.chips[last].apb.rd(AddrIrqStatus, data);
    env.check(data[IrqStatusCasLinkErrLsb] == 1'b1, "last chip: the counts raised no CAS_LINK_ERR");
    ndb_log::info("stale, disagreement, late-update and hold time-out counts are not produced here, so their clear is not exercised");
  endtask

  // Words of a trip request record (FAULT and VOID) of a beam, START in bit 28, SEQ left to the caller
  function void trip_request(int beam, logic [27:0] snap, output logic [31:0] words[8]);
    foreach (words[i]) words[i] = '0;
    words[0] = 32'h1000_0000 | 32'(1 << 5) | 32'(1 << 2) | 32'(beam);
    words[1] = {4'h0, snap};
  endfunction
endclass
