// Top-level test of a guard trip met by a soft reset
import "DPI-C" function void ndb_adapt_soft_reset(int aborted);

class ndb_tests_guard extends ndb_tests_adapt;
  localparam int Beam = 0;
  localparam int Settle = 8;
  localparam int SceneSeed = 61;
  localparam real LookDeg = 12.0;
  localparam real InterfererDeg = -35.0;
  localparam real InterfererDb = 30.0;
  localparam real SnrDb = 10.0;
  localparam real BackoffDb = 12.0;
  localparam int IrqGuardTrip = 8;
  localparam int IrqAligned = 7;

  // The trip pass counts in AD_UPDATE_CNT about update_clock clocks after
  // its snapshot sample is at the ingest output. S is placed at these
  // offsets from that clock.
  localparam int NumOffsets = 17;
  localparam int Offsets[NumOffsets] = '{
      -40, -16, -10, -8, -7, -6, -5, -4, -3, -2, 0, 2, 4, 8, 16, 32, 64
  };

  // The snapshot must reach the beam port before S, or the model never sees it
  localparam int ModelLag = LatencyLimit + 4;

  int aux;
  int trip_pass;
  int update_clock;
  int ctrl_waits;
  longint trip_snap;
  longint scene_end;
  int skipped;

  // First beam 0 beat after the soft reset
  bit watch_first;
  bit first_seen;
  logic [7:0] first_user;

  function new(ndb_env env);
    super.new(env);
    scene_end = -1;
  endfunction

  static task automatic dispatch(input ndb_env env, input string name, output bit found);
    ndb_tests_guard tests;
    tests = new(env);
    found = 1;
    case (name)
      "guard_trip_soft_reset": tests.guard_trip_soft_reset();
      default: found = 0;
    endcase
  endtask

  function string signed_text(longint value);
    return value < 0 ? $sformatf("%0d", value) : $sformatf("+%0d", value);
  endfunction

  task automatic first_beat_monitor();
    forever begin
      @(negedge env.lane_vif.clk);
      #1;
      if (watch_first && !first_seen && env.axis_vif.tvalid[Beam]) begin
        first_seen = 1;
        first_user = env.axis_vif.tuser[8*Beam+:8];
      end
    end
  endtask

  function engine_setup_t trip_setup(int commit_period);
    engine_setup_t setup;
    setup = default_setup(aux);
    setup.commit_period = commit_period;
    setup.acq_mu = 0;
    setup.acq_leak = 0;
    setup.trk_mu = 0;
    setup.guard = 32'h0010_0000;
    return setup;
  endfunction

  // The user alone for Settle snapshots, at the level it keeps when an
  // interferer 30 dB above it appears just before the next one
  task automatic drive_scene(longint first);
    longint u0;
    longint u1;
    longint u2;
    u0 = env.sb.u_of(first) - 40;
    u1 = env.sb.u_of(first + 2 * longint'(Interval) * Settle) - 24;
    u2 = u1 + 6 * Interval;
    if (u0 < env.cycle + 4) ndb_log::error("scene starts in the past");
    void'(ndb_adapt_scene(SceneSeed, SnrDb, BackoffDb + InterfererDb));
    void'(ndb_adapt_source(0, LookDeg, 0.0, 1));
    if (ndb_adapt_drive(u0, u1) < 0) ndb_log::error("user scene could not be driven");
    void'(ndb_adapt_scene(SceneSeed + 1, SnrDb, BackoffDb));
    void'(ndb_adapt_source(0, LookDeg, 0.0, 1));
    void'(ndb_adapt_source(1, InterfererDeg, InterfererDb, 0));
    if (ndb_adapt_drive(u1, u2) < 0) ndb_log::error("interferer scene could not be driven");
    scene_end = u2;
  endtask

  // Beam 0 frozen, its configuration, then snapshots from first with a thaw
  // and clear-wa that rides on the first of them
  task automatic case_start(input int commit_period, output longint first);
    logic [31:0] status;
    longint now;
    longint index;
    longint clocks;
    env.apb.rd(AddrAdStatus, status);
    if (!status[0]) begin
      engine_now(Beam, 0, 0, RunFreeze, index);
      wait_frozen(Beam, clocks);
    end
    configure(Beam, trip_setup(commit_period));
    clear_irq(IrqGuardTrip + Beam);
    index_now(now);
    first = (now + 1400) & ~64'd1;
    while (env.sb.u_of(first) - 40 <= scene_end) first += 2 * longint'(Interval);
    drive_scene(first);
    snap_start(first, Interval);
    engine_now(Beam, 0, 1, RunThaw, index);
  endtask

  task automatic clear_irq(int bit_index);
    env.apb.wr(AddrIrqStatus, 32'(1) << bit_index);
  endtask

  // Without a soft reset: which pass trips and when it counts
  task automatic reference_case();
    logic [31:0] count;
    logic [31:0] status;
    longint first;
    longint stop;
    longint end_clock;
    longint read_clock[$];
    logic [31:0] read_count[$];
    int frozen, page, tripped, acquiring, updates, commits, trips;
    int counted_at;
    case_start(0, first);

    // AD_UPDATE_CNT as often as the bus allows, until the interferer has been
    // there for five snapshots, then snapshots stop between two of them
    end_clock = env.sb.clock_of(first + 2 * longint'(Interval) * (Settle + 5)) + Interval / 2;
    while (env.cycle < end_clock) begin
      env.apb.rd(AddrAdUpdateCnt, count);
      read_clock.push_back(env.apb.last_done);
      read_count.push_back(count);
    end
    env.apb.rd(AddrAdStatus, status);
    snap_stop(stop);
    wait_model(stop + 64);
    ndb_adapt_status(Beam, frozen, page, tripped, acquiring, updates, commits, trips);
    if (!status[0] || trips != 1 || !tripped) begin
      ndb_log::error($sformatf("reference: beam frozen %0d, the model %0d trips", status[0], trips));
      return;
    end
    trip_snap = ndb_adapt_commit_snap(Beam, -1);
    trip_pass = int'((trip_snap - first) / (2 * Interval));
    if (trip_pass < Settle || trip_pass - Settle > 4) begin
      ndb_log::error($sformatf("reference: pass %0d tripped, the interferer comes at pass %0d",
                               trip_pass, Settle));
      return;
    end

    // the first read that shows the trip pass counted
    counted_at = -1;
    foreach (read_count[i]) begin
      if (counted_at < 0 && int'(read_count[i]) >= updates) counted_at = i;
    end
    if (counted_at <= 0) begin
      ndb_log::error($sformatf("reference: AD_UPDATE_CNT never read %0d", updates));
      return;
    end
    update_clock = int'(read_clock[counted_at] - env.sb.clock_of(trip_snap));
    ndb_log::info($sformatf(
                  "reference: pass %0d trips on the snapshot at %0d, AD_UPDATE_CNT %0d in clock %0d and %0d in clock %0d, %0d clocks after the sample",
                  trip_pass,
                  trip_snap,
                  read_count[counted_at-1],
                  read_clock[counted_at-1],
                  read_count[counted_at],
                  read_clock[counted_at],
                  update_clock
                  ));
    check_engine(Beam, "after the reference trip");
    check_wd("after the reference trip");
    expect_irq_bit(IrqGuardTrip + Beam, 1, "reference");
  endtask

  task automatic expect_irq_bit(int bit_index, bit expected, string what);
    logic [31:0] status;
    env.apb.rd(AddrIrqStatus, status);
    if (status[bit_index] != expected)
      ndb_log::error($sformatf("%s: IRQ_STATUS bit %0d is %0d, expected %0d", what, bit_index,
                               status[bit_index], expected));
  endtask

  // Both banks hold w = wd of the page, as the model forms the guard commit
  task automatic check_wd(string what);
    logic [31:0] active;
    logic [31:0] shadow;
    int wrong;
    wrong = 0;
    for (int k = 0; k < 4 * env.num_elem; k++) begin
      env.apb.rd(WinWeightActiveBase + 18'(4 * (64 * Beam + k)), active);
      env.apb.rd(WinWeightShadowBase + 18'(4 * (64 * Beam + k)), shadow);
      if (active != 32'(ndb_adapt_commit_word(Beam, -1, k)) ||
          active != 32'(ndb_adapt_model_page_word(Beam, 0, 0, k)) || shadow != active)
        wrong++;
    end
    if (wrong > 0)
      ndb_log::error($sformatf("%s: %0d active or shadow weights differ from wd of the page", what,
                               wrong));
  endtask

  // Soft reset from S = update clock + offset for length clocks. Snapshots
  // are stopped inside it. The block's AD_UPDATE_CNT tells whether the
  // trip pass counted before S, and the model follows it.
  task automatic sweep_case(int n, int offset, int length);
    logic [31:0] updates_read;
    logic [31:0] status;
    longint first;
    longint snap;
    longint plan;
    longint start_clock;
    longint start_index;
    longint stop;
    longint pulse;
    longint last_fed;
    longint end_clock;
    longint swap_clock;
    longint clocks;
    int frozen, page, tripped, acquiring, updates, commits, trips;
    int waited;
    bit aborted;
    string what;

    case_start(trip_pass - 2, first);
    snap = first + 2 * longint'(Interval) * trip_pass;
    plan = env.sb.clock_of(snap) + update_clock + offset;
    what = $sformatf("soft reset %0d at update clock %s", n, signed_text(offset));
    if (plan - env.sb.clock_of(snap) < ModelLag) begin
      ndb_log::info($sformatf("%s: skipped, S only %0d clocks after the snapshot", what,
                              plan - env.sb.clock_of(snap)));
      skipped++;
      snap_stop(stop);
      wait_model(stop + 64);
      return;
    end
    env.clocks(int'(plan - 1 - ctrl_waits - env.cycle));
    env.sb.end_window = 1;
    env.apb.wr(AddrCtrl, ResetCtrl | 32'h1);
    start_clock = env.apb.last_done;
    ctrl_waits = env.apb.last_waits;
    start_index = env.sb.index_at(start_clock);
    if (start_clock != plan)
      ndb_log::error($sformatf("%s: S in clock %0d, planned %0d", what, start_clock, plan));
    env.apb.wr(AddrEngCtrl, 32'h0);
    index_now(stop);
    env.clocks(int'(start_clock + length - 2 - env.cycle));
    env.apb.wr(AddrCtrl, ResetCtrl);
    end_clock = env.apb.last_done;
    if (env.apb.last_done - start_clock != length)
      ndb_log::error($sformatf("%s: lasted %0d clocks", what, env.apb.last_done - start_clock));

    // the old stream ends, then the model is told what the block kept
    waited = 0;
    while (env.sb.state == SbActive && waited < 100) begin
      env.clocks(1);
      waited++;
    end
    if (env.sb.state == SbActive) ndb_log::error($sformatf("%s: stream still running", what));
    env.sb.end_window = 0;
    last_fed = env.sb.index_of(env.sb.last_u);
    ndb_adapt_snap(stop, 0, -1, 0, 0);
    ndb_dpi_soft_reset(start_index);
    ndb_dpi_clear_pipeline();
    if (ndb_adapt_snapshots() == 0 || last_fed < snap) begin
      ndb_log::error($sformatf("%s: the snapshot at %0d never reached the model", what, snap));
      return;
    end
    ndb_adapt_status(Beam, frozen, page, tripped, acquiring, updates, commits, trips);
    env.apb.rd(AddrAdUpdateCnt + 18'(BeamStride * Beam), updates_read);
    if (int'(updates_read) == updates) aborted = 0;
    else if (int'(updates_read) == updates - 1) aborted = 1;
    else begin
      ndb_log::error($sformatf("%s: AD_UPDATE_CNT %0d, the model %0d with the trip pass", what,
                               updates_read, updates));
      aborted = 1;
    end
    ndb_adapt_soft_reset(aborted ? 1 << Beam : 0);
    ndb_log::hit(aborted ? "guard_trip_aborted_by_soft_reset" : "guard_trip_through_soft_reset");

    // the guard commit within 16 clocks of the end, then a new alignment
    if (!aborted) begin
      wait_frozen(Beam, clocks, 40);
      env.apb.rd(AddrAdStatus + 18'(BeamStride * Beam), status);
      if (status[2:0] != 3'b101)
        ndb_log::error($sformatf("%s: AD_STATUS 0x%0h, FROZEN and TRIPPED expected", what, status));
    end
    first_seen = 0;
    watch_first = 1;
    env.align(pulse, 24);
    env.wait_aligned(pulse);
    env.clocks(60);
    watch_first = 0;

    check_engine(Beam, what);
    expect_irq_bit(IrqGuardTrip + Beam, !aborted, what);
    env.check_active_weights(1 << Beam);
    if (!aborted) check_wd(what);

    // a guard swap after S, from a guard pass repeated after the soft reset,
    // within 16 clocks of its end
    swap_clock = env.sb.clock_of(ndb_adapt_last_swap(Beam));
    if (!aborted && swap_clock >= start_clock && swap_clock > end_clock + 16)
      ndb_log::error($sformatf("%s: guard swap live in clock %0d, the soft reset ended in %0d", what,
                               swap_clock, end_clock));
    if (!aborted && swap_clock > end_clock) ndb_log::hit("guard_pass_repeated_after_soft_reset");

    // The guard swap that fell between the two streams marks the first beat
    // of the new one
    if (!first_seen) ndb_log::error($sformatf("%s: no beat after the soft reset", what));
    else if (first_user[2] != (!aborted && ndb_adapt_last_swap(Beam) > last_fed))
      ndb_log::error($sformatf("%s: first beat after it has tuser 0x%02h, new-bank flag %0d expected",
                               what, first_user, !aborted && ndb_adapt_last_swap(Beam) > last_fed));
    ndb_log::info($sformatf(
                  "%s: trip %s, AD_SWAP_INDEX %0d (clock S%s), last old beat %0d, first beat tuser 0x%02h",
                  what,
                  aborted ? "aborted" : "completed",
                  ndb_adapt_last_swap(Beam),
                  signed_text(env.sb.clock_of(ndb_adapt_last_swap(Beam)) - start_clock),
                  last_fed,
                  first_user
                  ));
  endtask

  task automatic guard_trip_soft_reset();
    longint pulse;
    int completed;
    int aborted_count;
    env.max_cycles = 40000 + (NumOffsets + 1) * 7000;
    adapt_start();
    fork
      first_beat_monitor();
    join_none
    build_page(0, LookDeg, 4, 4, 0, 56, aux);
    load_page(Beam, 0, 0, aux + 1);
    env.load_random_weights(env.all_beams() & ~(1 << Beam), 12000);
    env.align(pulse);
    env.wait_aligned(pulse);
    env.apb.expect_read(AddrCtrl, ResetCtrl, "CTRL before the cases");
    env.apb.wr(AddrCtrl, ResetCtrl);
    ctrl_waits = env.apb.last_waits;

    reference_case();
    if (update_clock <= 0) return;

    completed = 0;
    aborted_count = 0;
    for (int n = 0; n < NumOffsets; n++) begin
      int trips_before;
      int trips_after;
      int frozen, page, tripped, acquiring, updates, commits;
      int skipped_before;
      ndb_adapt_status(Beam, frozen, page, tripped, acquiring, updates, commits, trips_before);
      skipped_before = skipped;
      sweep_case(n, Offsets[n], 14 + 2 * (n % 3));
      ndb_adapt_status(Beam, frozen, page, tripped, acquiring, updates, commits, trips_after);
      if (skipped != skipped_before) continue;
      if (trips_after > trips_before) completed++;
      else aborted_count++;
    end
    ndb_log::info($sformatf(
                  "%0d soft resets around the trip: %0d trips completed, %0d aborted, %0d skipped",
                  NumOffsets,
                  completed,
                  aborted_count,
                  skipped));
    if (completed == 0 || aborted_count == 0)
      ndb_log::error("the sweep did not place soft resets on both sides of the trip");
    check_common_counters();
    finish_stream(10000);
  endtask
endclass
