// Capture unit corner cases, trajectory capture and use case 4 through the covariance readout

import "DPI-C" function int ndb_cal_fit_shaped(
  int  lane,
  int  ref_lane,
  int  count,
  int  taps,
  real gain_re,
  real gain_im
);
import "DPI-C" function real ndb_cal_fit_gain(int part);
import "DPI-C" function int ndb_cal_traj_count();
import "DPI-C" function int ndb_cal_traj_beam(int id);
import "DPI-C" function longint ndb_cal_traj_index(int id);
import "DPI-C" function int ndb_cal_traj_find(
  int beam,
  longint index
);
import "DPI-C" function int ndb_cal_traj_word(
  int id,
  int w
);
import "DPI-C" function void ndb_adapt_traj_per_update(int per_update);

class ndb_tests_capture extends ndb_tests_cal;
  localparam int SourceTraj = 3;
  localparam int TrajWords = 4 + NumWeights;
  localparam int IrqCapBits = 32'h3000;
  localparam int BurstBytes = 256;
  localparam int RowBytes = 4 * RowWords;
  localparam int SnapInterval = 400;
  localparam int RunThaw = 2;
  // clocks from the end of a CTRL or CAP_START write to the unit acting on it
  localparam int ActGrace = 2;

  // Bus activity, sampled at every falling edge
  longint aw_done;
  longint b_done;
  longint ar_done;
  longint r_done;
  longint w_beats;
  longint request_cycles;
  longint last_request;
  longint first_bad_b;
  longint first_bad_r;
  longint aw_rises[$];
  longint ar_rises[$];
  longint bus_aw_addr[$];
  longint bus_ar_addr[$];
  bit prev_awvalid;
  bit prev_arvalid;

  function new(ndb_env env);
    super.new(env);
  endfunction

  task automatic run_capture(string name);
    case (name)
      "uc4_cov_calibration": uc4_cov_calibration();
      "capture_trajectory": capture_trajectory();
      "capture_axi_mixed": capture_axi_mixed();
      "capture_stop": capture_stop();
      "capture_soft_reset": capture_soft_reset();
      "capture_busy_window": capture_busy_window();
      default: ndb_log::error($sformatf("unknown test %s", name));
    endcase
  endtask

  // Common pieces

  task automatic bus_monitor();
    first_bad_b = -1;
    first_bad_r = -1;
    forever begin
      @(negedge env.lane_vif.clk);
      #1;
      if (env.axi_vif.awvalid && !prev_awvalid) aw_rises.push_back(env.cycle);
      if (env.axi_vif.arvalid && !prev_arvalid) ar_rises.push_back(env.cycle);
      prev_awvalid = env.axi_vif.awvalid;
      prev_arvalid = env.axi_vif.arvalid;
      if (env.axi_vif.awvalid || env.axi_vif.wvalid || env.axi_vif.arvalid) begin
        request_cycles++;
        last_request = env.cycle;
      end
      if (env.axi_vif.awvalid && env.axi_vif.awready) begin
        aw_done++;
        bus_aw_addr.push_back(longint'(env.axi_vif.awaddr));
      end
      if (env.axi_vif.wvalid && env.axi_vif.wready) w_beats++;
      if (env.axi_vif.bvalid && env.axi_vif.bready) begin
        if (env.axi_vif.bresp != 0 && first_bad_b < 0) first_bad_b = env.cycle;
        b_done++;
      end
      if (env.axi_vif.arvalid && env.axi_vif.arready) begin
        ar_done++;
        bus_ar_addr.push_back(longint'(env.axi_vif.araddr));
      end
      if (env.axi_vif.rvalid && env.axi_vif.rready) begin
        if (env.axi_vif.rresp != 0 && first_bad_r < 0) first_bad_r = env.cycle;
        if (env.axi_vif.rlast) r_done++;
      end
    end
  endtask

  function void bus_clear();
    aw_done = 0;
    b_done = 0;
    ar_done = 0;
    r_done = 0;
    w_beats = 0;
    request_cycles = 0;
    last_request = -1;
    first_bad_b = -1;
    first_bad_r = -1;
    aw_rises.delete();
    ar_rises.delete();
    bus_aw_addr.delete();
    bus_ar_addr.delete();
  endfunction

  task automatic bus_start(int max_cycles);
    start(max_cycles);
    bus_clear();
    fork
      bus_monitor();
    join_none
    env.axi.max_delay = 10;
    env.axi.ready_percent = 60;
    env.apb.wr(AddrIrqEnable, IrqCapBits);
  endtask

  function int rises_after(longint rises[$], longint cycle);
    int count;
    count = 0;
    foreach (rises[i]) if (rises[i] > cycle) count++;
    return count;
  endfunction

  // Bursts accepted so far, counted by the memory model at the falling edge
  function longint accepted(bit read);
    return longint'(read ? env.axi.read_bursts : env.axi.write_bursts);
  endfunction

  task automatic wait_bursts(bit read, longint target, string what);
    int waited;
    waited = 0;
    while (accepted(
        read
    ) < target && waited < 20000) begin
      env.clocks(1);
      waited++;
    end
    if (accepted(read) < target)
      ndb_log::error($sformatf("%s: only %0d bursts after %0d clocks", what, accepted(read), waited
                     ));
  endtask

  // Every accepted burst finished: all write data and responses, all read data
  function void check_drained(string what);
    if (aw_done != b_done || w_beats != 16 * aw_done)
      ndb_log::error(
          $sformatf(
          "%s: %0d write bursts, %0d responses, %0d data beats", what, aw_done, b_done, w_beats));
    if (ar_done != r_done)
      ndb_log::error($sformatf("%s: %0d read bursts, %0d finished", what, ar_done, r_done));
    if (env.axi.writes.size() != 0 || env.axi.responses.size() != 0 || env.axi.reads.size() != 0)
      ndb_log::error($sformatf(
                     "%s: memory still has %0d write, %0d response and %0d read bursts open",
                     what,
                     env.axi.writes.size(),
                     env.axi.responses.size(),
                     env.axi.reads.size()
                     ));
  endfunction

  task automatic write_pattern(input int rows, output logic [31:0] pattern[$]);
    pattern.delete();
    for (int w = 0; w < rows * RowWords; w++) begin
      pattern.push_back(env.rng.next());
      env.apb.wr(WinCaptureBase + 18'(4 * w), pattern[w]);
    end
  endtask

  // Memory written by whole bursts from base, and nothing else
  function void check_drain_memory(longint base, logic [31:0] pattern[$], longint bursts,
                                   string what);
    int words;
    words = int'(bursts) * BurstBytes / 4;
    for (int w = 0; w < words && w < pattern.size(); w++) begin
      longint key;
      key = word_key(base + 4 * w);
      if (!env.axi.mem.exists(key)) begin
        ndb_log::error($sformatf("%s: memory at 0x%0h never written", what, base + 4 * w));
        return;
      end
      if (env.axi.mem[key][32*(w%4)+:32] != pattern[w]) begin
        ndb_log::error($sformatf(
                       "%s: memory at 0x%0h holds 0x%08h, buffer word %0d is 0x%08h",
                       what,
                       base + 4 * w,
                       env.axi.mem[key][32*(w%4)+:32],
                       w,
                       pattern[w]
                       ));
        return;
      end
    end
  endfunction

  function void fill_memory(longint base, int bytes);
    for (int i = 0; i < bytes / 16; i++)
    env.axi.mem[word_key(base)+i] = {env.rng.next(), env.rng.next(), env.rng.next(),
                                     env.rng.next()};
  endfunction

  task automatic expect_window_rows(longint base, int words, string what);
    logic [31:0] data;
    int wrong;
    wrong = 0;
    for (int w = 0; w < words; w++) begin
      env.apb.rd(WinCaptureBase + 18'(4 * w), data);
      if (data != env.axi.mem[word_key(base)+w/4][32*(w%4)+:32]) begin
        wrong++;
        if (wrong <= 4)
          ndb_log::error($sformatf(
                         "%s: WIN_CAPTURE[%0d] 0x%08h, memory 0x%08h",
                         what,
                         w,
                         data,
                         env.axi.mem[word_key(
                             base
                         )+w/4][32*(w%4)+:32]
                         ));
      end
    end
  endtask

  task automatic expect_cap_status(logic [31:0] expected, logic [31:0] mask, string what);
    logic [31:0] status;
    env.apb.rd(AddrCapStatus, status);
    if ((status & mask) != (expected & mask))
      ndb_log::error(
          $sformatf(
          "%s: CAP_STATUS 0x%08h, expected 0x%08h under mask 0x%08h", what, status, expected, mask
          ));
  endtask

  task automatic expect_irq_clear(int bit_index, string what);
    logic [31:0] status;
    env.apb.rd(AddrIrqStatus, status);
    if (status[bit_index])
      ndb_log::error($sformatf("IRQ_STATUS bit %0d (%s) set, 0x%08h", bit_index, what, status));
  endtask

  // Window read and write while busy, both with PSLVERR within the bound;
  // the word written must keep its value
  task automatic busy_window(int word, string what);
    logic [31:0] data;
    bit err;
    env.apb.read(WinCaptureBase + 18'(4 * word), data, err);
    if (!err || data != 0)
      ndb_log::error($sformatf(
                     "%s: WIN_CAPTURE read while busy: PSLVERR %0d data 0x%08h", what, err, data));
    ndb_log::info($sformatf(
                  "%s: busy window read done after %0d wait states", what, env.apb.last_waits));
    env.apb.write(WinCaptureBase + 18'(4 * word), 32'hDEAD_0000 | 32'(word), err);
    if (!err) ndb_log::error($sformatf("%s: WIN_CAPTURE write while busy without PSLVERR", what));
    ndb_log::hit($sformatf("busy_window_%s", what));
  endtask

  task automatic soft_reset_on(output longint at);
    env.apb.wr(AddrCtrl, 32'h3);
    at = env.cycle;
  endtask

  // Ends the soft reset and reads CAP_STATUS in the very next access
  task automatic soft_reset_off(string what);
    logic [31:0] data;
    bit err;
    env.apb.wr(AddrCtrl, 32'h2);
    env.apb.read(AddrCapStatus, data, err);
    ndb_log::hit("access_first_clock_after_soft_reset");
    if (err || data[1:0] != 2'b00)
      ndb_log::error(
          $sformatf(
          "%s: CAP_STATUS in the first access after soft reset 0x%08h, PSLVERR %0d", what, data, err
          ));
  endtask

  // Soft reset in the middle of an operation. Outstanding bursts finish,
  // nothing new starts, and the unit ends idle without DONE.
  task automatic soft_reset_case(string what, int quiet_clocks = 400);
    longint at;
    longint idle_at;
    longint requests_before;
    logic [31:0] status;
    soft_reset_on(at);
    wait_cap_idle(status, 4000);
    idle_at = env.cycle;
    requests_before = request_cycles;
    if (status[1])
      ndb_log::error($sformatf("%s: CAP_STATUS.DONE after soft reset, 0x%08h", what, status));
    if (rises_after(aw_rises, at + ActGrace) != 0 || rises_after(ar_rises, at + ActGrace) != 0)
      ndb_log::error($sformatf(
                     "%s: %0d write and %0d read bursts requested after the soft reset",
                     what,
                     rises_after(
                         aw_rises, at + ActGrace
                     ),
                     rises_after(
                         ar_rises, at + ActGrace
                     )
                     ));
    env.clocks(40);
    check_drained(what);
    expect_irq_clear(IrqCapDone, {what, " soft reset"});

    // a start in soft reset is ignored
    env.apb.wr(AddrCapStart, 32'h1);
    env.clocks(quiet_clocks);
    env.apb.rd(AddrStatus, status);
    if (status[2] || !status[1])
      ndb_log::error($sformatf("%s: STATUS 0x%08h in soft reset after a start", what, status));
    if (request_cycles != requests_before)
      ndb_log::error(
          $sformatf(
          "%s: AXI requests in %0d clocks of soft reset", what, request_cycles - requests_before));
    ndb_log::info($sformatf(
                  "%s: idle %0d clocks after the soft reset write, %0d write and %0d read bursts done",
                  what,
                  idle_at - at,
                  aw_done,
                  ar_done
                  ));
    soft_reset_off(what);
    env.clocks(50);
    expect_cap_status(0, 32'h3, {what, " after soft reset"});
    if (request_cycles != requests_before)
      ndb_log::error($sformatf("%s: AXI requests after the soft reset ended", what));
    expect_irq_clear(IrqCapDone, {what, " after soft reset"});
  endtask

  // Use case 4 through the covariance readout

  function int cov_entry(int i, int j);
    return i * 16 - (i * (i - 1)) / 2 + (j - i);
  endfunction

  // WIN_COV of the build's own lanes, the entries of absent lanes are unmapped
  task automatic read_cov_lanes(output logic [31:0] words[CovWords], output longint last);
    logic [31:0] status;
    for (int w = 0; w < CovWords; w++) words[w] = 0;
    env.apb.rd(WinCovBase, words[0]);
    env.apb.rd(AddrCovStatus, status);
    if (status[1:0] != 2'b11)
      ndb_log::error(
          $sformatf(
          "COV_STATUS 0x%08h after the first WIN_COV read, expected HELD and VALID", status));
    env.apb.rd64(AddrCovIndexLo, last);
    for (int i = 0; i < env.num_elem; i++) begin
      for (int j = i; j < env.num_elem; j++) begin
        int q;
        q = cov_entry(i, j);
        if (q > 0) env.apb.rd(WinCovBase + 18'(8 * q), words[2*q]);
        env.apb.rd(WinCovBase + 18'(8 * q + 4), words[2*q+1]);
      end
    end
  endtask

  task automatic uc4_cov_calibration();
    localparam real LimitDb = -50.0;
    localparam int Rows = 32;
    localparam int Log2Block = 9;
    localparam int CalWords = 36000;
    localparam int Taps = 8;
    logic [31:0] words[CovWords];
    real angles[3];
    real gain_re[MaxElem];
    real gain_im[MaxElem];
    real depth_before;
    real depth_spatial;
    real depth_after;
    longint u;
    longint cal_u;
    longint first;
    longint last;
    longint block_samples;
    bit ok;
    int samples;

    block_samples = 64'd1 << (CovInterval + 1 + Log2Block);
    start(100000);
    mismatched_start(CalWords, 100, angles, u, cal_u, depth_before, ok);
    if (!ok) return;

    // raw covariance over one whole block, and a capture, of the source
    env.apb.wr(AddrCovInterval, CovInterval);
    env.apb.wr(AddrCovCfg, 32'(1 | (SourceRaw << 2) | (Log2Block << 4)));
    clear_irq(IrqCovReady);
    capture_now(SourceRaw, env.all_lanes(), Rows, "calibration capture", first);
    if (first < 0) return;
    if (env.sb.u_of(
            first
        ) < cal_u || env.sb.u_of(
            first
        ) + Rows * RowWords / (2 * env.num_elem) > cal_u + CalWords)
      ndb_log::error("calibration capture is not inside the broadside source");
    wait_cov_ready(int'(2 * block_samples));
    read_cov_lanes(words, last);
    release_cov();
    env.apb.wr(AddrCovCfg, 0);
    if (last - block_samples < env.sb.index_of(cal_u) || last > env.sb.index_of(cal_u + CalWords))
      ndb_log::error($sformatf("covariance block ending at %0d is not inside the source", last));
    if (ndb_cal_cov_block(SourceRaw, CovInterval, Log2Block, last) != 0)
      ndb_log::error($sformatf("COV_INDEX %0d is not the last snapshot of a recorded block", last));
    else if (compare_cov(words, "calibration covariance") == 0)
      ndb_log::info(
          $sformatf(
          "calibration covariance of %0d snapshots up to %0d bit-exact", 1 << Log2Block, last));

    // spatial gain and phase per lane against lane 0, R(0, e) / R(e, e)
    for (int e = 0; e < env.num_elem; e++) begin
      real cross_re;
      real cross_im;
      real power;
      cross_re = real'($signed(words[2*cov_entry(0, e)]));
      cross_im = real'($signed(words[2*cov_entry(0, e)+1]));
      power = real'($signed(words[2*cov_entry(e, e)]));
      if (power <= 0.0) begin
        ndb_log::error($sformatf("WIN_COV power of lane %0d is %0.0f", e, power));
        power = 1.0;
      end
      gain_re[e] = cross_re / power;
      gain_im[e] = cross_im / power;
    end

    // the gain and phase alone
    for (int e = 0; e < env.num_elem; e++) begin
      int re;
      int im;
      re = int'($floor(gain_re[e] * 16384.0 + 0.5));
      im = int'($floor(gain_im[e] * 16384.0 + 0.5));
      env.write_coef(e, 0, {16'(im), 16'(re)});
      for (int t = 1; t < EqTaps; t++) env.write_coef(e, t, 0);
    end
    scheduled_eq_swap(cal_u + CalWords, u);
    scene_windows(u, angles, 31);
    env.wait_u(u + 8);
    depth_spatial = worst_depth(3, "covariance gain and phase only", angles);

    // the gain and phase times the shape fitted on the captured data
    samples = captured.size() / env.num_elem;
    foreach (captured[w]) begin
      int beat;
      int rest;
      beat = w / (2 * env.num_elem);
      rest = w % (2 * env.num_elem);
      ndb_cal_fit_sample(rest % env.num_elem, 2 * beat + rest / env.num_elem, int'(captured[w]));
    end
    for (int e = 0; e < env.num_elem; e++) begin
      if (ndb_cal_fit_shaped(e, 0, samples, Taps, gain_re[e], gain_im[e]) != 0) begin
        ndb_log::error($sformatf("shape fit of lane %0d failed", e));
        continue;
      end
      ndb_log::info($sformatf(
                    "lane %0d: gain %.4f, %.4f from WIN_COV, %.4f, %.4f from the captured data",
                    e,
                    gain_re[e],
                    gain_im[e],
                    ndb_cal_fit_gain(
                        0
                    ),
                    ndb_cal_fit_gain(
                        1
                    )
                    ));
      for (int t = 0; t < EqTaps; t++) env.write_coef(e, t, ndb_cal_fit_word(t));
    end
    scheduled_eq_swap(0, u);
    scene_windows(u, angles, 11);
    env.wait_u(u + 8);
    depth_after = worst_depth(6, "after calibration", angles);
    env.check_eq_banks(1);

    ndb_log::info($sformatf(
                  "beam 0 worst null %.1f dB before calibration, %.1f dB with gain and phase, %.1f dB with the shape, limit %.1f dB",
                  depth_before,
                  depth_spatial,
                  depth_after,
                  LimitDb
                  ));
    if (depth_after > LimitDb) ndb_log::error("null depth after calibration above the limit");
    if (env.sb.checked_beats == 0) ndb_log::error("no beam beat was checked");
  endtask

  // Equalizer swap at an exact index; u is the first free stream position
  // after it, not before earliest
  task automatic scheduled_eq_swap(input longint earliest, output longint u);
    longint now;
    longint swap_index;
    index_now(now);
    swap_index = now + 3000;
    push_ok(swap_index, OpEqSwap);
    u = env.sb.u_of(swap_index) + 40;
    if (u < env.cycle + 300) u = env.cycle + 300;
    if (u < earliest) u = earliest;
  endtask

  // Trajectory capture

  function int engine_op(int beam, bit clear, int run);
    return OpEngineCtl | (beam << 4) | (int'(clear) << 7) | (run << 8);
  endfunction

  // Page 0 of a beam from a built page slot, wd and L aux columns
  task automatic load_beam_page(int beam, int slot, int aux);
    bit err;
    for (int word = 0; word <= aux; word++) begin
      for (int k = 0; k < 4 * env.num_elem; k++)
      env.apb.wr(WinStagingBase + 18'(4 * k), 32'(ndb_adapt_page_word(slot, word, k)));
      env.apb.write(AddrPageCmd, {18'b0, 2'(beam), 3'b0, 1'b0, 2'b0, 6'(word)}, err, 4'hF, 80);
      if (err)
        ndb_log::error($sformatf("PAGE_CMD write of beam %0d word %0d got PSLVERR", beam, word));
      else if (ndb_adapt_model_word(beam, 0, slot, word) != 0)
        ndb_log::error($sformatf("engine model refused beam %0d word %0d", beam, word));
    end
  endtask

  task automatic engine_setup(int beam, int aux, int commit_period);
    logic [17:0] offset;
    offset = 18'(BeamStride * beam);
    env.apb.wr(AddrAdCfg + offset, 32'(aux | (commit_period << 8) | (1 << 16)));
    env.apb.wr(AddrAdStep + offset, 32'(3 | (6 << 4) | (7 << 12) | (4 << 24)));
    env.apb.wr(AddrAdAcqLen + offset, 32);
    env.apb.wr(AddrAdDelta + offset, 32'h0010_0000);
    env.apb.wr(AddrAdGuard + offset, 32'hFFFF_FFFF);
    ndb_adapt_cfg(beam, aux, commit_period, 1, 3, 6, 7, 0, 4, 32, 32'h0010_0000, 32'hFFFF_FFFF);
  endtask

  task automatic thaw_clear(int beam);
    longint index;
    int op;
    op = engine_op(beam, 1, RunThaw);
    env.imm_event_ok(op, index);
    if (index >= 0) ndb_adapt_event(index, op);
  endtask

  // Whole rows; the bits outside the record fields are only counted, since
  // the specification does not give their value
  task automatic read_traj_rows(int rows);
    int unused;
    read_buffer(rows * RowWords);
    unused = 0;
    for (int r = 0; r < rows; r++) begin
      if (captured[r*RowWords][31:2] != 0) unused++;
      for (int w = TrajWords; w < RowWords; w++) if (captured[r*RowWords+w] != 0) unused++;
    end
    ndb_log::info($sformatf(
                  "%0d rows read, %0d words with bits set outside the record fields", rows, unused
                  ));
  endtask

  // Each row word by word against the model's record of its beam and
  // snapshot index, the update count with one fixed offset per beam. Within
  // a beam the rows must be consecutive records, and every record between
  // the first and the last captured snapshot must be there. On an event the
  // first snapshot must be the first at or after the event.
  task automatic check_traj_rows(int rows, bit on_event, longint event_index, string what);
    int ids[$];
    int offset[MaxBeam];
    bit have_offset[MaxBeam];
    int last_id[MaxBeam];
    longint low;
    longint high;
    int wrong;
    read_traj_rows(rows);
    for (int b = 0; b < MaxBeam; b++) begin
      have_offset[b] = 0;
      last_id[b] = -1;
    end
    wrong = 0;
    low   = -1;
    high  = -1;
    for (int r = 0; r < rows; r++) begin
      int beam;
      int id;
      longint index;
      logic [31:0] count;
      beam = int'(captured[r*RowWords][1:0]);
      count = captured[r*RowWords+1];
      index = {captured[r*RowWords+3], captured[r*RowWords+2]};
      id = ndb_cal_traj_find(beam, index);
      if (id < 0) begin
        ndb_log::error($sformatf(
                       "%s: row %0d (beam %0d, snapshot %0d, count %0d) has no model record",
                       what,
                       r,
                       beam,
                       index,
                       count
                       ));
        wrong++;
        continue;
      end
      ids.push_back(id);
      if (low < 0 || index < low) low = index;
      if (index > high) high = index;

      if (!have_offset[beam]) begin
        offset[beam] = int'(count) - ndb_cal_traj_word(id, 1);
        have_offset[beam] = 1;
      end else if (int'(count) - ndb_cal_traj_word(id, 1) != offset[beam]) begin
        ndb_log::error($sformatf(
                       "%s: row %0d update count %0d, model %0d, earlier offset %0d",
                       what,
                       r,
                       count,
                       ndb_cal_traj_word(
                           id, 1
                       ),
                       offset[beam]
                       ));
        wrong++;
      end

      if (last_id[beam] >= 0) begin
        int skipped;
        skipped = 0;
        for (int i = last_id[beam] + 1; i < id; i++) if (ndb_cal_traj_beam(i) == beam) skipped++;
        if (id <= last_id[beam] || skipped != 0) begin
          ndb_log::error($sformatf(
                         "%s: row %0d of beam %0d is not the record after the previous row (%0d skipped)",
                         what,
                         r,
                         beam,
                         skipped
                         ));
          wrong++;
        end
      end
      last_id[beam] = id;

      for (int w = 4; w < TrajWords; w++) begin
        if (captured[r*RowWords+w] != 32'(ndb_cal_traj_word(id, w))) begin
          wrong++;
          if (wrong <= 8)
            ndb_log::error($sformatf(
                           "%s: row %0d beam %0d snapshot %0d weight %0d 0x%08h, model 0x%08h",
                           what,
                           r,
                           beam,
                           index,
                           w - 4,
                           captured[r*RowWords+w],
                           ndb_cal_traj_word(
                               id, w
                           )
                           ));
        end
      end
    end
    if (low < 0) begin
      ndb_log::error($sformatf("%s: no row matches a model record", what));
      return;
    end

    for (int id = 0; id < ndb_cal_traj_count(); id++) begin
      longint index;
      bit found;
      bit wanted;
      index  = ndb_cal_traj_index(id);
      wanted = index < high && (index > low || (on_event && index == low));
      if (on_event && index >= event_index && index < low) begin
        ndb_log::error($sformatf(
                       "%s: record of beam %0d at snapshot %0d lies after the event at %0d and before the first row",
                       what,
                       ndb_cal_traj_beam(
                           id
                       ),
                       index,
                       event_index
                       ));
        wrong++;
      end
      if (!wanted) continue;
      found = 0;
      foreach (ids[i]) if (ids[i] == id) found = 1;
      if (!found) begin
        ndb_log::error($sformatf(
                       "%s: record of beam %0d at snapshot %0d is not in the buffer",
                       what,
                       ndb_cal_traj_beam(
                           id
                       ),
                       index
                       ));
        wrong++;
      end
    end
    if (on_event && low < event_index)
      ndb_log::error(
          $sformatf("%s: first row at snapshot %0d, before the event at %0d", what, low, event_index
          ));
    for (int b = 0; b < env.num_beam; b++) begin
      if (!have_offset[b]) ndb_log::error($sformatf("%s: no row of beam %0d", what, b));
      else
        ndb_log::info($sformatf(
                      "%s: beam %0d update count in the rows minus the model's passes: %0d",
                      what,
                      b,
                      offset[b]
                      ));
    end
    if (wrong > 0) ndb_log::error($sformatf("%s: %0d differences in %0d rows", what, wrong, rows));
    else
      ndb_log::info($sformatf(
                    "%s: %0d rows from snapshot %0d to %0d match the model", what, rows, low, high
                    ));
  endtask

  task automatic capture_trajectory();
    localparam int Rows = 40;
    longint pulse;
    longint index;
    longint first;
    longint now;
    longint event_index;
    logic [31:0] status;
    int aux;
    start(200000);
    if (ndb_adapt_init(env.num_elem, env.num_beam) != 0) ndb_log::error("engine model not built");
    env.sb.adapt = 1;
    for (int b = 0; b < env.num_beam; b++) env.set_shift(b, 18);
    void'(ndb_adapt_scene(23, 10.0, 12.0));
    void'(ndb_adapt_source(0, 12.0, 0.0, 1));
    void'(ndb_adapt_source(1, -27.0, 10.0, 0));

    // beam b commits every b + 1 passes
    for (int b = 0; b < env.num_beam; b++) begin
      aux = ndb_adapt_page(b, -30.0 + 20.0 * b, 4, 4, 0, NumWeights - 1);
      if (aux < 1) begin
        ndb_log::error($sformatf("page of beam %0d not built", b));
        return;
      end
      load_beam_page(b, b, aux);
      engine_setup(b, aux, b);
    end
    env.load_random_coefs(env.all_lanes());

    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_eq(index);
    if (ndb_adapt_drive(env.cycle + 2, env.cycle + 2 + 90000) < 0)
      ndb_log::error("scene could not be driven on the lanes");
    index_now(now);
    first = (now + 1200) & ~64'd1;
    env.apb.wr(AddrSnapInterval, SnapInterval);
    env.apb.wr(AddrSnapNextLo, first[31:0]);
    env.apb.wr(AddrSnapNextHi, first[63:32]);
    env.apb.wr(AddrEngCtrl, 32'h1);
    ndb_adapt_snap(now, 1, first, SnapInterval, 0);
    for (int b = 0; b < env.num_beam; b++) thaw_clear(b);

    // per commit, started by CAP_START
    env.apb.wr(AddrCapLength, Rows);
    env.apb.wr(AddrCapCtrl, 32'(ModeCapture | (SourceTraj << 4)));
    env.apb.wr(AddrCapStart, 32'h1);
    wait_cap_idle(status, 60000);
    expect_done(status, 0, "trajectory per commit");
    check_traj_rows(Rows, 0, 0, "per commit");
    ndb_log::hit("capture_trajectory_per_commit");

    // per update from a capture event more than one snapshot after the
    // switch, so the model and the block agree on every record captured
    env.apb.wr(AddrEngCtrl, 32'h3);
    index_now(now);
    ndb_adapt_traj_per_update(1);
    env.apb.wr(AddrCapCtrl, 32'(ModeCapture | (SourceTraj << 4) | (1 << 8)));
    env.apb.wr(AddrCapStart, 32'h1);
    event_index = now + 6 * SnapInterval + 1;
    push_ok(event_index, OpCaptureStart);
    wait_cap_idle(status, 60000);
    expect_done(status, 0, "trajectory per update");
    check_traj_rows(Rows, 1, event_index, "per update from an event");
    ndb_log::hit("capture_trajectory_per_update");

    for (int b = 0; b < env.num_beam; b++) begin
      int frozen, page, tripped, acquiring, updates, commits, trips;
      ndb_adapt_status(b, frozen, page, tripped, acquiring, updates, commits, trips);
      ndb_log::info($sformatf("beam %0d: %0d updates, %0d commits in the model", b, updates, commits
                    ));
    end
  endtask

  // Mixed responses: OKAY bursts, then SLVERR from one burst on (drain) or
  // DECERR (fill). The transfer stops once the outstanding responses are in.

  // Stop on an error response: status, first failing address, no burst after it
  task automatic expect_error_stop(input bit read, input logic [31:0] status,
                                   input logic [1:0] resp, input longint bad_addr,
                                   input string what, output longint err_addr);
    longint late;
    expect_done(status, 1, what);
    if (status[5:4] != resp)
      ndb_log::error($sformatf("CAP_STATUS.RESP %0d after %s", status[5:4], what));
    env.apb.rd64(AddrCapErrAddrLo, err_addr);
    if (err_addr != bad_addr)
      ndb_log::error($sformatf(
                     "CAP_ERR_ADDR 0x%0h, first failing burst at 0x%0h", err_addr, bad_addr));
    late = read ? rises_after(ar_rises, first_bad_r + ActGrace)
                : rises_after(aw_rises, first_bad_b + ActGrace);
    if (late != 0)
      ndb_log::error($sformatf("%s: %0d bursts requested after the error response", what, late));
    check_drained(what);
  endtask

  task automatic capture_axi_mixed();
    localparam int GoodBursts = 5;
    localparam longint DrainAddr = 64'h0000_0003_0000_0000;
    localparam longint FillAddr = 64'h0000_0004_0000_0000;
    logic [31:0] pattern[$];
    logic [31:0] status;
    longint err_addr;
    longint base;
    bus_start(80000);
    write_pattern(8, pattern);
    axi_watch = 1;

    // drain: SLVERR from burst GoodBursts on
    set_addr(DrainAddr);
    env.apb.wr(AddrCapLength, 0);
    env.apb.wr(AddrCapCtrl, ModeDrain);
    base = accepted(0);
    env.apb.wr(AddrCapStart, 32'h1);
    wait_bursts(0, base + GoodBursts, "drain");
    env.axi.slverr_percent = 100;
    wait_cap_idle(status);
    env.axi.slverr_percent = 0;
    expect_error_stop(0, status, 2'b10, DrainAddr + GoodBursts * BurstBytes,
                      "drain with SLVERR", err_addr);
    check_drain_memory(DrainAddr, pattern, GoodBursts, "drain before SLVERR");
    expect_irq(IrqCapAxiErr, "SLVERR");
    expect_irq(IrqCapDone, "drain stopped");
    env.clocks(2);
    env.check(env.apb_vif.irq == 1'b1, "irq low with CAP_AXI_ERR set and enabled");
    ndb_log::info($sformatf(
                  "SLVERR from burst %0d: %0d bursts in all, CAP_ERR_ADDR 0x%0h",
                  GoodBursts,
                  aw_done,
                  err_addr
                  ));
    ndb_log::hit("drain_okay_then_slverr");

    // fill: DECERR from burst GoodBursts on
    env.apb.wr(AddrIrqStatus, IrqCapBits);
    env.clocks(2);
    env.check(env.apb_vif.irq == 1'b0, "irq high after clearing the capture bits");
    bus_clear();
    fill_memory(FillAddr, 256 * RowBytes);
    set_addr(FillAddr);
    env.apb.wr(AddrCapCtrl, ModeFill);
    base = accepted(1);
    env.apb.wr(AddrCapStart, 32'h1);
    wait_bursts(1, base + GoodBursts, "fill");
    env.axi.decerr_percent = 100;
    wait_cap_idle(status);
    env.axi.decerr_percent = 0;
    expect_error_stop(1, status, 2'b11, FillAddr + GoodBursts * BurstBytes,
                      "fill with DECERR", err_addr);
    // the specification leaves open whether a row that was only partly read lands
    expect_window_rows(FillAddr, (GoodBursts * BurstBytes / RowBytes) * RowWords,
                       "whole rows of the fill before DECERR");
    expect_irq(IrqCapAxiErr, "DECERR");
    expect_irq(IrqCapDone, "fill stopped");
    ndb_log::info($sformatf(
                  "DECERR from burst %0d: %0d bursts in all, CAP_ERR_ADDR 0x%0h",
                  GoodBursts,
                  ar_done,
                  err_addr
                  ));
    ndb_log::hit("fill_okay_then_decerr");

    // a clean drain clears ERROR
    env.apb.wr(AddrCapLength, 2);
    set_addr(DrainAddr + 64'h10_0000);
    cap_run(ModeDrain, status);
    expect_done(status, 0, "drain after the errors");
    axi_watch = 0;
  endtask

  // Stop command during drain, fill and capture

  task automatic capture_stop();
    localparam int StopAfter = 5;
    localparam longint DrainAddr = 64'h0000_0005_0000_0000;
    localparam longint FillAddr = 64'h0000_0006_0000_0000;
    logic [31:0] pattern[$];
    logic [31:0] status;
    longint stop_at;
    bus_start(80000);
    write_pattern(8, pattern);
    axi_watch = 1;

    // drain
    set_addr(DrainAddr);
    env.apb.wr(AddrCapLength, 0);
    env.apb.wr(AddrCapCtrl, ModeDrain);
    env.apb.wr(AddrCapStart, 32'h1);
    wait_bursts(0, accepted(0) + StopAfter, "drain");
    env.apb.wr(AddrCapStart, 32'h2);
    stop_at = env.cycle;
    wait_cap_idle(status, 4000);
    expect_done(status, 0, "drain stopped");
    if (rises_after(aw_rises, stop_at + ActGrace) != 0)
      ndb_log::error(
          $sformatf(
          "drain: %0d bursts requested after the stop", rises_after(aw_rises, stop_at + ActGrace)));
    env.clocks(20);
    check_drained("drain stopped");
    check_drain_memory(DrainAddr, pattern, aw_done, "drain stopped");
    if (env.axi.mem.num() != aw_done * BurstBytes / 16)
      ndb_log::error(
          $sformatf(
          "drain stopped: %0d memory words written by %0d bursts", env.axi.mem.num(), aw_done));
    expect_irq(IrqCapDone, "drain stopped");
    ndb_log::info($sformatf("drain stopped after %0d bursts", aw_done));
    ndb_log::hit("drain_stopped");

    // fill
    clear_irq(IrqCapDone);
    bus_clear();
    fill_memory(FillAddr, 256 * RowBytes);
    set_addr(FillAddr);
    env.apb.wr(AddrCapCtrl, ModeFill);
    env.apb.wr(AddrCapStart, 32'h1);
    wait_bursts(1, accepted(1) + StopAfter, "fill");
    env.apb.wr(AddrCapStart, 32'h2);
    stop_at = env.cycle;
    wait_cap_idle(status, 4000);
    expect_done(status, 0, "fill stopped");
    if (rises_after(ar_rises, stop_at + ActGrace) != 0)
      ndb_log::error(
          $sformatf(
          "fill: %0d bursts requested after the stop", rises_after(ar_rises, stop_at + ActGrace)));
    env.clocks(20);
    check_drained("fill stopped");
    expect_window_rows(FillAddr, (int'(ar_done) * BurstBytes / RowBytes) * RowWords,
                       "whole rows of the stopped fill");
    expect_irq(IrqCapDone, "fill stopped");
    ndb_log::info($sformatf("fill stopped after %0d bursts", ar_done));
    ndb_log::hit("fill_stopped");
    axi_watch = 0;

    capture_stopped_mid_row();
  endtask

  // A capture stopped in the middle of a row: the rows before it hold the
  // source from the start, and each word of the row it stopped in is either
  // the source or the content from before the capture
  task automatic capture_stopped_mid_row();
    localparam int Rows = 8;
    logic [31:0] pattern[$];
    logic [31:0] status;
    logic [31:0] rows_read[$];
    longint pulse;
    longint index;
    longint written_at;
    longint after;
    longint stopped_at;
    longint first;
    int full_rows;
    int source_words;
    int old_words;
    int other_words;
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
    write_pattern(Rows, pattern);

    env.apb.wr(AddrCapLanes, 32'(env.all_lanes()));
    env.apb.wr(AddrCapLength, 0);
    env.apb.wr(AddrCapCtrl, 32'(ModeCapture | (SourceRaw << 4)));
    index_now(written_at);
    env.apb.wr(AddrCapStart, 32'h1);
    index_now(after);
    env.clocks(env.rng.range(12, 20));
    env.apb.wr(AddrCapStart, 32'h2);
    index_now(stopped_at);
    wait_cap_idle(status, 200);
    expect_done(status, 0, "capture stopped");

    // the start from row 0, then every row against the model
    read_buffer(Rows * RowWords);
    rows_read = captured;
    captured = rows_read[0:RowWords-1];
    first = find_start(SourceRaw, env.all_lanes(), written_at, after + 64, "stopped capture row 0");
    if (first < 0) return;
    captured = rows_read;
    if (ndb_cal_capture_expect(SourceRaw, env.all_lanes(), first, Rows * RowWords) < 0) begin
      ndb_log::error("stopped capture: the model has no record of the beats");
      return;
    end
    full_rows = 0;
    source_words = 0;
    old_words = 0;
    other_words = 0;
    for (int r = 0; r < Rows; r++) begin
      bit whole;
      whole = 1;
      for (int w = r * RowWords; w < (r + 1) * RowWords; w++) begin
        if (rows_read[w] == 32'(ndb_cal_expected(w))) source_words++;
        else begin
          whole = 0;
          if (rows_read[w] == pattern[w]) old_words++;
          else begin
            other_words++;
            if (other_words <= 4)
              ndb_log::error($sformatf(
                             "stopped capture: word %0d (row %0d) 0x%08h, source 0x%08h, before 0x%08h",
                             w,
                             r,
                             rows_read[w],
                             ndb_cal_expected(
                                 w
                             ),
                             pattern[w]
                             ));
          end
        end
      end
      if (whole && full_rows == r) full_rows++;
    end
    if (other_words > 0)
      ndb_log::error(
          $sformatf(
          "stopped capture: %0d words neither from the source nor from before", other_words));
    ndb_log::info($sformatf(
                  "capture from %0d stopped near %0d: %0d whole rows, %0d source words, %0d words kept",
                  first,
                  stopped_at,
                  full_rows,
                  source_words,
                  old_words
                  ));
    ndb_log::hit("capture_stopped_mid_row");
  endtask

  // Soft reset during capture, drain, fill and playback

  task automatic capture_soft_reset();
    localparam longint DrainAddr = 64'h0000_0007_0000_0000;
    localparam longint FillAddr = 64'h0000_0008_0000_0000;
    logic [31:0] pattern[$];
    logic [31:0] status;
    logic [31:0] data;
    longint pulse;
    longint index;
    longint first;
    bit err;
    bus_start(120000);
    write_pattern(8, pattern);

    // drain
    set_addr(DrainAddr);
    env.apb.wr(AddrCapLength, 0);
    env.apb.wr(AddrCapCtrl, ModeDrain);
    clear_irq(IrqCapDone);
    env.apb.wr(AddrCapStart, 32'h1);
    wait_bursts(0, accepted(0) + 6, "drain");
    soft_reset_case("drain");
    check_drain_memory(DrainAddr, pattern, aw_done, "drain before soft reset");
    ndb_log::hit("soft_reset_during_drain");

    // fill
    bus_clear();
    fill_memory(FillAddr, 256 * RowBytes);
    set_addr(FillAddr);
    env.apb.wr(AddrCapCtrl, ModeFill);
    env.apb.wr(AddrCapStart, 32'h1);
    wait_bursts(1, accepted(1) + 6, "fill");
    soft_reset_case("fill");
    ndb_log::hit("soft_reset_during_fill");

    // playback of the filled rows, lanes not aligned
    bus_clear();
    env.sb.ignore_until = env.cycle + 64'd1_000_000_000;
    env.apb.wr(AddrCapLength, 8);
    env.apb.wr(AddrCapCtrl, ModePlayback);
    env.apb.wr(AddrCapStart, 32'h1);
    env.clocks(200);
    env.apb.rd(AddrStatus, data);
    if (!data[2]) ndb_log::error("STATUS.CAP_BUSY low during playback");
    soft_reset_case("playback");
    env.clocks(4);
    if ((env.axis_vif.tvalid & 4'(env.all_beams())) != 0)
      ndb_log::error($sformatf(
                     "tvalid %b after playback was ended by soft reset", env.axis_vif.tvalid));
    env.sb.ignore_until = env.cycle;
    ndb_log::hit("soft_reset_during_playback");

    // capture on an aligned stream; the next alignment streams from the pins
    // and captures again
    env.load_random_coefs(env.all_lanes());
    env.load_random_weights(env.all_beams());
    for (int b = 0; b < env.num_beam; b++) begin
      shifts[b] = env.rng.range(16, 18);
      env.set_shift(b, shifts[b]);
    end
    env.clocks(40);
    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_eq(index);
    env.swap_banks(env.all_beams(), index);
    env.clocks(100);
    bus_clear();
    env.apb.wr(AddrCapLanes, 32'(env.all_lanes()));
    env.apb.wr(AddrCapLength, 0);
    env.apb.wr(AddrCapCtrl, 32'(ModeCapture | (SourceRaw << 4)));
    env.apb.wr(AddrCapStart, 32'h1);
    env.clocks(200);
    env.sb.end_window = 1;
    soft_reset_case("capture");
    if (env.sb.state != SbIdle) ndb_log::error("stream still running after soft reset");
    env.sb.end_window = 0;
    env.apb.read(WinCaptureBase, data, err);
    if (err) ndb_log::error("WIN_CAPTURE read after the soft reset got PSLVERR");
    env.clocks(40);
    env.align(pulse);
    env.wait_aligned(pulse);
    env.clocks(100);
    capture_now(SourceRaw, env.all_lanes(), 4, "capture after soft reset", first);
    ndb_log::hit("soft_reset_during_capture");

    // rst_n, with a capture register read in the first clock after it
    env.pulse_reset(6);
    env.apb.read(AddrCapStatus, data, err, ApbWaitLimit + 2);
    ndb_log::hit("access_first_clock_after_rst_n");
    if (err || data != 0)
      ndb_log::error($sformatf(
                     "CAP_STATUS in the first access after rst_n 0x%08h, PSLVERR %0d", data, err));
    env.apb.expect_read(AddrCapCtrl, 0, "CAP_CTRL after rst_n");
    env.apb.expect_read(AddrCapLanes, 32'hFFFF, "CAP_LANES after rst_n", 32'(env.all_lanes()));
    env.apb.expect_read(AddrCapLength, 0, "CAP_LENGTH after rst_n");
    env.apb.expect_read(AddrCapErrAddrLo, 0, "CAP_ERR_ADDR_LO after rst_n");
  endtask

  // Window accesses while busy in every mode

  task automatic capture_busy_window();
    localparam longint DrainAddr = 64'h0000_0009_0000_0000;
    localparam longint SourceAddr = 64'h0000_0009_8000_0000;
    localparam int Rows = 64;
    localparam int Word = 255 * RowWords + 7;
    logic [31:0] pattern[$];
    logic [31:0] status;
    logic [31:0] kept;
    logic [31:0] expected;
    longint pulse;
    longint index;
    int wrong;
    bus_start(60000);

    // The buffer holds no defined data after rst_n, so every row that is
    // drained and played back below is filled first
    fill_memory(SourceAddr, Rows * RowBytes);
    set_addr(SourceAddr);
    env.apb.wr(AddrCapLength, Rows);
    cap_run(ModeFill, status);
    expect_done(status, 0, "fill of the rows drained later");
    kept = env.rng.next();
    env.apb.wr(WinCaptureBase + 18'(4 * Word), kept);
    write_pattern(2, pattern);
    env.apb.wr(AddrCapLength, 4);

    // capture waiting for a valid beat (lanes not aligned)
    env.apb.wr(AddrCapCtrl, 32'(ModeCapture | (SourceRaw << 4)));
    env.apb.wr(AddrCapStart, 32'h1);
    env.clocks(20);
    busy_window(Word, "capture");
    env.apb.wr(AddrCapStart, 32'h2);
    wait_cap_idle(status, 200);

    // drain
    set_addr(DrainAddr);
    env.apb.wr(AddrCapLength, 64);
    env.apb.wr(AddrCapCtrl, ModeDrain);
    env.apb.wr(AddrCapStart, 32'h1);
    env.clocks(20);
    busy_window(Word, "drain");
    wait_cap_idle(status);
    expect_done(status, 0, "drain");

    // rows 0 and 1 from the window, the rest from the first fill
    wrong = 0;
    for (int w = 0; w < Rows * RowWords; w++) begin
      longint key;
      expected = w < 2 * RowWords ? pattern[w] :
          env.axi.mem[word_key(SourceAddr)+w/4][32*(w%4)+:32];
      key = word_key(DrainAddr + 4 * w);
      if (!env.axi.mem.exists(key) || env.axi.mem[key][32*(w%4)+:32] != expected) begin
        wrong++;
        if (wrong <= 4)
          ndb_log::error($sformatf("drain: memory at 0x%0h, buffer word %0d 0x%08h %s", DrainAddr + 4 * w,
                                   w, expected, env.axi.mem.exists(key) ? "differs" : "never written"));
      end
    end

    // fill
    env.apb.wr(AddrCapCtrl, ModeFill);
    env.apb.wr(AddrCapStart, 32'h1);
    env.clocks(20);
    busy_window(Word, "fill");
    wait_cap_idle(status);
    expect_done(status, 0, "fill");

    // playback
    env.sb.ignore_until = env.cycle + 64'd1_000_000_000;
    env.apb.wr(AddrCapCtrl, ModePlayback);
    env.apb.wr(AddrCapStart, 32'h1);
    env.clocks(100);
    busy_window(Word, "playback");
    env.apb.wr(AddrCapStart, 32'h2);
    wait_cap_idle(status, 200);
    expect_done(status, 0, "playback");

    env.apb.expect_read(WinCaptureBase + 18'(4 * Word), kept,
                        "WIN_CAPTURE word written while busy");
    for (int w = 0; w < 2 * RowWords; w += 29)
      env.apb.expect_read(WinCaptureBase + 18'(4 * w), pattern[w], "WIN_CAPTURE after the modes");
  endtask
endclass
