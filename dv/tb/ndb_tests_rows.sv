// Top-level tests of capture, fill and window writes by buffer column
class ndb_tests_rows extends ndb_tests_capture;
  localparam int Rows = 4;
  localparam int ColumnWords = 8;
  localparam int Columns = RowWords / ColumnWords;
  localparam int ColumnBytes = 4 * ColumnWords;
  localparam int EventLead = 400;
  localparam longint FillBase = 64'h0000_000A_0000_0000;
  localparam longint WindowFillAddr = 64'h0000_000B_0000_0000;
  localparam longint WindowDrainAddr = 64'h0000_000C_0000_0000;
  localparam int StopStart = 0;
  localparam int StopSoftReset = 1;
  localparam int StopError = 2;
  localparam int StopNone = 3;
  localparam logic [1:0] RespExOkay = 2'b01;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  int start_waits;
  int ctrl_waits;
  int cases;
  string failed[$];

  // Rows 0 to Rows - 1 as last read, the old content of the next case. A
  // capture case reads up to the row after the one it stops in.
  logic [31:0] shadow[$];

  // WIN_CAPTURE content as the test wrote or expects it, by word
  logic [31:0] buffer[int];
  int window_rows[$];

  function new(ndb_env env);
    super.new(env);
  endfunction

  static task automatic dispatch(input ndb_env env, input string name, output bit found);
    ndb_tests_rows tests;
    tests = new(env);
    found = 1;
    case (name)
      "capture_partial_row": tests.capture_partial_row();
      "capture_window_column": tests.capture_window_column();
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

  function string source_name(int source);
    case (source)
      SourceRaw: return "raw";
      SourceCal: return "calibrated";
      default: return "beam";
    endcase
  endfunction

  // Clocks from a sample at the ingest output to its beat at the capture input
  function int input_delay(int source);
    return source == SourceCal ? 6 : source == SourceBeams ? 15 : 0;
  endfunction

  // Names by if, because ?: pads the shorter of two string literals
  function string stop_name(int how);
    if (how == StopStart) return "CAP_START";
    return "soft reset";
  endfunction

  function string resp_name(logic [1:0] resp);
    if (resp == RespExOkay) return "EXOKAY";
    if (resp == RespSlvErr) return "SLVERR";
    return "DECERR";
  endfunction

  function string word_kind(bit is_new);
    if (is_new) return "new";
    return "kept";
  endfunction

  function int words_per_beat(int source, int lanes);
    return source == SourceBeams ? 2 * env.num_beam : 2 * $countones(lanes);
  endfunction

  // One letter per column of a row: n new, o old, x neither, b both
  function string column_map(logic [31:0] read[$], logic [31:0] old[$], logic [31:0] fresh[$],
                             int row);
    string map;
    map = "";
    for (int c = 0; c < Columns; c++) begin
      bit is_new;
      bit is_old;
      is_new = 1;
      is_old = 1;
      for (int w = row * RowWords + c * ColumnWords; w < row * RowWords + (c + 1) * ColumnWords;
           w++) begin
        if (w >= fresh.size() || read[w] != fresh[w]) is_new = 0;
        if (read[w] != old[w]) is_old = 0;
      end
      map = {map, is_new && is_old ? "b" : is_new ? "n" : is_old ? "o" : "x"};
    end
    return map;
  endfunction

  // Words below new_words must be fresh, the rest old. The row in progress
  // is shown column by column, expected and seen, for the case summary.
  function void compare_columns(logic [31:0] read[$], logic [31:0] old[$],
                                logic [31:0] fresh[$], int new_words, string what);
    int wrong;
    int row;
    string expected_map;
    wrong = 0;
    foreach (read[w]) begin
      logic [31:0] expected;
      expected = w < new_words ? fresh[w] : old[w];
      if (read[w] != expected) begin
        wrong++;
        if (wrong <= 2)
          ndb_log::error($sformatf("%s: word %0d (row %0d, column %0d, %s) 0x%08h, expected 0x%08h",
                                   what, w, w / RowWords, (w % RowWords) / ColumnWords,
                                   word_kind(w < new_words), read[w], expected));
      end
    end
    cases++;
    row = new_words / RowWords;
    expected_map = "";
    for (int c = 0; c < Columns; c++)
      expected_map = {expected_map, row * RowWords + c * ColumnWords < new_words ? "n" : "o"};
    if (wrong == 0) begin
      ndb_log::info($sformatf("%s: %0d columns new, row %0d %s", what, new_words / ColumnWords,
                              row, expected_map));
      return;
    end
    ndb_log::error($sformatf("%s: %0d of %0d words differ", what, wrong, read.size()));
    for (int r = 0; r * RowWords < read.size(); r++) begin
      string seen;
      string wanted;
      seen = column_map(read, old, fresh, r);
      wanted = "";
      for (int c = 0; c < Columns; c++)
        wanted = {wanted, r * RowWords + c * ColumnWords < new_words ? "n" : "o"};
      if (seen != wanted)
        failed.push_back($sformatf("%s: row %0d expected %s, seen %s", what, r, wanted, seen));
    end
  endfunction

  task automatic read_rows(input int rows, output logic [31:0] read[$]);
    logic [31:0] data;
    read.delete();
    for (int w = 0; w < rows * RowWords; w++) begin
      env.apb.rd(WinCaptureBase + 18'(4 * w), data);
      read.push_back(data);
    end
  endtask

  // Capture from an event at a known index, stopped once the given number
  // of beats have reached the capture input by clock T - 3 (or S - 3). The
  // columns whose last word those beats carry are new and everything after
  // them is old.
  task automatic capture_case(int source, int lanes, int beats, int how);
    logic [31:0] old[$];
    logic [31:0] read[$];
    logic [31:0] fresh[$];
    logic [31:0] status;
    longint now;
    longint first;
    longint plan;
    int per_beat;
    int new_words;
    int rows;
    int known;
    string what;
    per_beat = words_per_beat(source, lanes);
    new_words = (beats * per_beat / ColumnWords) * ColumnWords;
    rows = new_words / RowWords + 2;
    what = $sformatf("%s capture%s stopped by %s after %0d beats", source_name(source),
                     source == SourceBeams ? "" : $sformatf(" of lanes 0x%0h", lanes),
                     stop_name(how), beats);
    if (rows > Rows) begin
      ndb_log::error($sformatf("%s: stops past row %0d", what, Rows - 2));
      return;
    end

    // start on an event, stop in the planned clock
    old = shadow;
    env.apb.wr(AddrCapLanes, 32'(source == SourceBeams ? env.all_lanes() : lanes));
    env.apb.wr(AddrCapLength, 0);
    env.apb.wr(AddrCapCtrl, 32'(ModeCapture | (source << 4) | (1 << 8)));
    env.apb.wr(AddrCapStart, 32'h1);
    start_waits = env.apb.last_waits;
    index_now(now);
    first = (now + EventLead) & ~64'd1;
    push_ok(first, OpCaptureStart);

    plan = env.sb.clock_of(first) + input_delay(source) + beats + 2;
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

    // the model's capture from the event, over every row read if it has the beats
    read_rows(rows, read);
    foreach (read[w]) shadow[w] = read[w];
    known = rows * RowWords;
    if (ndb_cal_capture_expect(source, lanes, first, known) < 0) begin
      known = new_words;
      if (new_words > 0 && ndb_cal_capture_expect(source, lanes, first, new_words) < 0) known = -1;
    end
    if (known < 0) begin
      ndb_log::error($sformatf("%s: the model has no record of the beats from %0d", what, first));
    end else begin
      fresh.delete();
      for (int w = 0; w < known; w++) fresh.push_back(32'(ndb_cal_expected(w)));
      compare_columns(read, old, fresh, new_words, what);
    end
    if (new_words % RowWords != 0) ndb_log::hit($sformatf("%s_capture_stopped_in_column_row",
                                                          source_name(source)));
    if (how == StopSoftReset) stream_up();
  endtask

  // Stops in which the given numbers of columns have just become complete,
  // and one beat short of each
  task automatic capture_sweep(int source, int lanes, int how, int columns[$]);
    int per_beat;
    int done[$];
    per_beat = words_per_beat(source, lanes);
    foreach (columns[i]) begin
      int complete;
      complete = (ColumnWords * columns[i] + per_beat - 1) / per_beat;
      for (int beats = complete; beats >= complete - 1 && beats >= 1; beats--) begin
        bit seen;
        seen = 0;
        foreach (done[j]) if (done[j] == beats) seen = 1;
        if (seen) continue;
        done.push_back(beats);
        capture_case(source, lanes, beats, how);
      end
    end
  endtask

  // A fill of Rows rows from CAP_ADDR = FillBase + offset. Every accepted
  // read burst must complete, and the beats up to the first SLVERR or
  // DECERR, or to the end of the last burst, are taken. A column is new when
  // both of its beats were taken.
  task automatic fill_case(longint offset, int how, int after_bursts, longint error_at,
                           longint error_until, logic [1:0] resp);
    logic [31:0] old[$];
    logic [31:0] read[$];
    logic [31:0] fresh[$];
    logic [31:0] status;
    longint start_addr;
    longint next;
    longint good_end;
    longint err_addr;
    longint burst_addr;
    int new_words;
    string what;
    start_addr = FillBase + offset;
    case (how)
      StopStart: what = $sformatf("fill from 0x%0h stopped after %0d bursts", start_addr,
                                  after_bursts);
      StopSoftReset: what = $sformatf("fill from 0x%0h ended by soft reset after %0d bursts",
                                      start_addr, after_bursts);
      default: begin
        what = $sformatf("fill from 0x%0h with %s from beat 0x%0h", start_addr, resp_name(resp),
                         error_at);
        if (error_until >= 0) what = {what, $sformatf(" to 0x%0h", error_until)};
      end
    endcase

    old = shadow;
    fill_memory(FillBase, (Rows + 1) * RowBytes);
    set_addr(start_addr);
    env.apb.wr(AddrCapLength, Rows);
    env.apb.wr(AddrCapCtrl, ModeFill);
    bus_clear();
    ar_addr.delete();
    ar_beats.delete();
    axi_watch = 1;
    if (error_at >= 0) begin
      env.axi.error_resp = resp;
      env.axi.error_beat_from = error_at;
      env.axi.error_beat_until = error_until;
    end
    env.apb.wr(AddrCapStart, 32'h1);
    if (how == StopStart || how == StopSoftReset) wait_bursts(1, accepted(1) + after_bursts, what);
    if (how == StopStart) env.apb.wr(AddrCapStart, 32'h2);
    if (how == StopSoftReset) begin
      env.sb.end_window = 1;
      env.apb.wr(AddrCtrl, 32'h3);
    end
    wait_cap_idle(status, 4000);
    env.axi.error_beat_from = -1;
    env.axi.error_beat_until = -1;
    env.axi.error_resp = RespDecErr;
    if (how == StopSoftReset) begin
      if (status[1]) ndb_log::error($sformatf("%s: CAP_STATUS.DONE set, 0x%08h", what, status));
      env.apb.wr(AddrCtrl, 32'h2);
    end else begin
      expect_done(status, how == StopError, what);
      if (how == StopError && status[5:4] != resp)
        ndb_log::error($sformatf("%s: CAP_STATUS.RESP %0d", what, status[5:4]));
    end
    env.clocks(40);
    if (how == StopSoftReset) begin
      if (env.sb.state != SbIdle) ndb_log::error($sformatf("%s: stream still running", what));
      env.sb.end_window = 0;
      stream_up();
    end
    check_drained(what);
    axi_watch = 0;

    // bursts in address order from CAP_ADDR
    next = start_addr;
    burst_addr = -1;
    foreach (ar_addr[i]) begin
      if (ar_addr[i] != next)
        ndb_log::error($sformatf("%s: burst %0d at 0x%0h, expected 0x%0h", what, i, ar_addr[i],
                                 next));
      if (error_at >= ar_addr[i] && error_at < ar_addr[i] + 16 * ar_beats[i])
        burst_addr = ar_addr[i];
      next = ar_addr[i] + 16 * ar_beats[i];
    end
    good_end = how == StopError ? error_at : next;
    if (good_end > start_addr + Rows * RowBytes) good_end = start_addr + Rows * RowBytes;
    new_words = int'((good_end - start_addr) / ColumnBytes) * ColumnWords;
    if (how == StopError) begin
      if (burst_addr < 0)
        ndb_log::error($sformatf("%s: no burst read the beat at 0x%0h", what, error_at));
      env.apb.rd64(AddrCapErrAddrLo, err_addr);
      if (err_addr != burst_addr)
        ndb_log::error($sformatf("%s: CAP_ERR_ADDR 0x%0h, failing burst at 0x%0h", what,
                                 err_addr, burst_addr));
    end
    if (how == StopNone && new_words != Rows * RowWords)
      ndb_log::error($sformatf("%s: the fill read %0d bytes, not all %0d rows", what,
                               good_end - start_addr, Rows));
    if (how != StopNone && new_words >= Rows * RowWords)
      ndb_log::error($sformatf("%s: every row was read, none stopped", what));
    if (((good_end - start_addr) / 16) % 2 == 1) ndb_log::hit("fill_ended_in_column");
    else if (new_words % RowWords != 0) ndb_log::hit("fill_ended_in_row");

    read_rows(Rows, read);
    shadow = read;
    fresh.delete();
    for (int w = 0; w < Rows * RowWords; w++)
      fresh.push_back(env.axi.mem[word_key(start_addr)+w/4][32*(w%4)+:32]);
    compare_columns(read, old, fresh, new_words, $sformatf("%s, %0d bytes taken", what,
                                                           good_end - start_addr));
  endtask

  task automatic capture_partial_row();
    int one_lane[$];
    int few[$];
    int list[$];
    int lane;
    int lanes;
    bus_start(900000);
    // every failing case must show, so the log keeps more errors than usual
    ndb_log::max_printed = 600;
    env.load_random_coefs(env.all_lanes());
    env.load_random_weights(env.all_beams());
    for (int b = 0; b < env.num_beam; b++) begin
      shifts[b] = env.rng.range(16, 18);
      env.set_shift(b, shifts[b]);
    end
    stream_up();
    write_pattern(Rows, shadow);
    env.apb.expect_read(AddrCtrl, 32'h2, "CTRL before the cases");
    env.apb.wr(AddrCtrl, 32'h2);
    ctrl_waits = env.apb.last_waits;

    // one lane, two words a beat: every column boundary of a row, in rows 0 to 2
    for (int c = 1; c <= Columns; c++) one_lane.push_back(c + Columns * (c % 3));
    lane = env.rng.range(0, env.num_elem - 1);
    capture_sweep(SourceRaw, 1 << lane, StopStart, one_lane);

    // all lanes, a beat of several columns at full size
    few = {1, 2, 8, 15, 16, 17, 31, 33};
    capture_sweep(SourceRaw, env.all_lanes(), StopStart, few);

    // three lanes, so that columns straddle beats
    if (env.num_elem >= 3) begin
      lanes = 1 | (1 << (env.num_elem / 2)) | (1 << (env.num_elem - 1));
      list = {3, 4, 13, 21};
      capture_sweep(SourceRaw, lanes, StopStart, list);
    end
    list = {5, 16, 20};
    capture_sweep(SourceCal, env.all_lanes(), StopStart, list);
    capture_sweep(SourceBeams, 0, StopStart, few);

    // soft reset
    list = {6};
    capture_sweep(SourceRaw, 1 << lane, StopSoftReset, list);
    list = {18};
    capture_sweep(SourceRaw, env.all_lanes(), StopSoftReset, list);
    list = {3};
    capture_sweep(SourceBeams, 0, StopSoftReset, list);

    // fill stopped by CAP_START = 2 and by a soft reset; with CAP_ADDR 16
    // bytes past a column, every burst ends on the first beat of a column
    fill_case(64'h10, StopStart, 3, -1, -1, 0);
    fill_case(64'h40, StopStart, 4, -1, -1, 0);
    fill_case(64'h1F0, StopStart, 2, -1, -1, 0);
    fill_case(64'h10, StopSoftReset, 3, -1, -1, 0);
    fill_case(64'h100, StopSoftReset, 2, -1, -1, 0);

    // error responses on an even and an odd beat of a column, at a burst
    // start and inside a burst, and on one beat only
    fill_case(64'h10, StopError, 0, FillBase + 64'h300, -1, RespDecErr);
    fill_case(64'h40, StopError, 0, FillBase + 64'h400, -1, RespDecErr);
    fill_case(64'h40, StopError, 0, FillBase + 64'h340, -1, RespSlvErr);
    fill_case(64'h40, StopError, 0, FillBase + 64'h350, -1, RespSlvErr);
    fill_case(64'h0, StopError, 0, FillBase + 64'h2B0, FillBase + 64'h2C0, RespDecErr);
    fill_case(64'h0, StopError, 0, FillBase + 64'h1F0, FillBase + 64'h200, RespSlvErr);
    fill_case(64'h0, StopError, 0, FillBase + 64'h400, -1, RespSlvErr);
    fill_case(64'h20, StopError, 0, FillBase + 64'h20, FillBase + 64'h30, RespDecErr);
    fill_case(64'h0, StopNone, 0, FillBase + 64'h120, -1, RespExOkay);
    env.check_no_loss();

    ndb_log::info($sformatf("%0d cases, %0d rows differ", cases, failed.size()));
    foreach (failed[i]) ndb_log::info(failed[i]);
  endtask

  // Window writes

  task automatic window_write(int word, logic [31:0] value);
    env.apb.wr(WinCaptureBase + 18'(4 * word), value);
    buffer[word] = value;
  endtask

  // A value that differs from the word's content in at least bit 0
  function logic [31:0] new_value(int word);
    return buffer[word] ^ (env.rng.next() | 32'h1);
  endfunction

  // Every word of the tracked rows against the expected content
  task automatic check_window(string what);
    logic [31:0] data;
    int wrong;
    int words;
    wrong = 0;
    words = 0;
    foreach (window_rows[i]) begin
      for (int w = window_rows[i] * RowWords; w < (window_rows[i] + 1) * RowWords; w++) begin
        env.apb.rd(WinCaptureBase + 18'(4 * w), data);
        words++;
        if (data != buffer[w]) begin
          wrong++;
          if (wrong <= 6)
            ndb_log::error($sformatf("%s: row %0d word %0d (column %0d) 0x%08h, expected 0x%08h",
                                     what, w / RowWords, w % RowWords,
                                     (w % RowWords) / ColumnWords, data, buffer[w]));
        end
      end
    end
    if (wrong > 0) ndb_log::error($sformatf("%s: %0d of %0d words differ", what, wrong, words));
    else ndb_log::info($sformatf("%s: %0d words of %0d rows as expected", what, words,
                                 window_rows.size()));
  endtask

  // Back-to-back writes of the given words of a row, then the whole check
  task automatic window_group(int row, int words[$], string what);
    foreach (words[i]) window_write(row * RowWords + words[i], new_value(row * RowWords + words[i]));
    check_window(what);
  endtask

  task automatic capture_window_column();
    logic [31:0] config_value;
    logic [31:0] status;
    int rows;
    int last;
    int edges[$];
    int list[$];
    int word;
    int wrong;
    bus_start(200000);
    env.apb.rd(AddrConfig, config_value);
    rows = int'(config_value[ConfigCapRowsLsb+:ConfigCapRowsWidth]);
    if (rows != env.cap_rows)
      ndb_log::error($sformatf("CONFIG.CAP_ROWS %0d, the build has %0d rows", rows, env.cap_rows));
    last = env.cap_rows - 1;
    window_rows = {0, 1, 2, 3, last / 2, last - 1, last};

    // rows 0 to 3 by a fill, the others through the window, every word distinct
    fill_memory(WindowFillAddr, 4 * RowBytes);
    set_addr(WindowFillAddr);
    env.apb.wr(AddrCapLength, 4);
    cap_run(ModeFill, status);
    expect_done(status, 0, "fill of rows 0 to 3");
    for (int w = 0; w < 4 * RowWords; w++)
      buffer[w] = env.axi.mem[word_key(WindowFillAddr)+w/4][32*(w%4)+:32];
    for (int i = 4; i < window_rows.size(); i++) begin
      for (int k = 0; k < RowWords; k++) begin
        word = window_rows[i] * RowWords + k;
        window_write(word, {8'(window_rows[i]), 7'(k), 17'(env.rng.next())});
      end
    end
    check_window("rows before the window writes");

    // first row: the first word, the last word, the edges of the first and
    // last columns
    list = {7, 8, 0, 127, 119, 120};
    window_group(0, list, "row 0, first and last column edges");

    // last row, neighbouring words in different columns
    list = {0, 7, 8, 15, 16, 127, 120, 119};
    window_group(last, list, "last row, column edges");

    // every column edge of a middle row, as pairs of back-to-back writes
    edges.delete();
    for (int c = 0; c < Columns - 1; c++) begin
      edges.push_back(ColumnWords * c + ColumnWords - 1);
      edges.push_back(ColumnWords * (c + 1));
    end
    window_group(last / 2, edges, "middle row, every column edge");

    // every word of one column, then two words of another, back to back
    list = {24, 25, 26, 27, 28, 29, 30, 31, 40, 41};
    window_group(1, list, "row 1, whole column 3");

    // the same word in neighbouring rows, and one word twice
    window_write(2 * RowWords + 63, new_value(2 * RowWords + 63));
    window_write(3 * RowWords + 63, new_value(3 * RowWords + 63));
    window_write((last - 1) * RowWords + 64, new_value((last - 1) * RowWords + 64));
    window_write(last * RowWords + 64, new_value(last * RowWords + 64));
    window_write(3 * RowWords + 71, new_value(3 * RowWords + 71));
    window_write(3 * RowWords + 71, new_value(3 * RowWords + 71));
    check_window("same word in neighbouring rows, one word twice");

    // a read of the same column and of the next one right after a write
    word = 2 * RowWords + 3;
    window_write(word, new_value(word));
    env.apb.expect_read(WinCaptureBase + 18'(4 * (word + 1)), buffer[word+1],
                        "word after the written one");
    env.apb.expect_read(WinCaptureBase + 18'(4 * (word + 5)), buffer[word+5],
                        "first word of the next column");
    env.apb.expect_read(WinCaptureBase + 18'(4 * word), buffer[word], "written word");
    word = 2 * RowWords + 127;
    window_write(word, new_value(word));
    env.apb.expect_read(WinCaptureBase + 18'(4 * word), buffer[word], "last word, read at once");
    check_window("reads right after writes");

    // a drain of rows 0 to 3 carries the window words too
    set_addr(WindowDrainAddr);
    env.apb.wr(AddrCapLength, 4);
    axi_watch = 1;
    cap_run(ModeDrain, status);
    expect_done(status, 0, "drain of rows 0 to 3");
    axi_watch = 0;
    wrong = 0;
    for (int w = 0; w < 4 * RowWords; w++) begin
      longint key;
      key = word_key(WindowDrainAddr + 4 * w);
      if (!env.axi.mem.exists(key) || env.axi.mem[key][32*(w%4)+:32] != buffer[w]) begin
        wrong++;
        if (wrong <= 4)
          ndb_log::error($sformatf("drain: buffer word %0d 0x%08h, memory %s", w, buffer[w],
                                   env.axi.mem.exists(key) ?
                                   $sformatf("0x%08h", env.axi.mem[key][32*(w%4)+:32]) :
                                   "never written"));
      end
    end
    if (wrong == 0) ndb_log::info("drain of rows 0 to 3 holds every window write");
    ndb_log::hit("window_write_column_edges");
  endtask
endclass
