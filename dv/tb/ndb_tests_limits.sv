// Snapshot drops and the whole capture buffer

import "DPI-C" function void ndb_adapt_hold(int on);
import "DPI-C" function int ndb_adapt_held();
import "DPI-C" function int ndb_adapt_use(longint index);
import "DPI-C" function int ndb_adapt_replay();
import "DPI-C" function void ndb_adapt_allow_gaps(int on);

class ndb_tests_limits extends ndb_tests_capture;
  localparam int IrqSnapDrop = 15;
  localparam int RunKeep = 0;
  localparam int RunFreeze = 1;
  localparam int DropInterval = 64;
  localparam int CalmInterval = 256;
  localparam int DropSnapshots = 80;
  localparam int CalmSnapshots = 24;
  localparam int StopMargin = 32;
  localparam int EngineSettle = 1500;
  // From the snapshot's index its passes end within 1,024 clocks, and the
  // beam's next update follows within 400, so the next snapshot taken is at
  // most this many samples later
  localparam longint TakenGapLimit = 2 * (1024 + 400);
  // Snapshot phase from the frame start, never on the first beats of a stream
  localparam longint SnapPhase = 200;

  longint snap_first;
  int snap_interval;
  int buffer_rows;
  int buffer_words;

  function new(ndb_env env);
    super.new(env);
  endfunction

  // Rows of the capture buffer in this build
  task automatic read_buffer_rows();
    logic [31:0] config_value;
    env.apb.rd(AddrConfig, config_value);
    buffer_rows = int'(config_value[ConfigCapRowsLsb+:ConfigCapRowsWidth]);
    buffer_words = buffer_rows * RowWords;
    if (buffer_rows < 2 || buffer_rows > 256)
      ndb_log::error($sformatf("CONFIG.CAP_ROWS reads %0d rows", buffer_rows));
  endtask

  task automatic run_limits(string name);
    case (name)
      "snap_drop": snap_drop();
      "snap_drop_event": snap_drop_event();
      "capture_full_buffer": capture_full_buffer();
      default: ndb_log::error($sformatf("unknown test %s", name));
    endcase
  endtask

  // Snapshot drops

  task automatic setup_beam(int beam, int aux, int commit_period);
    logic [17:0] offset;
    offset = 18'(BeamStride * beam);
    env.apb.wr(AddrAdCfg + offset, 32'(aux | (commit_period << 8)));
    env.apb.wr(AddrAdStep + offset, 32'(3 | (6 << 4) | (7 << 12) | (4 << 24)));
    env.apb.wr(AddrAdAcqLen + offset, 32);
    env.apb.wr(AddrAdDelta + offset, 32'h0010_0000);
    env.apb.wr(AddrAdGuard + offset, 32'hFFFF_FFFF);
    ndb_adapt_cfg(beam, aux, commit_period, 0, 3, 6, 7, 0, 4, 32, 32'h0010_0000, 32'hFFFF_FFFF);
  endtask

  task automatic expect_engine(int beam, string when);
    int frozen, page, tripped, acquiring, updates, commits, trips;
    logic [17:0] offset;
    offset = 18'(BeamStride * beam);
    ndb_adapt_status(beam, frozen, page, tripped, acquiring, updates, commits, trips);
    env.apb.expect_read(AddrAdStatus + offset, 32'({acquiring[0], tripped[0], page[0], frozen[0]}),
                        $sformatf("AD_STATUS[%0d] %s", beam, when), 32'hF);
    env.apb.expect_read(AddrAdUpdateCnt + offset, 32'(updates),
                        $sformatf("AD_UPDATE_CNT[%0d] %s", beam, when));
    env.apb.expect_read(AddrAdCommitCnt + offset, 32'(commits),
                        $sformatf("AD_COMMIT_CNT[%0d] %s", beam, when));
    env.apb.expect_read(AddrAdTripCnt + offset, 32'(trips),
                        $sformatf("AD_TRIP_CNT[%0d] %s", beam, when));
  endtask

  // First snapshot on the grid of this test at least the given samples ahead
  task automatic snap_begin(input int clocks, input int eng_ctrl, input longint ahead);
    longint frame;
    longint now;
    longint first;
    env.apb.rd64(AddrFrameIndexLo, frame);
    index_now(now);
    first = frame + SnapPhase;
    while (first < now + ahead) first += 2 * longint'(clocks);
    snap_first = first;
    snap_interval = clocks;
    env.apb.wr(AddrSnapInterval, 32'(clocks));
    env.apb.wr(AddrSnapNextLo, first[31:0]);
    env.apb.wr(AddrSnapNextHi, first[63:32]);
    env.apb.wr(AddrEngCtrl, 32'(eng_ctrl));
    ndb_adapt_snap(now, 1, first, clocks, 0);
  endtask

  // Stops snapshots half-way between two of them
  task automatic snap_end(input int eng_ctrl, output longint at);
    longint now;
    longint next;
    longint step;
    step = 2 * longint'(snap_interval);
    index_now(now);
    next = snap_first + ((now - snap_first) / step + 1) * step;
    wait_index_at(next + step / 2 - 16);
    env.apb.wr(AddrEngCtrl, 32'(eng_ctrl));
    index_now(at);
    ndb_adapt_snap(at, 0, -1, 0, StopMargin);
  endtask

  task automatic wait_index_at(longint index);
    longint now;
    index_now(now);
    if (now < index) env.clocks(int'((index - now) / 2));
  endtask

  task automatic expect_snap_irq(bit expected, string when);
    logic [31:0] status;
    env.apb.rd(AddrIrqStatus, status);
    if (status[IrqSnapDrop] != expected)
      ndb_log::error($sformatf(
                     "IRQ_STATUS.SNAP_DROP %0d %s, expected %0d", status[IrqSnapDrop], when, expected));
    env.clocks(2);
    if (env.apb_vif.irq != expected)
      ndb_log::error($sformatf("irq %0d %s with only SNAP_DROP enabled, expected %0d",
                               env.apb_vif.irq, when, expected));
  endtask

  // Beam outputs stay on the zero banks of rst_n while the engine commits
  // without swapping, so the snapshots the block took can be learned from
  // the trajectory records before the engine model runs them.
  // Engine model, scene, a page per beam and the aligned stream
  task automatic drop_setup(int max_cycles);
    int aux[MaxBeam];
    int looks;
    longint pulse;
    longint index;
    start(max_cycles);
    read_buffer_rows();
    if (ndb_adapt_init(env.num_elem, env.num_beam) != 0) ndb_log::error("engine model not built");
    env.sb.adapt = 1;
    for (int b = 0; b < env.num_beam; b++) env.set_shift(b, 18);
    void'(ndb_adapt_scene(31, 10.0, 12.0));
    void'(ndb_adapt_source(0, 12.0, 0.0, 1));
    void'(ndb_adapt_source(1, -27.0, 10.0, 0));
    looks = env.num_elem >= 8 ? 4 : 2;
    for (int b = 0; b < env.num_beam; b++) begin
      aux[b] = ndb_adapt_page(b, -30.0 + 20.0 * b, looks, looks, 0, NumWeights - 1);
      if (aux[b] < 1) begin
        ndb_log::error($sformatf("page of beam %0d not built", b));
        return;
      end
      load_beam_page(b, b, aux[b]);
      setup_beam(b, aux[b], b);
    end
    env.load_random_coefs(env.all_lanes());
    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_eq(index);
    if (ndb_adapt_drive(env.cycle + 2, env.cycle + 2 + 70000) < 0)
      ndb_log::error("scene could not be driven on the lanes");
    env.apb.wr(AddrIrqEnable, 32'(1) << IrqSnapDrop);
    expect_snap_irq(0, "before any snapshot");
  endtask

  task automatic snap_drop();
    int updates[MaxBeam];
    int rows_of[MaxBeam];
    int offset[MaxBeam];
    bit have_offset[MaxBeam];
    longint taken[$];
    longint row_index[$];
    int row_beam[$];
    logic [31:0] row_count[$];
    logic [31:0] status;
    logic [31:0] value;
    longint pulse;
    longint index;
    longint at;
    longint gap;
    longint written;
    longint offered;
    longint expected;
    longint drops;
    longint base_drops;
    int rows;
    int used;
    int wrong;
    drop_setup(160000);

    // short interval, every pass recorded
    ndb_adapt_traj_per_update(1);
    ndb_adapt_hold(1);
    env.apb.wr(AddrCapLength, 0);
    env.apb.wr(AddrCapCtrl, 32'(ModeCapture | (SourceTraj << 4)));
    env.apb.wr(AddrCapStart, 32'h1);
    snap_begin(DropInterval, 3, 1200);
    for (int b = 0; b < env.num_beam; b++) thaw_clear(b);
    wait_index_at(snap_first + 2 * longint'(DropInterval) * DropSnapshots);
    snap_end(2, at);
    env.clocks(EngineSettle);
    env.apb.wr(AddrCapStart, 32'h2);
    wait_cap_idle(status, 400);
    expect_done(status, 0, "trajectory capture stopped");
    offered = ndb_adapt_held();

    // the records name the snapshots taken
    rows = 0;
    for (int b = 0; b < env.num_beam; b++) begin
      env.apb.rd(AddrAdUpdateCnt + 18'(BeamStride * b), value);
      updates[b] = int'(value);
      rows_of[b] = 0;
      have_offset[b] = 0;
      rows += updates[b];
    end
    if (rows > buffer_rows) begin
      ndb_log::error($sformatf("%0d passes do not fit the %0d trajectory rows", rows, buffer_rows));
      rows = buffer_rows;
    end
    for (int r = 0; r < rows; r++) begin
      logic [31:0] head[4];
      for (int w = 0; w < 4; w++) env.apb.rd(WinCaptureBase + 18'(4 * (r * RowWords + w)), head[w]);
      row_beam.push_back(int'(head[0][1:0]));
      row_count.push_back(head[1]);
      row_index.push_back({head[3], head[2]});
      if (row_beam[r] >= env.num_beam) begin
        ndb_log::error($sformatf("trajectory row %0d names beam %0d", r, row_beam[r]));
        continue;
      end
      rows_of[row_beam[r]]++;
      if (taken.size() == 0 || row_index[r] > taken[$]) begin
        taken.push_back(row_index[r]);
        if (ndb_adapt_use(row_index[r]) != 0)
          ndb_log::error($sformatf(
                         "trajectory row %0d names snapshot %0d, which was never offered",
                         r,
                         row_index[r]
                         ));
      end else if (row_index[r] != taken[$]) begin
        ndb_log::error($sformatf(
                       "trajectory row %0d goes back to snapshot %0d after %0d", r, row_index[r],
                       taken[$]));
      end
    end
    for (int b = 0; b < env.num_beam; b++) begin
      if (rows_of[b] != taken.size() || updates[b] != taken.size())
        ndb_log::error($sformatf(
                       "beam %0d: %0d rows and AD_UPDATE_CNT %0d for %0d snapshots taken",
                       b,
                       rows_of[b],
                       updates[b],
                       taken.size()
                       ));
    end

    // the engine model on exactly those
    ndb_adapt_hold(0);
    used = ndb_adapt_replay();
    drops = ndb_adapt_snap_drops();
    ndb_log::info($sformatf(
                  "interval %0d clocks: %0d snapshots offered from %0d, %0d taken, %0d dropped",
                  DropInterval,
                  offered,
                  snap_first,
                  used,
                  drops
                  ));
    if (used != taken.size())
      ndb_log::error($sformatf("the model ran %0d of %0d snapshots taken", used, taken.size()));
    if (drops == 0) ndb_log::error("no snapshot was dropped at the short interval");
    expected = (at - snap_first + 2 * DropInterval - 1) / (2 * DropInterval);
    if (offered != expected || drops != offered - used)
      ndb_log::error($sformatf("%0d snapshots offered and %0d dropped, %0d offered up to index %0d",
                               offered, drops, expected, at));
    if (taken.size() < 2 || taken[0] != snap_first || taken[1] != snap_first + 2 * DropInterval)
      ndb_log::error("the first two snapshots found a free buffer and must both be taken");
    gap = 0;
    for (int i = 1; i < taken.size(); i++)
      if (taken[i] - taken[i-1] > gap) gap = taken[i] - taken[i-1];
    ndb_log::info($sformatf("longest gap between snapshots taken %0d samples, bound %0d", gap,
                            TakenGapLimit));
    if (gap > TakenGapLimit)
      ndb_log::error($sformatf("snapshots taken %0d samples apart, bound %0d", gap, TakenGapLimit));
    env.apb.expect_read(AddrSnapDropCnt, 32'(drops), "SNAP_DROP_CNT after the short interval");
    expect_snap_irq(1, "after the drops");
    env.apb.wr(AddrIrqStatus, 32'(1) << IrqSnapDrop);
    expect_snap_irq(0, "after the write-one-to-clear");
    env.apb.wr(AddrSnapDropCnt, 0);
    env.apb.expect_read(AddrSnapDropCnt, 0, "SNAP_DROP_CNT after a write");
    base_drops = drops;
    ndb_log::hit("snapshots_dropped_busy");

    // every pass of the phase, word for word
    wrong = 0;
    for (int r = 0; r < rows; r++) begin
      int id;
      int b;
      b = row_beam[r];
      if (b >= env.num_beam) continue;
      id = ndb_cal_traj_find(b, row_index[r]);
      if (id < 0) begin
        ndb_log::error($sformatf(
                       "trajectory row %0d (beam %0d, snapshot %0d) has no model record", r, b,
                       row_index[r]));
        wrong++;
        continue;
      end
      if (!have_offset[b]) begin
        offset[b] = int'(row_count[r]) - ndb_cal_traj_word(id, 1);
        have_offset[b] = 1;
      end else if (int'(row_count[r]) - ndb_cal_traj_word(id, 1) != offset[b]) begin
        ndb_log::error($sformatf("trajectory row %0d update count %0d, model %0d, offset %0d", r,
                                 row_count[r], ndb_cal_traj_word(id, 1), offset[b]));
        wrong++;
      end
      for (int w = 4; w < TrajWords; w++) begin
        env.apb.rd(WinCaptureBase + 18'(4 * (r * RowWords + w)), value);
        if (value != 32'(ndb_cal_traj_word(id, w))) begin
          wrong++;
          if (wrong <= 8)
            ndb_log::error($sformatf(
                           "trajectory row %0d beam %0d snapshot %0d weight %0d 0x%08h, model 0x%08h",
                           r,
                           b,
                           row_index[r],
                           w - 4,
                           value,
                           ndb_cal_traj_word(
                               id, w
                           )
                           ));
        end
      end
    end
    if (wrong > 0) ndb_log::error($sformatf("%0d differences in %0d trajectory rows", wrong, rows));
    else ndb_log::info($sformatf("%0d trajectory rows match the model", rows));
    for (int b = 0; b < env.num_beam; b++)
      if (have_offset[b])
        ndb_log::info($sformatf("beam %0d: update count in the rows minus the model's passes %0d", b,
                                offset[b]));
    for (int b = 0; b < env.num_beam; b++) expect_engine(b, "after the short interval");

    // the same wa on at a calm interval, with a realignment in between
    ndb_adapt_allow_gaps(1);
    snap_begin(CalmInterval, 3, 1200);
    wait_index_at(snap_first + 2 * longint'(CalmInterval) * (CalmSnapshots / 2));
    env.sb.end_window = 1;
    env.apb.wr(AddrCmd, 32'(1 << CmdRealignLsb));
    index_now(written);
    env.clocks(60);
    if (env.sb.state != SbIdle) ndb_log::error("stream still running after CMD.REALIGN");
    env.sb.end_window = 0;
    env.align(pulse, 300);
    env.wait_aligned(pulse);
    drops = ndb_adapt_snap_drops() - base_drops;
    ndb_log::info($sformatf("realigned at index %0d, new stream from %0d, %0d snapshots on invalid beats",
                            written, env.sb.first_index(), drops));
    if (drops == 0) ndb_log::error("no snapshot index fell between the two streams");
    wait_index_at(env.sb.first_index() + 2 * longint'(CalmInterval) * (CalmSnapshots / 2));
    snap_end(0, at);
    env.clocks(EngineSettle);
    wait_model(at);
    env.apb.expect_read(AddrSnapDropCnt, 32'(ndb_adapt_snap_drops() - base_drops),
                        "SNAP_DROP_CNT after the realignment");
    expect_snap_irq(1, "after the realignment");
    ndb_log::hit("snapshots_dropped_invalid");
    for (int b = 0; b < env.num_beam; b++) expect_engine(b, "after the calm interval");

    // the last commits live, every beat against the model
    for (int b = 0; b < env.num_beam; b++) ndb_adapt_flush(b);
    env.swap_banks(env.all_beams(), index);
    env.clocks(600);
    env.check_active_weights(env.all_beams());
    for (int b = 0; b < env.num_beam; b++)
      ndb_log::info($sformatf("beam %0d: %0d commits in the model, the last from snapshot %0d", b,
                              ndb_adapt_commits(b), ndb_adapt_commit_snap(b, -1)));
    env.quiesce(at);
    env.check_no_loss();
  endtask

  task automatic wait_model(longint index);
    env.wait_u(env.sb.u_of(index) + 1);
  endtask

  // Engine-control events whose snapshot falls on an invalid beat after a
  // CMD.REALIGN. Every beam adapts, and each gets one event between the last
  // snapshot taken before the realignment and the first one dropped, so
  // every event rides with a dropped snapshot and goes to the engine alone.
  // The engine model applies each in sample order before the next snapshot
  // it takes, and the frozen beams are checked against the rule as well.
  task automatic snap_drop_event();
    localparam int Taken = 4;
    localparam int After = 6;
    longint step;
    longint last_taken;
    longint lost_snap;
    longint realign_index;
    longint pulse;
    longint index;
    longint at;
    longint drops;
    logic [31:0] status;
    bit frozen_rule[MaxBeam];
    drop_setup(120000);
    step = 2 * longint'(CalmInterval);

    // every beam adapting from a cleared wa
    ndb_adapt_allow_gaps(1);
    snap_begin(CalmInterval, 3, 1200);
    for (int b = 0; b < env.num_beam; b++) thaw_clear(b);
    last_taken = snap_first + step * Taken;
    lost_snap = last_taken + step;

    // freeze, clear-wa, freeze with clear-wa and clear-wa alone, 16 to 40
    // clocks after the last snapshot taken
    wait_index_at(last_taken - 400);
    for (int b = 0; b < env.num_beam; b++) begin
      int op;
      int run;
      bit clear;
      run = b % 2 == 0 ? RunFreeze : RunKeep;
      clear = b % 4 != 0;
      frozen_rule[b] = run == RunFreeze;
      op = engine_op(b, clear, run);
      push_ok(last_taken + 32 + 16 * b, op);
      ndb_adapt_event(last_taken + 32 + 16 * b, op);
    end

    // CMD.REALIGN 80 clocks after that snapshot, so the next one is on an
    // invalid beat well before the new stream
    wait_index_at(last_taken + 160);
    env.sb.end_window = 1;
    env.apb.wr(AddrCmd, 32'(1 << CmdRealignLsb));
    index_now(realign_index);
    env.clocks(60);
    if (env.sb.state != SbIdle) ndb_log::error("stream still running after CMD.REALIGN");
    env.sb.end_window = 0;
    env.align(pulse, 300);
    env.wait_aligned(pulse);
    ndb_log::info($sformatf("events from %0d, realigned at %0d, snapshot %0d, new stream from %0d",
                            last_taken + 32, realign_index, lost_snap, env.sb.first_index()));
    if (realign_index >= lost_snap - 16 || env.sb.first_index() <= lost_snap)
      ndb_log::error($sformatf("snapshot %0d is not between the realignment at %0d and the new stream at %0d",
                               lost_snap, realign_index, env.sb.first_index()));

    // the beams that were not frozen adapt on from the new stream
    wait_index_at(env.sb.first_index() + step * After);
    snap_end(0, at);
    env.clocks(EngineSettle);
    wait_model(at);
    drops = ndb_adapt_snap_drops();
    ndb_log::info($sformatf("%0d snapshots in the model, %0d dropped", ndb_adapt_snapshots(), drops));
    if (drops == 0) ndb_log::error("no snapshot fell on an invalid beat");
    env.apb.expect_read(AddrSnapDropCnt, 32'(drops), "SNAP_DROP_CNT after the realignment");
    expect_snap_irq(1, "after the realignment");
    for (int b = 0; b < env.num_beam; b++) begin
      env.apb.rd(AddrAdStatus + 18'(BeamStride * b), status);
      if (status[0] != frozen_rule[b])
        ndb_log::error($sformatf("beam %0d: AD_STATUS.FROZEN %0b after a lone %0s", b, status[0],
                                 frozen_rule[b] ? "freeze" : "clear-wa"));
      expect_engine(b, "after the lone events");
    end
    env.apb.expect_read(AddrLateCmdCnt, 0, "LATE_CMD_CNT after the lone events");
    ndb_log::hit("event_on_dropped_snapshot");

    // the last commits live, every beat against the model
    for (int b = 0; b < env.num_beam; b++) ndb_adapt_flush(b);
    env.swap_banks(env.all_beams(), index);
    env.clocks(600);
    env.check_active_weights(env.all_beams());
    env.quiesce(at);
    env.check_no_loss();
  endtask

  // The whole buffer

  task automatic capture_full_buffer();
    localparam longint DrainAddr = 64'h0000_0009_0000_0000;
    localparam longint FillAddr = 64'h0000_000A_0000_0000;
    localparam int LongLength = 300;
    logic [31:0] want[$];
    logic [31:0] status;
    logic [31:0] value;
    longint now;
    longint event_index;
    int rows_wrong;
    env.max_cycles = 260000;
    start_stream(env.max_cycles);
    read_buffer_rows();
    bus_clear();
    fork
      bus_monitor();
    join_none
    env.axi.max_delay = 10;
    env.axi.ready_percent = 60;
    env.apb.wr(AddrIrqEnable, IrqCapBits);

    // every row from a calibrated source, started on an event
    env.apb.wr(AddrCapLanes, 32'(env.all_lanes()));
    env.apb.wr(AddrCapLength, buffer_rows);
    env.apb.wr(AddrCapCtrl, 32'(ModeCapture | (SourceCal << 4) | (1 << 8)));
    env.apb.wr(AddrCapStart, 32'h1);
    index_now(now);
    event_index = (now + 3000) & ~64'd1;
    push_ok(event_index, OpCaptureStart);
    wait_cap_idle(status);
    expect_done(status, 0, "capture of every row");
    expect_irq(IrqCapDone, "capture of every row");
    // the scoreboard records a beat only once its beam beat is out
    env.clocks(100);
    if (ndb_cal_capture_expect(SourceCal, env.all_lanes(), event_index, buffer_words) < 0) begin
      ndb_log::error($sformatf("the model has no record of the beats from index %0d", event_index));
      return;
    end
    for (int w = 0; w < buffer_words; w++) want.push_back(32'(ndb_cal_expected(w)));
    for (int r = 0; r < buffer_rows; r++) begin
      int w;
      w = r * RowWords + (r * 37) % RowWords;
      env.apb.expect_read(WinCaptureBase + 18'(4 * w), want[w], $sformatf(
                          "WIN_CAPTURE[%0d] of the captured row %0d", w, r));
    end

    // drained with CAP_LENGTH 0
    clear_irq(IrqCapDone);
    axi_watch = 1;
    aw_addr.delete();
    aw_beats.delete();
    set_addr(DrainAddr);
    env.apb.wr(AddrCapLength, 0);
    cap_run(ModeDrain, status);
    expect_done(status, 0, "drain of every row");
    expect_irq(IrqCapDone, "drain of every row");
    check_contiguous(aw_addr, aw_beats, DrainAddr, buffer_words * 4, "drain of every row");
    foreach (aw_beats[i])
      if (aw_beats[i] != 16)
        ndb_log::error($sformatf("drain burst %0d has %0d beats from an aligned address", i,
                                 aw_beats[i]));
    if (env.axi.mem.num() != buffer_words / 4)
      ndb_log::error($sformatf("drain wrote %0d memory words, expected %0d", env.axi.mem.num(),
                               buffer_words / 4));
    rows_wrong = 0;
    for (int r = 0; r < buffer_rows; r++) begin
      int bad;
      bad = 0;
      for (int w = r * RowWords; w < (r + 1) * RowWords; w++) begin
        longint key;
        key = word_key(DrainAddr + 4 * w);
        value = env.axi.mem.exists(key) ? env.axi.mem[key][32*(w%4)+:32] : 32'hx;
        if (value !== want[w]) begin
          if (bad == 0 && rows_wrong < 6)
            ndb_log::error($sformatf(
                           "drained row %0d: word %0d at 0x%0h holds 0x%08h, model 0x%08h",
                           r,
                           w,
                           DrainAddr + 4 * w,
                           value,
                           want[w]
                           ));
          bad++;
        end
      end
      if (bad > 0) rows_wrong++;
    end
    if (rows_wrong > 0)
      ndb_log::error($sformatf("%0d of %0d drained rows differ from the model", rows_wrong,
                               buffer_rows));
    ndb_log::info($sformatf("drain: %0d bursts, at most %0d write bursts open, %0d rows differ",
                            aw_addr.size(), max_writes_open, rows_wrong));

    // filled with CAP_LENGTH above the row count, read back through the window
    clear_irq(IrqCapDone);
    fill_memory(FillAddr, buffer_rows * RowBytes);
    ar_addr.delete();
    ar_beats.delete();
    set_addr(FillAddr);
    env.apb.wr(AddrCapLength, LongLength);
    cap_run(ModeFill, status);
    expect_done(status, 0, "fill of every row");
    expect_irq(IrqCapDone, "fill of every row");
    check_contiguous(ar_addr, ar_beats, FillAddr, buffer_words * 4, "fill of every row");
    foreach (ar_beats[i])
      if (ar_beats[i] != 16)
        ndb_log::error($sformatf("fill burst %0d has %0d beats from an aligned address", i,
                                 ar_beats[i]));
    axi_watch = 0;
    rows_wrong = 0;
    for (int r = 0; r < buffer_rows; r++) begin
      int bad;
      bad = 0;
      for (int w = r * RowWords; w < (r + 1) * RowWords; w++) begin
        logic [31:0] expected;
        expected = env.axi.mem[word_key(FillAddr)+w/4][32*(w%4)+:32];
        env.apb.rd(WinCaptureBase + 18'(4 * w), value);
        if (value != expected) begin
          if (bad == 0 && rows_wrong < 6)
            ndb_log::error($sformatf("filled row %0d: WIN_CAPTURE[%0d] 0x%08h, memory 0x%08h", r,
                                     w, value, expected));
          bad++;
        end
      end
      if (bad > 0) rows_wrong++;
    end
    if (rows_wrong > 0)
      ndb_log::error($sformatf("%0d of %0d filled rows differ from memory", rows_wrong, buffer_rows
                     ));
    ndb_log::info($sformatf("fill: %0d bursts, at most %0d read bursts open, %0d rows differ",
                            ar_addr.size(), max_reads_open, rows_wrong));
    if (max_writes_open > 4 || max_reads_open > 4)
      ndb_log::error($sformatf("%0d write and %0d read bursts open, limit 4", max_writes_open,
                               max_reads_open));
    if (ar_addr.size() != buffer_rows * RowBytes / BurstBytes ||
        aw_addr.size() != buffer_rows * RowBytes / BurstBytes)
      ndb_log::error($sformatf("%0d write and %0d read bursts, expected %0d each", aw_addr.size(),
                               ar_addr.size(), buffer_rows * RowBytes / BurstBytes));
    ndb_log::hit("capture_all_rows");
    env.check_no_loss();
  endtask
endclass
