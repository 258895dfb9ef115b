// Top-level test of soft resets from the shortest the APB allows upward
import "DPI-C" function void ndb_cal_cov_clear(longint index);
import "DPI-C" function int ndb_cal_record_flushed(
  longint index,
  longint u,
  longint end_index
);
import "DPI-C" function longint ndb_cal_cov_first_block(
  int interval,
  int log2_block,
  longint from,
  longint limit
);
import "DPI-C" function longint ndb_cal_cov_exp_cleared(
  int source,
  int interval,
  int shift,
  longint last
);

class ndb_tests_soft extends ndb_tests_cal;
  localparam int Interval = 6;
  localparam longint Step = 64'd1 << (Interval + 1);
  localparam int Log2Block = 2;
  localparam longint BlockSamples = Step << Log2Block;
  localparam int ExpShift = 3;
  localparam int FramePeriod = 64;
  localparam int ReleaseDelay = 2;
  localparam int IgnoreClocks = 16;
  localparam int IrqAligned = 7;
  localparam int IrqLaneError = 5;
  localparam int ModeBlock = 0;
  localparam int ModeExp = 1;

  // The soft reset starts in clock S, so the last beat the beam output may
  // take is the one offered in S - 1, which shows at the port in clock S
  localparam int EndSlack = 0;

  // Lane data kept off full scale around S, because the specification does
  // not say whether the beats inside the datapath then count in OVR_CNT
  localparam int QuietBefore = 40;
  localparam int QuietAfter = 8;
  localparam real QuietAmplitude = 1500.0;

  // Clocks from S to the end of the clearing write, each case in turn. The
  // spread cases come first, then the short ones after a calibrated snapshot.
  localparam int NumSpread = 18;
  localparam int NumAfterSnap = 12;
  localparam int NumCases = NumSpread + NumAfterSnap;
  localparam int Lengths[NumCases] = '{
      3, 3, 3, 3, 4, 5, 6, 7, 8, 10, 12, 14, 16, 18, 20, 24, 32, 48,
      3, 3, 3, 3, 3, 4, 4, 4, 5, 5, 3, 3
  };

  // Clocks from the snapshot sample at the ingest output to S
  localparam int SnapToStart[NumAfterSnap] = '{1, 2, 3, 4, 5, 1, 2, 3, 1, 2, 1, 2};

  // Block cases with S from 4 clocks before to 28 clocks after the last
  // snapshot sample of a block, raw and calibrated in turn, then exponential
  // cases with a CMD.COV_LATCH that completes a few clocks before S. The
  // offsets 21, 22, 27 and 28 lie on either side of the last clock at which
  // a block result is kept at full size. Their soft resets are long enough
  // to read the covariance state inside them.
  localparam int NumEnd = 16;
  localparam int EndOffsets[NumEnd] = '{-4, -1, 0, 1, 2, 3, 5, 7, 21, 13, 16, 19, 22, 27, 28, 28};
  localparam int NumLatch = 3;
  localparam int LatchLeads[NumLatch] = '{3, 6, 12};
  localparam int NumAll = NumCases + NumEnd + NumLatch;
  localparam int LastSnapClock = int'((BlockSamples - Step) / 2);

  // A rise of irq this many clocks after S comes from IRQ_STATUS set in S or later
  localparam int IrqSlack = 3;

  int ctrl_waits;
  int cmd_waits;

  // Port monitor, in testbench clocks
  longint watch_from;
  longint watch_to;
  longint last_new[MaxBeam];
  int stale_beats;
  string case_name;

  // irq monitor for the covariance cases, in testbench clocks
  longint irq_from;
  longint irq_to;
  string irq_case;

  function new(ndb_env env);
    super.new(env);
  endfunction

  static task automatic dispatch(input ndb_env env, input string name, output bit found);
    ndb_tests_soft tests;
    tests = new(env);
    found = 1;
    case (name)
      "reset_soft_short": tests.reset_soft_short();
      "cov_soft_reset_restart": tests.cov_soft_reset_restart();
      default: found = 0;
    endcase
  endtask

  // A beat is new at the port when the register held none or its beat was
  // accepted in the clock before
  task automatic port_monitor();
    bit prev_valid[MaxBeam];
    bit prev_ready[MaxBeam];
    foreach (prev_valid[b]) begin
      prev_valid[b] = 0;
      prev_ready[b] = 1;
    end
    forever begin
      @(negedge env.lane_vif.clk);
      #1;
      for (int b = 0; b < env.num_beam; b++) begin
        bit valid;
        valid = env.axis_vif.tvalid[b];
        if (valid && (!prev_valid[b] || prev_ready[b]) && watch_from >= 0 &&
            ndb_log::cycle < watch_to) begin
          last_new[b] = ndb_log::cycle;
          if (ndb_log::cycle > watch_from) begin
            stale_beats++;
            ndb_log::error($sformatf(
                           "%s: beam %0d shows a new beat in clock %0d (S + %0d), tdata %016h",
                           case_name,
                           b,
                           ndb_log::cycle,
                           ndb_log::cycle - (watch_from - EndSlack),
                           env.axis_vif.tdata[64*b+:64]
                           ));
          end
        end
        prev_valid[b] = valid;
        prev_ready[b] = env.axis_vif.tready[b];
      end
    end
  endtask

  // IRQ_ENABLE holds COV_READY alone while a covariance case is watched
  task automatic irq_monitor();
    bit prev;
    prev = 1'b0;
    forever begin
      @(negedge env.lane_vif.clk);
      #1;
      if (env.apb_vif.irq && !prev && irq_from >= 0 && ndb_log::cycle >= irq_from &&
          ndb_log::cycle < irq_to)
        ndb_log::error($sformatf("%s: irq rises in clock %0d, S + %0d, so COV_READY was set after S",
                                 irq_case, ndb_log::cycle, ndb_log::cycle - irq_from + IrqSlack));
      prev = env.apb_vif.irq;
    end
  endtask

  // WIN_COV entries of the lanes this build has
  virtual function bit mapped(int entry);
    int n;
    n = 0;
    for (int i = 0; i < MaxElem; i++) begin
      for (int j = i; j < MaxElem; j++) begin
        if (n == entry) return i < env.num_elem && j < env.num_elem;
        n++;
      end
    end
    return 0;
  endfunction

  // Stream, random coefficients, weights and shifts, alignment and bank
  // swaps, then the port and interrupt monitors of a soft-reset sweep
  task automatic start_sweep(input int cycles);
    longint pulse;
    longint index;

    env.drv.period = FramePeriod;
    for (int l = 0; l < env.num_elem; l++) env.drv.skew[l] = env.rng.range(0, ReleaseDelay);
    start(cycles);
    ndb_dpi_stim_amplitude(2048);
    env.load_random_coefs(env.all_lanes());
    env.load_random_weights(env.all_beams());
    for (int b = 0; b < env.num_beam; b++) begin
      shifts[b] = env.rng.range(16, 18);
      env.set_shift(b, shifts[b]);
    end
    env.set_release_delay(ReleaseDelay);
    env.apb.wr(AddrCovInterval, Interval);
    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_eq(index);
    env.swap_banks(env.all_beams(), index);
    env.clocks(200);

    watch_from = -1;
    watch_to = 0;
    stale_beats = 0;
    irq_from = -1;
    fork
      port_monitor();
      irq_monitor();
    join_none
  endtask

  task automatic reset_soft_short();
    int modes[NumCases];
    int sources[NumCases];
    int phases[NumCases];
    bit holds[NumCases];
    longint u_end;

    start_sweep(30000 + NumAll * 3000);
    env.apb.expect_read(AddrCtrl, ResetCtrl, "CTRL before the sweep");
    env.apb.wr(AddrCtrl, ResetCtrl);
    ctrl_waits = env.apb.last_waits;
    env.apb.wr(AddrCmd, 0);
    cmd_waits = env.apb.last_waits;

    // Block and exponential mode, raw and calibrated, spread over the block.
    // An exponential case starts 1 to 14 clocks after a snapshot sample has
    // left the ingest, so that snapshot is still inside the datapath at S.
    for (int n = 0; n < NumCases; n++) begin
      modes[n] = n % 3 == 2 ? ModeExp : ModeBlock;
      sources[n] = (n % 3 + n / 3) % 2;
      phases[n] = (n * 71 + 13) % int'(BlockSamples / 2);
      if (modes[n] == ModeExp) phases[n] = phases[n] - phases[n] % int'(Step / 2) + 1 + n % 14;
      holds[n] = env.num_beam > 1 && n % 4 == 1;
    end

    // Soft resets of 3 to 5 clocks just after a snapshot sample of the
    // calibrated stream, whose beat is then still in the equalizer.
    // The exponential average shows any such beat that gets through.
    for (int n = NumSpread; n < NumCases; n++) begin
      modes[n] = n < NumCases - 2 ? ModeExp : ModeBlock;
      sources[n] = SourceCal;
      phases[n] = (n * 71 + 13) % int'(BlockSamples / 2);
      phases[n] = phases[n] - phases[n] % int'(Step / 2) + SnapToStart[n-NumSpread];
    end
    for (int n = 0; n < NumCases; n++)
      soft_case(n, Lengths[n], phases[n], modes[n], sources[n], holds[n]);

    // Across the end of a block, every fourth with the readout copy held
    for (int n = 0; n < NumEnd; n++)
      soft_case(NumCases + n, 24 + 4 * (n % 3), LastSnapClock + EndOffsets[n], ModeBlock, n % 2,
                0, 1, n % 4 == 3);
    for (int n = 0; n < NumLatch; n++)
      soft_case(NumCases + NumEnd + n, 28, 60 + 50 * n, ModeExp, (n + 1) % 2, 0, 1, 0,
                LatchLeads[n]);

    // counters and status after the sweep
    env.quiesce(u_end);
    env.check_datapath_counters();
    for (int l = 0; l < env.num_elem; l++) begin
      env.apb.expect_read(AddrMarkerErrCnt + 18'(4 * l), 0, $sformatf("MARKER_ERR_CNT[%0d]", l));
      env.apb.expect_read(AddrValidErrCnt + 18'(4 * l), 0, $sformatf("VALID_ERR_CNT[%0d]", l));
    end
    env.apb.expect_read(AddrIrqStatus, 0, "IRQ_STATUS.LANE_ERROR after the sweep",
                        32'(1) << IrqLaneError);
    env.apb.expect_read(AddrEventCnt, 32'(ndb_dpi_count(CntEvent, 0)), "EVENT_CNT after the sweep");
    env.apb.expect_read(AddrLateCmdCnt, 0, "LATE_CMD_CNT after the sweep");
    env.apb.expect_read(AddrPushRejectCnt, 0, "PUSH_REJECT_CNT after the sweep");
    env.apb.expect_read(AddrAlignCnt, 32'(NumAll + 1), "ALIGN_CNT after the sweep");
    if (env.sb.alignments != NumAll + 1)
      ndb_log::error($sformatf("%0d alignments gave beam output, expected %0d", env.sb.alignments,
                               NumAll + 1));
    if (env.sb.checked_beats == 0) ndb_log::error("no beam beat was checked");
    ndb_log::info($sformatf("%0d soft resets, %0d beats per beam offered, %0d stale beats seen",
                            NumAll, env.sb.offers, stale_beats));
  endtask

  // Soft resets inside the result pass of a block or a latch, each followed
  // at once by a COV_CFG write that switches the source. The pass is lost
  // unless it ended by S - 1, and the first result after the soft reset is
  // the first block or average of the new source on the new stream.
  task automatic cov_soft_reset_restart();
    localparam int NumBlock = 17;
    localparam int BlockOffsets[NumBlock] = '{1, 4, 8, 12, 16, 20, 21, 22, 25,
                                              1, 6, 7, 12, 20, 27, 28, 31};
    localparam int NumLeads = 6;
    localparam int Leads[NumLeads] = '{3, 10, 21, 22, 28, 40};
    longint u_end;
    int source;
    int count;

    start_sweep(40000 + (NumBlock + 2 * NumLeads) * 3500);
    env.apb.wr(AddrCtrl, ResetCtrl);
    ctrl_waits = env.apb.last_waits;
    env.apb.wr(AddrCmd, 0);
    cmd_waits = env.apb.last_waits;

    // Each case clears ENABLE first, because the previous one may have left
    // COV_CFG as the case sets it, and then the average would not restart
    count = 0;
    for (int n = 0; n < NumBlock; n++) begin
      source = n < 9 ? SourceRaw : SourceCal;
      env.apb.wr(AddrCovCfg, 0);
      soft_case(count, 24 + 4 * (n % 3), LastSnapClock + BlockOffsets[n], ModeBlock, source, 0, 1,
                n % 5 == 4, 0, 1 - source);
      count++;
    end
    for (int n = 0; n < 2 * NumLeads; n++) begin
      source = n % 2;
      env.apb.wr(AddrCovCfg, 0);
      soft_case(count, 28, 60 + 50 * (n % 3), ModeExp, source, 0, 1, 0, Leads[n / 2], 1 - source);
      count++;
    end

    env.quiesce(u_end);
    env.check_datapath_counters();
    env.apb.expect_read(AddrAlignCnt, 32'(count + 1), "ALIGN_CNT after the soft resets");
    ndb_log::info($sformatf("%0d soft resets with a COV_CFG write after each", count));
  endtask

  // With watch, the covariance state must not change from S until the new
  // stream runs. With held_copy the readout copy is held from before S, and
  // latch_lead places a CMD.COV_LATCH that many clocks before S.
  task automatic soft_case(int n, int length, int phase, int mode, int source, bit hold,
                           bit watch = 0, bit held_copy = 0, int latch_lead = 0,
                           int after_source = -1);
    logic [31:0] value;
    logic [31:0] words[CovWords];
    longint align_before;
    longint cov_before;
    longint plan;
    longint u_start;
    longint start_clock;
    longint end_clock;
    longint start_index;
    longint first_beat;
    longint pulse;
    longint seen;
    longint last;
    longint expected;
    longint first;
    longint limit;
    longint cfg_from;
    longint cfg_to;
    longint copy_index;
    longint block_last;
    longint seen_index;
    logic [31:0] seen_status;
    logic [31:0] seen_missed;
    logic [31:0] seen_irq;
    int block_clocks;
    int margin;
    int held;
    int waited;
    int last_rel;
    int new_source;
    string what;

    block_clocks = int'(BlockSamples / 2);
    held = env.num_beam - 1;

    // covariance restarted well ahead, so the block under way holds old snapshots
    if (watch) index_now(cfg_from);
    env.apb.wr(AddrCovCfg, mode == ModeExp ? 32'(1 | 2 | (source << 2) | (ExpShift << 8)) :
               32'(1 | (source << 2) | (Log2Block << 4)));
    if (watch) index_now(cfg_to);
    env.apb.rd(AddrAlignCnt, value);
    align_before = longint'(value);
    env.apb.wr(AddrIrqStatus, 32'(1) << IrqAligned);

    // S at the planned place in the block, a whole block later when watched
    // so that the block before the one ending at S has latched
    plan = ndb_log::cycle + 3 * block_clocks / 2 + (watch ? block_clocks : 0);
    plan += (longint'(phase) - (env.sb.index_at(plan) % BlockSamples) / 2 + block_clocks) % block_clocks;
    u_start = plan - 4 - ReleaseDelay;
    ndb_dpi_stim_tone(u_start - QuietBefore, u_start + longint'(length + QuietAfter),
                      env.rng.range(-60, 60), real'(env.rng.range(-300, 300)) * 1.0e6,
                      QuietAmplitude);
    if (watch) begin
      env.clocks(int'(plan - 150 - ndb_log::cycle));
      clear_irq(IrqCovReady);
      env.apb.wr(AddrIrqEnable, 32'(1) << IrqCovReady);
      if (held_copy) env.apb.rd(WinCovBase, value);
      env.apb.rd64(AddrCovIndexLo, copy_index);
      env.apb.wr(AddrCovMissedCnt, 0);
      irq_from = plan + IrqSlack;
      irq_to = longint'(1) << 62;
    end
    if (hold) begin
      env.clocks(int'(plan - 30 - ndb_log::cycle));
      env.sink.set(held, SinkLow);
    end
    if (latch_lead > 0) begin
      env.clocks(int'(plan - latch_lead - 1 - cmd_waits - ndb_log::cycle));
      env.apb.wr(AddrCmd, 32'(1) << CmdCovLatchLsb);
      cmd_waits = env.apb.last_waits;
      if (env.apb.last_done != plan - latch_lead)
        ndb_log::error($sformatf("soft reset %0d: COV_LATCH in clock %0d, planned %0d", n,
                                 env.apb.last_done, plan - latch_lead));
    end
    env.clocks(int'(plan - 1 - ctrl_waits - ndb_log::cycle));
    foreach (last_new[b]) last_new[b] = -1;
    watch_from = plan + EndSlack;
    watch_to = longint'(1) << 62;
    case_name = $sformatf("soft reset %0d", n);
    env.sb.end_window = 1;
    env.apb.wr(AddrCtrl, ResetCtrl | (32'(1) << CtrlSoftResetLsb));
    start_clock = env.apb.last_done;
    ctrl_waits = env.apb.last_waits;
    start_index = env.sb.index_at(start_clock);
    if (start_clock != plan)
      ndb_log::error($sformatf("soft reset %0d started in clock %0d, planned %0d", n, start_clock,
                               plan));
    watch_from = start_clock + EndSlack;
    what = $sformatf(
        "soft reset %0d (%0d clocks, S at clock %0d of the block, index %0d, %s %s)",
        n,
        length,
        (start_index % BlockSamples) / 2,
        start_index,
        mode == ModeExp ? "exponential" : "block",
        source == SourceCal ? "calibrated" : "raw"
        );
    case_name = what;
    irq_case = what;

    // covariance state in the first clocks of the soft reset
    if (watch) begin
      env.apb.rd64(AddrCovIndexLo, seen_index);
      env.apb.rd(AddrCovStatus, seen_status);
      env.apb.rd(AddrCovMissedCnt, seen_missed);
      env.apb.rd(AddrIrqStatus, seen_irq);
      if (ndb_log::cycle - start_clock > length - 4)
        ndb_log::error($sformatf("%s: too short for the covariance reads", what));
    end

    // frame pulses in the soft reset and in the 16 clocks after it are ignored
    if (length >= 8) begin
      env.apb.expect_read(AddrStatus, 32'h2, {what, ": STATUS in soft reset"}, 32'h3);
      if (length >= 12) env.drv.schedule_pulse_at(ndb_log::cycle + 2);
    end
    env.drv.schedule_pulse_at(start_clock + length + 2 + env.rng.range(0, IgnoreClocks - 4));
    if (start_clock + length - 2 > ndb_log::cycle)
      env.clocks(int'(start_clock + length - 2 - ndb_log::cycle));
    env.apb.wr(AddrCtrl, ResetCtrl);
    end_clock = env.apb.last_done;
    if (end_clock - start_clock != length)
      ndb_log::error($sformatf("%s: lasted %0d clocks", what, end_clock - start_clock));

    // COV_CFG back to back with the clearing write, so it acts in the
    // second clock after the soft reset, the earliest one APB can reach
    if (after_source >= 0) begin
      env.apb.wr(AddrCovCfg, mode == ModeExp ?
                 32'(1 | 2 | (after_source << 2) | (ExpShift << 8)) :
                 32'(1 | (after_source << 2) | (Log2Block << 4)));
      if (env.apb.last_done != end_clock + 2 + env.apb.last_waits)
        ndb_log::error($sformatf("%s: COV_CFG write completed %0d clocks after the soft reset", what,
                                 env.apb.last_done - end_clock));
      ndb_log::hit("cov_cfg_after_soft_reset");
    end

    // the old stream must have ended by now
    waited = 0;
    while (env.sb.state == SbActive && waited < 60) begin
      env.clocks(1);
      waited++;
    end
    if (env.sb.state == SbActive)
      ndb_log::error($sformatf("%s: stream still running %0d clocks after S", what,
                               ndb_log::cycle - start_clock));
    env.sb.end_window = 0;

    // the beats the ingest took before S, then the covariance state, which
    // the model forms for no block ending before S once told of the soft reset
    if (watch && ndb_cal_record_flushed(env.sb.index_of(env.sb.last_u), env.sb.last_u,
                                        start_index) < 0)
      ndb_log::error($sformatf("%s: the beats before S could not be recorded", what));
    if (watch) cov_kept(what, mode, source, held_copy, start_index, phase - LastSnapClock,
                        latch_lead, copy_index, cfg_from, cfg_to, seen_index, seen_status,
                        seen_missed, seen_irq);
    ndb_dpi_soft_reset(start_index);
    ndb_dpi_clear_pipeline();
    ndb_cal_cov_clear(start_index);
    env.apb.rd64(AddrCovIndexLo, cov_before);
    env.apb.expect_read(AddrStatus, 0, {what, ": STATUS after soft reset"}, 32'h3);

    // the first frame pulse after the 16 ignored clocks aligns
    margin = int'(end_clock + IgnoreClocks + 4 - ndb_log::cycle);
    env.align(pulse, (margin < 4 ? 4 : margin) + env.rng.range(0, FramePeriod - 1));
    watch_to = pulse + ReleaseDelay + env.sb.release_latency + 1;
    if (hold) begin
      env.clocks(env.rng.range(0, 30));
      env.sink.set(held, SinkReady);
    end
    env.wait_aligned(pulse);
    if (watch) irq_to = ndb_log::cycle + 100;
    first_beat = env.sb.first_index();
    last_rel = -1000;
    foreach (last_new[b]) if (last_new[b] >= 0 && last_new[b] - start_clock > last_rel)
      last_rel = int'(last_new[b] - start_clock);
    watch_from = -1;
    ndb_log::info($sformatf("%s: last old beat at the port in clock S%s%0d, new stream from index %0d",
                            what, last_rel < 0 ? "" : "+", last_rel, first_beat));
    env.apb.expect_read(AddrStatus, 1, {what, ": STATUS after the new alignment"}, 32'h3);
    env.apb.expect_read(AddrAlignCnt, 32'(align_before + 1), {what, ": ALIGN_CNT"});
    env.apb.expect_read(AddrIrqStatus, 32'(1) << IrqAligned, {what, ": IRQ_STATUS.ALIGNED"},
                        32'(1) << IrqAligned);
    ndb_log::hit($sformatf("soft_reset_%0d_clocks", length));
    if (hold) ndb_log::hit("soft_reset_with_held_beat");

    // the first covariance result formed after the soft reset
    new_source = after_source >= 0 ? after_source : source;
    if (cov_before >= start_index)
      ndb_log::error($sformatf("%s: COV_INDEX %0d at the end of the soft reset", what, cov_before));
    if (mode == ModeBlock) begin
      waited = 0;
      seen = cov_before;
      while (seen < start_index && waited < 3 * block_clocks + 200) begin
        env.apb.rd64(AddrCovIndexLo, seen);
        waited += 6;
      end
      if (seen < start_index) begin
        ndb_log::error($sformatf("%s: no covariance block latched after it", what));
        return;
      end
      read_cov(words, last);
      release_cov();
      if (last != seen)
        ndb_log::error($sformatf("%s: COV_INDEX %0d, then %0d once held", what, seen, last));
      // the model needs the beats up to the first block wholly on the new stream
      limit = ((first_beat + BlockSamples - 1) / BlockSamples + 1) * BlockSamples;
      if (last > limit) limit = last;
      env.wait_u(env.sb.u_of(limit) + 8);
      expected = ndb_cal_cov_first_block(Interval, Log2Block, start_index, limit);
      if (last != expected) begin
        ndb_log::error($sformatf(
                       "%s: first COV_INDEX after it %0d, model %0d (new stream from %0d)",
                       what,
                       last,
                       expected,
                       first_beat
                       ));
        return;
      end
      if (ndb_cal_cov_block(new_source, Interval, Log2Block, last) != 0) begin
        ndb_log::error($sformatf("%s: the model cannot form the block ending at %0d", what, last));
        return;
      end
      if (compare_cov(words, what) == 0)
        ndb_log::info($sformatf("%s: block ending at %0d matches the model", what, last));
    end else begin
      env.clocks(int'(4 * Step / 2));
      clear_irq(IrqCovReady);
      env.apb.wr(AddrCmd, 32'(1) << CmdCovLatchLsb);
      wait_cov_ready(400);
      read_cov(words, last);
      release_cov();
      env.wait_u(env.sb.u_of(last) + 8);
      first = ndb_cal_cov_exp_cleared(new_source, Interval, ExpShift, last);
      if (first < 0) begin
        ndb_log::error($sformatf("%s: the model has no average up to COV_INDEX %0d", what, last));
        return;
      end
      if (first < first_beat || first >= first_beat + Step)
        ndb_log::error($sformatf("%s: the model average starts at %0d, new stream from %0d", what,
                                 first, first_beat));
      if (compare_cov(words, what) == 0)
        ndb_log::info($sformatf("%s: average of snapshots %0d to %0d matches the model", what,
                                first, last));
    end
  endtask

  // The covariance state read in the soft reset must still stand after it.
  // A result is kept when its pass ends by clock S - 1, that is for a block
  // whose last snapshot was at the ingest output at least NumElem/2 + 14
  // clocks before S (6 more for the calibrated source), or for a latch
  // written at least NumElem/2 + 14 clocks before S. A latch written later
  // is lost, and one written earlier may wait behind a snapshot pass, so
  // either outcome is taken. A kept result shows in the copy, or when held
  // counts once in COV_MISSED_CNT. The copy read must match the model.
  task automatic cov_kept(string what, int mode, int source, bit held_copy, longint start_index,
                          int offset, int latch_lead, longint copy_index, longint cfg_from,
                          longint cfg_to, longint seen_index, logic [31:0] seen_status,
                          logic [31:0] seen_missed, logic [31:0] seen_irq);
    logic [31:0] words[CovWords];
    logic [31:0] status;
    logic [31:0] missed;
    logic [31:0] irq;
    longint last;
    longint block_end;
    longint first;
    longint index_after;
    bit matched;
    bit kept;
    int pass_clocks;
    pass_clocks = env.num_elem / 2 + 14;
    kept = mode == ModeBlock ? offset >= pass_clocks + (source == SourceCal ? 6 : 0) :
        latch_lead >= pass_clocks;
    env.apb.rd64(AddrCovIndexLo, index_after);
    env.apb.rd(AddrCovStatus, status);
    env.apb.rd(AddrCovMissedCnt, missed);
    env.apb.rd(AddrIrqStatus, irq);
    if (index_after != seen_index || status[1] != seen_status[1] || status[0] != seen_status[0] ||
        missed != seen_missed || irq[IrqCovReady] != seen_irq[IrqCovReady])
      ndb_log::error($sformatf(
                     "%s: in the soft reset COV_INDEX %0d, COV_STATUS 0x%0h, COV_MISSED_CNT %0d, COV_READY %0d, after it %0d, 0x%0h, %0d, %0d",
                     what,
                     seen_index,
                     seen_status,
                     seen_missed,
                     seen_irq[IrqCovReady],
                     index_after,
                     status,
                     missed,
                     irq[IrqCovReady]
                     ));

    // the readout copy as it stands
    read_cov(words, last);
    release_cov();
    block_end = start_index - 2 * longint'(offset);
    if (mode == ModeBlock && copy_index != block_end - BlockSamples)
      ndb_log::error($sformatf("%s: COV_INDEX %0d before S, the block ending at %0d expected",
                               what, copy_index, block_end - BlockSamples));
    if (held_copy) begin
      if (last != copy_index)
        ndb_log::error($sformatf("%s: held COV_INDEX %0d, then %0d", what, copy_index, last));
      if (missed != 32'(kept))
        ndb_log::error($sformatf("%s: COV_MISSED_CNT %0d, expected %0d for the block ending at %0d",
                                 what, missed, kept, block_end));
      ndb_log::hit("cov_held_across_soft_reset");
    end else if (mode == ModeBlock) begin
      if (block_end % BlockSamples != BlockSamples - Step)
        ndb_log::error($sformatf("%s: index %0d is not the last snapshot of a block", what,
                                 block_end));
      if (last != (kept ? block_end : copy_index))
        ndb_log::error($sformatf("%s: COV_INDEX %0d, expected %0d (the block ending at %0d %s)",
                                 what, last, kept ? block_end : copy_index, block_end,
                                 kept ? "kept" : "lost"));
      ndb_log::hit(kept ? "cov_block_kept_at_soft_reset" : "cov_block_lost_at_soft_reset");
    end else begin
      if (!kept && last != copy_index)
        ndb_log::error($sformatf("%s: COV_INDEX %0d after a latch %0d clocks before S, before it %0d",
                                 what, last, latch_lead, copy_index));
      if (last != copy_index && (last >= start_index || last <= copy_index || last % Step != 0))
        ndb_log::error($sformatf("%s: COV_INDEX %0d after a latch, before it %0d, S at index %0d",
                                 what, last, copy_index, start_index));
      ndb_log::hit(last != copy_index ? "cov_latch_kept_at_soft_reset" :
                   "cov_latch_lost_at_soft_reset");
    end
    if (last != copy_index && !held_copy && mode == ModeExp) begin
      matched = 0;
      for (first = (cfg_from / Step) * Step; first <= cfg_to + Step && !matched; first += Step)
        matched = ndb_cal_cov_exp(source, Interval, ExpShift, first, last) == 0 &&
            compare_cov(words, what, 0) == 0;
      if (!matched)
        ndb_log::error($sformatf("%s: no average from COV_CFG at %0d to %0d up to %0d matches WIN_COV",
                                 what, cfg_from, cfg_to, last));
      else ndb_log::info($sformatf("%s: WIN_COV holds the average up to %0d", what, last));
    end else if (mode == ModeBlock || held_copy) begin
      if (ndb_cal_cov_block(source, Interval, Log2Block, last) != 0)
        ndb_log::error($sformatf("%s: the model cannot form the block ending at %0d", what, last));
      else if (compare_cov(words, what) == 0)
        ndb_log::info($sformatf("%s: WIN_COV holds the block ending at %0d, S %0d clocks after its last snapshot",
                                what, last, offset));
    end
  endtask
endclass
