// Top-level tests of error paths and rare cases
class ndb_tests_cov extends ndb_tests;

  function new(ndb_env env);
    super.new(env);
  endfunction

  static task automatic dispatch(input ndb_env env, input string name, output bit found);
    ndb_tests_cov tests;
    tests = new(env);
    found = 1;
    case (name)
      "late_lane_no_delay": tests.late_lane_no_delay();
      default: found = 0;
    endcase
  endtask

  // With RELEASE_DELAY = 0 every marker must be in the pulse clock, so a lane
  // one clock late fails the first alignment after rst_n

  task automatic late_lane_no_delay();
    longint pulse;
    longint index;
    int last;
    env.max_cycles = 12000;
    last = env.num_elem - 1;
    env.drv.skew[last] = 1;
    start();
    env.load_random_coefs(env.all_lanes());
    env.load_random_weights(env.all_beams());
    env.random_shifts(16, 18);
    expect_reg(AddrIngCfg, 0, "ING_CFG after rst_n");

    pulse = env.drv.schedule_pulse(env.cycle + 8);
    env.clocks(int'(pulse + 40 - env.cycle));
    for (int l = 0; l < env.num_elem; l++)
      expect_reg(AddrMarkerErrCnt + 18'(4 * l), l == last ? 1 : 0, $sformatf(
                 "MARKER_ERR_CNT[%0d] after a late lane at delay 0", l));
    expect_reg(AddrLaneMarkerErr, 1 << last, "LANE_MARKER_ERR after a late lane at delay 0");
    expect_reg(AddrStatus, 0, "STATUS after a late lane at delay 0", 32'h1);
    expect_reg(AddrAlignCnt, 0, "ALIGN_CNT after a late lane at delay 0");

    // one clock of delay takes the same lanes
    env.set_release_delay(1);
    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_banks(env.all_beams(), index);
    env.clocks(1500);
    expect_reg(AddrStatus, 1, "STATUS after the alignment at delay 1", 32'h1);
    expect_reg(AddrAlignCnt, 1, "ALIGN_CNT after the alignment at delay 1");
    expect_reg(AddrMarkerErrCnt + 18'(4 * last), 1, "MARKER_ERR_CNT of the late lane at the end");
    env.check_no_loss();
    check_stream_progress(1000);
  endtask

endclass
