// Top-level tests, selected by +TEST=<name>
typedef class ndb_tests_adapt;
typedef class ndb_tests_extra;
typedef class ndb_tests_cov;
typedef class ndb_tests_soft;
typedef class ndb_tests_rows;
typedef class ndb_tests_guard;
typedef class ndb_tests_small;
typedef class ndb_tests_repairs;
typedef class ndb_tests_reset_phase;
typedef class ndb_tests_page_random;

class ndb_tests;
  ndb_env env;

  function new(ndb_env env);
    this.env = env;
  endfunction

  task automatic run(string name);
    case (name)
      "uc2_bitexact": uc2_bitexact();
      "null_depth": null_depth();
      "backpressure": backpressure();
      "reset_rst": reset_rst();
      "reset_soft": reset_soft();
      "skew_realign": skew_realign();
      "saturate_lane": saturate_lane();
      "eq_swap_copy": eq_swap_copy();
      "regs": regs();
      "staging_window": staging_window();
      "sched_swaps": sched_swaps();
      "sched_rules": sched_rules();
      "cov_block", "cov_exp", "capture_sources", "drain_fill", "playback", "uc4_calibration": begin : cal
        ndb_tests_cal cal_tests;
        cal_tests = new(env);
        cal_tests.run(name);
      end
      "uc4_cov_calibration", "capture_trajectory", "capture_axi_mixed", "capture_stop",
      "capture_soft_reset", "capture_busy_window": begin : capture
        ndb_tests_capture capture_tests;
        capture_tests = new(env);
        capture_tests.run_capture(name);
      end
      "snap_drop", "snap_drop_event", "capture_full_buffer": begin : limits
        ndb_tests_limits limit_tests;
        limit_tests = new(env);
        limit_tests.run_limits(name);
      end
      "engine_event_alone", "shadow_readback": begin : extra
        ndb_tests_extra extra_tests;
        bit found;
        extra_tests = new(env);
        extra_tests.run_extra(name, found);
      end
      default: begin
        ndb_tests_adapt adapt;
        bit found;
        adapt = new(env);
        adapt.run_adapt(name, found);
        if (!found) ndb_tests_cov::dispatch(env, name, found);
        if (!found) ndb_tests_soft::dispatch(env, name, found);
        if (!found) ndb_tests_rows::dispatch(env, name, found);
        if (!found) ndb_tests_guard::dispatch(env, name, found);
        if (!found) ndb_tests_small::dispatch(env, name, found);
        if (!found) ndb_tests_repairs::dispatch(env, name, found);
        if (!found) ndb_tests_cov_kept::dispatch(env, name, found);
        if (!found) ndb_tests_restart_rules::dispatch(env, name, found);
        if (!found) ndb_tests_reset_phase::dispatch(env, name, found);
        if (!found) ndb_tests_page_random::dispatch(env, name, found);
        if (!found) ndb_log::error($sformatf("unknown test %s", name));
      end
    endcase
  endtask

  // Common pieces

  task automatic start();
    env.sink.set_all(SinkReady);
    env.power_on();
  endtask

  task automatic expect_reg(logic [17:0] addr, logic [31:0] expected, string name,
                            logic [31:0] mask = 32'hFFFF_FFFF);
    env.apb.expect_read(addr, expected, name, mask);
  endtask

  task automatic expect_error(bit write, logic [17:0] addr, string name,
                              logic [31:0] data = 32'hFFFF_FFFF, logic [3:0] strb = 4'hF);
    bit err;
    logic [31:0] value;
    if (write) env.apb.write(addr, data, err, strb);
    else begin
      env.apb.read(addr, value, err);
      if (value != 0) ndb_log::error($sformatf("%s read 0x%08h, expected zero", name, value));
    end
    if (!err) ndb_log::error($sformatf("%s completed without PSLVERR", name));
  endtask

  function real window_power(int i);
    ndb_window_t window;
    window = env.sb.windows[i];
    if (window.samples == 0) begin
      ndb_log::error($sformatf("window %0d (u %0d to %0d) saw no samples", i, window.u0, window.u1
                     ));
      return 1.0e-30;
    end
    return window.power / real'(window.samples);
  endfunction

  function real db(real ratio);
    return 10.0 * $log10(ratio);
  endfunction

  task automatic check_stream_progress(longint minimum);
    if (env.sb.offers < minimum)
      ndb_log::error($sformatf(
                     "only %0d beats streamed, at least %0d expected", env.sb.offers, minimum));
    if (env.sb.checked_beats == 0) ndb_log::error("no beam beat was checked");
  endtask

  // Use case 2: random firmware weights, continuous stream, bit-exact, latency

  task automatic uc2_bitexact();
    longint overrange;
    longint pulse;
    longint index;
    longint u_end;
    int phase_clocks[3] = '{7000, 6000, 5000};
    longint minimum_beats = 20000;
    int short_clocks;
    // +UC2_CLOCKS=n shortens each phase to n clocks, for gate-level runs
    if ($value$plusargs("UC2_CLOCKS=%d", short_clocks)) begin
      phase_clocks = '{short_clocks, short_clocks, short_clocks};
      minimum_beats = 20000 * 3 * longint'(short_clocks) / 18000;
      ndb_log::info($sformatf("phases shortened to %0d clocks", short_clocks));
    end
    env.max_cycles = 40000;
    start();
    ndb_dpi_stim_amplitude(2048);
    env.load_random_coefs(env.all_lanes());
    env.load_random_weights(env.all_beams());
    env.random_shifts(16, 18);

    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_eq(index);
    ndb_log::info($sformatf("equalizer swap at index %0d", index));
    env.swap_banks(env.all_beams(), index);
    ndb_log::info($sformatf("bank swap at index %0d", index));
    env.clocks(phase_clocks[0]);

    // new banks on half the beams, new equalizer
    env.load_random_weights(env.all_beams() & 4'b1010);
    env.swap_banks(env.all_beams() & 4'b1010, index);
    env.load_random_coefs(env.all_lanes());
    env.swap_eq(index);
    env.clocks(phase_clocks[1]);
    env.load_random_weights(env.all_beams() & 4'b0101);
    env.swap_banks(env.all_beams() & 4'b0101, index);
    env.clocks(phase_clocks[2]);

    env.quiesce(u_end);
    env.check_datapath_counters();
    env.check_active_weights(env.all_beams());
    env.check_eq_banks(1);
    env.check_no_loss();
    check_stream_progress(minimum_beats);

    env.report_latency();
    if (env.sb.latencies.size() != 1) ndb_log::error("expected exactly one alignment");
    else if (env.sb.latencies[0] > LatencyLimit)
      ndb_log::error(
          $sformatf("latency %0d clocks over the limit of %0d", env.sb.latencies[0], LatencyLimit));
    overrange = 0;
    for (int l = 0; l < env.num_elem; l++) overrange += ndb_dpi_count(CntOvr, l);
    ndb_log::info($sformatf(
                  "%0d beats per beam checked bit-exact, %0d full-scale lane samples",
                  env.sb.offers,
                  overrange
                  ));
  endtask

  // Use case 2: optimum weights, nulls against plane waves

  task automatic null_depth();
    localparam real LookDeg = 10.0;
    localparam real ToneAmplitude = 1500.0;
    localparam int ToneWords = 200;
    localparam int SceneWords = 600;
    localparam int Settle = 24;
    localparam real LimitDb = -50.0;
    real angles[3];
    real freqs[7];
    real tone_power[3][7];
    real scene_power[3];
    real worst;
    real expected_look;
    longint pulse;
    longint index;
    longint u;
    int scale;
    int window;
    env.max_cycles = 20000;
    angles = '{LookDeg, -30.0, 40.0};
    freqs = '{-300.0e6, -200.0e6, -100.0e6, 0.0, 100.0e6, 200.0e6, 300.0e6};
    start();

    scale = ndb_dpi_optimum(angles[0], angles[1], angles[2], 10.0, 30.0, 250.0e6);
    if (scale <= 0) begin
      ndb_log::error("optimum weights could not be formed");
      return;
    end
    ndb_log::info($sformatf(
                  "double-precision nulls %.1f dB and %.1f dB, quantized weights %.1f dB and %.1f dB",
                  ndb_dpi_optimum_depth(
                      0
                  ),
                  ndb_dpi_optimum_depth(
                      1
                  ),
                  ndb_dpi_optimum_depth(
                      2
                  ),
                  ndb_dpi_optimum_depth(
                      3
                  )
                  ));
    for (int k = 0; k < 4 * env.num_elem; k++) env.write_weight(0, k, ndb_dpi_optimum_word(k));
    env.load_random_weights(env.all_beams() & ~1);
    env.set_shift(0, scale);
    for (int b = 1; b < env.num_beam; b++) env.set_shift(b, 17);

    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_banks(env.all_beams(), index);

    // tones across the band and a wideband source from each direction
    u = env.cycle + 300;
    for (int d = 0; d < 3; d++) begin
      for (int f = 0; f < 7; f++) begin
        ndb_dpi_stim_tone(u, u + ToneWords, angles[d], freqs[f], ToneAmplitude);
        env.sb.add_window(0, u + Settle, u + ToneWords);
        u += ToneWords;
      end
      if (ndb_dpi_stim_scene(u, u + SceneWords, angles[d], 15.0, 11 + d) != 0)
        ndb_log::error("wideband source clipped at the lane inputs");
      env.sb.add_window(0, u + Settle, u + SceneWords);
      u += SceneWords;
    end
    env.wait_u(u);

    window = 0;
    for (int d = 0; d < 3; d++) begin
      for (int f = 0; f < 7; f++) tone_power[d][f] = window_power(window++);
      scene_power[d] = window_power(window++);
    end

    // the look direction must come through at the distortionless gain of 8
    expected_look = (8.0 * ToneAmplitude) ** 2;
    for (int f = 0; f < 7; f++) begin
      if (db(tone_power[0][f] / expected_look) > 1.0 || db(tone_power[0][f] / expected_look) < -1.0)
        ndb_log::error($sformatf(
                       "look-direction tone at %.0f MHz is %.2f dB from unity gain",
                       freqs[f] / 1.0e6,
                       db(
                           tone_power[0][f] / expected_look
                       )
                       ));
    end

    worst = -1000.0;
    for (int d = 1; d < 3; d++) begin
      for (int f = 0; f < 7; f++) begin
        real depth;
        depth = db(tone_power[d][f] / tone_power[0][f]);
        ndb_log::info($sformatf(
                      "null at %.0f deg, tone %.0f MHz: %.1f dB", angles[d], freqs[f] / 1.0e6, depth
                      ));
        if (depth > worst) worst = depth;
      end
      begin
        real depth;
        depth = db(scene_power[d] / scene_power[0]);
        ndb_log::info($sformatf("null at %.0f deg, wideband 16-QAM: %.1f dB", angles[d], depth));
        if (depth > worst) worst = depth;
      end
    end
    ndb_log::info($sformatf(
                  "worst null depth on the beam output %.1f dB, limit %.1f dB", worst, LimitDb));
    if (worst > LimitDb) ndb_log::error("null depth above the limit");
    check_stream_progress(4000);
  endtask

  // Beam outputs under backpressure: exact drops, status and irq

  task automatic backpressure();
    longint pulse;
    longint index;
    logic [31:0] status;
    logic [3:0] dropped;
    longint drops_before[MaxBeam];
    env.max_cycles = 30000;
    start();
    env.load_random_coefs(env.all_lanes());
    env.load_random_weights(env.all_beams());
    env.random_shifts(16, 18);
    env.apb.wr(AddrIrqEnable, 32'hF);
    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_banks(env.all_beams(), index);
    env.clocks(200);
    expect_reg(AddrIrqStatus, 0, "IRQ_STATUS before backpressure", 32'hF);
    env.check(env.apb_vif.irq == 1'b0, "irq high before any drop");

    // each beam gets its own pattern
    env.sink.set(0, SinkRandom, 60);
    env.sink.set(1, SinkSingles, 10);
    env.sink.set(2, SinkBursts);
    env.sink.set(3, SinkLow);
    env.clocks(4000);
    env.sink.set_all(SinkReady);
    env.clocks(60);

    dropped = '0;
    for (int b = 0; b < env.num_beam; b++) begin
      dropped[b] = env.sb.drops(b) != 0;
      if (!dropped[b])
        ndb_log::error($sformatf("beam %0d saw no drop, the pattern is too mild", b));
      expect_reg(AddrBeamDropCnt + 18'(4 * b), 32'(env.sb.drops(b)), $sformatf(
                 "BEAM_DROP_CNT[%0d]", b));
      ndb_log::info(
          $sformatf(
          "beam %0d: %0d beats delivered, %0d dropped", b, env.sb.delivered(b), env.sb.drops(b)));
    end
    expect_reg(AddrIrqStatus, 32'(dropped), "IRQ_STATUS.BEAM_DROP", 32'hF);
    env.check(env.apb_vif.irq == |dropped, "irq does not follow BEAM_DROP with IRQ_ENABLE");

    // clear, then drops on beam 2 only
    env.apb.wr(AddrIrqStatus, 32'hF);
    expect_reg(AddrIrqStatus, 0, "IRQ_STATUS.BEAM_DROP after clear", 32'hF);
    env.clocks(2);
    env.check(env.apb_vif.irq == 1'b0, "irq still high after IRQ_STATUS was cleared");
    for (int b = 0; b < MaxBeam; b++) drops_before[b] = env.sb.drops(b);
    env.sink.set(2, SinkBursts);
    env.clocks(1500);
    env.sink.set_all(SinkReady);
    env.clocks(60);
    dropped = '0;
    for (int b = 0; b < env.num_beam; b++) begin
      dropped[b] = env.sb.drops(b) != drops_before[b];
      expect_reg(AddrBeamDropCnt + 18'(4 * b), 32'(env.sb.drops(b)), $sformatf(
                 "BEAM_DROP_CNT[%0d]", b));
    end
    env.check(dropped == 4'b0100, "second phase should drop on beam 2 only");
    expect_reg(AddrIrqStatus, 32'(dropped), "IRQ_STATUS.BEAM_DROP", 32'hF);
    env.clocks(2);
    env.check(env.apb_vif.irq == 1'b1, "irq low with BEAM_DROP[2] set and enabled");

    // a disabled bit does not drive irq
    env.apb.wr(AddrIrqEnable, 32'h0);
    env.clocks(2);
    env.check(env.apb_vif.irq == 1'b0, "irq high with IRQ_ENABLE zero");
    env.apb.rd(AddrIrqStatus, status);
    env.check(status[2] == 1'b1, "BEAM_DROP[2] lost when IRQ_ENABLE was cleared");

    // a write clears a counter
    env.apb.wr(AddrBeamDropCnt + 18'h8, 32'h1);
    expect_reg(AddrBeamDropCnt + 18'h8, 0, "BEAM_DROP_CNT[2] after a write");
    check_stream_progress(5000);
  endtask

  // rst_n in mid traffic, then an APB access and lane words in the first
  // clock after it

  task automatic reset_rst();
    longint pulse;
    longint index;
    longint first;
    longint value;
    longint read_clock;
    logic [31:0] data;
    bit err;
    env.max_cycles = 20000;
    start();
    env.load_random_weights(env.all_beams());
    env.random_shifts(16, 18);
    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_banks(env.all_beams(), index);
    for (int b = 0; b < env.num_beam; b++) env.sink.set(b, SinkRandom, 70);
    env.clocks(1500);

    // reset for six clocks; a frame pulse and a marker on every lane land in
    // the first clock after it, and must be ignored
    env.lane_vif.rst_n = 1'b0;
    ndb_dpi_model_reset();
    env.sb.hard_reset(env.cycle + 6);
    env.clocks(5);
    first = env.cycle + 1;
    env.drv.schedule_pulse_at(first);
    for (int l = 0; l < env.num_elem; l++)
      env.drv.marker_override[ndb_lane_driver::key(l, first-longint'(env.drv.skew[l]))] = 1;
    env.clocks(1);
    env.lane_vif.rst_n = 1'b1;
    env.reset_release = env.cycle;
    env.release_delay = 0;
    env.elem_mask = 0;
    env.sink.set_all(SinkReady);
    env.apb.read(AddrCtrl, data, err, ApbWaitLimit + 2);
    ndb_log::hit("access_and_frame_pulse_first_clock_after_rst_n");
    env.check(!err && data == ResetCtrl, $sformatf(
              "CTRL read in the first clock after rst_n: 0x%08h err %0d", data, err));

    // nothing aligned, registers and banks at reset
    env.clocks(40);
    expect_reg(AddrStatus, 0, "STATUS after rst_n");
    expect_reg(AddrAlignCnt, 0, "ALIGN_CNT after rst_n");
    expect_reg(AddrIrqStatus, 0, "IRQ_STATUS after rst_n");
    expect_reg(AddrBeamDropCnt, 0, "BEAM_DROP_CNT[0] after rst_n");
    read_clock = env.cycle;
    env.apb.rd64(AddrIndexLo, value);
    if (value < 2 * (read_clock - first) - 8 || value > 2 * (env.cycle - first) + 8)
      ndb_log::error($sformatf(
                     "INDEX %0d after rst_n, expected about %0d", value, 2 * (read_clock - first)));
    for (int b = 0; b < env.num_beam; b++) begin
      expect_reg(WinWeightActiveBase + 18'(4 * 64 * b), 0, "WIN_WEIGHT_ACTIVE after rst_n");
      expect_reg(WinWeightShadowBase + 18'(4 * (64 * b + 5)), 0, "WIN_WEIGHT_SHADOW after rst_n");
    end
    env.check_eq_banks(1);

    // back to normal traffic
    env.load_random_weights(env.all_beams());
    env.random_shifts(16, 18);
    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_banks(env.all_beams(), index);
    for (int b = 0; b < env.num_beam; b++) env.sink.set(b, SinkRandom, 70);
    env.clocks(1500);
    env.sink.set_all(SinkReady);
    env.clocks(40);
    for (int b = 0; b < env.num_beam; b++)
      expect_reg(AddrBeamDropCnt + 18'(4 * b), 32'(env.sb.drops(b)), $sformatf(
                 "BEAM_DROP_CNT[%0d]", b));
    if (env.sb.alignments != 2) ndb_log::error("expected two alignments");
    check_stream_progress(1000);
  endtask

  // Soft reset in mid traffic with a beat held on one beam

  task automatic reset_soft();
    longint pulse;
    longint index;
    longint index_before;
    longint index_after;
    longint clock_before;
    longint clock_after;
    longint frame;
    logic [31:0] data;
    bit err;
    int shifts[MaxBeam];
    env.max_cycles = 20000;
    env.drv.period = 256;
    start();
    env.load_random_coefs(env.all_lanes());
    env.load_random_weights(env.all_beams());
    for (int b = 0; b < env.num_beam; b++) begin
      shifts[b] = env.rng.range(16, 18);
      env.set_shift(b, shifts[b]);
    end
    env.set_release_delay(2);
    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_eq(index);
    env.swap_banks(env.all_beams(), index);
    env.clocks(1000);

    // beam 2 (or the last) holds a beat from here on
    env.sink.set(env.num_beam - 1, SinkLow);
    env.clocks(50);
    env.check(env.axis_vif.tvalid[env.num_beam-1] == 1'b1, "no beat held before soft reset");
    clock_before = env.cycle;
    env.apb.rd64(AddrIndexLo, index_before);

    env.sb.end_window = 1;
    env.apb.wr(AddrCtrl, 32'h3);
    env.clocks(30);
    if (env.sb.state != SbIdle) ndb_log::error("stream still running in soft reset");
    expect_reg(AddrStatus, 32'h2, "STATUS in soft reset", 32'h3);

    // rejected commands, an ignored frame pulse
    expect_error(1, AddrImmEvent, "IMM_EVENT in soft reset", OpBankSwap | (1 << 16));
    env.apb.wr(AddrCmdIndexLo, 32'(index_before + 100000));
    env.apb.wr(AddrCmdIndexHi, 32'((index_before + 100000) >> 32));
    expect_error(1, AddrCmdOp, "CMD_OP push in soft reset", OpBankSwap | (1 << 16));
    void'(env.drv.schedule_pulse(env.cycle + 4));
    env.clocks(300);
    env.check(env.axis_vif.tvalid[env.num_beam-1] == 1'b1, "held beat lost in soft reset");
    ndb_log::hit("beat_held_through_soft_reset");

    // configuration, banks and counters kept
    for (int b = 0; b < env.num_beam; b++)
      expect_reg(AddrBeamCfg + 18'(4 * b), 32'(shifts[b]), "BEAM_CFG in soft reset");
    expect_reg(AddrIngCfg, 2, "ING_CFG in soft reset");
    expect_reg(AddrAlignCnt, 1, "ALIGN_CNT in soft reset");
    expect_reg(AddrBeamDropCnt + 18'(4 * (env.num_beam - 1)), 32'(env.sb.drops(env.num_beam - 1)),
               "BEAM_DROP_CNT of the held beam");
    env.check_active_weights(env.all_beams());
    env.check_eq_banks(1);

    // the held beat goes out
    env.sink.set(env.num_beam - 1, SinkReady);
    env.clocks(5);
    env.check(env.axis_vif.tvalid[env.num_beam-1] == 1'b0, "held beat not delivered");
    env.sb.end_window = 0;

    // leave soft reset about 9 clocks before a frame start, access at once
    frame = env.drv.next_frame_start(env.cycle + 20);
    env.clocks(int'(frame - 12 - env.cycle));
    env.apb.wr(AddrCtrl, 32'h2);
    ndb_log::hit("access_first_clock_after_soft_reset");
    env.apb.read(AddrCtrl, data, err);
    env.check(!err && data == 32'h2, $sformatf(
              "CTRL read in the first clock after soft reset: 0x%08h err %0d", data, err));
    clock_after = env.cycle;
    env.apb.rd64(AddrIndexLo, index_after);
    if (index_after - index_before > 2 * (clock_after - clock_before) + 8 ||
        index_after - index_before < 2 * (clock_after - clock_before) - 8)
      ndb_log::error($sformatf(
                     "INDEX moved by %0d over %0d clocks of soft reset",
                     index_after - index_before,
                     clock_after - clock_before
                     ));
    env.drv.schedule_pulse_at(frame);
    env.clocks(int'(frame + 40 - env.cycle));
    expect_reg(AddrStatus, 0, "STATUS after an early frame pulse", 32'h3);

    env.align(pulse);
    env.wait_aligned(pulse);
    env.clocks(1500);
    expect_reg(AddrAlignCnt, 2, "ALIGN_CNT after soft reset");
    if (env.sb.alignments != 2) ndb_log::error("expected two alignments");
    check_stream_progress(2000);

    begin : events
      ndb_tests_extra extra_tests;
      extra_tests = new(env);
      extra_tests.soft_reset_events();
    end
  endtask

  // Realignment at the largest skew, marker and valid errors, auto realign

  task automatic skew_realign();
    localparam int Period = 512;
    longint pulse;
    longint first_pulse;
    longint index;
    longint frame;
    longint gap;
    longint error_clock;
    int last;
    int marker_lane;
    int gap_lane;
    env.max_cycles = 20000;
    env.drv.period = Period;
    last = env.num_elem - 1;
    marker_lane = env.num_elem > 5 ? 5 : 1;
    gap_lane = env.num_elem > 3 ? 3 : 0;
    start();
    env.load_random_coefs(env.all_lanes());
    env.load_random_weights(env.all_beams());
    env.random_shifts(16, 18);
    env.apb.wr(AddrFramePeriod, Period);
    env.align(first_pulse);
    env.wait_aligned(first_pulse);
    env.swap_eq(index);
    env.swap_banks(env.all_beams(), index);
    env.clocks(600);

    // realign with a release delay one short of the skew
    env.set_release_delay(7);
    env.sb.end_window = 1;
    env.apb.wr(AddrCmd, 32'h1);
    env.clocks(60);
    if (env.sb.state != SbIdle) ndb_log::error("stream still running after CMD.REALIGN");
    env.sb.end_window = 0;
    for (int l = 0; l < env.num_elem; l++) env.drv.skew[l] = env.rng.range(0, 7);
    env.drv.skew[0] = 0;
    env.drv.skew[last] = 8;
    env.drv.skew[marker_lane] = 3;
    pulse = env.drv.schedule_pulse(env.cycle + 8);
    env.clocks(int'(pulse + 40 - env.cycle));
    for (int l = 0; l < env.num_elem; l++)
      expect_reg(AddrMarkerErrCnt + 18'(4 * l), l == last ? 1 : 0, $sformatf(
                 "MARKER_ERR_CNT[%0d] after a late lane", l));
    expect_reg(AddrLaneMarkerErr, 1 << last, "LANE_MARKER_ERR after a late lane");
    expect_reg(AddrStatus, 0, "STATUS after a late lane", 32'h1);
    ndb_log::hit("alignment_refused_late_lane");

    // the full delay tolerates the skew, and the index runs on
    env.set_release_delay(8);
    env.align(pulse);
    env.wait_aligned(pulse);
    ndb_log::hit("alignment_at_skew_8");
    env.clocks(800);

    // a valid gap keeps alignment
    env.clocks(Period + 50);
    gap = env.cycle + 60;
    if (env.drv.frame_start(gap) || env.drv.frame_start(gap + 1) || env.drv.frame_start(gap + 2))
      gap += 10;
    ndb_dpi_stim_gap(gap_lane, gap, gap + 3);
    ndb_log::hit("valid_gap_while_aligned");
    env.clocks(200);
    expect_reg(AddrValidErrCnt + 18'(4 * gap_lane), 3, "VALID_ERR_CNT after a 3-clock gap");
    expect_reg(AddrLaneValidErr, 1 << gap_lane, "LANE_VALID_ERR after a gap");
    expect_reg(AddrStatus, 1, "STATUS after a valid gap", 32'h1);
    expect_reg(AddrIrqStatus, 32'h20, "IRQ_STATUS.LANE_ERROR after a gap", 32'h20);

    // a marker one clock late loses alignment, the next frame pulse realigns
    frame = env.drv.next_frame_start(env.cycle + 50);
    env.drv.move_marker(marker_lane, frame, 1);
    error_clock = frame + longint'(env.drv.skew[marker_lane]);
    env.sb.expect_end(pulse, error_clock - env.sb.cur.release_clock - 1);
    ndb_log::hit("auto_realign_on_marker_error");
    env.clocks(int'(frame - env.cycle + 4));
    env.align(pulse);
    env.wait_aligned(pulse);
    env.clocks(600);

    for (int l = 0; l < env.num_elem; l++) begin
      expect_reg(AddrMarkerErrCnt + 18'(4 * l), (l == last || l == marker_lane) ? 1 : 0, $sformatf(
                 "MARKER_ERR_CNT[%0d]", l));
      expect_reg(AddrValidErrCnt + 18'(4 * l), l == gap_lane ? 3 : 0, $sformatf(
                 "VALID_ERR_CNT[%0d]", l));
    end
    expect_reg(AddrLaneMarkerErr, (1 << last) | (1 << marker_lane), "LANE_MARKER_ERR");
    expect_reg(AddrAlignCnt, 3, "ALIGN_CNT");
    expect_reg(AddrIrqStatus, 32'hE0, "IRQ_STATUS alignment bits", 32'hE0);
    if (env.sb.alignments != 3) ndb_log::error("expected three alignments");
    env.report_latency();
    check_stream_progress(2000);
  endtask

  // One lane at full scale, one masked lane at full scale, timed mask changes

  task automatic saturate_lane();
    longint pulse;
    longint index;
    longint u0;
    longint u_end;
    int hot;
    int masked;
    int late;
    env.max_cycles = 20000;
    hot = env.num_elem > 4 ? 4 : 0;
    masked = env.num_elem > 9 ? 9 : env.num_elem - 1;
    late = env.num_elem > 2 ? 2 : 1;
    start();
    ndb_dpi_stim_amplitude(2000);
    env.load_random_coefs(env.all_lanes());
    env.load_random_weights(env.all_beams());
    env.random_shifts(16, 18);
    env.set_elem_mask(1 << masked);
    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_eq(index);
    env.swap_banks(env.all_beams(), index);
    env.clocks(200);

    u0 = env.cycle + 100;
    ndb_dpi_stim_saturate(hot, u0, u0 + 300);
    ndb_dpi_stim_saturate(masked, u0, u0 + 300);
    env.wait_u(u0 + 320);
    env.quiesce(u_end);
    env.check_datapath_counters();
    env.check(ndb_dpi_count(CntOvr, hot) == 600, "model did not see 600 full-scale samples");
    env.check(ndb_dpi_count(CntOvr, masked) == 0, "model counted a masked lane");

    // unmasking on an event does not bring a lane back before realignment,
    // masking one does take it out from the event's sample
    env.imm_event_ok(OpMaskSet, index);
    env.clocks(40);
    expect_reg(AddrElemMask, 0, "ELEM_MASK after a timed unmask");
    u0 = env.cycle + 4;
    ndb_dpi_stim_saturate(masked, u0, u0 + 100);
    ndb_dpi_stim_saturate(late, u0, u0 + 300);
    env.clocks(30);
    env.imm_event_ok(OpMaskSet | ((1 << late) << 16), index);
    ndb_log::hit("timed_mask_set");
    env.wait_u(u0 + 300);
    env.quiesce(u_end);
    expect_reg(AddrElemMask, 1 << late, "ELEM_MASK after a timed mask");
    env.check_datapath_counters();
    env.check(ndb_dpi_count(CntOvr, masked) == 0, "model counted a lane that is not aligned");
    check_stream_progress(1000);
  endtask

  // An equalizer swap copies the whole shadow

  task automatic eq_swap_copy();
    longint pulse;
    longint index;
    int first_words[MaxElem][EqTaps];
    int element;
    env.max_cycles = 20000;
    start();
    env.load_random_weights(env.all_beams());
    env.random_shifts(16, 18);
    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_banks(env.all_beams(), index);

    env.load_random_coefs(env.all_lanes());
    for (int e = 0; e < env.num_elem; e++)
      for (int t = 0; t < EqTaps; t++) first_words[e][t] = ndb_dpi_coef(e, t, 0);
    env.swap_eq(index);
    env.clocks(500);

    element = env.rng.range(0, env.num_elem - 1);
    for (int t = 0; t < EqTaps; t++) env.write_coef(element, t, int'(env.rng.word(3000)));
    ndb_log::hit("eq_swap_after_one_element");
    env.swap_eq(index);
    env.clocks(500);

    // the other elements keep the first calibration
    for (int e = 0; e < env.num_elem; e++) begin
      for (int t = 0; t < EqTaps; t++) begin
        if (e == element) continue;
        expect_reg(WinEqActiveBase + 18'(4 * (8 * e + t)), 32'(first_words[e][t]), $sformatf(
                   "WIN_EQ_ACTIVE element %0d tap %0d after the second swap", e, t));
      end
    end
    env.check_eq_banks(1);
    env.check_eq_banks(0);
    check_stream_progress(1000);
  endtask

  // Registers

  typedef struct {
    logic [17:0] addr;
    logic [31:0] value;
    string name;
  } reg_value_t;

  function automatic void add_reg(ref reg_value_t entries[$], input logic [17:0] addr,
                                  input logic [31:0] value, input string name);
    reg_value_t entry;
    entry.addr  = addr;
    entry.value = value;
    entry.name  = name;
    entries.push_back(entry);
  endfunction

  // Reset values. SCHED_NEXT reads all ones while the queue is empty.
  function automatic void reset_table(ref reg_value_t entries[$]);
    add_reg(entries, AddrId, ResetId, "ID");
    add_reg(entries, AddrConfig, {7'h0, 9'(env.cap_rows), 8'(env.num_beam), 8'(env.num_elem)},
            "CONFIG");
    add_reg(entries, AddrCtrl, ResetCtrl, "CTRL");
    add_reg(entries, AddrCmd, 0, "CMD");
    add_reg(entries, AddrStatus, ResetStatus, "STATUS");
    add_reg(entries, AddrIrqStatus, 0, "IRQ_STATUS");
    add_reg(entries, AddrIrqEnable, ResetIrqEnable, "IRQ_ENABLE");
    add_reg(entries, AddrFrameIndexLo, ResetFrameIndexLo, "FRAME_INDEX_LO");
    add_reg(entries, AddrFrameIndexHi, ResetFrameIndexHi, "FRAME_INDEX_HI");
    add_reg(entries, AddrImmIndexLo, ResetImmIndexLo, "IMM_INDEX_LO");
    add_reg(entries, AddrImmIndexHi, ResetImmIndexHi, "IMM_INDEX_HI");
    add_reg(entries, AddrImmEvent, 0, "IMM_EVENT");
    add_reg(entries, AddrIngCfg, ResetIngCfg, "ING_CFG");
    add_reg(entries, AddrFramePeriod, ResetFramePeriod, "FRAME_PERIOD");
    add_reg(entries, AddrElemMask, ResetElemMask, "ELEM_MASK");
    add_reg(entries, AddrLaneMarkerErr, 0, "LANE_MARKER_ERR");
    add_reg(entries, AddrLaneValidErr, 0, "LANE_VALID_ERR");
    add_reg(entries, AddrLaneOvr, 0, "LANE_OVR");
    for (int b = 0; b < env.num_beam; b++) begin
      add_reg(entries, AddrBeamCfg + 18'(4 * b), ResetBeamCfg, $sformatf("BEAM_CFG[%0d]", b));
      add_reg(entries, AddrBeamDropCnt + 18'(4 * b), 0, $sformatf("BEAM_DROP_CNT[%0d]", b));
      add_reg(entries, AddrBeamSatCnt + 18'(4 * b), 0, $sformatf("BEAM_SAT_CNT[%0d]", b));
    end
    for (int l = 0; l < env.num_elem; l++) begin
      add_reg(entries, AddrMarkerErrCnt + 18'(4 * l), 0, $sformatf("MARKER_ERR_CNT[%0d]", l));
      add_reg(entries, AddrValidErrCnt + 18'(4 * l), 0, $sformatf("VALID_ERR_CNT[%0d]", l));
      add_reg(entries, AddrOvrCnt + 18'(4 * l), 0, $sformatf("OVR_CNT[%0d]", l));
    end
    add_reg(entries, AddrEqSatCnt, 0, "EQ_SAT_CNT");
    add_reg(entries, AddrAlignCnt, 0, "ALIGN_CNT");
    add_reg(entries, AddrSnapDropCnt, 0, "SNAP_DROP_CNT");
    add_reg(entries, AddrLateCmdCnt, 0, "LATE_CMD_CNT");
    add_reg(entries, AddrPushRejectCnt, 0, "PUSH_REJECT_CNT");
    add_reg(entries, AddrEventCnt, 0, "EVENT_CNT");
    add_reg(entries, AddrCovMissedCnt, 0, "COV_MISSED_CNT");
    add_reg(entries, AddrSchedLookahead, ResetSchedLookahead, "SCHED_LOOKAHEAD");
    add_reg(entries, AddrCmdIndexLo, ResetCmdIndexLo, "CMD_INDEX_LO");
    add_reg(entries, AddrCmdIndexHi, ResetCmdIndexHi, "CMD_INDEX_HI");
    add_reg(entries, AddrCmdOp, 0, "CMD_OP");
    add_reg(entries, AddrSchedStatus, ResetSchedStatus, "SCHED_STATUS");
    add_reg(entries, AddrSchedNextLo, 32'hFFFF_FFFF, "SCHED_NEXT_LO");
    add_reg(entries, AddrSchedNextHi, 32'hFFFF_FFFF, "SCHED_NEXT_HI");
    add_reg(entries, AddrEngCtrl, ResetEngCtrl, "ENG_CTRL");
    add_reg(entries, AddrSnapInterval, ResetSnapInterval, "SNAP_INTERVAL");
    add_reg(entries, AddrSnapNextLo, ResetSnapNextLo, "SNAP_NEXT_LO");
    add_reg(entries, AddrSnapNextHi, ResetSnapNextHi, "SNAP_NEXT_HI");
    add_reg(entries, AddrPageCmd, 0, "PAGE_CMD");
    for (int b = 0; b < env.num_beam; b++) begin
      logic [17:0] offset;
      offset = 18'(BeamStride * b);
      add_reg(entries, AddrAdCfg + offset, ResetAdCfg, $sformatf("AD_CFG[%0d]", b));
      add_reg(entries, AddrAdStep + offset, ResetAdStep, $sformatf("AD_STEP[%0d]", b));
      add_reg(entries, AddrAdAcqLen + offset, ResetAdAcqLen, $sformatf("AD_ACQ_LEN[%0d]", b));
      add_reg(entries, AddrAdDelta + offset, ResetAdDelta, $sformatf("AD_DELTA[%0d]", b));
      add_reg(entries, AddrAdGuard + offset, ResetAdGuard, $sformatf("AD_GUARD[%0d]", b));
      add_reg(entries, AddrAdStatus + offset, ResetAdStatus, $sformatf("AD_STATUS[%0d]", b));
      add_reg(entries, AddrAdUpdateCnt + offset, 0, $sformatf("AD_UPDATE_CNT[%0d]", b));
      add_reg(entries, AddrAdCommitCnt + offset, 0, $sformatf("AD_COMMIT_CNT[%0d]", b));
      add_reg(entries, AddrAdTripCnt + offset, 0, $sformatf("AD_TRIP_CNT[%0d]", b));
      add_reg(entries, AddrAdSwapIndexLo + offset, ResetAdSwapIndexLo,
              $sformatf("AD_SWAP_INDEX_LO[%0d]", b));
      add_reg(entries, AddrAdSwapIndexHi + offset, ResetAdSwapIndexHi,
              $sformatf("AD_SWAP_INDEX_HI[%0d]", b));
    end
    add_reg(entries, AddrCovCfg, ResetCovCfg, "COV_CFG");
    add_reg(entries, AddrCovInterval, ResetCovInterval, "COV_INTERVAL");
    add_reg(entries, AddrCovStatus, ResetCovStatus, "COV_STATUS");
    add_reg(entries, AddrCovIndexLo, ResetCovIndexLo, "COV_INDEX_LO");
    add_reg(entries, AddrCovIndexHi, ResetCovIndexHi, "COV_INDEX_HI");
    add_reg(entries, AddrCapCtrl, ResetCapCtrl, "CAP_CTRL");
    add_reg(entries, AddrCapLanes, ResetCapLanes, "CAP_LANES");
    add_reg(entries, AddrCapLength, ResetCapLength, "CAP_LENGTH");
    add_reg(entries, AddrCapAddrLo, ResetCapAddrLo, "CAP_ADDR_LO");
    add_reg(entries, AddrCapAddrHi, ResetCapAddrHi, "CAP_ADDR_HI");
    add_reg(entries, AddrCapStart, 0, "CAP_START");
    add_reg(entries, AddrCapStatus, ResetCapStatus, "CAP_STATUS");
    add_reg(entries, AddrCapErrAddrLo, ResetCapErrAddrLo, "CAP_ERR_ADDR_LO");
    add_reg(entries, AddrCapErrAddrHi, ResetCapErrAddrHi, "CAP_ERR_ADDR_HI");
    add_reg(entries, AddrCasApplyLead, 32'd96, "CAS_APPLY_LEAD");
    add_reg(entries, AddrCasTimeout, 32'h00E0_0070, "CAS_TIMEOUT");
    add_reg(entries, AddrCasRecDropCnt, 0, "CAS_REC_DROP_CNT");
    add_reg(entries, AddrCasStaleCnt, 0, "CAS_STALE_CNT");
    add_reg(entries, AddrCasDisagreeCnt, 0, "CAS_DISAGREE_CNT");
    add_reg(entries, AddrCasMergeTimeoutCnt, 0, "CAS_MERGE_TIMEOUT_CNT");
    add_reg(entries, AddrCasLateUpdateCnt, 0, "CAS_LATE_UPDATE_CNT");
    add_reg(entries, AddrCasHoldTimeoutCnt, 0, "CAS_HOLD_TIMEOUT_CNT");
    add_reg(entries, AddrCasFaultCnt, 0, "CAS_FAULT_CNT");
  endfunction

  task automatic check_table(reg_value_t entries[$], string when);
    foreach (entries[i])
      expect_reg(entries[i].addr, entries[i].value, {entries[i].name, " ", when});
  endtask

  // Field masks for a write of all ones
  function automatic void rw_table(ref reg_value_t entries[$]);
    add_reg(entries, AddrCtrl, 32'h3, "CTRL");
    add_reg(entries, AddrIrqEnable, 32'h0003_FFFF, "IRQ_ENABLE");
    add_reg(entries, AddrIngCfg, 32'hF, "ING_CFG");
    add_reg(entries, AddrFramePeriod, 32'hFFFF, "FRAME_PERIOD");
    add_reg(entries, AddrElemMask, 32'(env.all_lanes()), "ELEM_MASK");
    for (int b = 0; b < env.num_beam; b++)
    add_reg(entries, AddrBeamCfg + 18'(4 * b), 32'h1F, $sformatf("BEAM_CFG[%0d]", b));
    add_reg(entries, AddrSchedLookahead, 32'hFFFF, "SCHED_LOOKAHEAD");
    add_reg(entries, AddrCmdIndexLo, 32'hFFFF_FFFF, "CMD_INDEX_LO");
    add_reg(entries, AddrCmdIndexHi, 32'hFFFF_FFFF, "CMD_INDEX_HI");
    add_reg(entries, AddrSnapInterval, 32'hFFFF, "SNAP_INTERVAL");
    for (int b = 0; b < env.num_beam; b++) begin
      logic [17:0] offset;
      offset = 18'(BeamStride * b);
      add_reg(entries, AddrAdCfg + offset, 32'h1FF3F, $sformatf("AD_CFG[%0d]", b));
      add_reg(entries, AddrAdStep + offset, 32'h0F1F_F1FF, $sformatf("AD_STEP[%0d]", b));
      add_reg(entries, AddrAdAcqLen + offset, 32'hFFFF, $sformatf("AD_ACQ_LEN[%0d]", b));
      add_reg(entries, AddrAdDelta + offset, 32'hFFFF_FFFF, $sformatf("AD_DELTA[%0d]", b));
      add_reg(entries, AddrAdGuard + offset, 32'hFFFF_FFFF, $sformatf("AD_GUARD[%0d]", b));
    end
    add_reg(entries, AddrCovCfg, 32'hFF7, "COV_CFG");
    add_reg(entries, AddrCovInterval, 32'hF, "COV_INTERVAL");
    add_reg(entries, AddrCapCtrl, 32'h137, "CAP_CTRL");
    add_reg(entries, AddrCapLanes, 32'hFFFF, "CAP_LANES");
    add_reg(entries, AddrCapLength, 32'h1FF, "CAP_LENGTH");
    add_reg(entries, AddrCapAddrLo, 32'hFFFF_FFFF, "CAP_ADDR_LO");
    add_reg(entries, AddrCapAddrHi, 32'hFFFF_FFFF, "CAP_ADDR_HI");
  endfunction

  task automatic regs();
    reg_value_t resets[$];
    reg_value_t fields[$];
    logic [17:0] unmapped[$];
    logic [31:0] data;
    longint first;
    longint second;
    longint clock_first;
    longint pulse;
    longint u0;
    bit err;
    env.max_cycles = 30000;
    start();
    ndb_dpi_stim_amplitude(2000);
    reset_table(resets);
    check_table(resets, "at reset");
    expect_reg(AddrIndexHi, 0, "INDEX_HI at reset");

    // windows at reset
    for (int i = 0; i < 64 * env.num_beam; i++) begin
      expect_reg(WinWeightShadowBase + 18'(4 * i), 0, $sformatf("WIN_WEIGHT_SHADOW[%0d]", i));
      expect_reg(WinWeightActiveBase + 18'(4 * i), 0, $sformatf("WIN_WEIGHT_ACTIVE[%0d]", i));
    end
    for (int i = 0; i < 8 * env.num_elem; i++) begin
      expect_reg(WinEqShadowBase + 18'(4 * i), i % 8 == 0 ? 32'h4000 : 0, $sformatf(
                 "WIN_EQ_SHADOW[%0d]", i));
      expect_reg(WinEqActiveBase + 18'(4 * i), i % 8 == 0 ? 32'h4000 : 0, $sformatf(
                 "WIN_EQ_ACTIVE[%0d]", i));
    end
    expect_error(1, WinCovBase + 18'h10, "WIN_COV write");
    env.apb.wr(WinCaptureBase + 18'h40, 32'h1234_5678);
    expect_reg(WinCaptureBase + 18'h40, 32'h1234_5678, "WIN_CAPTURE[16] after a write");

    // the index runs two samples a clock
    clock_first = env.cycle;
    env.apb.rd(AddrIndexLo, data);
    first = longint'(data);
    env.clocks(100);
    env.apb.rd(AddrIndexLo, data);
    second = longint'(data);
    if (second - first > 2 * (env.cycle - clock_first) + 8 ||
        second - first < 2 * (env.cycle - clock_first) - 8)
      ndb_log::error($sformatf(
                     "INDEX moved by %0d in %0d clocks", second - first, env.cycle - clock_first));

    // unmapped addresses, and writes that must change nothing
    unmapped = '{
        18'h0001C,
        18'h0003C,
        18'h00058,
        18'h0007C,
        18'h00090,
        18'h000FC,
        18'h001FC,
        18'h0021C,
        18'h002FC,
        18'h00314,
        18'h0042C,
        18'h004FC,
        18'h00514,
        18'h00624,
        18'h0071C,
        18'h0076E,
        18'h00788,
        18'h00FFC,
        18'h01C00,
        18'h02100,
        18'h03440,
        18'h10000
    };
    foreach (unmapped[i]) begin
      expect_error(0, unmapped[i], $sformatf("read of unmapped 0x%05h", unmapped[i]));
      expect_error(1, unmapped[i], $sformatf("write of unmapped 0x%05h", unmapped[i]));
    end
    expect_error(1, AddrAdSwapIndexLo, "write of the read-only AD_SWAP_INDEX_LO[0]");
    expect_error(1, AddrAdSwapIndexHi, "write of the read-only AD_SWAP_INDEX_HI[0]");
    expect_error(1, AddrIrqEnable, "IRQ_ENABLE write with pstrb 0011", 32'hFFFF, 4'b0011);
    expect_error(1, AddrBeamCfg, "BEAM_CFG write with pstrb 1110", 32'h3, 4'b1110);
    expect_error(1, WinWeightShadowBase + 18'h14, "WIN_WEIGHT_SHADOW write with pstrb 0111",
                 32'h1234_5678, 4'b0111);
    expect_error(1, WinEqShadowBase, "WIN_EQ_SHADOW write with pstrb 0000", 32'h0, 4'b0000);
    check_table(resets, "after rejected writes");
    expect_reg(WinWeightShadowBase + 18'h14, 0, "WIN_WEIGHT_SHADOW[5] after a rejected write");
    expect_reg(WinEqShadowBase, 32'h4000, "WIN_EQ_SHADOW[0] after a rejected write");

    // read-write fields, then back to reset values
    rw_table(fields);
    foreach (fields[i]) begin
      env.apb.wr(fields[i].addr, 32'hFFFF_FFFF);
      expect_reg(fields[i].addr, fields[i].value, {fields[i].name, " after writing ones"});
    end
    foreach (resets[i]) begin
      foreach (fields[j]) begin
        if (fields[j].addr == resets[i].addr) env.apb.wr(resets[i].addr, resets[i].value);
      end
    end
    env.apb.wr(AddrCtrl, ResetCtrl);
    env.apb.wr(AddrCmdIndexLo, 0);
    env.apb.wr(AddrCmdIndexHi, 0);
    env.clocks(20);
    check_table(resets, "after restoring");
    record_regs();
    check_table(resets, "after the record registers");

    // events for the sticky bits and counters: an alignment, a valid gap and
    // an overrange burst
    env.align(pulse);
    env.wait_aligned(pulse);
    u0 = env.cycle + 40;
    ndb_dpi_stim_gap(2, u0, u0 + 2);
    ndb_dpi_stim_saturate(1, u0, u0 + 10);
    env.clocks(200);
    expect_reg(AddrAlignCnt, 1, "ALIGN_CNT");
    expect_reg(AddrValidErrCnt + 18'h8, 2, "VALID_ERR_CNT[2]");
    expect_reg(AddrOvrCnt + 18'h4, 20, "OVR_CNT[1]");
    expect_reg(AddrIrqStatus, 32'hA0, "IRQ_STATUS after alignment and a gap");
    expect_reg(AddrLaneValidErr, 32'h4, "LANE_VALID_ERR");
    expect_reg(AddrLaneOvr, 32'h2, "LANE_OVR");

    // any write clears a counter
    env.apb.wr(AddrValidErrCnt + 18'h8, 32'h1234);
    env.apb.wr(AddrOvrCnt + 18'h4, 32'h0);
    env.apb.wr(AddrAlignCnt, 32'hFFFF_FFFF);
    expect_reg(AddrValidErrCnt + 18'h8, 0, "VALID_ERR_CNT[2] after a write");
    expect_reg(AddrOvrCnt + 18'h4, 0, "OVR_CNT[1] after a write");
    expect_reg(AddrAlignCnt, 0, "ALIGN_CNT after a write");

    // write one to clear
    expect_error(1, AddrIrqStatus, "IRQ_STATUS write with pstrb 0001", 32'hFF, 4'b0001);
    env.apb.wr(AddrIrqStatus, 32'h0);
    expect_reg(AddrIrqStatus, 32'hA0, "IRQ_STATUS after writing zero");
    env.apb.wr(AddrIrqStatus, 32'h20);
    expect_reg(AddrIrqStatus, 32'h80, "IRQ_STATUS after clearing LANE_ERROR");
    env.apb.wr(AddrLaneValidErr, 32'h1);
    expect_reg(AddrLaneValidErr, 32'h4, "LANE_VALID_ERR after clearing another bit");
    env.apb.wr(AddrLaneValidErr, 32'h4);
    expect_reg(AddrLaneValidErr, 32'h0, "LANE_VALID_ERR after clearing");
    env.apb.wr(AddrLaneOvr, 32'hFFFF);
    expect_reg(AddrLaneOvr, 32'h0, "LANE_OVR after clearing");

    // irq is the OR of enabled status bits
    env.clocks(2);
    env.check(env.apb_vif.irq == 1'b0, "irq high with IRQ_ENABLE zero");
    env.apb.wr(AddrIrqEnable, 32'h20);
    env.clocks(2);
    env.check(env.apb_vif.irq == 1'b0, "irq high for a cleared status bit");
    env.apb.wr(AddrIrqEnable, 32'h80);
    env.clocks(2);
    env.check(env.apb_vif.irq == 1'b1, "irq low with ALIGNED set and enabled");
    env.apb.wr(AddrIrqStatus, 32'h80);
    env.clocks(2);
    env.check(env.apb_vif.irq == 1'b0, "irq high after the status bit was cleared");
    expect_reg(AddrIrqStatus, 32'h0, "IRQ_STATUS after clearing ALIGNED");
    env.apb.read(AddrStatus, data, err);
    env.check(!err && data[0], "STATUS.ALIGNED low while aligned");
    check_stream_progress(100);
  endtask

  // Record timing of the cascade changes only in soft reset, and its counters
  // clear on any write. A standalone chip never counts records, so their
  // counting is left to the multi-chip tests.
  task automatic record_regs();
    logic [17:0] counters[$];
    bit err;
    expect_error(1, AddrCasApplyLead, "CAS_APPLY_LEAD change outside soft reset", 32'd200);
    expect_error(1, AddrCasTimeout, "CAS_TIMEOUT.MERGE change outside soft reset", 32'h00E0_0071);
    expect_error(1, AddrCasTimeout, "CAS_TIMEOUT.HOLD change outside soft reset", 32'h00E1_0070);
    expect_reg(AddrCasApplyLead, 32'd96, "CAS_APPLY_LEAD after rejected writes");
    expect_reg(AddrCasTimeout, 32'h00E0_0070, "CAS_TIMEOUT after rejected writes");
    env.apb.write(AddrCasApplyLead, 32'd96, err);
    env.check(!err, "write of the CAS_APPLY_LEAD held got PSLVERR");
    env.apb.write(AddrCasTimeout, 32'h00E0_0070, err);
    env.check(!err, "write of the CAS_TIMEOUT held got PSLVERR");

    env.apb.wr(AddrCtrl, 32'h3);
    env.apb.wr(AddrCasApplyLead, 32'hFFFF_FFFF);
    env.apb.wr(AddrCasTimeout, 32'hFFFF_FFFF);
    expect_reg(AddrCasApplyLead, 32'h0000_FFFF, "CAS_APPLY_LEAD after writing ones in soft reset");
    expect_reg(AddrCasTimeout, 32'hFFFF_FFFF, "CAS_TIMEOUT after writing ones in soft reset");
    env.apb.wr(AddrCasApplyLead, 32'd75);
    env.apb.wr(AddrCasTimeout, 32'h00D0_0065);
    env.apb.wr(AddrCtrl, 32'h2);
    expect_reg(AddrCasApplyLead, 32'd75, "CAS_APPLY_LEAD kept after the soft reset");
    expect_reg(AddrCasTimeout, 32'h00D0_0065, "CAS_TIMEOUT kept after the soft reset");
    expect_error(1, AddrCasApplyLead, "CAS_APPLY_LEAD back to reset outside soft reset", 32'd96);
    env.apb.wr(AddrCtrl, 32'h3);
    env.apb.wr(AddrCasApplyLead, 32'd96);
    env.apb.wr(AddrCasTimeout, 32'h00E0_0070);
    env.apb.wr(AddrCtrl, 32'h2);

    counters = '{
        AddrCasRecDropCnt,
        AddrCasStaleCnt,
        AddrCasDisagreeCnt,
        AddrCasMergeTimeoutCnt,
        AddrCasLateUpdateCnt,
        AddrCasHoldTimeoutCnt,
        AddrCasFaultCnt
    };
    foreach (counters[i]) begin
      env.apb.write(counters[i], 32'h1234_5678, err);
      env.check(!err, $sformatf("write of the counter at 0x%05h got PSLVERR", counters[i]));
      expect_reg(counters[i], 0, $sformatf("counter at 0x%05h after a write", counters[i]));
    end

    // CAS_FAULT is enabled and cleared like every interrupt bit
    env.apb.wr(AddrIrqEnable, 32'h0002_0000);
    expect_reg(AddrIrqEnable, 32'h0002_0000, "IRQ_ENABLE with CAS_FAULT alone");
    env.apb.wr(AddrIrqStatus, 32'h0002_0000);
    expect_reg(AddrIrqStatus, 0, "IRQ_STATUS after clearing CAS_FAULT");
    env.clocks(2);
    env.check(env.apb_vif.irq == 1'b0, "irq high with CAS_FAULT enabled and clear");
    env.apb.wr(AddrIrqEnable, 0);
  endtask

  // Column staging window: plain read and write while no PAGE_CMD runs
  task automatic staging_window();
    int words[64];
    env.max_cycles = 5000;
    start();
    for (int i = 0; i < 64; i++) begin
      words[i] = int'(env.rng.next());
      env.apb.wr(WinStagingBase + 18'(4 * i), 32'(words[i]));
    end
    for (int i = 0; i < 64; i++)
      expect_reg(WinStagingBase + 18'(4 * i), 32'(words[i]), $sformatf("WIN_STAGING[%0d]", i));
    expect_error(1, WinStagingBase, "WIN_STAGING write with pstrb 0011", 32'h0, 4'b0011);
    expect_reg(WinStagingBase, 32'(words[0]), "WIN_STAGING[0] after a rejected write");
  endtask

  // Schedule

  // Pushes a command; returns PSLVERR
  task automatic push(input longint index, input int op, output bit err);
    env.apb.wr(AddrCmdIndexLo, 32'(index));
    env.apb.wr(AddrCmdIndexHi, 32'(index >> 32));
    env.apb.write(AddrCmdOp, 32'(op), err);
  endtask

  task automatic push_ok(longint index, int op);
    bit err;
    ndb_log::hit(index[0] ? "event_odd_index" : "event_even_index");
    push(index, op, err);
    if (err) ndb_log::error($sformatf("push of 0x%08h at index %0d rejected", op, index));
    else if (ndb_dpi_event(index, op) != 0)
      ndb_log::error($sformatf("model refused the event 0x%08h at index %0d", op, index));
  endtask

  task automatic push_rejected(longint index, int op, string why);
    bit err;
    ndb_log::hit("push_rejected");
    push(index, op, err);
    if (!err)
      ndb_log::error($sformatf("push of 0x%08h at index %0d accepted (%s)", op, index, why));
  endtask

  // Index of the beat at the ingest output, read from INDEX
  task automatic index_now(output longint index);
    env.apb.rd64(AddrIndexLo, index);
  endtask

  task automatic wait_index(longint index);
    env.wait_u(env.sb.u_of(index) + 8);
  endtask

  task automatic sched_swaps();
    longint pulse;
    longint now;
    longint at;
    logic [31:0] value;
    env.max_cycles = 30000;
    start();
    env.load_random_coefs(env.all_lanes());
    env.load_random_weights(env.all_beams());
    env.random_shifts(16, 18);
    env.align(pulse);
    env.wait_aligned(pulse);
    env.apb.wr(AddrSchedLookahead, 32'd256);
    env.clocks(100);

    // rounds of new shadows and swaps ahead of the stream; the shadows stay
    // put until the round's last swap has fired
    for (int round = 0; round < 6; round++) begin
      int masks[4];
      longint when[4];
      env.load_random_weights(env.all_beams());
      if (round % 2 == 0) env.load_random_coefs(env.all_lanes());
      index_now(now);
      at = now + 2000;
      masks = '{env.all_beams(), 1, env.all_beams() & 4'b0110, env.all_beams() & 4'b1000};
      if (masks[3] == 0) masks[3] = 1;
      when[0] = at + longint'(env.rng.range(0, 1));
      when[1] = when[0] + 300 + longint'(env.rng.range(0, 1));
      when[2] = when[1];
      when[3] = when[1] + 600 + longint'(env.rng.range(0, 1));

      // all beams, then beam 0 and beams 1 and 2 on one index, then beam 3
      push_ok(when[0], OpBankSwap | (masks[0] << 16));
      if (round % 2 == 0) push_ok(when[0] + 1, OpEqSwap);
      push_ok(when[1], OpBankSwap | (masks[1] << 16));
      if (masks[2] != 0) push_ok(when[2], OpBankSwap | (masks[2] << 16));
      if (masks[2] != 0) ndb_log::hit("bank_swaps_sharing_an_index");
      if (round == 3) push_ok(when[1] + 3, OpMaskSet | ((1 << (env.num_elem - 1)) << 16));
      if (round == 4) push_ok(when[1] + 5, OpMaskSet);
      push_ok(when[3], OpBankSwap | (masks[3] << 16));
      wait_index(when[3] + 200);
    end
    env.clocks(100);
    env.apb.rd(AddrEventCnt, value);
    env.check(longint'(value) == ndb_dpi_count(CntEvent, 0), $sformatf(
              "EVENT_CNT %0d, model %0d", value, ndb_dpi_count(CntEvent, 0)));
    expect_reg(AddrLateCmdCnt, 0, "LATE_CMD_CNT");
    expect_reg(AddrPushRejectCnt, 0, "PUSH_REJECT_CNT");
    env.check_active_weights(env.all_beams());
    check_stream_progress(5000);
  endtask

  // Pushes that the model never sees, because they are flushed or rejected
  task automatic push_only(longint index, int op);
    bit err;
    push(index, op, err);
    if (err) ndb_log::error($sformatf("push of 0x%08h at index %0d rejected", op, index));
  endtask

  task automatic sched_rules();
    longint pulse;
    longint now;
    longint a_index;
    longint distant;
    longint next;
    logic [31:0] value;
    int rejects;
    bit err;
    env.max_cycles = 30000;
    start();
    env.load_random_weights(env.all_beams());
    env.random_shifts(16, 18);
    env.align(pulse);
    env.wait_aligned(pulse);
    env.apb.wr(AddrSchedLookahead, 32'd1000);
    env.clocks(20);
    rejects = 0;

    expect_reg(AddrSchedStatus, 0, "SCHED_STATUS with the queue empty");
    expect_reg(AddrSchedNextLo, 32'hFFFF_FFFF, "SCHED_NEXT_LO with the queue empty");
    expect_reg(AddrSchedNextHi, 32'hFFFF_FFFF, "SCHED_NEXT_HI with the queue empty");

    // invalid commands
    index_now(now);
    push_rejected(now + 20000, 0, "opcode 0");
    push_rejected(now + 20000, 6, "opcode 6");
    push_rejected(now + 20000, 15, "opcode 15");
    push_rejected(now + 20000, OpBankSwap, "bank swap with no beam");
    push_rejected(now + 20000, OpEngineCtl | (3 << 8), "RUN = 3");
    rejects += 5;
    expect_reg(AddrPushRejectCnt, 32'(rejects), "PUSH_REJECT_CNT after invalid commands");

    // A armed 900 samples ahead, B below it rejected
    index_now(now);
    a_index = now + 900;
    push_ok(a_index, OpBankSwap | (1 << 16));
    env.clocks(10);
    env.apb.rd(AddrSchedStatus, value);
    env.check(value[16] == 1'b1, $sformatf("bank 0 slot not armed, SCHED_STATUS 0x%08h", value));
    push_rejected(a_index - 400, OpBankSwap | (2 << 16), "below an armed command");
    rejects++;

    // A fires and leaves, an index below it is still rejected
    wait_index(a_index + 40);
    env.apb.rd(AddrSchedStatus, value);
    env.check(value[16] == 1'b0, $sformatf("bank 0 slot still armed after firing, 0x%08h", value));
    push_rejected(a_index - 10, OpBankSwap | (8 << 16), "below a command that has fired");
    rejects++;
    expect_reg(AddrEventCnt, 1, "EVENT_CNT after A fired");

    // several targets on one index, one too close on its own target
    index_now(now);
    distant = now + 20000;
    push_only(distant, OpBankSwap | (2 << 16));
    push_only(distant, OpEqSwap);
    push_only(distant, OpMaskSet);
    push_rejected(distant + 999, OpBankSwap | (2 << 16), "within the lookahead of beam 1");
    rejects++;
    push_only(distant + 999, OpBankSwap | (4 << 16));
    push_only(distant + 1000, OpBankSwap | (2 << 16));
    expect_reg(AddrSchedStatus, 32'd5, "SCHED_STATUS level", 32'h3F);
    env.apb.rd64(AddrSchedNextLo, next);
    env.check(next == distant, $sformatf("SCHED_NEXT %0d, expected %0d", next, distant));

    // the queue holds 32
    for (int i = 0; i < 27; i++) push_only(distant + 2000 + 1000 * i, OpBankSwap | (8 << 16));
    push_rejected(distant + 40000, OpEqSwap, "queue full");
    rejects++;
    expect_reg(AddrSchedStatus, 32'd32, "SCHED_STATUS full", 32'h3F);
    expect_reg(AddrPushRejectCnt, 32'(rejects), "PUSH_REJECT_CNT");

    // a flush empties the queue and forgets the last index
    env.apb.wr(AddrCmd, 32'h2);
    env.clocks(4);
    expect_reg(AddrSchedStatus, 0, "SCHED_STATUS after flush");
    expect_reg(AddrSchedNextLo, 32'hFFFF_FFFF, "SCHED_NEXT_LO after flush");
    index_now(now);
    push_only(now + 4000, OpBankSwap | (2 << 16));
    env.apb.wr(AddrCmd, 32'h2);

    // a late command, with a lookahead below 16 treated as 16
    env.apb.wr(AddrSchedLookahead, 32'd0);
    env.apb.wr(AddrIrqStatus, 32'hFFFF);
    index_now(now);
    push(now - 64, OpEqSwap, err);
    if (err) ndb_log::error("push of a late command rejected");
    env.clocks(40);
    expect_reg(AddrLateCmdCnt, 1, "LATE_CMD_CNT after a late command");
    ndb_log::hit("late_command");
    expect_reg(AddrIrqStatus, 32'h10, "IRQ_STATUS.LATE_CMD", 32'h10);
    expect_reg(AddrEventCnt, 1, "EVENT_CNT at the end");
    env.clocks(200);
    check_stream_progress(1000);
  endtask
endclass
