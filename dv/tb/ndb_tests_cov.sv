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
      "cov_block_broken": tests.cov_block_broken();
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


  // A realignment in mid block leaves snapshot samples on invalid beats, so
  // that block and those up to the new stream are discarded. The first result
  // after it is the first block that starts on or after the new stream's
  // first beat.

  task automatic cov_block_broken();
    localparam int Interval = 5;
    localparam int Log2Block = 2;
    localparam longint Step = 64'd1 << (Interval + 1);
    localparam longint BlockSamples = Step << Log2Block;
    localparam longint Margin = 16;
    longint pulse;
    longint index;
    longint now;
    longint target;
    longint written;
    longint first_beat;
    longint seen;
    longint expected;
    logic [31:0] status;
    int waited;
    env.max_cycles = 20000;
    start();
    env.load_random_weights(env.all_beams());
    env.random_shifts(16, 18);
    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_banks(env.all_beams(), index);
    env.apb.wr(AddrCovInterval, Interval);
    env.apb.wr(AddrCovCfg, 32'(1 | (Log2Block << 4)));
    env.clocks(int'(3 * BlockSamples / 2));
    expect_reg(AddrCovStatus, 32'h2, "COV_STATUS before the realignment", 32'h3);

    // realign about a third into a block
    index_now(now);
    target = (now / BlockSamples + 1) * BlockSamples + BlockSamples / 3;
    env.clocks(int'((target - now) / 2));
    env.sb.end_window = 1;
    env.apb.wr(AddrCmd, 32'(1 << CmdRealignLsb));
    index_now(written);
    env.clocks(60);
    if (env.sb.state != SbIdle) ndb_log::error("stream still running after CMD.REALIGN");
    env.sb.end_window = 0;

    env.align(pulse);
    env.wait_aligned(pulse);
    env.apb.rd64(AddrFrameIndexLo, first_beat);
    expected = ((first_beat + BlockSamples - 1) / BlockSamples) * BlockSamples + BlockSamples - Step;
    ndb_log::info($sformatf("realigned at index %0d, new stream from %0d, first block ends at %0d",
                            written, first_beat, expected));

    // what is latched now ended before the stream did
    env.apb.rd64(AddrCovIndexLo, seen);
    if (seen > written + Margin)
      ndb_log::error($sformatf(
                     "COV_INDEX %0d after the realignment at %0d, a block with invalid beats",
                     seen, written));

    // the first new result
    waited = 0;
    index = seen;
    while (index == seen && waited < 4 * int'(BlockSamples)) begin
      env.apb.rd64(AddrCovIndexLo, index);
      waited += 8;
    end
    if (index != expected)
      ndb_log::error($sformatf("first COV_INDEX after the new alignment %0d, expected %0d",
                               index, expected));
    expect_reg(AddrCovMissedCnt, 0, "COV_MISSED_CNT without a held copy");
    ndb_log::hit("cov_block_broken_by_realign");
    env.check_no_loss();
  endtask

endclass
