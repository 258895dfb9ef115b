// Top-level tests of adaptive operation
class ndb_tests_adapt extends ndb_tests;
  localparam int PageCmdWaitLimit = 80;
  localparam int Interval = 256;
  localparam int SnapSamples = 2 * Interval;
  localparam int RunFreeze = 1;
  localparam int RunThaw = 2;
  localparam int ChoiceOld = 0;
  localparam int ChoiceNew = 1;

  typedef struct {
    int num_aux;
    int commit_period;
    int auto_swap;
    int acq_mu;
    int acq_leak;
    int trk_mu;
    int trk_leak;
    int smooth;
    int acq_len;
    int delta;
    int guard;
  } engine_setup_t;

  int page_waits[$];
  longint first_snap;
  int interval;

  function new(ndb_env env);
    super.new(env);
    interval = Interval;
  endfunction

  task automatic run_adapt(input string name, output bit found);
    found = 1;
    case (name)
      "adapt_autoswap": adapt_autoswap();
      "adapt_sched_swap": adapt_sched_swap();
      "distortionless": distortionless();
      "resteer_slot": resteer_slot();
      "freeze_write": freeze_write();
      "mask_reload": mask_reload();
      "mainlobe_derivative": mainlobe_derivative();
      "column_commit_running": column_commit_running();
      "event_with_snapshot": event_with_snapshot();
      default: found = 0;
    endcase
  endtask

  // Common pieces

  task automatic adapt_start();
    start();
    if (ndb_adapt_init(env.num_elem, env.num_beam) != 0) ndb_log::error("engine model not built");
    env.sb.adapt = 1;
    for (int b = 0; b < env.num_beam; b++) env.set_shift(b, 18);
  endtask

  function engine_setup_t default_setup(int num_aux);
    engine_setup_t setup;
    setup.num_aux = num_aux;
    setup.commit_period = 0;
    setup.auto_swap = 1;
    setup.acq_mu = 3;
    setup.acq_leak = 6;
    setup.trk_mu = 7;
    setup.trk_leak = 0;
    setup.smooth = 4;
    setup.acq_len = 128;
    setup.delta = 32'h0010_0000;
    setup.guard = 32'hFFFF_FFFF;
    return setup;
  endfunction

  // Only while the beam is frozen, so the engine and the model agree on when it applies
  task automatic configure(int beam, engine_setup_t setup);
    logic [17:0] offset;
    offset = 18'(BeamStride * beam);
    env.apb.wr(AddrAdCfg + offset,
               32'(setup.num_aux | (setup.commit_period << 8) | (setup.auto_swap << 16)));
    env.apb.wr(AddrAdStep + offset,
               32'(setup.acq_mu | (setup.acq_leak << 4) | (setup.trk_mu << 12) |
                                         (setup.trk_leak << 16) | (setup.smooth << 24)));
    env.apb.wr(AddrAdAcqLen + offset, 32'(setup.acq_len));
    env.apb.wr(AddrAdDelta + offset, 32'(setup.delta));
    env.apb.wr(AddrAdGuard + offset, 32'(setup.guard));
    ndb_adapt_cfg(beam, setup.num_aux, setup.commit_period, setup.auto_swap, setup.acq_mu,
                  setup.acq_leak, setup.trk_mu, setup.trk_leak, setup.smooth, setup.acq_len,
                  setup.delta, setup.guard);
  endtask

  // Pages

  function logic [31:0] page_op(int beam, int page, int word, bit read);
    return {read, 17'b0, 2'(beam), 3'b0, 1'(page), 2'b0, 6'(word)};
  endfunction

  task automatic page_cmd(input int beam, input int page, input int word, input bit read,
                          output bit err);
    env.apb.write(AddrPageCmd, page_op(beam, page, word, read), err, 4'hF, PageCmdWaitLimit);
    page_waits.push_back(env.apb.last_waits);
  endtask

  task automatic stage_slot_word(int slot, int word);
    for (int k = 0; k < 4 * env.num_elem; k++)
      env.apb.wr(WinStagingBase + 18'(4 * k), 32'(ndb_adapt_page_word(slot, word, k)));
  endtask

  // One word of a built page through the staging window, mirrored when taken
  task automatic write_page_word(int beam, int page, int slot, int word, bit expect_taken = 1);
    bit err;
    stage_slot_word(slot, word);
    page_cmd(beam, page, word, 0, err);
    if (err == expect_taken)
      ndb_log::error($sformatf(
                     "PAGE_CMD write of beam %0d page %0d word %0d %s",
                     beam,
                     page,
                     word,
                     err ? "got PSLVERR" : "was taken, PSLVERR expected"
                     ));
    if (!err && ndb_adapt_model_word(beam, page, slot, word) != 0)
      ndb_log::error(
          $sformatf(
          "engine model refused the page write of beam %0d page %0d word %0d", beam, page, word));
  endtask

  task automatic load_page(int beam, int page, int slot, int words);
    for (int w = 0; w < words; w++) write_page_word(beam, page, slot, w);
  endtask

  // Loads a page word into staging and compares it with the model's page
  task automatic check_page_word(int beam, int page, int word, string when);
    bit err;
    logic [31:0] data;
    page_cmd(beam, page, word, 1, err);
    if (err) begin
      ndb_log::error($sformatf(
                     "PAGE_CMD read of beam %0d page %0d word %0d got PSLVERR", beam, page, word));
      return;
    end
    for (int k = 0; k < 4 * env.num_elem; k++) begin
      env.apb.rd(WinStagingBase + 18'(4 * k), data);
      if (data != 32'(ndb_adapt_model_page_word(beam, page, word, k)))
        ndb_log::error($sformatf(
                       "beam %0d page %0d word %0d entry %0d read 0x%08h, expected 0x%08h (%s)",
                       beam,
                       page,
                       word,
                       k,
                       data,
                       ndb_adapt_model_page_word(
                           beam, page, word, k
                       ),
                       when
                       ));
    end
  endtask

  // Engine control and snapshots

  function int engine_op(int beam, int page, bit clear, int run);
    return OpEngineCtl | (beam << 4) | (page << 6) | (int'(clear) << 7) | (run << 8);
  endfunction

  task automatic engine_now(input int beam, input int page, input bit clear, input int run,
                            output longint index);
    int op;
    op = engine_op(beam, page, clear, run);
    env.imm_event_ok(op, index);
    if (index >= 0) ndb_adapt_event(index, op);
  endtask

  task automatic engine_at(longint index, int beam, int page, bit clear, int run);
    bit err;
    int op;
    op = engine_op(beam, page, clear, run);
    push(index, op, err);
    if (err) begin
      ndb_log::error($sformatf("engine-control push 0x%08h at %0d rejected", op, index));
      return;
    end
    if (ndb_dpi_event(index, op) != 0)
      ndb_log::error($sformatf("model refused the event 0x%08h at index %0d", op, index));
    ndb_adapt_event(index, op);
  endtask

  // The first slot boundary from FRAME_INDEX at least the given clocks ahead
  task automatic future_slot(input int clocks_ahead, output longint slot);
    longint frame;
    longint now;
    env.apb.rd64(AddrFrameIndexLo, frame);
    index_now(now);
    slot = frame;
    while (slot < now + 2 * longint'(clocks_ahead)) slot += 2 * longint'(env.drv.period);
  endtask

  task automatic snap_start(longint first, int clocks);
    longint now;
    index_now(now);
    interval   = clocks;
    first_snap = first;
    env.apb.wr(AddrSnapInterval, 32'(clocks));
    env.apb.wr(AddrSnapNextLo, first[31:0]);
    env.apb.wr(AddrSnapNextHi, first[63:32]);
    env.apb.wr(AddrEngCtrl, 32'h1);
    ndb_adapt_snap(now, 1, first, clocks, 0);
  endtask

  // Snapshot sample of number j, and the first one at or after an index
  function longint snap_at(longint j);
    return first_snap + 2 * longint'(interval) * j;
  endfunction

  function longint snap_after(longint index);
    longint j;
    j = (index - first_snap + 2 * longint'(interval) - 1) / (2 * longint'(interval));
    return snap_at(j < 0 ? 0 : j);
  endfunction

  // Stops snapshots between two of them; the model is told the index read back
  task automatic snap_stop(output longint at);
    env.apb.wr(AddrEngCtrl, 32'h0);
    index_now(at);
    ndb_adapt_snap(at, 0, -1, 0, 48);
  endtask

  task automatic wait_index_at(longint index);
    longint now;
    index_now(now);
    if (now < index) env.clocks(int'((index - now) / 2));
  endtask

  // The model has taken every beat up to the index
  task automatic wait_model(longint index);
    env.wait_u(env.sb.u_of(index) + 1);
  endtask

  task automatic wait_snapshots(longint count, int limit = 400000);
    int waited;
    waited = 0;
    while (ndb_adapt_snapshots() < count && waited < limit) begin
      env.clocks(16);
      waited += 16;
    end
    if (waited >= limit)
      ndb_log::error($sformatf("model saw %0d snapshots, %0d expected", ndb_adapt_snapshots(), count
                     ));
  endtask

  task automatic wait_frozen(input int beam, output longint clocks, input int limit = 4000);
    logic [31:0] status;
    longint start_cycle;
    start_cycle = env.cycle;
    do begin
      env.apb.rd(AddrAdStatus + 18'(BeamStride * beam), status);
    end while (!status[0] && env.cycle - start_cycle < limit);
    clocks = env.cycle - start_cycle;
    if (!status[0]) ndb_log::error($sformatf("beam %0d not frozen after %0d clocks", beam, limit));
  endtask

  // Freezes the beams on their pages and waits until the model has caught up
  task automatic freeze_all(int beams, int pages = 0);
    longint index;
    longint last;
    longint clocks;
    last = 0;
    for (int b = 0; b < env.num_beam; b++) begin
      if (!beams[b]) continue;
      engine_now(b, pages >> b & 1, 0, RunFreeze, index);
      if (index > last) last = index;
    end
    for (int b = 0; b < env.num_beam; b++) if (beams[b]) wait_frozen(b, clocks);
    wait_model(snap_after(last) + 64);
  endtask

  task automatic thaw_all(int beams, bit clear, int pages = 0);
    longint index;
    for (int b = 0; b < env.num_beam; b++)
      if (beams[b]) engine_now(b, pages >> b & 1, clear, RunThaw, index);
  endtask

  // Status and counters of a quiet engine against the model
  task automatic check_engine(int beam, string when);
    int frozen, page, tripped, acquiring, updates, commits, trips;
    logic [17:0] offset;
    longint swap;
    offset = 18'(BeamStride * beam);
    ndb_adapt_status(beam, frozen, page, tripped, acquiring, updates, commits, trips);
    expect_reg(AddrAdStatus + offset, 32'({acquiring[0], tripped[0], page[0], frozen[0]}),
               $sformatf("AD_STATUS[%0d] %s", beam, when), 32'hF);
    expect_reg(AddrAdUpdateCnt + offset, 32'(updates), $sformatf("AD_UPDATE_CNT[%0d] %s", beam, when
               ));
    expect_reg(AddrAdCommitCnt + offset, 32'(commits), $sformatf("AD_COMMIT_CNT[%0d] %s", beam, when
               ));
    expect_reg(AddrAdTripCnt + offset, 32'(trips), $sformatf("AD_TRIP_CNT[%0d] %s", beam, when));
    swap = ndb_adapt_last_swap(beam);
    expect_reg(AddrAdSwapIndexLo + offset, swap[31:0], $sformatf("AD_SWAP_INDEX_LO[%0d] %s", beam,
                                                                 when));
    expect_reg(AddrAdSwapIndexHi + offset, swap[63:32], $sformatf("AD_SWAP_INDEX_HI[%0d] %s", beam,
                                                                  when));
  endtask

  task automatic check_common_counters();
    expect_reg(AddrSnapDropCnt, 32'(ndb_adapt_snap_drops()), "SNAP_DROP_CNT");
    expect_reg(AddrLateCmdCnt, 0, "LATE_CMD_CNT");
    expect_reg(AddrPushRejectCnt, 0, "PUSH_REJECT_CNT");
    expect_reg(AddrEventCnt, 32'(ndb_dpi_count(CntEvent, 0) - longint'(ndb_adapt_auto_swaps())),
               "EVENT_CNT");
  endtask

  task automatic check_live(int beams);
    for (int b = 0; b < env.num_beam; b++) begin
      if (beams[b] && ndb_adapt_pending(b) != 0)
        ndb_log::error($sformatf("beam %0d: %0d commits never went live", b, ndb_adapt_pending(b)));
    end
  endtask

  // Reads the active bank while AD_COMMIT_CNT stands still and compares it
  // with that commit of the model
  task automatic sample_active(int beam);
    logic [31:0] count_first;
    logic [31:0] count_last;
    logic [31:0] words[64];
    logic [17:0] offset;
    offset = 18'(BeamStride * beam);
    env.apb.rd(AddrAdCommitCnt + offset, count_first);
    for (int k = 0; k < 4 * env.num_elem; k++)
      env.apb.rd(WinWeightActiveBase + 18'(4 * (64 * beam + k)), words[k]);
    env.apb.rd(AddrAdCommitCnt + offset, count_last);
    if (count_first != count_last || count_first == 0) return;
    ndb_log::hit("active_bank_sampled_between_commits");
    if (ndb_adapt_commits(beam) < int'(count_first)) begin
      ndb_log::error($sformatf(
                     "beam %0d: AD_COMMIT_CNT %0d ahead of the model's %0d commits",
                     beam,
                     count_first,
                     ndb_adapt_commits(
                         beam
                     )
                     ));
      return;
    end
    for (int k = 0; k < 4 * env.num_elem; k++) begin
      if (words[k] != 32'(ndb_adapt_commit_word(beam, int'(count_first) - 1, k)))
        ndb_log::error($sformatf(
                       "beam %0d: active entry %0d is 0x%08h, commit %0d of the model 0x%08h",
                       beam,
                       k,
                       words[k],
                       count_first,
                       ndb_adapt_commit_word(
                           beam, int'(count_first) - 1, k
                       )
                       ));
    end
  endtask

  task automatic scene_drive(longint length);
    longint u0;
    int clipped;
    u0 = env.cycle + 2;
    clipped = ndb_adapt_drive(u0, u0 + length);
    if (clipped < 0) ndb_log::error("scene could not be driven on the lanes");
    else
      ndb_log::info(
          $sformatf(
          "scene on the lanes for %0d clocks, %0d samples clipped to 12 bits", length, clipped));
  endtask

  task automatic build_page(int slot, real look_deg, int num_look, int num_deriv, int masked,
                            int num_aux, output int aux);
    aux = ndb_adapt_page(slot, look_deg, num_look, num_deriv, masked, num_aux);
    if (aux < 0) ndb_log::error($sformatf("page for %.1f deg could not be built", look_deg));
  endtask

  // Four beams on their own look directions, 4 look and 4 derivative
  // constraints, page 0 loaded from slots 0 to 3
  task automatic four_beam_pages(output int aux);
    real looks[4];
    looks = '{-40.0, -14.0, 12.0, 38.0};
    for (int b = 0; b < env.num_beam; b++) begin
      build_page(b, looks[b], 4, 4, 0, 56, aux);
      load_page(b, 0, b, aux + 1);
    end
  endtask

  task automatic uc1_scene(int seed, real snr_db);
    void'(ndb_adapt_scene(seed, snr_db, 12.0));
    void'(ndb_adapt_source(0, 12.0, 0.0, 1));
    void'(ndb_adapt_source(1, -27.0, 10.0, 0));
    void'(ndb_adapt_source(1, 25.0, 10.0, 0));
  endtask

  task automatic finish_stream(int min_beats);
    longint u_end;
    env.quiesce(u_end);
    env.check_no_loss();
    check_stream_progress(min_beats);
  endtask

  // Auto swap: every commit predicted by the engine model goes live at the
  // index AD_SWAP_INDEX reads back, and every beat is bit-exact with it

  task automatic adapt_autoswap();
    localparam int Snapshots = 120;
    engine_setup_t setup;
    longint pulse;
    longint index;
    longint first;
    int aux;
    env.max_cycles = 200000;
    adapt_start();
    four_beam_pages(aux);
    for (int b = 0; b < env.num_beam; b++) begin
      setup = default_setup(aux);
      setup.commit_period = b;
      setup.acq_len = 32;
      configure(b, setup);
    end
    env.load_random_coefs(env.all_lanes());
    uc1_scene(21, 10.0);

    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_eq(index);
    scene_drive(longint'(Snapshots + 8) * Interval);
    future_slot(600, first);
    snap_start(first, Interval);
    thaw_all(env.all_beams(), 1);
    ndb_log::info($sformatf("first snapshot at %0d", first));

    for (int i = 1; i <= Snapshots / 8; i++) begin
      wait_snapshots(8 * i);
      sample_active(i % env.num_beam);
    end
    freeze_all(env.all_beams());

    check_live(env.all_beams());
    for (int b = 0; b < env.num_beam; b++) begin
      check_engine(b, "after the run");
      if (ndb_adapt_commits(b) < Snapshots / (b + 1) - 2)
        ndb_log::error($sformatf("beam %0d: only %0d commits", b, ndb_adapt_commits(b)));
      ndb_log::info($sformatf(
                    "beam %0d: K = %0d, %0d commits live, the last %0d samples after its snapshot",
                    b,
                    b + 1,
                    ndb_adapt_commits(
                        b
                    ),
                    ndb_adapt_live_delay(
                        b
                    )
                    ));
    end
    env.check_active_weights(env.all_beams());
    check_common_counters();
    finish_stream(Snapshots * Interval);
  endtask

  // Scheduled swaps swept across the commit write: the swap copies the
  // shadow as it was before the write in the same clock. Beam 0 stays in
  // auto swap and shows in each snapshot where the engine's passes fell, and
  // beams 1 to 3 take the scheduled swaps.

  task automatic adapt_sched_swap();
    localparam int Learn = 8;
    localparam int Sweep = 8;
    engine_setup_t setup;
    longint pulse;
    longint first;
    longint index;
    longint thaw_index;
    longint base;
    int spread[MaxBeam];
    int reference;
    int shortest;
    int longest;
    int aux;
    int total;
    int same_clock[MaxBeam];
    string outcome[MaxBeam];
    env.max_cycles = 150000;
    adapt_start();
    four_beam_pages(aux);

    // acquisition all through, so consecutive commits differ widely
    setup = default_setup(aux);
    setup.acq_len = 16'hFFFF;
    for (int b = 0; b < env.num_beam; b++) configure(b, setup);
    uc1_scene(22, 10.0);
    env.align(pulse);
    env.wait_aligned(pulse);
    scene_drive(longint'(Learn + 2 * Sweep + 14) * Interval);
    future_slot(600, first);
    snap_start(first, Interval);
    thaw_all(env.all_beams(), 1);

    // per snapshot, where the auto swap of each beam went live; the beams
    // keep their distance from beam 0 however the snapshot's passes fall
    wait_snapshots(Learn);
    freeze_all(env.all_beams());
    check_live(env.all_beams());
    shortest = 1 << 30;
    longest  = 0;
    for (int b = 0; b < env.num_beam; b++) spread[b] = 0;
    for (int n = 0; n < ndb_adapt_commits(0); n++) begin
      longint snap;
      int delay;
      snap  = ndb_adapt_commit_snap(0, n);
      delay = int'(ndb_adapt_commit_live(0, n) - snap);
      if (delay < shortest) shortest = delay;
      if (delay > longest) longest = delay;
      for (int b = 1; b < env.num_beam; b++) begin
        int distance;
        if (ndb_adapt_commit_snap(b, n) != snap) begin
          ndb_log::error($sformatf("beam %0d commit %0d is not from the snapshot at %0d", b, n, snap
                         ));
          continue;
        end
        distance = int'(ndb_adapt_commit_live(b, n) - ndb_adapt_commit_live(0, n));
        if (n > 0 && distance != spread[b])
          ndb_log::error(
              $sformatf(
              "beam %0d: auto swap %0d samples after beam 0, earlier %0d", b, distance, spread[b]));
        spread[b] = distance;
      end
    end
    ndb_log::info($sformatf(
                  "beam 0 auto swaps go live %0d to %0d samples after the snapshot, beams 1 to 3 %0d, %0d and %0d samples later",
                  shortest,
                  longest,
                  spread[1],
                  spread[2],
                  spread[3]
                  ));
    if (shortest <= 0 || shortest[0] || longest[0])
      ndb_log::error("auto swap not on a beat boundary");
    reference = shortest;

    // beams 1 to 3 to scheduled swaps, all four thawed on one index
    for (int b = 1; b < env.num_beam; b++) begin
      setup.auto_swap = 0;
      configure(b, setup);
    end
    env.apb.wr(AddrSchedLookahead, 32'd256);
    index_now(index);
    thaw_index = index + 600;
    for (int b = 0; b < env.num_beam; b++) engine_at(thaw_index, b, 0, 0, RunThaw);

    // one trial per snapshot, the swaps at offset -Sweep to Sweep from
    // where an auto swap would go live
    base = snap_after(thaw_index);
    for (int t = 0; t <= 2 * Sweep; t++) begin
      longint snap;
      longint at[MaxBeam];
      snap = base + longint'(SnapSamples) * (t + 1);
      wait_index_at(snap - 700);
      for (int b = 1; b < env.num_beam; b++) begin
        bit err;
        at[b] = snap + reference + spread[b] + (t - Sweep);
        push(at[b], OpBankSwap | (1 << (16 + b)), err);
        if (err) ndb_log::error($sformatf("bank swap of beam %0d at %0d rejected", b, at[b]));
        else ndb_adapt_sched_swap(at[b], b);
      end
    end
    wait_model(base + longint'(SnapSamples) * (2 * Sweep + 3));
    freeze_all(env.all_beams());

    // each trial took one bank whole, on the side of the write where the
    // specification puts it
    total = ndb_adapt_trials();
    for (int b = 0; b < env.num_beam; b++) begin
      same_clock[b] = 0;
      outcome[b] = "";
    end
    for (int i = 0; i < total; i++) begin
      int beam;
      int choice;
      int old_misses;
      int new_misses;
      int offset;
      int expected;
      longint swap;
      longint snap;
      longint live;
      ndb_adapt_trial(i, beam, swap, snap, choice, old_misses, new_misses);
      live = -1;
      for (int n = 0; n < ndb_adapt_commits(0); n++)
      if (ndb_adapt_commit_snap(0, n) == snap) live = ndb_adapt_commit_live(0, n);
      if (snap < 0 || live < 0) begin
        ndb_log::error($sformatf("beam %0d: swap at %0d has no commit or no reference", beam, swap
                       ));
        continue;
      end
      offset = int'(swap - live) - spread[beam];
      expected = offset < 0 ? ChoiceOld : ChoiceNew;
      outcome[beam] = {
        outcome[beam],
        $sformatf(
            " %0d:%s", offset, choice == ChoiceOld ? "old" : choice == ChoiceNew ? "new" : "?"
        )
      };
      if (offset == -2 || offset == -1) begin
        same_clock[beam]++;
        ndb_log::hit("sched_swap_in_commit_clock");
      end
      if (choice != expected)
        ndb_log::error($sformatf(
                       "beam %0d: swap at %0d (offset %0d) took %s, expected %s (beats missed: old %0d, new %0d)",
                       beam,
                       swap,
                       offset,
                       choice == ChoiceOld ? "the old bank" : choice == ChoiceNew ? "the new commit" :
                       choice == 2 ? "either, both matched" : "neither",
                       expected == ChoiceOld ? "the old bank" : "the new commit",
                       old_misses,
                       new_misses
                       ));
    end
    if (total != (env.num_beam - 1) * (2 * Sweep + 1))
      ndb_log::error($sformatf(
                     "%0d trials, %0d expected", total, (env.num_beam - 1) * (2 * Sweep + 1)));
    for (int b = 1; b < env.num_beam; b++) begin
      ndb_log::info($sformatf(
                    "beam %0d, offset from the auto-swap beat and bank taken:%s", b, outcome[b]));
      ndb_log::info($sformatf(
                    "beam %0d: %0d trials in the clock of the commit write", b, same_clock[b]));
      if (same_clock[b] == 0)
        ndb_log::error($sformatf("beam %0d: no trial in the clock of the commit write", b));
    end
    env.check_active_weights(env.all_beams());
    check_common_counters();
    finish_stream(8000);
  endtask

  // Constraint response of committed weights after adaptation from several
  // scenes, against the bound in the specification

  task automatic distortionless();
    localparam int Runs = 3;
    localparam int Snapshots = 40;
    engine_setup_t setup;
    longint pulse;
    longint first;
    int aux;
    int counted;
    real worst_ratio;
    real worst_db;
    real bound_db;
    real angles[Runs][3];
    angles = '{'{12.0, -27.0, 25.0}, '{-14.0, 40.0, -50.0}, '{38.0, 5.0, -20.0}};
    env.max_cycles = 200000;
    adapt_start();
    four_beam_pages(aux);
    setup = default_setup(aux);
    setup.commit_period = 1;
    setup.acq_mu = 2;
    setup.acq_leak = 0;
    setup.trk_mu = 4;
    setup.acq_len = 64;
    for (int b = 0; b < env.num_beam; b++) configure(b, setup);
    env.align(pulse);
    env.wait_aligned(pulse);
    worst_ratio = 0.0;
    worst_db = -400.0;
    bound_db = -400.0;
    counted = 0;

    for (int run = 0; run < Runs; run++) begin
      int commits_before[MaxBeam];
      void'(ndb_adapt_scene(41 + run, 10.0, 12.0));
      void'(ndb_adapt_source(0, angles[run][0], 0.0, 1));
      void'(ndb_adapt_source(1, angles[run][1], 10.0 + 5.0 * run, 0));
      void'(ndb_adapt_source(1, angles[run][2], 10.0, 0));
      scene_drive(longint'(Snapshots + 10) * Interval);
      if (run == 0) begin
        future_slot(600, first);
        snap_start(first, Interval);
      end
      for (int b = 0; b < env.num_beam; b++) commits_before[b] = ndb_adapt_commits(b);
      thaw_all(env.all_beams(), 1);
      wait_snapshots(ndb_adapt_snapshots() + Snapshots);
      freeze_all(env.all_beams());
      check_live(env.all_beams());

      for (int b = 0; b < env.num_beam; b++) begin
        real ratio;
        real level_db;
        real limit_db;
        int saturated;
        logic [31:0] data;

        // the block's active bank holds the last commit
        for (int k = 0; k < 4 * env.num_elem; k++) begin
          env.apb.rd(WinWeightActiveBase + 18'(4 * (64 * b + k)), data);
          ndb_adapt_check_word(k, int'(data));
          if (data != 32'(ndb_adapt_commit_word(b, -1, k)))
            ndb_log::error($sformatf(
                           "run %0d beam %0d: active entry %0d 0x%08h, model 0x%08h",
                           run,
                           b,
                           k,
                           data,
                           ndb_adapt_commit_word(
                               b, -1, k
                           )
                           ));
        end
        ratio = ndb_adapt_constraint_check(b, b, -1, level_db, limit_db, saturated);
        ndb_log::info($sformatf(
                      "run %0d beam %0d: look response off by %.1f dB, bound %.1f dB, worst deviation %.3f of the bound",
                      run,
                      b,
                      level_db,
                      limit_db,
                      ratio
                      ));
        if (saturated) ndb_log::error($sformatf("run %0d beam %0d: a weight saturated", run, b));

        // and every commit of the run, which the stream checked bit for bit
        for (int n = commits_before[b]; n < ndb_adapt_commits(b); n++) begin
          ndb_adapt_check_commit(b, n);
          ratio = ndb_adapt_constraint_check(b, b, n, level_db, limit_db, saturated);
          counted++;
          if (ratio > worst_ratio) worst_ratio = ratio;
          if (level_db > worst_db) worst_db = level_db;
          if (limit_db > bound_db) bound_db = limit_db;
          if (ratio > 1.0)
            ndb_log::error($sformatf(
                           "run %0d beam %0d commit %0d: constraint response %.3f times the bound",
                           run,
                           b,
                           n,
                           ratio
                           ));
        end
      end
    end
    ndb_log::info($sformatf(
                  "%0d commits checked: worst look response %.1f dB off, bound at most %.1f dB, worst %.3f of the bound",
                  counted,
                  worst_db,
                  bound_db,
                  worst_ratio
                  ));
    if (counted < Runs * env.num_beam * Snapshots / 2 - 8)
      ndb_log::error($sformatf("only %0d commits checked", counted));
    check_common_counters();
    finish_stream(Runs * Snapshots * Interval);
  endtask

  // DR-1: a slot re-steer of two adaptive beams with a bank swap and one
  // engine-control command each, and swaps of the other beams, on one index

  task automatic resteer_slot();
    engine_setup_t setup;
    longint pulse;
    longint first;
    longint slot;
    longint index;
    int aux;
    int found;
    real looks[4];
    looks = '{12.0, -14.0, 30.0, -35.0};
    env.max_cycles = 200000;
    adapt_start();
    for (int s = 0; s < 4; s++) build_page(s, looks[s], 4, 4, 0, 56, aux);
    for (int b = 0; b < 2; b++) begin
      load_page(b, 0, b, aux + 1);
      setup = default_setup(aux);
      configure(b, setup);
    end
    env.load_random_weights(4'b1100, 12000);
    uc1_scene(23, 10.0);
    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_banks(env.all_beams(), index);
    scene_drive(100000);
    future_slot(600, first);
    snap_start(first, Interval);
    thaw_all(4'b0011, 1);

    // page 1 filled while the beams run on page 0
    for (int b = 0; b < 2; b++) load_page(b, 1, b + 2, aux + 1);
    wait_snapshots(ndb_adapt_snapshots() + 10);

    // freeze, firmware puts the new quiescent weights in the shadow
    freeze_all(4'b0011);
    check_live(4'b0011);
    for (int b = 0; b < 2; b++) begin
      ndb_adapt_flush(b);
      for (int k = 0; k < 4 * env.num_elem; k++)
      env.write_weight(b, k, ndb_adapt_page_word(b + 2, 0, k));
    end
    env.load_random_weights(4'b1100, 12000);
    for (int b = 0; b < env.num_beam; b++) begin
      for (int k = 0; k < 4 * env.num_elem; k += 7)
      expect_reg(WinWeightShadowBase + 18'(4 * (64 * b + k)), 32'(ndb_dpi_weight(b, k, 0)),
                 $sformatf("WIN_WEIGHT_SHADOW beam %0d entry %0d", b, k));
    end

    // at the slot: all banks swap, beams 0 and 1 take page 1, clear wa and thaw
    future_slot(1200, slot);
    push_ok(slot, OpBankSwap | (env.all_beams() << 16));
    engine_at(slot, 0, 1, 1, RunThaw);
    engine_at(slot, 1, 1, 1, RunThaw);
    ndb_log::hit("resteer_swap_and_engine_control_on_one_index");
    ndb_log::info($sformatf("re-steer at slot index %0d", slot));
    wait_model(slot + 20 * SnapSamples);
    expect_reg(AddrLateCmdCnt, 0, "LATE_CMD_CNT after the slot");

    // the first commit after the slot is wd of the new page
    for (int b = 0; b < 2; b++) begin
      found = 0;
      for (int n = 0; n < ndb_adapt_commits(b) && !found; n++) begin
        if (ndb_adapt_commit_snap(b, n) < slot) continue;
        found = 1;
        for (int k = 0; k < 4 * env.num_elem; k++)
        if (ndb_adapt_commit_word(b, n, k) != ndb_adapt_page_word(b + 2, 0, k))
          ndb_log::error($sformatf(
                         "beam %0d: first commit after the slot is not wd, entry %0d", b, k));
      end
      if (!found) ndb_log::error($sformatf("beam %0d: no commit after the slot", b));
    end

    freeze_all(4'b0011, 4'b0011);
    check_live(4'b0011);
    for (int b = 0; b < 2; b++) check_engine(b, "after the re-steer");
    env.check_active_weights(env.all_beams());
    check_common_counters();
    finish_stream(20000);
  endtask

  // DR-2: firmware writes the shadow as soon as FROZEN shows, and no later
  // commit overwrites it

  // Retries a shadow write until the engine hands the shadow over, then
  // writes the rest at once; returns the rejected attempts
  task automatic take_shadow(input int beam, input int words[64], output int rejected);
    bit err;
    logic [31:0] status;
    longint start_cycle;
    rejected = 0;
    start_cycle = env.cycle;
    do begin
      env.apb.write(WinWeightShadowBase + 18'(4 * 64 * beam), 32'(words[0]), err);
      if (err) rejected++;
    end while (err && env.cycle - start_cycle < 4000);
    if (err) begin
      ndb_log::error($sformatf("beam %0d: shadow never handed to firmware", beam));
      return;
    end
    env.apb.rd(AddrAdStatus + 18'(BeamStride * beam), status);
    if (!status[0])
      ndb_log::error($sformatf("beam %0d: shadow write taken while AD_STATUS.FROZEN is low", beam));
    for (int k = 1; k < 4 * env.num_elem; k++)
      env.apb.wr(WinWeightShadowBase + 18'(4 * (64 * beam + k)), 32'(words[k]));
    ndb_log::info($sformatf(
                  "beam %0d: shadow taken after %0d rejected writes, %0d clocks",
                  beam,
                  rejected,
                  env.cycle - start_cycle
                  ));
  endtask

  task automatic check_shadow(int beam, int words[64], string when);
    for (int k = 0; k < 4 * env.num_elem; k++)
      expect_reg(WinWeightShadowBase + 18'(4 * (64 * beam + k)), 32'(words[k]), $sformatf(
                 "beam %0d shadow entry %0d %s", beam, k, when));
  endtask

  task automatic freeze_write();
    engine_setup_t setup;
    longint pulse;
    longint first;
    longint index;
    longint freeze_index;
    longint stop;
    longint snap;
    longint clocks;
    int aux;
    int rejected;
    int firmware[MaxBeam][64];
    env.max_cycles = 200000;
    adapt_start();
    four_beam_pages(aux);
    setup = default_setup(aux);
    setup.auto_swap = 0;
    for (int b = 0; b < env.num_beam; b++) configure(b, setup);
    env.load_random_weights(env.all_beams(), 12000);
    for (int b = 0; b < env.num_beam; b++)
      for (int k = 0; k < 64; k++) firmware[b][k] = int'(env.rng.word(12000));
    uc1_scene(24, 10.0);
    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_banks(env.all_beams(), index);
    scene_drive(40000);
    future_slot(600, first);
    snap_start(first, Interval);
    thaw_all(env.all_beams(), 1);
    wait_snapshots(8);

    // beam 3: freeze pushed just after a snapshot, so it rides on the next
    index_now(index);
    snap = snap_after(index + 400);
    freeze_index = snap + 8;
    engine_at(freeze_index, 3, 0, 0, RunFreeze);
    take_shadow(3, firmware[3], rejected);
    if (rejected == 0) ndb_log::error("beam 3: shadow write taken before the freeze");
    else ndb_log::hit("shadow_write_rejected_before_freeze", rejected);
    env.clocks(3 * Interval);
    check_shadow(3, firmware[3], "three snapshots after the freeze");

    // beam 2: snapshots stop just after one and the freeze goes alone, so
    // only the passes of that snapshot may come before it takes effect
    index_now(index);
    snap = snap_after(index + 100);
    wait_index_at(snap + 64);
    snap_stop(stop);
    engine_now(2, 0, 0, RunFreeze, freeze_index);
    take_shadow(2, firmware[2], rejected);
    if (rejected == 0) ndb_log::error("beam 2: shadow write taken before the engine finished");
    else ndb_log::hit("lone_freeze_after_snapshot", 1);
    env.clocks(2 * Interval);
    check_shadow(2, firmware[2], "after the lone freeze");
    check_shadow(3, firmware[3], "at the end");

    // the model learns the commits written before each freeze, then the
    // firmware weights, and both beams swap them in
    wait_model(stop + 64);
    for (int b = 2; b < 4; b++) begin
      ndb_adapt_flush(b);
      for (int k = 0; k < 64; k++) ndb_dpi_write_weight(b, k, firmware[b][k]);
      check_engine(b, "after the freeze");
    end
    env.swap_banks(4'b1100, index);
    env.clocks(200);
    freeze_all(4'b0011);
    env.check_active_weights(env.all_beams());
    check_common_counters();
    finish_stream(5000);
  endtask

  // An element masked mid-stream, the blocking matrix for the remaining
  // elements loaded into the other page and selected at an index

  task automatic mask_reload();
    localparam int Element = 5;
    engine_setup_t setup;
    longint pulse;
    longint first;
    longint index;
    longint mask_index;
    longint switch_index;
    longint snap;
    int aux;
    int reduced;
    bit err;
    env.max_cycles = 200000;
    adapt_start();
    build_page(0, 12.0, 4, 4, 0, 56, aux);
    build_page(6, 12.0, 4, 4, 1 << Element, 56, reduced);
    load_page(0, 0, 0, aux + 1);
    setup = default_setup(aux);
    configure(0, setup);
    env.load_random_weights(4'b1110, 12000);
    uc1_scene(25, 10.0);
    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_banks(env.all_beams(), index);
    scene_drive(100000);
    future_slot(600, first);
    snap_start(first, Interval);
    thaw_all(4'b0001, 1);
    wait_snapshots(6);

    // page 1 loaded while the beam runs on page 0, the page in use refused
    load_page(0, 1, 6, aux + 1);
    ndb_log::info($sformatf("page 1: %0d columns for 15 elements, padded to %0d", reduced, aux));
    write_page_word(0, 0, 6, 3, 0);
    check_page_word(0, 0, 3, "after a refused write to the page in use");

    // mask, then the page switch just after a snapshot, which applies it at
    // the next one
    index_now(index);
    mask_index = index + 1600 + 1;
    push_ok(mask_index, OpMaskSet | ((1 << Element) << 16));
    snap = snap_after(mask_index + 200);
    switch_index = snap + 16;
    engine_at(switch_index, 0, 1, 1, 0);
    stage_slot_word(0, 10);
    wait_index_at(switch_index + 64);
    page_cmd(0, 1, 10, 0, err);
    if (!err) ndb_log::error("PAGE_CMD write to the page a pending event selects was taken");
    page_cmd(0, 0, 10, 0, err);
    if (!err) ndb_log::error("PAGE_CMD write to the page in use was taken");
    check_page_word(0, 1, 10, "after a refused write to the page a pending event selects");
    ndb_log::hit("page_write_refused_for_pending_event");
    wait_model(snap + SnapSamples + 64);
    expect_reg(AddrElemMask, 32'(1 << Element), "ELEM_MASK after the timed mask");
    expect_reg(AddrAdStatus, 32'h2, "AD_STATUS[0] after the page switch", 32'h7);

    // now page 0 is free and page 1 in use
    write_page_word(0, 0, 0, 10, 1);
    write_page_word(0, 1, 6, 10, 0);
    wait_snapshots(ndb_adapt_snapshots() + 12);
    freeze_all(4'b0001, 4'b0001);
    check_live(4'b0001);
    check_engine(0, "after the reload");
    check_page_word(0, 1, 0, "at the end");
    env.check_active_weights(env.all_beams());
    check_common_counters();
    finish_stream(20000);
  endtask

  // An engine-control event rides with the first snapshot at or after its
  // sample, so the page it selects shows in AD_STATUS only once that
  // snapshot has reached the engine, never in the long gap before it

  task automatic event_with_snapshot();
    localparam int LongInterval = 1024;
    localparam int Rounds = 3;
    engine_setup_t setup;
    longint pulse;
    longint first;
    longint index;
    longint snap;
    longint start_cycle;
    logic [31:0] status;
    int aux;
    int page;
    env.max_cycles = 200000;
    adapt_start();
    build_page(0, 12.0, 4, 4, 0, 56, aux);
    load_page(0, 0, 0, aux + 1);
    load_page(0, 1, 0, aux + 1);
    setup = default_setup(aux);
    configure(0, setup);
    env.load_random_weights(env.all_beams() & 4'b1110, 12000);
    uc1_scene(27, 10.0);
    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_banks(env.all_beams(), index);
    scene_drive(100000);
    future_slot(600, first);
    snap_start(first, LongInterval);
    thaw_all(4'b0001, 1);
    wait_snapshots(2);

    page = 0;
    for (int round = 0; round < Rounds; round++) begin
      index_now(index);
      snap = snap_after(index + 1200);
      engine_at(snap + 16 + 2 * round, 0, 1 - page, 1, 0);

      // most of an interval after the event, the snapshot it rides with not yet taken
      wait_index_at(snap + 2 * LongInterval - 160);
      env.apb.rd(AddrAdStatus, status);
      if (status[1] != 1'(page) || status[0])
        ndb_log::error($sformatf("round %0d: AD_STATUS[0] 0x%0h before the snapshot at %0d, the event at %0d already applied",
                                 round, status, snap + 2 * LongInterval, snap + 16 + 2 * round));

      // and applied once that snapshot is in the engine
      page = 1 - page;
      start_cycle = env.cycle;
      do begin
        env.apb.rd(AddrAdStatus, status);
      end while (status[1] != 1'(page) && env.cycle - start_cycle < 4000);
      if (status[1] != 1'(page))
        ndb_log::error($sformatf("round %0d: page %0d not in use 4000 clocks after the snapshot",
                                 round, page));
      wait_model(snap + 2 * LongInterval + 64);
    end
    ndb_log::hit("event_rides_with_snapshot");

    wait_snapshots(ndb_adapt_snapshots() + 2);
    freeze_all(4'b0001, page);
    check_live(4'b0001);
    check_engine(0, "after the page switches");
    env.check_active_weights(env.all_beams());
    check_common_counters();
    finish_stream(10000);
  endtask

  // An interferer inside the main lobe, derivative constraints: SINR of the
  // committed weights against the constrained optimum

  task automatic mainlobe_derivative();
    localparam int Updates = 384;
    localparam int Clocks = 224;
    localparam real LimitDb = 3.0;
    engine_setup_t setup;
    longint pulse;
    longint first;
    longint index;
    int aux;
    int first_within;
    real optimum;
    real best;
    real sinr;
    real quiescent;
    logic [31:0] data;
    env.max_cycles = 150000;
    adapt_start();
    build_page(0, 10.0, 4, 4, 0, 56, aux);
    load_page(0, 0, 0, aux + 1);
    setup = default_setup(aux);
    setup.acq_mu = 1;
    setup.acq_leak = 0;
    setup.trk_mu = 4;
    setup.acq_len = 128;
    configure(0, setup);

    // user at 10 deg, one interferer 4 deg off it (between the half-power
    // point and the first null) and one in the sidelobes
    void'(ndb_adapt_scene(4, 0.0, 12.0));
    void'(ndb_adapt_source(0, 10.0, 0.0, 1));
    void'(ndb_adapt_source(1, 6.0, 10.0, 0));
    void'(ndb_adapt_source(1, -30.0, 10.0, 0));
    optimum = ndb_adapt_optimum_db(0, 1);
    best = ndb_adapt_optimum_db(0, 0);
    for (int k = 0; k < 64; k++) ndb_adapt_check_word(k, ndb_adapt_page_word(0, 0, k));
    quiescent = ndb_adapt_sinr_db();

    env.align(pulse);
    env.wait_aligned(pulse);
    scene_drive(longint'(Updates + 16) * Clocks);
    future_slot(600, first);
    snap_start(first, Clocks);
    thaw_all(4'b0001, 1);
    wait_snapshots(Updates);
    freeze_all(4'b0001);
    check_live(4'b0001);
    check_engine(0, "after adaptation");

    // the block's weights
    for (int k = 0; k < 4 * env.num_elem; k++) begin
      env.apb.rd(WinWeightActiveBase + 18'(4 * k), data);
      ndb_adapt_check_word(k, int'(data));
    end
    sinr = ndb_adapt_sinr_db();

    // the commits on the way, which the stream checked bit for bit
    first_within = -1;
    for (int n = 0; n < ndb_adapt_commits(0); n++) begin
      real value;
      ndb_adapt_check_commit(0, n);
      value = ndb_adapt_sinr_db();
      if (first_within < 0 && value >= optimum - LimitDb) first_within = n;
      if (n == 64 || n == 128 || n == 256)
        ndb_log::info($sformatf("SINR of commit %0d: %.2f dB", n, value));
    end
    ndb_log::info($sformatf(
                  "quiescent %.2f dB, constrained optimum %.2f dB (on interference and noise alone %.2f dB)",
                  quiescent,
                  optimum,
                  best
                  ));
    ndb_log::info($sformatf(
                  "after %0d updates the committed weights reach %.2f dB, %.2f dB from the optimum, first within %.1f dB at update %0d",
                  ndb_adapt_commits(
                      0
                  ) - 1,
                  sinr,
                  optimum - sinr,
                  LimitDb,
                  first_within
                  ));
    if (sinr < optimum - LimitDb)
      ndb_log::error(
          $sformatf(
          "SINR %.2f dB more than %.1f dB below the optimum %.2f dB", sinr, LimitDb, optimum));
    env.check_active_weights(env.all_beams());
    check_common_counters();
    finish_stream(Updates * Clocks);
  endtask

  // DR-6: PAGE_CMD to the other page of adapting beams waits for the engine
  // a bounded time and writes exactly the staged word

  task automatic column_commit_running();
    engine_setup_t setup;
    longint pulse;
    longint first;
    logic [31:0] updates_first;
    logic [31:0] updates_last;
    int aux;
    int words[MaxBeam];
    int waits_max;
    int waits_sum;
    int waited;
    bit err;
    env.max_cycles = 200000;
    adapt_start();
    four_beam_pages(aux);
    setup = default_setup(aux);
    setup.commit_period = 1;
    for (int b = 0; b < env.num_beam; b++) configure(b, setup);
    uc1_scene(26, 10.0);
    env.align(pulse);
    env.wait_aligned(pulse);
    scene_drive(120000);
    future_slot(600, first);
    snap_start(first, Interval);
    thaw_all(env.all_beams(), 1);
    wait_snapshots(4);
    env.apb.rd(AddrAdUpdateCnt, updates_first);
    page_waits.delete();

    // random columns into page 1, staging refilled as soon as each completes
    words = '{64, 16, 16, 16};
    for (int b = 0; b < env.num_beam; b++) begin
      for (int w = 0; w < words[b]; w++) begin
        for (int k = 0; k < 4 * env.num_elem; k++) begin
          int value;
          value = int'(env.rng.next());
          env.apb.wr(WinStagingBase + 18'(4 * k), 32'(value));
          ndb_adapt_stage(k, value);
        end
        page_cmd(b, 1, w, 0, err);
        if (err)
          ndb_log::error($sformatf("PAGE_CMD write of beam %0d page 1 word %0d refused", b, w));
        else if (ndb_adapt_model_staged(b, 1, w) != 0)
          ndb_log::error("engine model refused a page write the block took");
      end
    end
    for (int b = 0; b < env.num_beam; b++)
      for (int w = 0; w < words[b]; w++) check_page_word(b, 1, w, "written while the engine ran");
    env.apb.rd(AddrAdUpdateCnt, updates_last);
    if (updates_last - updates_first < 20)
      ndb_log::error(
          $sformatf(
          "beam 0 made only %0d updates during the page writes", updates_last - updates_first));

    waits_max = 0;
    waits_sum = 0;
    waited = 0;
    foreach (page_waits[i]) begin
      if (page_waits[i] > waits_max) waits_max = page_waits[i];
      waits_sum += page_waits[i];
      if (page_waits[i] > 4) waited++;
    end
    ndb_log::hit("page_cmd_wait_over_4_clocks", waited);
    ndb_log::info($sformatf(
                  "%0d PAGE_CMD accesses while adapting: PREADY low for at most %0d clocks (limit %0d), mean %.1f, %0d over 4",
                  page_waits.size(),
                  waits_max,
                  PageCmdWaitLimit,
                  real'(waits_sum) / real'(page_waits.size()),
                  waited
                  ));
    if (waits_max > PageCmdWaitLimit) ndb_log::error("PAGE_CMD wait over the limit");

    freeze_all(env.all_beams());
    check_live(env.all_beams());
    for (int b = 0; b < env.num_beam; b++) check_engine(b, "after the page writes");
    env.check_active_weights(env.all_beams());
    check_common_counters();
    finish_stream(20000);
  endtask
endclass
