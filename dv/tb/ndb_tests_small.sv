// Use case 2 at the size of the build, for reduced and gate-level runs
class ndb_tests_small extends ndb_tests;
  localparam int FullElemLog2 = 4;

  // Handshakes seen at the beam ports, with the clock of each
  longint port_clocks[MaxBeam][$];

  function new(ndb_env env);
    super.new(env);
  endfunction

  static task automatic dispatch(input ndb_env env, input string name, output bit found);
    ndb_tests_small tests;
    tests = new(env);
    found = 1;
    case (name)
      "uc2_bitexact_small": tests.uc2_bitexact_small();
      default: found = 0;
    endcase
  endtask

  function int even_beams();
    return env.all_beams() & 'h5555;
  endfunction

  // A one-beam build has no odd beam, so the second phase swaps every beam
  function int odd_beams();
    int beams;
    beams = env.all_beams() & 'hAAAA;
    return (beams == 0) ? env.all_beams() : beams;
  endfunction

  // Sampled after the clock's tick, so with the values the scoreboard records
  task automatic watch_ports();
    forever begin
      @(negedge env.axis_vif.clk);
      #1;
      for (int b = 0; b < env.num_beam; b++) begin
        if (env.axis_vif.tvalid[b] === 1'b1 && env.axis_vif.tready[b] === 1'b1)
          port_clocks[b].push_back(env.cycle);
      end
    end
  endtask

  // The model settles one clock behind the ports, so its count covers the
  // handshakes before the last clock the scoreboard took in
  function void check_port_counts(longint minimum);
    longint settled;
    settled = env.sb.prev.cycle;
    if (env.sb.records.size() > 1)
      ndb_log::error($sformatf("%0d clocks not yet settled by the scoreboard",
                               env.sb.records.size()));
    for (int b = 0; b < env.num_beam; b++) begin
      longint seen;
      longint model;
      seen = 0;
      foreach (port_clocks[b][i]) if (port_clocks[b][i] < settled) seen++;
      model = ndb_dpi_count(CntDelivered, b);
      if (seen != model)
        ndb_log::error($sformatf(
                       "beam %0d: %0d handshakes at the port before clock %0d, model delivered %0d",
                       b,
                       seen,
                       settled,
                       model
                       ));
      if (seen < minimum)
        ndb_log::error($sformatf(
                       "beam %0d: %0d handshakes at the port, at least %0d expected", b, seen, minimum
                       ));
      ndb_log::info($sformatf("beam %0d: %0d beats taken at the port", b, seen));
    end
  endfunction

  task automatic uc2_bitexact_small();
    int phase_clocks[3] = '{7000, 6000, 5000};
    int short_clocks;
    int shift_drop;
    longint minimum_beats;
    longint overrange;
    longint pulse;
    longint index;
    longint u_end;

    // +UC2_CLOCKS=n shortens each phase to n clocks, for gate-level runs
    if ($value$plusargs("UC2_CLOCKS=%d", short_clocks)) begin
      phase_clocks = '{short_clocks, short_clocks, short_clocks};
      ndb_log::info($sformatf("phases shortened to %0d clocks", short_clocks));
    end
    minimum_beats = longint'(phase_clocks[0] + phase_clocks[1] + phase_clocks[2]);
    env.max_cycles = 40000;
    start();
    fork
      watch_ports();
    join_none

    // Random weights add up incoherently, so the shift drops by half a bit
    // for each halving of the element count to keep the output level
    shift_drop = (FullElemLog2 - $clog2(env.num_elem) + 1) / 2;
    ndb_dpi_stim_amplitude(2048);
    env.load_random_coefs(env.all_lanes());
    env.load_random_weights(env.all_beams());
    env.random_shifts(16 - shift_drop, 18 - shift_drop);

    // First phase: new banks on every beam and a new equalizer
    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_eq(index);
    ndb_log::info($sformatf("equalizer swap at index %0d", index));
    env.swap_banks(env.all_beams(), index);
    ndb_log::info($sformatf("bank swap at index %0d", index));
    env.clocks(phase_clocks[0]);

    // Second phase: odd beams and the equalizer again
    env.load_random_weights(odd_beams());
    env.swap_banks(odd_beams(), index);
    env.load_random_coefs(env.all_lanes());
    env.swap_eq(index);
    env.clocks(phase_clocks[1]);

    // Third phase: even beams
    env.load_random_weights(even_beams());
    env.swap_banks(even_beams(), index);
    env.clocks(phase_clocks[2]);

    env.quiesce(u_end);
    check_port_counts(minimum_beats);
    env.check_datapath_counters();
    env.check_active_weights(env.all_beams());
    env.check_eq_banks(1);
    env.check_no_loss();
    check_stream_progress(minimum_beats);
    if (env.sb.mismatches != 0)
      ndb_log::error($sformatf("%0d beam clocks differ from the model", env.sb.mismatches));

    env.report_latency();
    if (env.sb.latencies.size() != 1) ndb_log::error("expected exactly one alignment");
    else if (env.sb.latencies[0] > LatencyLimit)
      ndb_log::error(
          $sformatf("latency %0d clocks over the limit of %0d", env.sb.latencies[0], LatencyLimit));
    overrange = 0;
    for (int l = 0; l < env.num_elem; l++) overrange += ndb_dpi_count(CntOvr, l);
    ndb_log::info($sformatf(
                  "%0d elements, %0d beams, %0d beats per beam checked bit-exact, %0d full-scale lane samples",
                  env.num_elem,
                  env.num_beam,
                  env.sb.offers,
                  overrange
                  ));
  endtask
endclass
