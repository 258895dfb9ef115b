// Calibration, covariance, capture and playback tests

import "DPI-C" function void ndb_cal_setup(
  int elems,
  int beams
);
import "DPI-C" function void ndb_cal_record(
  longint index,
  longint u
);
import "DPI-C" function int ndb_cal_has(longint index);
import "DPI-C" function int ndb_cal_capture_expect(
  int source,
  int lanes,
  longint first,
  int words
);
import "DPI-C" function int ndb_cal_expected(int w);
import "DPI-C" function int ndb_cal_cov_block(
  int source,
  int interval,
  int log2_block,
  longint last
);
import "DPI-C" function int ndb_cal_cov_exp(
  int source,
  int interval,
  int shift,
  longint first,
  longint last
);
import "DPI-C" function int ndb_cal_cov_word(int word);
import "DPI-C" function void ndb_cal_play_word(
  int w,
  int value
);
import "DPI-C" function void ndb_cal_play_shift(
  int beam,
  int shift
);
import "DPI-C" function int ndb_cal_play_run(
  int words,
  int loops
);
import "DPI-C" function longint ndb_cal_play_out(
  int position,
  int beam
);
import "DPI-C" function void ndb_cal_fit_sample(
  int lane,
  int n,
  int word
);
import "DPI-C" function int ndb_cal_fit(
  int lane,
  int ref_lane,
  int count,
  int taps
);
import "DPI-C" function int ndb_cal_fit_word(int tap);
import "DPI-C" function void ndb_cal_mismatch(
  int  seed,
  real gain_db,
  real phase_deg,
  real echo
);
import "DPI-C" function int ndb_cal_stim_scene(
  longint u0,
  longint u1,
  real angle_deg,
  real backoff_db,
  int seed
);

class ndb_tests_cal;
  localparam int CovEntries = 136;
  localparam int CovWords = 2 * CovEntries;
  localparam int CovInterval = 5;
  localparam int RowWords = 128;
  localparam int CapIdleLimit = 40000;
  localparam int IrqCapDone = 12;
  localparam int IrqCapAxiErr = 13;
  localparam int IrqCovReady = 14;
  localparam int ModeCapture = 1;
  localparam int ModeDrain = 2;
  localparam int ModeFill = 3;
  localparam int ModePlayback = 4;
  localparam int SourceRaw = 0;
  localparam int SourceCal = 1;
  localparam int SourceBeams = 2;

  ndb_env env;
  int shifts[MaxBeam];
  logic [31:0] captured[$];

  // AXI monitor state
  bit axi_watch;
  longint aw_addr[$];
  int aw_beats[$];
  longint ar_addr[$];
  int ar_beats[$];
  int max_writes_open;
  int max_reads_open;

  function new(ndb_env env);
    this.env = env;
  endfunction

  task automatic run(string name);
    case (name)
      "cov_block": cov_block();
      "cov_exp": cov_exp();
      "capture_sources": capture_sources();
      "drain_fill": drain_fill();
      "playback": playback();
      "uc4_calibration": uc4_calibration();
      default: ndb_log::error($sformatf("unknown test %s", name));
    endcase
  endtask

  // Common pieces

  // Records every beat the scoreboard runs through the model, so that
  // captures and covariances can be formed from any recent index
  task automatic recorder();
    longint seen;
    seen = -1;
    forever begin
      @(negedge env.lane_vif.clk);
      #1;
      if (env.sb.last_u < seen) seen = -1;
      if (env.sb.active() && env.sb.offset_known && env.sb.last_u > seen) begin
        ndb_cal_record(env.sb.index_of(env.sb.last_u), env.sb.last_u);
        seen = env.sb.last_u;
      end
    end
  endtask

  // Burst rules and outstanding transactions, seen at every clock
  task automatic axi_monitor();
    forever begin
      @(negedge env.lane_vif.clk);
      #1;
      if (!axi_watch) continue;
      if (env.axi_vif.awvalid && env.axi_vif.awready) begin
        check_burst("AW", longint'(env.axi_vif.awaddr), int'(env.axi_vif.awlen),
                    int'(env.axi_vif.awsize), int'(env.axi_vif.awburst), int'(env.axi_vif.awid),
                    int'(env.axi_vif.awcache), int'(env.axi_vif.awlock), int'(env.axi_vif.awprot),
                    int'(env.axi_vif.awqos));
        aw_addr.push_back(longint'(env.axi_vif.awaddr));
        aw_beats.push_back(int'(env.axi_vif.awlen) + 1);
      end
      if (env.axi_vif.arvalid && env.axi_vif.arready) begin
        check_burst("AR", longint'(env.axi_vif.araddr), int'(env.axi_vif.arlen),
                    int'(env.axi_vif.arsize), int'(env.axi_vif.arburst), int'(env.axi_vif.arid),
                    int'(env.axi_vif.arcache), int'(env.axi_vif.arlock), int'(env.axi_vif.arprot),
                    int'(env.axi_vif.arqos));
        ar_addr.push_back(longint'(env.axi_vif.araddr));
        ar_beats.push_back(int'(env.axi_vif.arlen) + 1);
      end
      if (env.axi.writes.size() + env.axi.responses.size() > max_writes_open)
        max_writes_open = env.axi.writes.size() + env.axi.responses.size();
      if (env.axi.reads.size() > max_reads_open) max_reads_open = env.axi.reads.size();
    end
  endtask

  function void check_burst(string channel, longint addr, int len, int size, int burst, int id,
                            int cache, int lock, int prot, int qos);
    int beats;
    beats = len + 1;
    if (size != 4 || burst != 1 || id != 0 || cache != 3 || lock != 0 || prot != 0 || qos != 0)
      ndb_log::error($sformatf(
                     "%s 0x%0h: size %0d burst %0d id %0d cache %0d lock %0d prot %0d qos %0d",
                     channel,
                     addr,
                     size,
                     burst,
                     id,
                     cache,
                     lock,
                     prot,
                     qos
                     ));
    if (addr % 16 != 0)
      ndb_log::error($sformatf("%s burst address 0x%0h not 16-byte aligned", channel, addr));
    if (beats > 16) ndb_log::error($sformatf("%s burst of %0d beats", channel, beats));
    if (addr % 256 + 16 * beats > 256)
      ndb_log::error(
          $sformatf(
          "%s burst at 0x%0h of %0d beats crosses a 256-byte boundary", channel, addr, beats));
    if (addr / 4096 != (addr + 16 * beats - 1) / 4096)
      ndb_log::error($sformatf("%s burst at 0x%0h crosses 4 KB", channel, addr));
  endfunction

  task automatic start(int max_cycles);
    env.max_cycles = max_cycles;
    env.sink.set_all(SinkReady);
    env.power_on();
    ndb_cal_setup(env.num_elem, env.num_beam);
    fork
      recorder();
      axi_monitor();
    join_none
  endtask

  // Random banks, aligned stream, banks live
  task automatic start_stream(int max_cycles);
    longint pulse;
    longint index;
    start(max_cycles);
    env.load_random_coefs(env.all_lanes());
    env.load_random_weights(env.all_beams());
    for (int b = 0; b < env.num_beam; b++) begin
      shifts[b] = env.rng.range(16, 18);
      env.set_shift(b, shifts[b]);
    end
    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_eq(index);
    env.swap_banks(env.all_beams(), index);
    env.clocks(100);
  endtask

  task automatic index_now(output longint index);
    env.apb.rd64(AddrIndexLo, index);
  endtask

  task automatic push_ok(longint index, int op);
    bit err;
    env.apb.wr(AddrCmdIndexLo, 32'(index));
    env.apb.wr(AddrCmdIndexHi, 32'(index >> 32));
    env.apb.write(AddrCmdOp, 32'(op), err);
    if (err) ndb_log::error($sformatf("push of 0x%08h at index %0d rejected", op, index));
    else if (ndb_dpi_event(index, op) != 0)
      ndb_log::error($sformatf("model refused the event 0x%08h at index %0d", op, index));
  endtask

  task automatic clear_irq(int bit_index);
    env.apb.wr(AddrIrqStatus, 32'(1) << bit_index);
  endtask

  task automatic expect_irq(int bit_index, string what);
    logic [31:0] status;
    env.apb.rd(AddrIrqStatus, status);
    if (!status[bit_index])
      ndb_log::error($sformatf("IRQ_STATUS bit %0d (%s) not set, 0x%08h", bit_index, what, status));
  endtask

  // Capture unit

  task automatic wait_cap_idle(output logic [31:0] status, input int limit = CapIdleLimit);
    int waited;
    waited = 0;
    forever begin
      env.apb.rd(AddrCapStatus, status);
      if (!status[0]) break;
      if (waited > limit) begin
        ndb_log::error($sformatf("CAP_STATUS still busy after %0d clocks", limit));
        break;
      end
      env.clocks(20);
      waited += 24;
    end
  endtask

  task automatic cap_run(input int ctrl, output logic [31:0] status);
    env.apb.wr(AddrCapCtrl, 32'(ctrl));
    env.apb.wr(AddrCapStart, 32'h1);
    wait_cap_idle(status);
  endtask

  task automatic expect_done(logic [31:0] status, bit error, string what);
    if (status[1] != 1'b1 || status[2] != error)
      ndb_log::error($sformatf(
                     "%s: CAP_STATUS 0x%08h, expected DONE and ERROR %0d", what, status, error));
  endtask

  task automatic read_buffer(int words);
    logic [31:0] data;
    captured.delete();
    for (int w = 0; w < words; w++) begin
      env.apb.rd(WinCaptureBase + 18'(4 * w), data);
      captured.push_back(data);
    end
  endtask

  // Compares the buffer with the model's capture from sample first
  function int compare_capture(int source, int lanes, longint first, string what, bit report = 1);
    int beats;
    int wrong;
    beats = ndb_cal_capture_expect(source, lanes, first, captured.size());
    if (beats < 0) begin
      if (report)
        ndb_log::error($sformatf(
                       "%s: the model has no record of the beats from index %0d", what, first));
      return -1;
    end
    wrong = 0;
    foreach (captured[w]) begin
      if (captured[w] != 32'(ndb_cal_expected(w))) begin
        wrong++;
        if (report && wrong <= 8)
          ndb_log::error($sformatf(
                         "%s: word %0d (row %0d) 0x%08h, model 0x%08h",
                         what,
                         w,
                         w / RowWords,
                         captured[w],
                         ndb_cal_expected(
                             w
                         )
                         ));
      end
    end
    if (report && wrong > 0)
      ndb_log::error($sformatf("%s: %0d of %0d words differ", what, wrong, captured.size()));
    return wrong;
  endfunction

  // A CAP_START capture begins at the first valid beat after the write,
  // which lies between two INDEX reads; every candidate beat is tried
  function longint find_start(int source, int lanes, longint low, longint high, string what);
    for (longint first = low & ~64'd1; first <= high; first += 2) begin
      if (compare_capture(source, lanes, first, what, 0) == 0) return first;
    end
    ndb_log::error($sformatf("%s: no start index from %0d to %0d matches the model", what, low, high
                   ));
    void'(compare_capture(source, lanes, high & ~64'd1, what, 1));
    return -1;
  endfunction

  task automatic capture_now(input int source, input int lanes, input int rows, input string what,
                             output longint first);
    longint written_at;
    longint after;
    logic [31:0] status;
    env.apb.wr(AddrCapLanes, 32'(lanes));
    env.apb.wr(AddrCapLength, 32'(rows));
    env.apb.wr(AddrCapCtrl, 32'(ModeCapture | (source << 4)));
    index_now(written_at);
    env.apb.wr(AddrCapStart, 32'h1);
    index_now(after);
    wait_cap_idle(status);
    expect_done(status, 0, what);
    read_buffer(rows * RowWords);
    first = find_start(source, lanes, written_at, after + 64, what);
    if (first >= 0)
      ndb_log::info($sformatf(
                    "%s: %0d rows from index %0d, %0d samples after the start write",
                    what,
                    rows,
                    first,
                    first - written_at
                    ));
  endtask

  // Window access while the state machine is busy must fail at once
  task automatic expect_busy_window(string what);
    logic [31:0] data;
    bit err;
    env.apb.read(WinCaptureBase + 18'h100, data, err);
    if (!err || data != 0)
      ndb_log::error($sformatf(
                     "%s: WIN_CAPTURE read while busy: err %0d data 0x%08h", what, err, data));
    env.apb.write(WinCaptureBase + 18'h104, 32'h1234_5678, err);
    if (!err) ndb_log::error($sformatf("%s: WIN_CAPTURE write while busy without PSLVERR", what));
    ndb_log::hit("window_access_while_busy");
  endtask

  // Covariance

  task automatic wait_cov_ready(int limit);
    logic [31:0] status;
    int waited;
    waited = 0;
    forever begin
      env.apb.rd(AddrIrqStatus, status);
      if (status[IrqCovReady]) break;
      if (waited > limit) begin
        ndb_log::error($sformatf("IRQ_STATUS.COV_READY not raised within %0d clocks", limit));
        break;
      end
      env.clocks(20);
      waited += 24;
    end
  endtask

  // WIN_COV entries that this class reads and compares
  virtual function bit mapped(int entry);
    return 1'b1;
  endfunction

  // First WIN_COV read holds the copy; then COV_INDEX and the rest
  task automatic read_cov(output logic [31:0] words[CovWords], output longint last);
    logic [31:0] status;
    foreach (words[w]) words[w] = '0;
    env.apb.rd(WinCovBase, words[0]);
    env.apb.rd(AddrCovStatus, status);
    if (status[1:0] != 2'b11)
      ndb_log::error(
          $sformatf(
          "COV_STATUS 0x%08h after the first WIN_COV read, expected HELD and VALID", status));
    env.apb.rd64(AddrCovIndexLo, last);
    for (int w = 1; w < CovWords; w++) begin
      if (mapped(w / 2)) env.apb.rd(WinCovBase + 18'(4 * w), words[w]);
    end
  endtask

  function int compare_cov(logic [31:0] words[CovWords], string what, bit report = 1);
    int wrong;
    wrong = 0;
    for (int w = 0; w < CovWords; w++) begin
      if (mapped(w / 2) && words[w] != 32'(ndb_cal_cov_word(w))) begin
        wrong++;
        if (report && wrong <= 6)
          ndb_log::error($sformatf(
                         "%s: WIN_COV word %0d (entry %0d %s) 0x%08h, model 0x%08h",
                         what,
                         w,
                         w / 2,
                         w % 2 ? "imag" : "real",
                         words[w],
                         ndb_cal_cov_word(
                             w
                         )
                         ));
      end
    end
    if (report && wrong > 0)
      ndb_log::error($sformatf("%s: %0d of %0d words differ", what, wrong, CovWords));
    return wrong;
  endfunction

  task automatic release_cov();
    logic [31:0] status;
    env.apb.wr(AddrCmd, 32'h8);
    env.apb.rd(AddrCovStatus, status);
    if (status[0]) ndb_log::error("COV_STATUS.HELD still set after CMD.COV_RELEASE");
  endtask

  // Test 1: block mode

  task automatic cov_block();
    int sources[4];
    int blocks [4];
    sources = '{SourceRaw, SourceCal, SourceRaw, SourceCal};
    blocks  = '{2, 2, 5, 5};
    start_stream(60000);
    env.apb.wr(AddrCovInterval, CovInterval);
    for (int c = 0; c < 4; c++) cov_block_case(sources[c], blocks[c]);
  endtask

  task automatic cov_block_case(int source, int log2_block);
    logic [31:0] words[CovWords];
    logic [31:0] missed;
    longint enabled;
    longint last;
    longint again;
    longint held_at;
    longint released_at;
    longint block_samples;
    longint step;
    longint ended;
    string what;
    what = $sformatf("block source %0d N %0d", source, log2_block);
    step = 64'd1 << (CovInterval + 1);
    block_samples = step << log2_block;

    env.apb.wr(AddrCovCfg, 0);
    index_now(enabled);
    env.apb.wr(AddrCovCfg, 32'(1 | (source << 2) | (log2_block << 4)));
    clear_irq(IrqCovReady);
    wait_cov_ready(int'(3 * block_samples));

    // hold, read, and let blocks finish meanwhile
    env.apb.wr(AddrCovMissedCnt, 0);
    index_now(held_at);
    read_cov(words, last);
    if (ndb_cal_cov_block(source, CovInterval, log2_block, last) != 0) begin
      ndb_log::error($sformatf(
                     "%s: COV_INDEX %0d is not the last snapshot of a recorded block", what, last));
      return;
    end
    if (last - (block_samples - step) < enabled)
      ndb_log::error(
          $sformatf(
          "%s: block ending at %0d began before ENABLE was set near index %0d", what, last, enabled
          ));
    void'(compare_cov(words, what));
    env.clocks(int'(block_samples));
    env.apb.rd64(AddrCovIndexLo, again);
    if (again != last)
      ndb_log::error($sformatf("%s: COV_INDEX moved from %0d to %0d while held", what, last, again
                     ));
    env.apb.rd(WinCovBase + 18'h8, words[2]);
    if (words[2] != 32'(ndb_cal_cov_word(2)))
      ndb_log::error($sformatf("%s: WIN_COV changed while held", what));
    index_now(released_at);
    release_cov();
    env.apb.rd(AddrCovMissedCnt, missed);
    ended = released_at / block_samples - held_at / block_samples;
    ndb_log::info($sformatf(
                  "%s: COV_INDEX %0d, %0d blocks missed while held (about %0d ended)",
                  what,
                  last,
                  missed,
                  ended
                  ));
    if (longint'(missed) < ended - 2 || longint'(missed) > ended + 1 || missed == 0)
      ndb_log::error(
          $sformatf("%s: COV_MISSED_CNT %0d, about %0d blocks ended while held", what, missed, ended
          ));
    ndb_log::hit("cov_block_held_over_boundary");

    // the next block after the release
    clear_irq(IrqCovReady);
    wait_cov_ready(int'(3 * block_samples));
    read_cov(words, again);
    if (again <= last)
      ndb_log::error($sformatf("%s: COV_INDEX %0d after release, before it %0d", what, again, last
                     ));
    else if (ndb_cal_cov_block(source, CovInterval, log2_block, again) != 0)
      ndb_log::error($sformatf("%s: COV_INDEX %0d is not a recorded block end", what, again));
    else void'(compare_cov(words, {what, " after release"}));
    release_cov();
  endtask

  // Test 2: exponential mode

  task automatic cov_exp();
    start_stream(40000);
    env.apb.wr(AddrCovInterval, CovInterval);
    cov_exp_case(SourceRaw, 3);
    // above 8 the floor of the update is no longer exact
    cov_exp_case(SourceCal, 11);
  endtask

  task automatic cov_exp_case(int source, int shift);
    logic [31:0] words[CovWords];
    longint written_at;
    longint after;
    longint last;
    longint first;
    longint step;
    string what;
    what = $sformatf("exponential source %0d a %0d", source, shift);
    step = 64'd1 << (CovInterval + 1);
    env.apb.wr(AddrCovCfg, 0);
    index_now(written_at);
    env.apb.wr(AddrCovCfg, 32'(1 | 2 | (source << 2) | (shift << 8)));
    index_now(after);

    // two latches on one run of the average
    for (int latch = 0; latch < 2; latch++) begin
      env.clocks(2500);
      clear_irq(IrqCovReady);
      env.apb.wr(AddrCmd, 32'h4);
      wait_cov_ready(400);
      read_cov(words, last);
      release_cov();
      if (latch == 0) begin
        // the average starts at a snapshot taken while ENABLE was written
        first = -1;
        for (longint n = (written_at / step) * step; n <= after + step; n += step) begin
          if (ndb_cal_cov_exp(
                  source, CovInterval, shift, n, last
              ) == 0 && compare_cov(
                  words, what, 0
              ) == 0) begin
            first = n;
            break;
          end
        end
        if (first < 0) begin
          ndb_log::error($sformatf(
                         "%s: no first snapshot from %0d to %0d gives the latched matrix at %0d",
                         what,
                         written_at,
                         after + step,
                         last
                         ));
          if (ndb_cal_cov_exp(
                  source, CovInterval, shift, ((after + step) / step) * step, last
              ) == 0)
            void'(compare_cov(words, what));
          return;
        end
        ndb_log::info($sformatf(
                      "%s: average from snapshot %0d (ENABLE written at %0d to %0d)",
                      what,
                      first,
                      written_at,
                      after
                      ));
      end else begin
        if (ndb_cal_cov_exp(source, CovInterval, shift, first, last) != 0)
          ndb_log::error($sformatf("%s: snapshots %0d to %0d not recorded", what, first, last));
        else void'(compare_cov(words, {what, " second latch"}));
      end
      ndb_log::info($sformatf("%s: latch %0d at COV_INDEX %0d", what, latch, last));
    end
  endtask

  // Test 3: capture sources and starts

  task automatic capture_sources();
    longint first;
    longint now;
    longint event_index;
    logic [31:0] status;
    logic [31:0] value;
    int lanes;
    start_stream(60000);

    // raw elements of some lanes, started by CAP_START
    lanes = int'(env.rng.next()) & env.all_lanes();
    if (lanes == 0 || lanes == env.all_lanes()) lanes = 16'h5A3C & env.all_lanes();
    capture_now(SourceRaw, lanes, 4, "raw lanes", first);
    expect_irq(IrqCapDone, "capture done");
    ndb_log::hit("capture_raw_lane_mask");

    // calibrated elements from a scheduled event on an odd index
    clear_irq(IrqCapDone);
    env.apb.wr(AddrCapLanes, 32'(env.all_lanes()));
    env.apb.wr(AddrCapLength, 32'd3);
    env.apb.wr(AddrCapCtrl, 32'(ModeCapture | (SourceCal << 4) | (1 << 8)));
    env.apb.wr(AddrCapStart, 32'h1);
    index_now(now);
    event_index = (now + 3000) | 1;
    push_ok(event_index, OpCaptureStart);
    env.apb.rd(AddrStatus, value);
    if (!value[2]) ndb_log::error("STATUS.CAP_BUSY low while a capture waits for its event");
    expect_busy_window("armed capture");
    wait_cap_idle(status);
    expect_done(status, 0, "calibrated capture on an event");
    read_buffer(3 * RowWords);
    if (compare_capture(
            SourceCal, env.all_lanes(), event_index, "calibrated from an odd index"
        ) == 0)
      ndb_log::info($sformatf("calibrated capture: 3 rows from event index %0d", event_index));
    ndb_log::hit("capture_event_odd_index");

    // beams from an immediate event
    clear_irq(IrqCapDone);
    env.apb.wr(AddrCapLength, 32'd2);
    env.apb.wr(AddrCapCtrl, 32'(ModeCapture | (SourceBeams << 4) | (1 << 8)));
    env.apb.wr(AddrCapStart, 32'h1);
    env.imm_event_ok(OpCaptureStart, event_index);
    wait_cap_idle(status);
    expect_done(status, 0, "beam capture on an immediate event");
    read_buffer(2 * RowWords);
    if (compare_capture(SourceBeams, 0, event_index, "beams from IMM_EVENT") == 0)
      ndb_log::info($sformatf("beam capture: 2 rows from event index %0d", event_index));
    expect_irq(IrqCapDone, "beam capture done");

    // a capture that never sees its event is stopped by writing 2
    env.apb.wr(AddrCapCtrl, 32'(ModeCapture | (SourceRaw << 4) | (1 << 8)));
    env.apb.wr(AddrCapStart, 32'h1);
    env.clocks(50);
    expect_busy_window("capture without an event");
    env.apb.wr(AddrCapStart, 32'h2);
    wait_cap_idle(status, 200);
    expect_done(status, 0, "stopped capture");
    env.apb.rd(WinCaptureBase, value);
    env.check_no_loss();
  endtask

  // Test 4: drain and fill through the AXI4 memory model

  function longint word_key(longint addr);
    return addr >> 4;
  endfunction

  task automatic set_addr(longint addr);
    env.apb.wr(AddrCapAddrLo, 32'(addr));
    env.apb.wr(AddrCapAddrHi, 32'(addr >> 32));
  endtask

  function void check_contiguous(longint addr[$], int beats[$], longint base, int bytes,
                                 string what);
    longint next;
    next = base;
    foreach (addr[i]) begin
      if (addr[i] != next)
        ndb_log::error($sformatf("%s: burst %0d at 0x%0h, expected 0x%0h", what, i, addr[i], next));
      next = addr[i] + 16 * beats[i];
    end
    if (next != base + bytes)
      ndb_log::error($sformatf("%s: bursts end at 0x%0h, expected 0x%0h", what, next, base + bytes
                     ));
  endfunction

  task automatic drain_fill();
    localparam int Rows = 8;
    localparam int Words = Rows * RowWords;
    localparam longint DrainAddr = 64'h0000_0001_2345_6F40;
    localparam longint FillAddr = 64'h0000_0000_8000_0000;
    localparam longint ErrorAddr = 64'h0000_0002_0000_0000;
    logic [31:0] pattern[Words];
    logic [31:0] status;
    logic [31:0] value;
    longint err_addr;
    bit err;
    start(60000);
    env.axi.max_delay = 12;
    env.axi.ready_percent = 60;
    env.apb.wr(AddrIrqEnable, 32'h3000);

    // buffer through the window
    for (int w = 0; w < Words; w++) begin
      pattern[w] = env.rng.next();
      env.apb.wr(WinCaptureBase + 18'(4 * w), pattern[w]);
    end
    for (int w = 0; w < Words; w += 37)
      env.apb.expect_read(WinCaptureBase + 18'(4 * w), pattern[w], $sformatf("WIN_CAPTURE[%0d]", w
                          ));

    // drain across a 4 KB boundary from an address that is not 256-byte aligned
    axi_watch = 1;
    set_addr(DrainAddr);
    env.apb.wr(AddrCapLength, Rows);
    env.apb.wr(AddrCapCtrl, ModeDrain);
    env.apb.wr(AddrCapStart, 32'h1);
    expect_busy_window("drain");
    wait_cap_idle(status);
    expect_done(status, 0, "drain");
    expect_irq(IrqCapDone, "drain done");
    check_contiguous(aw_addr, aw_beats, DrainAddr, Words * 4, "drain");
    for (int w = 0; w < Words; w++) begin
      longint key;
      key = word_key(DrainAddr + 4 * w);
      if (!env.axi.mem.exists(key)) begin
        ndb_log::error($sformatf("drain: memory word 0x%0h never written", key << 4));
        break;
      end
      if (env.axi.mem[key][32*(w%4)+:32] != pattern[w])
        ndb_log::error($sformatf(
                       "drain: byte address 0x%0h holds 0x%08h, buffer word %0d is 0x%08h",
                       DrainAddr + 4 * w,
                       env.axi.mem[key][32*(w%4)+:32],
                       w,
                       pattern[w]
                       ));
    end
    if (env.axi.mem.num() != Words / 4)
      ndb_log::error($sformatf(
                     "drain wrote %0d memory words, expected %0d", env.axi.mem.num(), Words / 4));
    ndb_log::info(
        $sformatf(
        "drain: %0d bursts, at most %0d write bursts open", aw_addr.size(), max_writes_open));

    // fill from an aligned address, every burst 16 beats
    for (int i = 0; i < Words / 4; i++) begin
      env.axi.mem[word_key(FillAddr)+i] = {env.rng.next(), env.rng.next(), env.rng.next(),
                                           env.rng.next()};
    end
    set_addr(FillAddr);
    cap_run(ModeFill, status);
    expect_done(status, 0, "fill");
    check_contiguous(ar_addr, ar_beats, FillAddr, Words * 4, "fill");
    foreach (ar_beats[i])
      if (ar_beats[i] != 16)
        ndb_log::error($sformatf(
                       "fill burst %0d has %0d beats from an aligned address", i, ar_beats[i]));
    for (int w = 0; w < Words; w++) begin
      env.apb.expect_read(WinCaptureBase + 18'(4 * w), env.axi.mem[word_key(FillAddr
                          )+w/4][32*(w%4)+:32], $sformatf("WIN_CAPTURE[%0d] after fill", w));
    end
    ndb_log::info($sformatf(
                  "fill: %0d bursts, at most %0d read bursts open", ar_addr.size(), max_reads_open
                  ));
    if (max_writes_open > 4 || max_reads_open > 4)
      ndb_log::error($sformatf(
                     "%0d write and %0d read bursts open, limit 4", max_writes_open, max_reads_open
                     ));
    if (max_writes_open < 2 && max_reads_open < 2)
      ndb_log::error("never more than one burst open, the outstanding limit was not exercised");

    // SLVERR on every write burst of a long drain
    clear_irq(IrqCapDone);
    aw_addr.delete();
    aw_beats.delete();
    env.axi.slverr_percent = 100;
    set_addr(ErrorAddr);
    env.apb.wr(AddrCapLength, 0);
    cap_run(ModeDrain, status);
    env.axi.slverr_percent = 0;
    expect_done(status, 1, "drain with SLVERR");
    if (status[5:4] != 2'b10)
      ndb_log::error($sformatf("CAP_STATUS.RESP %0d after SLVERR", status[5:4]));
    env.apb.rd64(AddrCapErrAddrLo, err_addr);
    if (aw_addr.size() == 0 || err_addr != aw_addr[0])
      ndb_log::error($sformatf(
                     "CAP_ERR_ADDR 0x%0h, first failing burst 0x%0h",
                     err_addr,
                     aw_addr.size() > 0 ? aw_addr[0] : -1
                     ));
    if (aw_addr.size() >= 2 * 256 || aw_addr.size() > 12)
      ndb_log::error($sformatf("drain went on for %0d bursts after SLVERR", aw_addr.size()));
    expect_irq(IrqCapAxiErr, "SLVERR");
    expect_irq(IrqCapDone, "drain stopped");
    env.clocks(2);
    env.check(env.apb_vif.irq == 1'b1, "irq low with CAP_AXI_ERR set and enabled");
    ndb_log::info(
        $sformatf(
        "SLVERR drain stopped after %0d bursts, CAP_ERR_ADDR 0x%0h", aw_addr.size(), err_addr));

    // DECERR on a fill
    env.apb.wr(AddrIrqStatus, 32'h3000);
    env.clocks(2);
    env.check(env.apb_vif.irq == 1'b0, "irq high after clearing the capture bits");
    ar_addr.delete();
    ar_beats.delete();
    env.axi.decerr_percent = 100;
    cap_run(ModeFill, status);
    env.axi.decerr_percent = 0;
    expect_done(status, 1, "fill with DECERR");
    if (status[5:4] != 2'b11)
      ndb_log::error($sformatf("CAP_STATUS.RESP %0d after DECERR", status[5:4]));
    env.apb.rd64(AddrCapErrAddrLo, err_addr);
    if (ar_addr.size() == 0 || err_addr != ar_addr[0])
      ndb_log::error($sformatf(
                     "CAP_ERR_ADDR 0x%0h, first failing burst 0x%0h",
                     err_addr,
                     ar_addr.size() > 0 ? ar_addr[0] : -1
                     ));
    if (ar_addr.size() > 12)
      ndb_log::error($sformatf("fill went on for %0d bursts after DECERR", ar_addr.size()));
    expect_irq(IrqCapAxiErr, "DECERR");

    // a clean operation clears ERROR
    set_addr(FillAddr);
    env.apb.wr(AddrCapLength, 1);
    cap_run(ModeFill, status);
    expect_done(status, 0, "fill after an error");
    env.apb.write(WinCaptureBase, 32'h0, err);
    if (err) ndb_log::error("WIN_CAPTURE write while idle got PSLVERR");
    axi_watch = 0;
    if (max_writes_open > 4 || max_reads_open > 4)
      ndb_log::error($sformatf(
                     "%0d write and %0d read bursts open, limit 4", max_writes_open, max_reads_open
                     ));
  endtask

  // Test 5: playback of captured element data

  task automatic playback();
    localparam int Rows = 8;
    localparam int Watch = 700;
    localparam int Compare = 300;
    logic [63:0] beats[$][MaxBeam];
    logic [31:0] status;
    longint first;
    int period;
    int phase;
    start_stream(40000);
    capture_now(SourceRaw, env.all_lanes(), Rows, "playback source", first);
    if (first < 0) return;
    foreach (captured[w]) ndb_cal_play_word(w, int'(captured[w]));
    for (int b = 0; b < env.num_beam; b++) ndb_cal_play_shift(b, shifts[b]);
    period = ndb_cal_play_run(captured.size(), 4);
    if (period <= 0) begin
      ndb_log::error("playback model run failed");
      return;
    end

    // the scoreboard's stimulus no longer reaches the ports
    env.sb.ignore_until = env.cycle + 64'd1_000_000_000;
    env.apb.wr(AddrCapLength, Rows);
    env.apb.wr(AddrCapCtrl, ModePlayback);
    env.apb.wr(AddrCapStart, 32'h1);
    for (int c = 0; c < Watch; c++) begin
      env.clocks(1);
      if (c < Watch - Compare) continue;
      if ((int'(env.axis_vif.tvalid) & env.all_beams()) != env.all_beams()) begin
        ndb_log::error($sformatf("tvalid %b during playback", env.axis_vif.tvalid));
        continue;
      end
      beats.push_back('{env.axis_vif.tdata[63:0], env.axis_vif.tdata[127:64],
                      env.axis_vif.tdata[191:128], env.axis_vif.tdata[255:192]});
    end
    expect_busy_window("playback");
    env.apb.wr(AddrCapStart, 32'h2);
    wait_cap_idle(status, 400);
    expect_done(status, 0, "playback stopped");

    // the looped buffer from some row onwards, bit-exact
    phase = -1;
    for (int p = 0; p < period && phase < 0; p++) begin
      bit same;
      same = 1;
      foreach (beats[i]) begin
        for (int b = 0; b < env.num_beam; b++)
        if (beats[i][b] != 64'(ndb_cal_play_out((p + i) % period, b))) same = 0;
        if (!same) break;
      end
      if (same) phase = p;
    end
    if (beats.size() < Compare / 2) ndb_log::error("too few playback beats seen");
    else if (phase < 0) begin
      ndb_log::error($sformatf(
                     "playback: %0d beam beats match the model at no loop position of %0d",
                     beats.size(),
                     period
                     ));
      for (int b = 0; b < env.num_beam; b++)
      ndb_log::info($sformatf(
                    "beam %0d first beat %016h, model position 0 %016h",
                    b,
                    beats[0][b],
                    ndb_cal_play_out(
                        0, b
                    )
                    ));
    end else
      ndb_log::info($sformatf(
                    "playback: %0d beats on %0d beams bit-exact, loop of %0d beats",
                    beats.size(),
                    env.num_beam,
                    period
                    ));
  endtask

  // Test 6: use case 4, calibration restores the nulls

  task automatic scene_windows(inout longint u, input real angles[3], input int seed);
    localparam int Words = 600;
    localparam int Settle = 24;
    for (int d = 0; d < 3; d++) begin
      if (ndb_cal_stim_scene(u, u + Words, angles[d], 15.0, seed + d) != 0)
        ndb_log::error("wideband source clipped at the lane inputs");
      env.sb.add_window(0, u + Settle, u + Words);
      u += Words;
    end
  endtask

  function real worst_depth(int window, string phase, real angles[3]);
    real look;
    real worst;
    look  = power(window);
    worst = -1000.0;
    for (int d = 1; d < 3; d++) begin
      real depth;
      depth = 10.0 * $log10(power(window + d) / look);
      ndb_log::info($sformatf(
                    "%s: null at %.0f deg, wideband 16-QAM %.1f dB", phase, angles[d], depth));
      if (depth > worst) worst = depth;
    end
    return worst;
  endfunction

  function real power(int i);
    if (env.sb.windows[i].samples == 0) begin
      ndb_log::error($sformatf("window %0d saw no samples", i));
      return 1.0e-30;
    end
    return env.sb.windows[i].power / real'(env.sb.windows[i].samples);
  endfunction

  // Use case 4 opening: optimum weights on beam 0 and random ones elsewhere,
  // lane mismatch, the nulls through it, then a broadside source to calibrate
  // on from stream position cal_u for cal_words clocks
  task automatic mismatched_start(input int cal_words, input int settle, output real angles[3],
                                  output longint u, output longint cal_u,
                                  output real depth_before, output bit ok);
    longint pulse;
    longint index;
    int scale;
    ok = 1'b0;
    angles = '{10.0, -30.0, 40.0};
    scale = ndb_dpi_optimum(angles[0], angles[1], angles[2], 10.0, 30.0, 250.0e6);
    if (scale <= 0) begin
      ndb_log::error("optimum weights could not be formed");
      return;
    end
    for (int k = 0; k < 4 * env.num_elem; k++) env.write_weight(0, k, ndb_dpi_optimum_word(k));
    env.load_random_weights(env.all_beams() & ~1);
    env.set_shift(0, scale);
    for (int b = 1; b < env.num_beam; b++) env.set_shift(b, 17);
    ndb_cal_mismatch(env.seed, 1.0, 20.0, 0.06);

    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_banks(env.all_beams(), index);

    u = env.cycle + 300;
    scene_windows(u, angles, 11);
    cal_u = u;
    if (ndb_cal_stim_scene(u, u + cal_words, 0.0, 15.0, 21) != 0)
      ndb_log::error("calibration source clipped at the lane inputs");
    u += cal_words;
    env.wait_u(cal_u + settle);
    depth_before = worst_depth(0, "before calibration", angles);
    ok = 1'b1;
  endtask

  task automatic uc4_calibration();
    localparam real LimitDb = -50.0;
    localparam int Rows = 32;
    localparam int CalWords = 1500;
    localparam int Taps = 8;
    real angles[3];
    real depth_before;
    real depth_after;
    longint u;
    longint cal_u;
    longint first;
    longint now;
    longint swap_index;
    bit ok;
    int samples;

    start(60000);
    mismatched_start(CalWords, 200, angles, u, cal_u, depth_before, ok);
    if (!ok) return;

    capture_now(SourceRaw, env.all_lanes(), Rows, "calibration capture", first);
    if (first < 0) return;
    if (env.sb.u_of(
            first
        ) < cal_u || env.sb.u_of(
            first
        ) + Rows * RowWords / (2 * env.num_elem) > cal_u + CalWords)
      ndb_log::error("calibration capture is not inside the broadside source");

    // firmware: least squares per lane against lane 0, 8 taps, 16 bits
    samples = captured.size() / env.num_elem;
    foreach (captured[w]) begin
      int beat;
      int rest;
      beat = w / (2 * env.num_elem);
      rest = w % (2 * env.num_elem);
      ndb_cal_fit_sample(rest % env.num_elem, 2 * beat + rest / env.num_elem, int'(captured[w]));
    end
    for (int e = 0; e < env.num_elem; e++) begin
      if (ndb_cal_fit(e, 0, samples, Taps) != 0) begin
        ndb_log::error($sformatf("least-squares fit of lane %0d failed", e));
        continue;
      end
      for (int t = 0; t < EqTaps; t++) env.write_coef(e, t, ndb_cal_fit_word(t));
    end
    ndb_log::info($sformatf(
                  "lane %0d correction taps 0 to 2: %08h %08h %08h",
                  env.num_elem - 1,
                  ndb_cal_fit_word(
                      0
                  ),
                  ndb_cal_fit_word(
                      1
                  ),
                  ndb_cal_fit_word(
                      2
                  )
                  ));

    // swap at an exact index, then the nulls again
    index_now(now);
    swap_index = now + 3000;
    push_ok(swap_index, OpEqSwap);
    u = env.sb.u_of(swap_index) + 40;
    if (u < env.cycle + 300) u = env.cycle + 300;
    scene_windows(u, angles, 11);
    env.wait_u(u + 8);
    depth_after = worst_depth(3, "after calibration", angles);
    env.check_eq_banks(1);

    ndb_log::info($sformatf(
                  "beam 0 worst null %.1f dB before calibration, %.1f dB after, limit %.1f dB",
                  depth_before,
                  depth_after,
                  LimitDb
                  ));
    if (depth_after > LimitDb) ndb_log::error("null depth after calibration above the limit");
    if (env.sb.checked_beats == 0) ndb_log::error("no beam beat was checked");
  endtask
endclass
