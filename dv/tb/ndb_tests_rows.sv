// Top-level test of capture and fill stopped partway through a buffer row
class ndb_tests_rows extends ndb_tests_capture;
  localparam int Rows = 5;
  localparam int RowBeats = RowWords / 2;
  localparam longint FillBase = 64'h0000_000A_0000_0000;
  localparam int StopStart = 0;
  localparam int StopSoftReset = 1;
  localparam int StopError = 2;

  int start_waits;
  int ctrl_waits;

  function new(ndb_env env);
    super.new(env);
  endfunction

  static task automatic dispatch(input ndb_env env, input string name, output bit found);
    ndb_tests_rows tests;
    tests = new(env);
    found = 1;
    case (name)
      "capture_partial_row": tests.capture_partial_row();
      default: found = 0;
    endcase
  endtask

  task automatic stream_up();
    longint pulse;
    longint index;
    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_eq(index);
    env.swap_banks(env.all_beams(), index);
    env.clocks(100);
  endtask

  // Every word of the first rows against the new content below row new_rows
  // and the old content from it on
  function int compare_rows(logic [31:0] read[$], logic [31:0] old[$], int new_rows,
                            string what);
    int wrong;
    wrong = 0;
    foreach (read[w]) begin
      logic [31:0] expected;
      expected = w / RowWords < new_rows ? captured[w] : old[w];
      if (read[w] != expected) begin
        wrong++;
        if (wrong <= 4)
          ndb_log::error($sformatf(
                         "%s: word %0d (row %0d, %s) 0x%08h, expected 0x%08h",
                         what,
                         w,
                         w / RowWords,
                         w / RowWords < new_rows ? "completed" : "kept",
                         read[w],
                         expected
                         ));
      end
    end
    if (wrong > 0) ndb_log::error($sformatf("%s: %0d of %0d words differ", what, wrong, read.size()));
    return wrong;
  endfunction

  task automatic read_rows(output logic [31:0] read[$]);
    logic [31:0] data;
    read.delete();
    for (int w = 0; w < Rows * RowWords; w++) begin
      env.apb.rd(WinCaptureBase + 18'(4 * w), data);
      read.push_back(data);
    end
  endtask

  // A capture of one lane, two words a beat, so a row takes 64 clocks. It
  // starts on an event at a known index, and is stopped offset clocks into
  // row `row`. A row is complete when its last beat was at the capture input
  // by clock T - 3, with T the clock of the stop, so an offset of 1 leaves
  // the row before unwritten too.
  task automatic capture_case(int row, int offset, int how);
    logic [31:0] old[$];
    logic [31:0] read[$];
    logic [31:0] status;
    longint now;
    longint first;
    longint plan;
    int lane;
    int new_rows;
    string what;
    what = $sformatf("capture stopped by %s %0d clocks into row %0d",
                     how == StopStart ? "CAP_START" : "soft reset", offset, row);
    write_pattern(Rows, old);
    lane = env.rng.range(0, env.num_elem - 1);
    env.apb.wr(AddrCapLanes, 32'(1 << lane));
    env.apb.wr(AddrCapLength, 0);
    env.apb.wr(AddrCapCtrl, 32'(ModeCapture | (SourceRaw << 4) | (1 << 8)));
    env.apb.wr(AddrCapStart, 32'h1);
    start_waits = env.apb.last_waits;
    index_now(now);
    first = (now + 2000) & ~64'd1;
    push_ok(first, OpCaptureStart);

    plan = env.sb.clock_of(first) + longint'(row * RowBeats + offset);
    if (how == StopStart) begin
      env.clocks(int'(plan - 1 - start_waits - env.cycle));
      env.apb.wr(AddrCapStart, 32'h2);
    end else begin
      env.clocks(int'(plan - 1 - ctrl_waits - env.cycle));
      env.sb.end_window = 1;
      env.apb.wr(AddrCtrl, 32'h3);
      ctrl_waits = env.apb.last_waits;
    end
    if (env.apb.last_done != plan)
      ndb_log::error($sformatf("%s: stop in clock %0d, planned %0d", what, env.apb.last_done, plan));
    new_rows = int'((env.apb.last_done - 3 - env.sb.clock_of(first) + 1) / RowBeats);
    wait_cap_idle(status, 400);
    if (how == StopStart) begin
      expect_done(status, 0, what);
    end else begin
      if (status[1]) ndb_log::error($sformatf("%s: CAP_STATUS.DONE set, 0x%08h", what, status));
      env.apb.wr(AddrCtrl, 32'h2);
      env.clocks(20);
      if (env.sb.state != SbIdle) ndb_log::error($sformatf("%s: stream still running", what));
      env.sb.end_window = 0;
      if (ndb_cal_record_flushed(env.sb.index_of(env.sb.last_u), env.sb.last_u,
                                 env.sb.index_at(plan)) < 0)
        ndb_log::error($sformatf("%s: the beats before S could not be recorded", what));
    end

    // the model's capture from the event over the rows completed
    read_rows(read);
    captured = read;
    if (new_rows > 0) begin
      if (ndb_cal_capture_expect(SourceRaw, 1 << lane, first, new_rows * RowWords) < 0) begin
        ndb_log::error($sformatf("%s: the model has no record of the beats from %0d", what, first));
        return;
      end
      for (int w = 0; w < new_rows * RowWords; w++) captured[w] = 32'(ndb_cal_expected(w));
    end
    if (compare_rows(read, old, new_rows, what) == 0)
      ndb_log::info($sformatf("%s: lane %0d from index %0d, %0d rows written, the rest kept", what,
                              lane, first, new_rows));
    ndb_log::hit(how == StopStart ? "capture_stopped_in_row" : "capture_soft_reset_in_row");
    if (how == StopSoftReset) stream_up();
  endtask

  // A fill of Rows rows from CAP_ADDR = FillBase + offset. Every accepted
  // read burst must complete. Rows whose bytes all came back OKAY take the
  // memory content and the others keep theirs. An address that is not 512-byte
  // aligned puts a burst boundary inside every row.
  task automatic fill_case(longint offset, int how, int after_bursts, longint error_at);
    logic [31:0] old[$];
    logic [31:0] read[$];
    logic [31:0] status;
    longint start_addr;
    longint next;
    longint good_end;
    longint err_addr;
    int new_rows;
    string what;
    start_addr = FillBase + offset;
    what = $sformatf("fill from 0x%0h %s", start_addr,
                     how == StopStart ? $sformatf("stopped after %0d bursts", after_bursts) :
                     how == StopSoftReset ? $sformatf("ended by soft reset after %0d bursts",
                                                      after_bursts) :
                     $sformatf("with DECERR from 0x%0h", error_at));
    write_pattern(Rows, old);
    fill_memory(FillBase, (Rows + 1) * RowBytes);
    set_addr(start_addr);
    env.apb.wr(AddrCapLength, Rows);
    env.apb.wr(AddrCapCtrl, ModeFill);
    bus_clear();
    ar_addr.delete();
    ar_beats.delete();
    axi_watch = 1;
    if (how == StopError) env.axi.error_from = error_at;
    env.apb.wr(AddrCapStart, 32'h1);
    if (how != StopError) wait_bursts(1, accepted(1) + after_bursts, what);
    if (how == StopStart) env.apb.wr(AddrCapStart, 32'h2);
    if (how == StopSoftReset) begin
      env.sb.end_window = 1;
      env.apb.wr(AddrCtrl, 32'h3);
    end
    wait_cap_idle(status, 4000);
    env.axi.error_from = -1;
    if (how == StopSoftReset) begin
      if (status[1]) ndb_log::error($sformatf("%s: CAP_STATUS.DONE set, 0x%08h", what, status));
      env.apb.wr(AddrCtrl, 32'h2);
    end else begin
      expect_done(status, how == StopError, what);
    end
    env.clocks(40);
    if (how == StopSoftReset) begin
      if (env.sb.state != SbIdle) ndb_log::error($sformatf("%s: stream still running", what));
      env.sb.end_window = 0;
      stream_up();
    end
    check_drained(what);
    axi_watch = 0;

    // bursts in address order from CAP_ADDR; the bytes up to good_end came back OKAY
    next = start_addr;
    foreach (ar_addr[i]) begin
      if (ar_addr[i] != next)
        ndb_log::error($sformatf("%s: burst %0d at 0x%0h, expected 0x%0h", what, i, ar_addr[i],
                                 next));
      next = ar_addr[i] + 16 * ar_beats[i];
    end
    good_end = how == StopError ? error_at : next;
    if (good_end > start_addr + Rows * RowBytes) good_end = start_addr + Rows * RowBytes;
    new_rows = int'((good_end - start_addr) / RowBytes);
    if (how == StopError) begin
      env.apb.rd64(AddrCapErrAddrLo, err_addr);
      if (err_addr != error_at)
        ndb_log::error($sformatf("%s: CAP_ERR_ADDR 0x%0h, first failing burst at 0x%0h", what,
                                 err_addr, error_at));
    end
    if (new_rows >= Rows) ndb_log::error($sformatf("%s: every row was read, none stopped", what));
    if ((good_end - start_addr) % RowBytes == 0)
      ndb_log::info($sformatf("%s: the transfer ended on a row boundary", what));
    else ndb_log::hit("fill_ended_in_row");

    read_rows(read);
    captured.delete();
    for (int w = 0; w < Rows * RowWords; w++)
      captured.push_back(env.axi.mem[word_key(start_addr)+w/4][32*(w%4)+:32]);
    if (compare_rows(read, old, new_rows, what) == 0)
      ndb_log::info($sformatf("%s: %0d bytes read, %0d rows written, the rest kept", what,
                              good_end - start_addr, new_rows));
  endtask

  task automatic capture_partial_row();
    int rows[6] = '{0, 1, 2, 0, 1, 2};
    int offsets[6] = '{5, 21, 40, 59, 2, 1};
    bus_start(250000);
    env.load_random_coefs(env.all_lanes());
    env.load_random_weights(env.all_beams());
    for (int b = 0; b < env.num_beam; b++) begin
      shifts[b] = env.rng.range(16, 18);
      env.set_shift(b, shifts[b]);
    end
    stream_up();
    env.apb.expect_read(AddrCtrl, 32'h2, "CTRL before the cases");
    env.apb.wr(AddrCtrl, 32'h2);
    ctrl_waits = env.apb.last_waits;

    // capture stopped at several clocks of a row, rows 0 to 2
    for (int i = 0; i < 6; i++) capture_case(rows[i], offsets[i], StopStart);
    capture_case(1, 12, StopSoftReset);
    capture_case(2, 1, StopSoftReset);

    // fill: the row boundary lies 64, 256 and 496 bytes into a burst
    fill_case(64'h40, StopStart, 3, -1);
    fill_case(64'h100, StopStart, 4, -1);
    fill_case(64'h1F0, StopStart, 2, -1);
    fill_case(64'h40, StopError, 0, FillBase + 64'h300);
    fill_case(64'h100, StopError, 0, FillBase + 64'h400);
    fill_case(64'h1F0, StopSoftReset, 3, -1);
    env.check_no_loss();
  endtask
endclass
