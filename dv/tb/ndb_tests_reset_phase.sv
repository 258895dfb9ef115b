// rst_n at every clock and sub-clock phase of a frame-marked beat in the pipeline

class ndb_tests_reset_phase extends ndb_tests;
  localparam int FramePeriod = 64;
  // The marked beat takes up to the latency limit to reach the port, so the
  // sweep runs that far and not only through the ingest
  localparam int PhaseClocks = LatencyLimit;
  localparam int NumOffsets = 4;
  // Clock c = 0 of the element stream is the third clock after the release
  localparam int ReleaseToClockZero = 3;
  localparam int IgnoredPulseClocks = 16;
  // A BEAM_CFG write completing in W acts from index 2W - 12, and the first
  // beat of an alignment at R has index 2R + 8
  localparam int ShiftLeadClocks = 10;
  // Clocks of new weights checked before the next rst_n
  localparam int CheckedClocks = 32;
  localparam int WeightsPerBeam = 4;

  time period;
  int cases;

  function new(ndb_env env);
    super.new(env);
  endfunction

  static task automatic dispatch(input ndb_env env, input string name, output bit found);
    ndb_tests_reset_phase tests;
    tests = new(env);
    found = 1;
    case (name)
      "reset_rst_frame_phase": tests.reset_rst_frame_phase();
      default: found = 0;
    endcase
  endtask

  // Clock c of the element stream for a testbench clock
  function longint stream_clock(longint clock);
    return clock - env.reset_release - ReleaseToClockZero;
  endfunction

  // Time from the rising edge that opens the clock to rst_n falling. The
  // half-period case falls 1 ps after the falling edge and the last 1 ps
  // before the next rising edge, to keep clear of the edges' own time steps.
  function time offset_after_edge(int which);
    case (which)
      0: return period / 4;
      1: return period / 2 + 1;
      2: return 3 * period / 4;
      default: return period - 1;
    endcase
  endfunction

  function string offset_name(int which);
    case (which)
      0: return "a quarter period";
      1: return "half a period";
      2: return "three quarters of a period";
      default: return "a period less 1 ps";
    endcase
  endfunction

  // A few random entries per beam keep the bring-up short at full size. The
  // others hold their reset value of zero.
  task automatic load_some_weights();
    for (int b = 0; b < env.num_beam; b++) begin
      for (int i = 0; i < WeightsPerBeam; i++)
        env.write_weight(b, env.rng.range(0, 4 * env.num_elem - 1), int'(env.rng.word(32767)));
    end
  endtask

  // From the clock in which rst_n is released up to beams formed with new
  // weights. Returns the index of the bank swap.
  task automatic bring_up(output longint swap_index);
    longint pulse;
    longint first_pulse;
    longint expected;
    logic [31:0] data;
    bit err;

    // Every frame start carries a pulse, so the lanes must align on the first
    // one after the ignored clocks
    first_pulse = env.reset_release + ReleaseToClockZero + IgnoredPulseClocks;
    if (env.cycle + 2 > first_pulse)
      ndb_log::error($sformatf("bring-up started in clock %0d, too late for the pulse at %0d",
                               env.cycle, first_pulse));
    env.align(pulse, int'(first_pulse - env.cycle));
    if (env.drv.frame_start(first_pulse - 1)) ndb_log::hit("pulse_ignored_in_clock_15");
    if (pulse == first_pulse) ndb_log::hit("pulse_aligned_in_clock_16");

    // first access in clock 1
    if (env.cycle > env.reset_release + ReleaseToClockZero + 1)
      ndb_log::error($sformatf("first access after rst_n late, clock %0d", env.cycle));
    env.clocks(int'(env.reset_release + ReleaseToClockZero + 1 - env.cycle));
    env.apb.read(AddrIndexLo, data, err);
    expected = 2 * (stream_clock(env.apb.last_done) - 1);
    env.check(!err && data == 32'(expected), $sformatf(
              "INDEX_LO in the first access after rst_n: %0d err %0d, expected %0d",
              data, err, expected));

    // marker check and shifts before the first beat
    env.apb.wr(AddrFramePeriod, FramePeriod);
    env.random_shifts(16, 18);
    if (stream_clock(env.apb.last_done) > stream_clock(pulse) + ShiftLeadClocks)
      ndb_log::error($sformatf("BEAM_CFG written in clock %0d, after the first beat of pulse %0d",
                               env.apb.last_done, pulse));
    expect_reg(AddrCtrl, ResetCtrl, "CTRL after rst_n");
    expect_reg(AddrIndexHi, 0, "INDEX_HI after rst_n");

    // index restarts from the release
    env.wait_aligned(pulse);
    expected = 2 * stream_clock(pulse) + 8;
    if (env.sb.offset_known && env.sb.first_index() != expected)
      ndb_log::error($sformatf("FRAME_INDEX %0d at pulse %0d, expected %0d from the release in clock %0d",
                               env.sb.first_index(), pulse, expected, env.reset_release));
    if (env.sb.latencies.size() > 0 && env.sb.latencies[$] > LatencyLimit)
      ndb_log::error($sformatf("latency %0d clocks after rst_n, limit %0d", env.sb.latencies[$],
                               LatencyLimit));

    load_some_weights();
    env.swap_banks(env.all_beams(), swap_index);
    ndb_log::info($sformatf("aligned at pulse %0d, %0d clocks from the marked word to the port",
                            pulse, env.sb.latencies.size() > 0 ? env.sb.latencies[$] : -1));
  endtask

  task automatic reset_rst_frame_phase();
    longint swap_index;
    longint marked;
    longint settled;
    time start_time;
    int hold;
    env.max_cycles = 100000;
    env.drv.period = FramePeriod;
    env.drv.pulse_every_frame = 1;
    start();
    bring_up(swap_index);
    start_time = $time;
    env.clocks(1);
    period = $time - start_time;

    for (int clock = 0; clock < PhaseClocks; clock++) begin
      for (int which = 0; which < NumOffsets; which++) begin
        hold = 2 + (clock + which) % 4;
        marked = env.drv.next_frame_start(env.cycle + CheckedClocks + LatencyLimit);
        env.clocks(int'(marked + clock - env.cycle));

        // new weights seen at the port before rst_n
        settled = env.sb.offset_known ? env.sb.index_of(env.sb.last_u) : -1;
        if (!env.sb.active() || settled < swap_index + 2 * CheckedClocks)
          ndb_log::error($sformatf("case %0d: stream not checked up to index %0d before rst_n",
                                   cases, swap_index + 2 * CheckedClocks));

        ndb_log::info($sformatf(
                      "case %0d: rst_n falls %s after edge +%0d (edge +0 takes the frame-marked word of clock %0d), low for %0d clocks",
                      cases, offset_name(which), clock, marked, hold));
        #(period / 2 - 1 + offset_after_edge(which));
        env.axi.reset();
        env.pulse_reset(hold);
        bring_up(swap_index);
        cases++;
      end
    end

    // last alignment runs a while before the end
    env.clocks(200);
    if (cases != PhaseClocks * NumOffsets)
      ndb_log::error($sformatf("%0d cases run of %0d", cases, PhaseClocks * NumOffsets));
    if (env.sb.alignments != cases + 1)
      ndb_log::error($sformatf("%0d alignments for %0d resets", env.sb.alignments, cases));
    if (env.sb.checked_beats < longint'(cases) * CheckedClocks * env.num_beam)
      ndb_log::error($sformatf("%0d beats checked over %0d resets", env.sb.checked_beats, cases));
    check_stream_progress(100);
  endtask
endclass
