// Multi-chip tests, selected by +TEST
class ndb_cas_tests;
  typedef logic [31:0] words_t[$];

  ndb_cas_env env;

  function new(ndb_cas_env env);
    this.env = env;
  endfunction

  task automatic run(string name);
    case (name)
      "cas_bitexact": bitexact();
      "cas_roles": roles();
      "cas_first_access": first_access();
      "cas_link_errors": link_errors();
      "cas_records": records();
      "cas_soft_reset": soft_reset();
      "cas_late_release": late_release();
      "cas_reset": reset_midstream();
      "cas_bank_swap": bank_swap();
      "cas_null": null_depth();
      "cas_early_beats": early_beats();
      "cas_early": early(10, 16);
      "cas_early_short": early(0, 6);
      "cas_backpressure": backpressure();
      "cas_soft_reset_inputs": soft_reset_inputs();
      "cas_first_ret_seq": first_ret_seq();
      "cas_protocol_window": protocol_window();
      "cas_saturation": saturation();
      "cas_pairing_range": pairing_range();
      "cas_missing_after_align": missing_after_align();
      default: ndb_log::error($sformatf("unknown test %s", name));
    endcase
  endtask

  // Common setup

  function void hops(int latency);
    int value;
    for (int k = 1; k < env.num_chips; k++) begin
      env.hop_latency[k] = latency >= 0 ? latency : env.rng.range(0, MaxHop);
    end
    if ($value$plusargs("HOP=%d", value))
      for (int k = 1; k < env.num_chips; k++) env.hop_latency[k] = value;
  endfunction

  task automatic start(int latency, bit spread_release = 1, int late_chip = -1,
                       int late_clocks = 0, int shift_low = 14, int shift_high = 19);
    int delay[MaxChips];
    for (int c = 0; c < MaxChips; c++) delay[c] = 0;
    for (int c = 1; c < env.num_chips; c++) if (spread_release) delay[c] = env.rng.range(0, 300);
    if (late_chip >= 0) delay[late_chip] = late_clocks;
    hops(latency);
    for (int b = 0; b < env.num_beam; b++) env.shift[b] = env.rng.range(shift_low, shift_high);
    env.power_on(delay);
    env.bring_up();
  endtask

  // Offsets against the release clocks, lags against the link latencies
  task automatic check_links();
    int lags[MaxChips];
    int middle_delay;
    middle_delay = -1;
    for (int k = 1; k < env.num_chips; k++) begin
      longint offset;
      longint expected;
      bit aligned;
      bit lag_valid;
      int measured;
      env.chips[k].read_offset(offset);
      expected = 2 * (env.chips[k].release_cycle - env.chips[k-1].release_cycle);
      env.check(offset == expected, $sformatf("chip %0d: CAS_OFFSET %0d, expected %0d", k, offset, expected));
      env.chips[k].read_status(aligned, lag_valid, measured);
      env.check(aligned && lag_valid, $sformatf("chip %0d: CAS_STATUS aligned %0b lag valid %0b", k,
                                                aligned, lag_valid));
      env.check(measured == env.chips[k].lag - env.lag_extra[k], $sformatf(
                "chip %0d: lag %0d, CAS_LAG %0d with %0d above the lag", k, measured, env.chips[k].lag,
                env.lag_extra[k]));
      lags[k] = env.chips[k].lag;
      if (k == 1) begin
        env.check(measured == env.hop_latency[1], $sformatf(
                  "hop 1: lag %0d after a first chip, link latency %0d", measured, env.hop_latency[1]));
      end else begin
        int extra;
        extra = measured - lags[k-1] - env.hop_latency[k];
        ndb_log::info($sformatf("hop %0d: middle chip adds %0d clocks past its CAS_LAG", k, extra));
        env.check(extra >= 0 && extra <= MaxMiddleDelay, $sformatf(
                  "hop %0d: middle chip delay %0d outside 0 to %0d", k, extra, MaxMiddleDelay));
        if (middle_delay >= 0)
          env.check(extra == middle_delay, $sformatf("hop %0d: middle delay %0d, earlier %0d", k, extra,
                                                     middle_delay));
        middle_delay = extra;
      end
    end
  endtask

  task automatic expect_clean(int c);
    env.check(env.chips[c].incomplete_u.size() == 0, $sformatf(
              "chip %0d: %0d incomplete beats, the first at %0d", c, env.chips[c].incomplete_u.size(),
              env.chips[c].incomplete_u.size() ? env.chips[c].incomplete_u[0] : -1));
    if (env.chips[c].role == RoleMiddle || env.chips[c].role == RoleLast) begin
      env.expect_counter(c, AddrCasMissingCnt, 0, "CAS_MISSING_CNT");
      env.expect_counter(c, AddrCasLateCnt, 0, "CAS_LATE_CNT");
      env.expect_counter(c, AddrCasIndexErrCnt, 0, "CAS_INDEX_ERR_CNT");
      env.expect_counter(c, AddrCasMarkerLostCnt, 0, "CAS_MARKER_LOST_CNT");
      for (int b = 0; b < env.num_beam; b++)
        env.expect_counter(c, AddrCasIncompleteCnt + 18'(4 * b), 0, $sformatf("CAS_INCOMPLETE_CNT[%0d]", b));
    end
  endtask

  function longint now_u();
    return env.cycle;
  endfunction

  // Use case 2 across the chain: random weights, continuous stream, bit-exact, latency
  task automatic bitexact();
    longint swap;
    longint finish_u;
    bit all_16;
    start(-1);
    check_links();
    swap = 0;
    env.load_weights(swap);
    for (int c = 0; c < env.num_chips; c++) env.clear_cascade(c);
    finish_u = now_u() + 3000;
    env.wait_u(finish_u);
    for (int c = 0; c < env.num_chips; c++) begin
      expect_clean(c);
      env.check(env.chips[c].checked > 2000 && env.chips[c].nonzero > 2000, $sformatf(
                "chip %0d: only %0d beats checked, %0d not zero", c, env.chips[c].checked,
                env.chips[c].nonzero));
    end
    all_16 = 1;
    for (int k = 1; k < env.num_chips; k++) if (env.hop_latency[k] != 16) all_16 = 0;
    ndb_log::info($sformatf("latency of the last chip %0d clocks, of the first %0d", env.last().latency,
                            env.chips[0].latency));
    if (env.num_chips == 4 && all_16)
      env.check(env.last().latency <= CasLatencyLimit, $sformatf(
                "cascade latency %0d clocks over the limit of %0d", env.last().latency, CasLatencyLimit));
    env.check(env.chips[0].latency <= LatencyLimit, $sformatf(
              "first chip latency %0d over the standalone limit %0d", env.chips[0].latency, LatencyLimit));
  endtask

  // ROLE and CAS_LAG change only in soft reset, and the link outputs stay zero in standalone
  task automatic roles();
    int delay[MaxChips];
    logic [17:0] record_counters[$];
    logic [31:0] data;
    bit err;
    record_counters = '{
        AddrCasRecDropCnt,
        AddrCasStaleCnt,
        AddrCasDisagreeCnt,
        AddrCasMergeTimeoutCnt,
        AddrCasLateUpdateCnt,
        AddrCasHoldTimeoutCnt,
        AddrCasFaultCnt
    };
    foreach (delay[c]) delay[c] = 0;
    env.power_on(delay);
    for (int c = 0; c < env.num_chips; c++) begin
      ndb_cas_chip chip;
      chip = env.chips[c];
      chip.apb.expect_read(AddrCasCtrl, 0, "CAS_CTRL at reset");
      chip.apb.expect_read(AddrCasLag, 0, "CAS_LAG at reset");
      chip.apb.expect_read(AddrCasStatus, 0, "CAS_STATUS at reset");
      chip.apb.expect_read(AddrCasOffsetLo, 0, "CAS_OFFSET_LO at reset");
      chip.apb.expect_read(AddrCasOffsetHi, 0, "CAS_OFFSET_HI at reset");
      chip.apb.expect_read(AddrCasAlignCnt, 0, "CAS_ALIGN_CNT at reset");

      chip.apb.write(AddrCasCtrl, 32'(RoleMiddle), err);
      env.check(err, $sformatf("chip %0d: ROLE write outside soft reset completed without PSLVERR", c));
      chip.apb.expect_read(AddrCasCtrl, 0, "CAS_CTRL after a rejected write");
      chip.apb.write(AddrCasCtrl, 32'(RoleStandalone), err);
      env.check(!err, $sformatf("chip %0d: write of the ROLE held got PSLVERR", c));
      chip.apb.write(AddrCasLag, 32'd40, err);
      env.check(err, $sformatf("chip %0d: CAS_LAG write outside soft reset completed without PSLVERR", c));
      chip.apb.expect_read(AddrCasLag, 0, "CAS_LAG after a rejected write");

      chip.soft_reset(1);
      chip.apb.write(AddrCasCtrl, 32'(RoleLast), err);
      env.check(!err, $sformatf("chip %0d: ROLE write in soft reset got PSLVERR", c));
      chip.apb.write(AddrCasLag, 32'd127, err);
      env.check(!err, $sformatf("chip %0d: CAS_LAG write in soft reset got PSLVERR", c));
      chip.apb.expect_read(AddrCasCtrl, RoleLast, "CAS_CTRL written in soft reset");
      chip.apb.expect_read(AddrCasLag, 127, "CAS_LAG written in soft reset");
      chip.soft_reset(0);
      chip.apb.write(AddrCasCtrl, 32'(RoleFirst), err);
      env.check(err, $sformatf("chip %0d: ROLE change after the soft reset completed without PSLVERR", c));
      chip.apb.expect_read(AddrCasCtrl, RoleLast, "CAS_CTRL after a rejected write");
      chip.apb.write(AddrCasCtrl, 32'(RoleLast), err);
      env.check(!err, $sformatf("chip %0d: write of the ROLE held got PSLVERR", c));

      // record timing, also only in soft reset, and kept through it
      chip.apb.expect_read(AddrCasApplyLead, 96, "CAS_APPLY_LEAD at reset");
      chip.apb.expect_read(AddrCasTimeout, 32'h00E0_0070, "CAS_TIMEOUT at reset");
      chip.apb.write(AddrCasApplyLead, 32'd80, err);
      env.check(err, $sformatf("chip %0d: CAS_APPLY_LEAD change outside soft reset completed without PSLVERR", c));
      chip.apb.write(AddrCasTimeout, 32'h00E0_0068, err);
      env.check(err, $sformatf("chip %0d: CAS_TIMEOUT change outside soft reset completed without PSLVERR", c));
      chip.apb.expect_read(AddrCasApplyLead, 96, "CAS_APPLY_LEAD after a rejected write");
      chip.apb.expect_read(AddrCasTimeout, 32'h00E0_0070, "CAS_TIMEOUT after a rejected write");
      chip.soft_reset(1);
      chip.apb.write(AddrCasApplyLead, 32'd80, err);
      env.check(!err, $sformatf("chip %0d: CAS_APPLY_LEAD write in soft reset got PSLVERR", c));
      chip.apb.write(AddrCasTimeout, 32'h00F0_0068, err);
      env.check(!err, $sformatf("chip %0d: CAS_TIMEOUT write in soft reset got PSLVERR", c));
      chip.soft_reset(0);
      chip.apb.expect_read(AddrCasApplyLead, 80, "CAS_APPLY_LEAD after the soft reset");
      chip.apb.expect_read(AddrCasTimeout, 32'h00F0_0068, "CAS_TIMEOUT after the soft reset");
      chip.apb.write(AddrCasTimeout, 32'h00F0_0068, err);
      env.check(!err, $sformatf("chip %0d: write of the CAS_TIMEOUT held got PSLVERR", c));

      // record counters read zero, and a write clears them
      foreach (record_counters[i]) begin
        chip.apb.expect_read(record_counters[i], 0, $sformatf("record counter 0x%05h at reset",
                                                             record_counters[i]));
        chip.apb.write(record_counters[i], 32'hFFFF_FFFF, err);
        env.check(!err, $sformatf("chip %0d: write of the counter at 0x%05h got PSLVERR", c,
                                  record_counters[i]));
        chip.apb.expect_read(record_counters[i], 0, $sformatf("record counter 0x%05h after a write",
                                                             record_counters[i]));
      end
      chip.apb.read(AddrCasFaultCnt + 18'h4, data, err);
      env.check(err, "read past CAS_FAULT_CNT completed without PSLVERR");
      if (env.num_beam < 4) begin
        chip.apb.read(AddrCasIncompleteCnt + 18'(4 * env.num_beam), data, err);
        env.check(err, "CAS_INCOMPLETE_CNT of an absent beam is mapped");
      end
    end

    // standalone and last roles drive nothing on cas_out, standalone nothing on ret_out
    env.chips[0].soft_reset(1);
    env.chips[0].apb.wr(AddrCasCtrl, RoleStandalone);
    env.chips[0].soft_reset(0);
    repeat (3 * FramePeriod) begin
      env.clocks(1);
      for (int c = 0; c < env.num_chips; c++) begin
        virtual ndb_link_tb_if link;
        link = env.chips[c].link_vif;
        if (link.out_valid !== 1'b0 || link.out_rec_valid !== 1'b0 || link.out_index !== '0 ||
            link.out_data !== '0 || link.out_marker !== 1'b0)
          ndb_log::error($sformatf("chip %0d: cas_out not zero in role %0d", c, c == 0 ? 0 : 3));
        if (c == 0 && (link.ret_out_valid !== 1'b0 || link.ret_out_rec !== '0))
          ndb_log::error("chip 0: ret_out not zero in standalone");
      end
    end
  endtask

  // An access in the first clock after rst_n and after a soft reset ends
  task automatic first_access();
    int delay[MaxChips];
    logic [31:0] data;
    bit err;
    foreach (delay[c]) delay[c] = 0;
    env.power_on(delay);
    for (int c = 0; c < env.num_chips; c++) begin
      ndb_cas_chip chip;
      chip = env.chips[c];
      chip.soft_reset(1);
      chip.apb.wr(AddrCasCtrl, RoleMiddle);
      chip.apb.wr(AddrCasLag, 9);
      chip.apb.wr(AddrCasApplyLead, 120);
      chip.apb.wr(AddrCasTimeout, 32'h0100_0090);
      chip.soft_reset(0);

      // back to back with the CTRL write that ended the soft reset
      chip.apb.write(AddrCasLag, 32'd10, err);
      env.check(err, $sformatf("chip %0d: CAS_LAG write in the first clock after the soft reset accepted", c));
      chip.apb.expect_read(AddrCasLag, 9, "CAS_LAG after a write in the first clock after soft reset");
      chip.apb.expect_read(AddrCasApplyLead, 120, "CAS_APPLY_LEAD written in soft reset");
      chip.apb.expect_read(AddrCasTimeout, 32'h0100_0090, "CAS_TIMEOUT written in soft reset");

      // rst_n, then a read started in the first clock after the release
      chip.lane_vif.rst_n = 1'b0;
      env.clocks(5);
      chip.lane_vif.rst_n = 1'b1;
      chip.apb.read(AddrCasCtrl, data, err, 8);
      env.check(!err && data == 0, $sformatf(
                "chip %0d: CAS_CTRL read in the first clock after rst_n gave %h err %0b", c, data, err));
      chip.apb.read(AddrCasLag, data, err);
      env.check(!err && data == 0, $sformatf("chip %0d: CAS_LAG after rst_n %h", c, data));
      chip.apb.read(AddrCasApplyLead, data, err);
      env.check(!err && data == 96, $sformatf("chip %0d: CAS_APPLY_LEAD after rst_n %h", c, data));
      chip.apb.read(AddrCasTimeout, data, err);
      env.check(!err && data == 32'h00E0_0070, $sformatf("chip %0d: CAS_TIMEOUT after rst_n %h", c,
                                                         data));
    end
  endtask

  // Expected counts of one link error on hop k, and the beats it leaves incomplete
  task automatic expect_error(string name, int k, longint missing, longint late, longint index,
                              longint marker, longint first_u, longint count,
                              longint downstream_missing);
    for (int c = 0; c < env.num_chips; c++) begin
      bit set;
      logic [31:0] status;
      longint expect_missing;
      longint expect_incomplete;
      if (c < k) begin
        expect_clean(c);
        continue;
      end
      expect_missing = c == k ? missing : downstream_missing;
      expect_incomplete = count;
      env.expect_counter(c, AddrCasMissingCnt, expect_missing, {name, ": CAS_MISSING_CNT"});
      env.expect_counter(c, AddrCasLateCnt, c == k ? late : 0, {name, ": CAS_LATE_CNT"});
      env.expect_counter(c, AddrCasIndexErrCnt, c == k ? index : 0, {name, ": CAS_INDEX_ERR_CNT"});
      env.expect_counter(c, AddrCasMarkerLostCnt, c == k ? marker : 0, {name, ": CAS_MARKER_LOST_CNT"});
      env.expect_counter(c, AddrCasAlignCnt, c == k && (index + marker) > 0 ? 1 : 0, {name, ": CAS_ALIGN_CNT"});
      for (int b = 0; b < env.num_beam; b++)
        env.expect_counter(c, AddrCasIncompleteCnt + 18'(4 * b), expect_incomplete,
                           $sformatf("%s: CAS_INCOMPLETE_CNT[%0d]", name, b));
      env.chips[c].apb.rd(AddrIrqStatus, status);
      env.check(status[IrqStatusCasLinkErrLsb], $sformatf("chip %0d %s: IRQ_STATUS.CAS_LINK_ERR not set",
                                                          c, name));
      env.check(env.chips[c].apb_vif.irq, $sformatf("chip %0d %s: irq low with the cascade enable set",
                                                   c, name));
      env.check(env.chips[c].incomplete_u.size() == count, $sformatf(
                "chip %0d %s: %0d beats flagged incomplete, expected %0d", c, name,
                env.chips[c].incomplete_u.size(), count));
      if (env.chips[c].incomplete_u.size() > 0)
        env.check(env.chips[c].incomplete_u[0] == first_u, $sformatf(
                  "chip %0d %s: first incomplete beat at %0d, expected %0d", c, name,
                  env.chips[c].incomplete_u[0], first_u));
    end
  endtask

  task automatic link_errors();
    int k;
    longint u;
    longint frame;
    ndb_cas_link link;
    start(16, 1);
    check_links();
    u = 0;
    env.load_weights(u);
    k = env.num_chips == 2 ? 1 : 2;
    link = env.links[k];
    for (int c = 0; c < env.num_chips; c++)
      env.chips[c].apb.wr(AddrIrqEnable, 32'(1) << IrqStatusCasLinkErrLsb);

    // dropped beat
    for (int c = 0; c < env.num_chips; c++) env.clear_cascade(c);
    u = env.next_frame(now_u()) + 100;
    link.drop[env.chips[k-1].index_of(u)] = 1;
    env.wait_u(u + 200);
    expect_error("dropped beat", k, 1, 0, 0, 0, u, 1, 1);
    link.clear_faults();

    // late beat, which also displaces the beat in the slot it takes
    for (int c = 0; c < env.num_chips; c++) env.clear_cascade(c);
    u = env.next_frame(now_u()) + 100;
    link.delay[env.chips[k-1].index_of(u)] = ElasticDepth + 2;
    env.wait_u(u + 200);
    expect_error("late beat", k, 2, 1, 0, 0, u, 2, 2);
    env.check(link.displaced == 1, $sformatf("late beat displaced %0d beats", link.displaced));
    link.clear_faults();

    // index error: unaligned until the next frame marker
    for (int c = 0; c < env.num_chips; c++) env.clear_cascade(c);
    u = env.next_frame(now_u()) + 100;
    frame = env.next_frame(u);
    link.corrupt[env.chips[k-1].index_of(u)] = 64'h0000_0100_0000_0000;
    env.wait_u(frame + 200);
    expect_error("index error", k, 0, 0, 1, 0, u, frame - u, frame - u);
    link.clear_faults();

    // lost frame marker: one frame unaligned, then realigned at 16 clocks of hop latency
    for (int c = 0; c < env.num_chips; c++) env.clear_cascade(c);
    u = env.next_frame(now_u() + 100);
    link.unmark[env.chips[k-1].index_of(u)] = 1;
    env.wait_u(u + FramePeriod + 200);
    expect_error("lost marker", k, 0, 0, 0, 1, u, FramePeriod, FramePeriod);
    link.clear_faults();
    check_links();

    // every hop has 16 clocks here, so the cascade latency limit applies to four chips
    ndb_log::info($sformatf("latency of the last chip %0d clocks with 16-clock hops", env.last().latency));
    if (env.num_chips == 4)
      env.check(env.last().latency <= CasLatencyLimit, $sformatf(
                "cascade latency %0d clocks over the limit of %0d", env.last().latency, CasLatencyLimit));
  endtask

  // Beats ahead of their local beat on a hop with CAS_LAG 0, sorted in their
  // clock of arrival
  task automatic early_beats();
    int k;
    longint u;
    longint frame_index;
    longint offset;
    longint moved;
    longint late;
    bit aligned;
    bit lag_valid;
    int measured;
    ndb_cas_link link;
    start(0, 1);
    check_links();
    u = 0;
    env.load_weights(u);
    k = 1;
    link = env.links[k];
    env.check(env.chips[k].lag == 0, $sformatf("chip %0d: CAS_LAG %0d, expected 0", k, env.chips[k].lag));
    for (int c = 0; c < env.num_chips; c++)
      env.chips[c].apb.wr(AddrIrqEnable, 32'(1) << IrqStatusCasLinkErrLsb);

    // A beat with the index of the beat 2 clocks behind it is on time at a lag
    // of -2 and stored. That beat overwrites it, and the beat's own instant
    // counts as missing.
    for (int c = 0; c < env.num_chips; c++) env.clear_cascade(c);
    u = env.next_frame(now_u() + 100) + 100;
    link.corrupt[env.chips[k-1].index_of(u)] = env.chips[k-1].index_of(u) ^
        env.chips[k-1].index_of(u + 2);
    env.wait_u(u + 200);
    expect_error("early beat", k, 1, 0, 0, 0, u, 1, 1);
    link.clear_faults();

    // The beat 3 clocks before the marked one carries the marked beat's index,
    // so it is on time at a lag of -3 without the marker. The link unaligns at
    // that beat and aligns again at the marked beat.
    for (int c = 0; c < env.num_chips; c++) env.clear_cascade(c);
    u = env.next_frame(now_u() + 100);
    frame_index = env.chips[k-1].index_of(u);
    link.corrupt[env.chips[k-1].index_of(u-3)] = env.chips[k-1].index_of(u - 3) ^ frame_index;
    env.wait_u(u + 200);
    expect_error("early beat without its marker", k, 0, 0, 0, 1, u - 3, 3, 3);
    link.clear_faults();
    check_links();

    // The same early beat, and the marked beat 2 clocks late with the index of
    // the beat 2 clocks after it. The link is unaligned when the marked beat
    // arrives, so it is paired at a lag of 2 and counts no second loss, and the
    // link stays unaligned until the next frame.
    for (int c = 0; c < env.num_chips; c++) env.clear_cascade(c);
    u = env.next_frame(now_u() + 100);
    frame_index = env.chips[k-1].index_of(u);
    link.corrupt[env.chips[k-1].index_of(u-3)] = env.chips[k-1].index_of(u - 3) ^ frame_index;
    link.corrupt[frame_index] = frame_index ^ env.chips[k-1].index_of(u + 2);
    link.delay[frame_index] = 2;
    env.wait_u(u + FramePeriod + 200);
    expect_error("early beat and a marked beat", k, 0, 0, 0, 1, u - 3, FramePeriod + 3,
                 FramePeriod + 3);
    link.clear_faults();
    check_links();

    // The marked beat 2 clocks ahead: marker lost, then paired in the same
    // clock with the local frame, which moves the offset by 4
    for (int c = 0; c < env.num_chips; c++) env.clear_cascade(c);
    env.chips[k].read_offset(offset);
    u = env.next_frame(now_u() + 100);
    frame_index = env.chips[k-1].index_of(u);
    link.corrupt[frame_index] = frame_index ^ (frame_index + 4);
    env.wait_u(u + 200);
    env.expect_counter(k, AddrCasMarkerLostCnt, 1, "marked beat ahead: CAS_MARKER_LOST_CNT");
    env.expect_counter(k, AddrCasIndexErrCnt, 0, "marked beat ahead: CAS_INDEX_ERR_CNT");
    env.expect_counter(k, AddrCasAlignCnt, 1, "marked beat ahead: CAS_ALIGN_CNT");
    env.chips[k].read_offset(moved);
    env.check(moved == offset + 4, $sformatf("marked beat ahead: CAS_OFFSET %0d, expected %0d", moved,
                                             offset + 4));
    env.chips[k].read_status(aligned, lag_valid, measured);
    env.check(aligned && lag_valid && measured == 0, $sformatf(
              "marked beat ahead: aligned %0b, lag valid %0b, lag %0d", aligned, lag_valid, measured));

    // Every later beat now belongs to the instant before its own and is late
    env.chips[k].read_counter(AddrCasLateCnt, late);
    env.check(late >= 150, $sformatf("marked beat ahead: %0d late beats after the realignment", late));
    link.clear_faults();
  endtask

  // Records at a middle chip in a known state: a well-formed record alone
  // times out at every merge and comes back as a void update, and damaged
  // records are counted and go no further
  task automatic records();
    int k;
    int merge;
    int lead;
    int drops;
    longint offsets[MaxChips];
    longint at;
    longint index;
    logic [31:0] data;
    logic [27:0] snap;
    logic [27:0] snaps[$];
    logic [31:0] words[$];
    if (env.num_chips < 4) begin
      ndb_log::error("cas_records needs two middle chips, four chips");
      return;
    end
    start(-1, 1);
    k = 1;
    for (int c = 0; c < env.num_chips; c++) begin
      env.clear_cascade(c);
      clear_record_counts(c);
    end
    for (int c = 1; c < env.num_chips; c++) env.chips[c].read_offset(offsets[c]);
    env.chips[k].apb.rd(AddrCasTimeout, data);
    merge = int'(data[CasTimeoutMergeLsb+:CasTimeoutMergeWidth]);
    env.chips[env.num_chips-1].apb.rd(AddrCasApplyLead, data);
    lead = int'(data[CasApplyLeadLeadLsb+:CasApplyLeadLeadWidth]);
    for (int c = 1; c < env.num_chips; c++) begin
      env.links[c].rec_seen.delete();
      env.links[c].rec_seen_at.delete();
      env.links[c].ret_seen.delete();
      env.links[c].ret_seen_at.delete();
    end

    // a frozen record of beam 0 from the first chip, alone at the middle
    // chip's merge: it leaves as a time-out void after CAS_TIMEOUT.MERGE,
    // every later merge times out too, and the last chip sends a void update
    snap = 28'(env.rng.next());
    snaps.push_back(snap);
    at = env.cycle + 20;
    words = contribution(0, 1, snap);
    for (int i = 0; i < 8; i++) put_rec(k, at + i, {3'(i), words[i][28:0]});
    env.clocks(20 + 8 + env.num_chips * (merge + 40) + 2 * lead + 200);
    for (int c = k + 1; c < env.num_chips; c++) begin
      logic [27:0] own_snap;
      longint first_sent;
      own_snap = snap;
      for (int j = 1; j < c; j++) own_snap -= 28'(offsets[j]);
      check_contribution(c, 0, 8, 0, 28'h1C, own_snap, "time-out void of a record alone");
      if (env.links[c].rec_seen_at.size() > 0 && c == k + 1) begin
        first_sent = env.links[c].rec_seen_at[0] - env.hop_latency[c];
        env.check(first_sent >= at + 7 + merge, $sformatf(
                  "chip %0d sent the time-out void in clock %0d, the record was complete in %0d and MERGE is %0d",
                  k, first_sent, at + 7, merge));
      end
    end
    check_update(snap, lead, 1, "void update of the time-out void");
    for (int c = 0; c < env.num_chips; c++) begin
      env.expect_counter(c, AddrCasMergeTimeoutCnt, c >= k ? 1 : 0, "CAS_MERGE_TIMEOUT_CNT after a record alone");
      env.expect_counter(c, AddrCasRecDropCnt, 0, "CAS_REC_DROP_CNT after a well-formed record");
      env.expect_counter(c, AddrCasSeqErrCnt, 0, "CAS_SEQ_ERR_CNT after a well-formed record");
      env.expect_counter(c, AddrCasRetSeqErrCnt, 0, "CAS_RET_SEQ_ERR_CNT after a well-formed record");
      env.expect_counter(c, AddrCasFaultCnt, 0, "CAS_FAULT_CNT after a void");
    end

    // damaged records at the middle chip's input, numbered on from word 8
    for (int c = 1; c < env.num_chips; c++) begin
      env.links[c].rec_seen.delete();
      env.links[c].rec_seen_at.delete();
      env.links[c].ret_seen.delete();
      env.links[c].ret_seen_at.delete();
    end
    at = env.cycle + 20;
    drops = 0;

    // a clock without a word before the last word
    words = contribution(0, 1, 28'(env.rng.next()));
    for (int i = 0; i < 7; i++) put_rec(k, at + i, {3'(8 + i), words[i][28:0]});
    drops++;
    at += 40;

    // a START word before the record is complete, then a whole record,
    // whose key must come after the first record's to pass the stale check
    words = contribution(0, 1, 28'(env.rng.next()));
    for (int i = 0; i < 4; i++) put_rec(k, at + i, {3'(15 + i), words[i][28:0]});
    snap = snaps[0] + 28'(2 * env.rng.range(1024, 4096));
    snaps.push_back(snap);
    words = contribution(0, 1, snap);
    for (int i = 0; i < 8; i++) put_rec(k, at + 4 + i, {3'(19 + i), words[i][28:0]});
    drops++;
    at += 40;

    // the last word out of sequence
    words = contribution(0, 1, 28'(env.rng.next()));
    for (int i = 0; i < 8; i++) put_rec(k, at + i, {3'(i == 7 ? 27 + i + 1 : 27 + i), words[i][28:0]});
    drops++;
    at += 40;

    // a word outside any record, in sequence
    put_rec(k, at, {3'(27 + 8 + 1), 1'b0, 28'h0ABCDEF});
    drops++;
    at += 40;
    env.clocks(int'(at - env.cycle) + env.num_chips * (merge + 40) + 2 * lead + 200);

    env.expect_counter(k, AddrCasRecDropCnt, drops, "CAS_REC_DROP_CNT after damaged records");
    env.expect_counter(k, AddrCasSeqErrCnt, 1, "CAS_SEQ_ERR_CNT after a word out of sequence");
    for (int c = k + 1; c < env.num_chips; c++) begin
      logic [27:0] own_snap;
      own_snap = snap;
      for (int j = 1; j < c; j++) own_snap -= 28'(offsets[j]);
      check_contribution(c, 0, 8, 8, 28'h1C, own_snap, "the whole record after the damaged one");
      env.expect_counter(c, AddrCasRecDropCnt, 0, "CAS_REC_DROP_CNT after the middle chip");
      env.expect_counter(c, AddrCasSeqErrCnt, 0, "CAS_SEQ_ERR_CNT after the middle chip");
    end
    check_update(snap, lead, 1, "void update after the damaged records");

    // a well-formed record whose key is not after the last pop is stale
    for (int c = 1; c < env.num_chips; c++) begin
      env.links[c].rec_seen.delete();
      env.links[c].rec_seen_at.delete();
    end
    words = contribution(0, 1, snaps[1] - 28'(2 * 512));
    at = env.cycle + 20;
    for (int i = 0; i < 8; i++) put_rec(k, at + i, {3'(37 + i), words[i][28:0]});
    env.clocks(20 + 8 + merge + 200);
    env.expect_counter(k, AddrCasStaleCnt, 1, "CAS_STALE_CNT after a record before the last pop");
    env.expect_counter(k, AddrCasRecDropCnt, drops, "CAS_REC_DROP_CNT after a stale record");
    env.check(env.links[k+1].rec_seen.size() == 0, $sformatf("a stale record: chip %0d sent %0d words on", k,
                                                             env.links[k+1].rec_seen.size()));

    // an update record put on the middle chip's return input matches no
    // held pass, and every hop above adds its CAS_OFFSET to its indices
    for (int c = 1; c < env.num_chips; c++) begin
      env.links[c].ret_seen.delete();
      env.links[c].ret_seen_at.delete();
    end
    snap = 28'(env.rng.next());
    env.chips[k+1].apb.rd64(AddrIndexLo, index);
    words = update_words(1, 0, snap, 28'(index + 2 * 4000));
    begin
      logic [27:0] first_snap;
      logic [27:0] first_apply;
      int next_seq;
      next_seq = env.links[k+2].ret_total;
      at = env.cycle + 20;
      for (int i = 0; i < 5; i++) put_ret(k + 1, at + i, {3'(next_seq + i), words[i][28:0]});
      env.clocks(200);
      first_snap = snap;
      first_apply = 28'(index + 2 * 4000);
      for (int j = 1; j <= k + 1; j++) begin
        first_snap += 28'(offsets[j]);
        first_apply += 28'(offsets[j]);
      end
      check_update_at(0, 1, first_snap, first_apply, "update record put on the middle chip's return input");
    end
    for (int c = 0; c < env.num_chips; c++) begin
      env.expect_counter(c, AddrCasRetSeqErrCnt, 0, "CAS_RET_SEQ_ERR_CNT after the return records");
      env.expect_counter(c, AddrCasLateUpdateCnt, 0, "CAS_LATE_UPDATE_CNT after an update for no pass");
    end
  endtask

  task automatic clear_record_counts(int c);
    env.chips[c].apb.wr(AddrCasRecDropCnt, 0);
    env.chips[c].apb.wr(AddrCasStaleCnt, 0);
    env.chips[c].apb.wr(AddrCasDisagreeCnt, 0);
    env.chips[c].apb.wr(AddrCasMergeTimeoutCnt, 0);
    env.chips[c].apb.wr(AddrCasLateUpdateCnt, 0);
    env.chips[c].apb.wr(AddrCasHoldTimeoutCnt, 0);
    env.chips[c].apb.wr(AddrCasFaultCnt, 0);
  endtask

  // Words of a void contribution record, START in bit 28
  function automatic words_t contribution(int beam, bit frozen, logic [27:0] snap);
    words_t words;
    words = '{8{32'h0}};
    words[0] = 32'h1000_0000 | 32'(beam) | 32'(1 << 2) | (frozen ? 32'(1 << 3) : 32'h0);
    words[1] = {4'h0, snap};
    return words;
  endfunction

  function automatic words_t update_words(bit is_void, int beam, logic [27:0] snap, logic [27:0] apply);
    words_t words;
    words = '{5{32'h0}};
    words[0] = 32'h1000_0000 | 32'(beam) | (is_void ? 32'(1 << 2) : 32'h0);
    words[1] = {4'h0, snap};
    words[2] = {4'h0, apply};
    return words;
  endfunction

  // The words that reached chip c on cas_in_rec since the last clear: one
  // record of count words in consecutive clocks, numbered on from seq
  task automatic check_contribution(int c, int from, int count, int seq, logic [27:0] word0,
                                    logic [27:0] snap, string what);
    env.check(env.links[c].rec_seen.size() == from + count, $sformatf(
              "%s: %0d words reached chip %0d, expected %0d", what, env.links[c].rec_seen.size(), c,
              from + count));
    if (env.links[c].rec_seen.size() < from + count) return;
    for (int i = 0; i < count; i++) begin
      logic [31:0] word;
      logic [31:0] expected;
      word = env.links[c].rec_seen[from+i];
      expected = i == 0 ? {3'(seq + i), 1'b1, word0} : i == 1 ? {3'(seq + i), 1'b0, snap} : {3'(seq + i), 29'h0};
      env.check(word == expected, $sformatf("%s: word %0d at chip %0d 0x%08h, expected 0x%08h", what, i, c, word,
                                            expected));
      if (i > 0)
        env.check(env.links[c].rec_seen_at[from+i] == env.links[c].rec_seen_at[from+i-1] + 1, $sformatf(
                  "%s: word %0d at chip %0d not in the clock after word %0d", what, i, c, i - 1));
    end
  endtask

  // The update record that reached the first chip last: void, snapshot and
  // an apply index at most 2 CAS_APPLY_LEAD ahead of the first chip's index
  task automatic check_update(logic [27:0] snap, int lead, bit is_void, string what);
    int n;
    logic [27:0] apply;
    logic [27:0] ahead;
    n = env.links[1].ret_seen.size();
    env.check(n >= 5, $sformatf("%s: %0d return words reached the first chip", what, n));
    if (n < 5) return;
    apply = env.links[1].ret_seen[n-3][27:0];
    check_update_at(n - 5, is_void, snap, apply, what);
    ahead = apply - 28'(env.chips[0].index_of(env.links[1].ret_seen_at[n-1]));
    env.check(ahead > 0 && ahead <= 28'(2 * lead), $sformatf(
              "%s: APPLY %0d samples ahead of the first chip's index when the record arrived, CAS_APPLY_LEAD %0d",
              what, ahead, lead));
  endtask

  task automatic check_update_at(int from, bit is_void, logic [27:0] snap, logic [27:0] apply, string what);
    logic [31:0] expected[5];
    if (env.links[1].ret_seen.size() < from + 5) begin
      ndb_log::error($sformatf("%s: only %0d return words reached the first chip", what,
                               env.links[1].ret_seen.size()));
      return;
    end
    expected = '{{4'h1, 28'(is_void ? 4 : 0)}, {4'h0, snap}, {4'h0, apply}, 32'h0, 32'h0};
    for (int i = 0; i < 5; i++) begin
      logic [31:0] word;
      word = env.links[1].ret_seen[from+i];
      if (i > 0) begin
        env.check(word[31:29] == env.links[1].ret_seen[from+i-1][31:29] + 3'd1, $sformatf(
                  "%s: return word %0d out of sequence", what, i));
        env.check(env.links[1].ret_seen_at[from+i] == env.links[1].ret_seen_at[from+i-1] + 1, $sformatf(
                  "%s: return word %0d not in the clock after word %0d", what, i, i - 1));
      end
      env.check(word[28:0] == expected[i][28:0], $sformatf(
                "%s: return word %0d at the first chip 0x%08h, expected payload 0x%08h", what, i, word,
                expected[i]));
    end
  endtask

  // One chip's soft reset mid-stream: the others run on, it rejoins at the next marker
  task automatic soft_reset();
    int s;
    longint offsets[MaxChips];
    longint rejoin;
    longint reset_u;
    start(-1);
    reset_u = 0;
    env.load_weights(reset_u);
    s = env.num_chips == 2 ? 0 : 1;
    for (int k = 1; k < env.num_chips; k++) env.chips[k].read_offset(offsets[k]);
    for (int c = 0; c < env.num_chips; c++) env.clear_cascade(c);
    env.clocks(300);
    env.soft_reset_all(1 << s);
    reset_u = env.cycle;
    repeat (200) begin
      env.clocks(1);
      if (env.chips[s].link_vif.out_valid !== 1'b0 || env.chips[s].link_vif.out_rec_valid !== 1'b0 ||
          env.chips[s].link_vif.ret_out_valid !== 1'b0)
        ndb_log::error($sformatf("chip %0d: a link output valid during its soft reset", s));
    end
    env.release_all(1 << s, 0);
    rejoin = env.chips[s].ranges[$].start;
    env.wait_u(rejoin + 1000);

    for (int c = 0; c < env.num_chips; c++) begin
      if (c < s) begin
        expect_clean(c);
        continue;
      end
      if (c == s) begin
        env.check(env.chips[c].incomplete_u.size() == 0, $sformatf(
                  "chip %0d: beats flagged incomplete around its own soft reset", c));
        continue;
      end
      if (env.chips[c].incomplete_u.size() == 0) begin
        ndb_log::error($sformatf("chip %0d: no incomplete beats while chip %0d was in soft reset", c, s));
        continue;
      end
      env.check(env.chips[c].incomplete_u[$] == rejoin - 1, $sformatf(
                "chip %0d: last incomplete beat %0d, the chip in soft reset rejoined at %0d", c,
                env.chips[c].incomplete_u[$], rejoin));
      env.check(env.chips[c].incomplete_u[0] >= reset_u - 64 && env.chips[c].incomplete_u[0] <= reset_u,
                $sformatf("chip %0d: first incomplete beat %0d, soft reset at %0d", c,
                          env.chips[c].incomplete_u[0], reset_u));
      env.check(longint'(env.chips[c].incomplete_u.size()) == env.chips[c].incomplete_u[$] -
                env.chips[c].incomplete_u[0] + 1, $sformatf("chip %0d: incomplete beats not one run", c));
      for (int b = 0; b < env.num_beam; b++)
        env.expect_counter(c, AddrCasIncompleteCnt + 18'(4 * b), env.chips[c].incomplete_u.size(),
                           $sformatf("CAS_INCOMPLETE_CNT[%0d]", b));
      env.expect_counter(c, AddrCasMissingCnt, env.chips[c].incomplete_u.size(), "CAS_MISSING_CNT");
    end
    for (int k = 1; k < env.num_chips; k++) begin
      longint offset;
      env.chips[k].read_offset(offset);
      env.check(offset == offsets[k], $sformatf("chip %0d: CAS_OFFSET %0d after the soft reset, before %0d",
                                                k, offset, offsets[k]));
    end
    check_links();
  endtask

  // One chip's rst_n released 1 ms of samples (368,640 clocks) after the others
  task automatic late_release();
    int late;
    longint swap;
    late = env.num_chips == 2 ? 1 : 2;
    env.max_cycles = 500000;
    start(-1, 0, late, 368640);
    check_links();
    swap = 0;
    env.load_weights(swap);
    for (int c = 0; c < env.num_chips; c++) env.clear_cascade(c);
    env.wait_u(now_u() + 2000);
    for (int c = 0; c < env.num_chips; c++) expect_clean(c);
  endtask

  // rst_n of one chip mid-stream: the next chip sees one index error, realigns
  // on the reset chip's first marker beat and learns its new offset there
  task automatic reset_midstream();
    int r;
    longint swap;
    longint reset_u;
    longint rejoin;
    start(-1);
    swap = 0;
    env.load_weights(swap);
    env.wait_u(swap + 200);
    for (int c = 0; c < env.num_chips; c++) env.clear_cascade(c);
    r = env.num_chips == 2 ? 0 : 1;

    env.chips[r].lane_vif.rst_n = 1'b0;
    reset_u = env.cycle;
    env.stop_chip(r);
    env.clocks(100 + env.rng.range(0, 40));
    env.rejoin(r, rejoin);
    env.wait_u(rejoin + 1000);

    check_links();
    for (int c = 0; c < env.num_chips; c++) begin
      if (c < r) expect_clean(c);
      if (c != r + 1) continue;
      env.expect_counter(c, AddrCasIndexErrCnt, 1, "CAS_INDEX_ERR_CNT after the reset chip rejoined");
      env.expect_counter(c, AddrCasAlignCnt, 1, "CAS_ALIGN_CNT after the reset chip rejoined");
      env.expect_counter(c, AddrCasLateCnt, 0, "CAS_LATE_CNT");
      env.expect_counter(c, AddrCasMarkerLostCnt, 0, "CAS_MARKER_LOST_CNT");
      if (env.chips[c].incomplete_u.size() == 0) begin
        ndb_log::error($sformatf("chip %0d: no incomplete beats while chip %0d was in reset", c, r));
        continue;
      end
      env.check(env.chips[c].incomplete_u[$] == rejoin - 1, $sformatf(
                "chip %0d: last incomplete beat %0d, the reset chip rejoined at %0d", c,
                env.chips[c].incomplete_u[$], rejoin));
      env.check(env.chips[c].incomplete_u[0] >= reset_u - 64 && env.chips[c].incomplete_u[0] <= reset_u,
                $sformatf("chip %0d: first incomplete beat %0d, rst_n at %0d", c,
                          env.chips[c].incomplete_u[0], reset_u));
      env.check(longint'(env.chips[c].incomplete_u.size()) == env.chips[c].incomplete_u[$] -
                env.chips[c].incomplete_u[0] + 1, $sformatf("chip %0d: incomplete beats not one run", c));
      env.expect_counter(c, AddrCasMissingCnt, env.chips[c].incomplete_u.size(), "CAS_MISSING_CNT");
    end
  endtask

  // A bank swap for one instant on every chip changes the last chip's output on exactly that sample
  task automatic bank_swap();
    longint first;
    longint second;
    start(-1);
    for (int c = 0; c < env.num_chips; c++) env.clear_cascade(c);
    first = 0;
    env.load_weights(first);
    env.wait_u(first + 200);
    second = now_u() + 2000 + env.rng.range(0, 50);
    env.load_weights(second);
    env.wait_u(second + 500);
    for (int c = 0; c < env.num_chips; c++) begin
      longint expected[$];
      expected = '{first, second};
      expect_clean(c);
      env.check(env.chips[c].new_bank_u == expected, $sformatf(
                "chip %0d: new-bank flags at %p, expected %0d and %0d", c, env.chips[c].new_bank_u,
                first, second));
    end
  endtask

  // Nulls of a two-chip array with quantized optimum weights at the last chip's output
  task automatic null_depth();
    real angles[3];
    real freqs[3];
    real main_level;
    real worst;
    if (env.num_chips != 2 || env.num_elem != 16) begin
      ndb_log::error("cas_null needs two full-size chips");
      return;
    end
    angles = '{10.0, -30.0, 45.0};
    freqs = '{-200.0e6, 0.0, 200.0e6};
    hops(-1);
    begin
      int delay[MaxChips];
      foreach (delay[c]) delay[c] = 0;
      for (int b = 0; b < env.num_beam; b++) env.shift[b] = 20;
      env.power_on(delay);
      env.bring_up();
    end
    for (int c = 0; c < env.num_chips; c++) env.clear_cascade(c);
    ndb_cas_optimum(2 * env.num_elem);
    for (int c = 0; c < env.num_chips; c++) begin
      for (int k = 0; k < 4 * env.num_elem; k++) begin
        int word;
        word = ndb_cas_optimum_word(4 * env.num_elem * c + k);
        env.chips[c].apb.wr(WinWeightShadowBase + 18'(4 * k), 32'(word));
        ndb_cas_write_weight(c, 0, k, word);
      end
    end
    env.swap_all(now_u() + 200, 1);
    worst = 1000.0;
    foreach (freqs[f]) begin
      foreach (angles[a]) begin
        longint u0;
        real level;
        u0 = now_u() + 100;
        ndb_cas_tone(u0, angles[a], freqs[f], 1026.0);
        env.measure_u0 = u0 + 64;
        env.measure_u1 = u0 + 64 + 1024;
        ndb_cas_measure_clear(u0, freqs[f]);
        env.wait_u(env.measure_u1 + 10);
        level = ndb_cas_measured(0);
        if (a == 0) main_level = level;
        else begin
          real depth;
          depth = 20.0 * $log10(main_level / (level > 0.0 ? level : 1.0e-9));
          ndb_log::info($sformatf("null at %0.1f deg, %0.0f MHz: %0.1f dB below the main lobe", angles[a],
                                  freqs[f] / 1.0e6, depth));
          if (depth < worst) worst = depth;
        end
      end
    end
    ndb_log::info($sformatf("worst null %0.1f dB", worst));
    env.check(worst >= 50.0, $sformatf("null %0.1f dB, requirement 50 dB", worst));
    for (int c = 0; c < env.num_chips; c++) expect_clean(c);
  endtask

  // Record words put straight on chip c's ret_in or cas_in_rec in clock at
  function void put_ret(int c, longint at, logic [31:0] word);
    if (c == env.num_chips - 1) env.ret_inject[at] = word;
    else env.links[c+1].ret_at[at] = word;
  endfunction

  function void put_rec(int c, longint at, logic [31:0] word);
    if (c == 0) env.first_rec_at[at] = word;
    else env.links[c].rec_at[at] = word;
  endfunction

  task automatic expect_irq(int c, bit expected, string name);
    logic [31:0] status;
    env.chips[c].apb.rd(AddrIrqStatus, status);
    env.check(status[IrqStatusCasLinkErrLsb] == expected, $sformatf(
              "chip %0d %s: IRQ_STATUS.CAS_LINK_ERR %0b, expected %0b", c, name,
              status[IrqStatusCasLinkErrLsb], expected));
    env.check(env.chips[c].apb_vif.irq == expected, $sformatf("chip %0d %s: irq %0b, expected %0b", c,
                                                             name, env.chips[c].apb_vif.irq, expected));
  endtask

  // Beats too early for the elastic buffer on the hop after the first chip.
  // Its beats arrive at lag hop, and its CAS_LAG is cas_lag, up to 7 above,
  // so an arriving beat waits cas_lag - hop clocks for the adder. An index
  // moved on by ahead beats puts a beat at lag cas_lag - 8, one below the
  // on-time window.
  task automatic early(int hop, int cas_lag);
    int ahead;
    longint u;
    longint frame;
    longint offset;
    longint offset_before;
    ndb_cas_link link;
    env.lag_extra[1] = cas_lag - hop;
    start(hop, 1);
    check_links();
    u = 0;
    env.load_weights(u);
    link = env.links[1];
    ahead = hop - cas_lag + ElasticDepth;
    for (int c = 0; c < env.num_chips; c++)
      env.chips[c].apb.wr(AddrIrqEnable, 32'(1) << IrqStatusCasLinkErrLsb);
    ndb_log::info($sformatf("hop 1: latency %0d, CAS_LAG %0d, early beats %0d ahead at lag %0d", hop,
                            env.chips[1].lag, ahead, hop - ahead));

    // One early beat without the marker, at the edge of the window and 12
    // beats further on. Each is an index error, and the link stays
    // unaligned from it to the next marker.
    for (int far = 0; far < 2; far++) begin
      string name;
      name = far ? "early beat, 12 beats further" : "early beat";
      for (int c = 0; c < env.num_chips; c++) env.clear_cascade(c);
      u = env.next_frame(now_u()) + 100;
      frame = env.next_frame(u);
      link.advance[env.chips[0].index_of(u)] = 2 * (ahead + 12 * far);
      env.wait_u(frame + 200);
      expect_error(name, 1, 0, 0, 1, 0, u, frame - u, frame - u);
      link.clear_faults();
      check_links();
    end

    // The sender's index base moves on at a marker beat. That beat is early,
    // so the link unaligns and pairs it again in the same clock at the old
    // lag. Its offset is the new one, and no beat is lost.
    for (int c = 0; c < env.num_chips; c++) env.clear_cascade(c);
    env.chips[1].read_offset(offset_before);
    frame = env.next_frame(now_u() + 100);
    link.jump_from = env.chips[0].index_of(frame);
    link.jump = 2 * ahead;
    env.wait_u(frame + 1000);
    env.expect_counter(1, AddrCasIndexErrCnt, 1, "early marker beat: CAS_INDEX_ERR_CNT");
    env.expect_counter(1, AddrCasAlignCnt, 1, "early marker beat: CAS_ALIGN_CNT");
    env.expect_counter(1, AddrCasMissingCnt, 0, "early marker beat: CAS_MISSING_CNT");
    env.expect_counter(1, AddrCasLateCnt, 0, "early marker beat: CAS_LATE_CNT");
    env.expect_counter(1, AddrCasMarkerLostCnt, 0, "early marker beat: CAS_MARKER_LOST_CNT");
    for (int b = 0; b < env.num_beam; b++)
      env.expect_counter(1, AddrCasIncompleteCnt + 18'(4 * b), 0,
                         $sformatf("early marker beat: CAS_INCOMPLETE_CNT[%0d]", b));
    env.check(env.chips[1].incomplete_u.size() == 0, $sformatf(
              "chip 1 early marker beat: %0d beats flagged incomplete, the first at %0d",
              env.chips[1].incomplete_u.size(),
              env.chips[1].incomplete_u.size() ? env.chips[1].incomplete_u[0] : -1));
    expect_irq(1, 1, "early marker beat");
    env.chips[1].read_offset(offset);
    env.check(offset == offset_before + 2 * ahead, $sformatf(
              "chip 1: CAS_OFFSET %0d after the index jump, expected %0d", offset,
              offset_before + 2 * ahead));
    begin
      bit aligned;
      bit lag_valid;
      int measured;
      env.chips[1].read_status(aligned, lag_valid, measured);
      env.check(aligned && lag_valid && measured == hop, $sformatf(
                "chip 1 after the index jump: aligned %0b lag valid %0b lag %0d, hop latency %0d", aligned,
                lag_valid, measured, hop));
    end
    for (int c = 0; c < env.num_chips; c++) begin
      if (c == 1) continue;
      expect_clean(c);
      expect_irq(c, 0, "early marker beat on hop 1");
    end
  endtask

  // Random tready low on every chip's beam outputs. Each beam's holding
  // register is modelled, so every accepted beat has its stream position and
  // is compared with the chain model, and the drops are counted exactly.
  task automatic backpressure();
    longint swap;
    logic [31:0] drop_bits;
    start(-1);
    swap = 0;
    env.load_weights(swap);
    env.wait_u(swap + 100);
    drop_bits = 32'((1 << env.num_beam) - 1) << IrqStatusBeamDropLsb;
    for (int c = 0; c < env.num_chips; c++) begin
      env.clear_cascade(c);
      for (int b = 0; b < env.num_beam; b++) env.chips[c].apb.wr(AddrBeamDropCnt + 18'(4 * b), 0);
      env.chips[c].apb.wr(AddrIrqStatus, drop_bits);
      env.chips[c].apb.wr(AddrIrqEnable, drop_bits | (32'(1) << IrqStatusCasLinkErrLsb));
    end
    for (int c = 0; c < env.num_chips; c++) begin
      int percent;
      percent = env.rng.range(40, 90);
      ndb_log::info($sformatf("chip %0d: tready high in %0d%% of the clocks", c, percent));
      env.chips[c].start_holding(percent, longint'(env.rng.next()), env.cycle);
    end
    env.clocks(3000);
    for (int c = 0; c < env.num_chips; c++) env.chips[c].ready_percent = 100;
    env.clocks(100);

    for (int c = 0; c < env.num_chips; c++) begin
      logic [31:0] status;
      logic [31:0] dropped;
      dropped = '0;
      for (int b = 0; b < env.num_beam; b++) begin
        env.expect_counter(c, AddrBeamDropCnt + 18'(4 * b), env.chips[c].drops[b],
                           $sformatf("BEAM_DROP_CNT[%0d]", b));
        env.check(env.chips[c].drops[b] > 100, $sformatf("chip %0d beam %0d: only %0d beats dropped", c, b,
                                                         env.chips[c].drops[b]));
        if (env.chips[c].drops[b] > 0) dropped[IrqStatusBeamDropLsb+b] = 1'b1;
      end
      env.chips[c].apb.rd(AddrIrqStatus, status);
      env.check((status & drop_bits) == dropped, $sformatf(
                "chip %0d: IRQ_STATUS.BEAM_DROP 0x%0h, expected 0x%0h", c, status & drop_bits, dropped));
      env.check(!status[IrqStatusCasLinkErrLsb], $sformatf("chip %0d: IRQ_STATUS.CAS_LINK_ERR set", c));
      env.check(env.chips[c].apb_vif.irq == (dropped != 0), $sformatf("chip %0d: irq %0b", c,
                                                                      env.chips[c].apb_vif.irq));
      env.check(env.chips[c].checked > 1500, $sformatf("chip %0d: only %0d beats checked", c,
                                                       env.chips[c].checked));
      ndb_log::info($sformatf("chip %0d: %0d beats dropped on beam 0", c, env.chips[c].drops[0]));
      expect_clean(c);
    end
  endtask

  // Every link output of chip c zero
  function void expect_quiet_links(int c, string name);
    virtual ndb_link_tb_if link;
    link = env.chips[c].link_vif;
    if (link.out_valid !== 1'b0 || link.out_marker !== 1'b0 || link.out_index !== '0 ||
        link.out_data !== '0 || link.out_rec_valid !== 1'b0 || link.out_rec !== '0 ||
        link.ret_out_valid !== 1'b0 || link.ret_out_rec !== '0)
      ndb_log::error($sformatf("chip %0d: a link output not zero %s", c, name));
  endfunction

  // Record words on chip 1's ret_in and cas_in_rec in the last clock of its
  // soft reset, which takes nothing, and in the first clock after it, which
  // runs the sequence checks but takes no record before the rejoin point.
  // The soft reset ends with the CTRL write that completes in clock E, so
  // its last clock is E - 1.
  task automatic soft_reset_inputs();
    int k;
    bit middle;
    int merge;
    int lead;
    longint offsets[MaxChips];
    ndb_cas_chip chip;
    start(-1);
    k = 1;
    chip = env.chips[k];
    middle = chip.role == RoleMiddle;
    for (int c = 0; c < env.num_chips; c++) begin
      env.chips[c].apb.wr(AddrIrqEnable, 32'(1) << IrqStatusCasLinkErrLsb);
      env.clear_cascade(c);
      clear_record_counts(c);
    end
    for (int c = 1; c < env.num_chips; c++) env.chips[c].read_offset(offsets[c]);
    begin
      logic [31:0] data;
      chip.apb.rd(AddrCasTimeout, data);
      merge = int'(data[CasTimeoutMergeLsb+:CasTimeoutMergeWidth]);
      env.last().apb.rd(AddrCasApplyLead, data);
      lead = int'(data[CasApplyLeadLeadLsb+:CasApplyLeadLeadWidth]);
    end

    for (int round = 0; round < 2; round++) begin
      string name;
      longint stop;
      longint first_at;
      longint start_u;
      int drops;
      int rec_seq;
      int ret_seq;
      logic [27:0] snap;
      logic [31:0] words[$];
      name = round == 0 ? "word in the last clock of the soft reset" :
          "word in the first clock after the soft reset";
      env.clear_cascade(k);
      clear_record_counts(k);
      for (int c = k; c <= k + 1 && c < env.num_chips; c++) begin
        env.links[c].rec_seen.delete();
        env.links[c].rec_seen_at.delete();
        env.links[c].ret_seen.delete();
        env.links[c].ret_seen_at.delete();
      end

      // A middle chip's return words are numbered so that the update
      // records forwarded to it later follow on and count no sequence
      // error. A last chip drops every return word by its role, and the
      // specification gives no count for that drop, so the words put on
      // its ret_in carry no START.
      rec_seq = 1;
      ret_seq = middle ? env.links[k+2].ret_total + 2 : 1;

      env.soft_reset_all(1 << k);
      repeat (60) begin
        expect_quiet_links(k, "in soft reset");
        env.clocks(1);
      end
      while (env.cycle % FramePeriod < 64 || env.cycle % FramePeriod > FramePeriod - 128) begin
        expect_quiet_links(k, "in soft reset");
        env.clocks(1);
      end

      // the CTRL write is set up in the next clock, waits one and completes
      stop = env.cycle + 3;
      first_at = stop - 1 + round;

      // one START word in E - 1 or E, then a whole record from E + 6 whose
      // sequence numbers skip three after that word
      put_rec(k, first_at, {3'(rec_seq), 1'b1, 28'(16 * round + 1)});
      put_ret(k, first_at, {3'(ret_seq), middle, 28'(16 * round + 1)});
      words = contribution(0, 1, 28'(env.rng.next()));
      for (int i = 0; i < 8; i++) put_rec(k, stop + 6 + i, {3'(rec_seq + 4 + i), words[i][28:0]});
      words = update_words(1, 0, 28'(env.rng.next()), 28'(env.rng.next()));
      for (int i = 0; i < 5; i++)
        put_ret(k, stop + 6 + i, {3'(ret_seq + 4 + i), i == 0 && middle, words[i][27:0]});
      rec_seq += 12;
      ret_seq += 9;

      expect_quiet_links(k, "in soft reset");
      env.clocks(1);
      expect_quiet_links(k, "in the last clock of the soft reset");
      start_u = env.next_frame(env.cycle + 64);
      chip.soft_reset(0);
      env.check(chip.apb.last_done == stop, $sformatf("CTRL write completed in clock %0d, planned %0d",
                                                      chip.apb.last_done, stop));
      chip.start_range(start_u);
      chip.last_u = -1;
      env.clocks(40);

      // Before the rejoin point every START word counts one discarded
      // record and nothing is merged or sent. Only the word in E meets the
      // sequence check, so only then does the record count an error.
      drops = round == 1 ? 2 : 1;
      if (middle) drops *= 2;
      env.check(env.links[k].ret_seen.size() == 0, $sformatf(
                "%s: chip %0d sent %0d words on ret_out before its rejoin point", name, k,
                env.links[k].ret_seen.size()));
      if (middle)
        env.check(env.links[k+1].rec_seen.size() == 0, $sformatf(
                  "%s: chip %0d sent %0d words on cas_out_rec before its rejoin point", name, k,
                  env.links[k+1].rec_seen.size()));
      env.expect_counter(k, AddrCasSeqErrCnt, round, {name, ": CAS_SEQ_ERR_CNT"});
      env.expect_counter(k, AddrCasRetSeqErrCnt, round, {name, ": CAS_RET_SEQ_ERR_CNT"});
      env.expect_counter(k, AddrCasRecDropCnt, drops, {name, ": CAS_REC_DROP_CNT"});
      env.expect_counter(k, AddrCasMergeTimeoutCnt, 0, {name, ": CAS_MERGE_TIMEOUT_CNT"});
      expect_irq(k, 1, name);

      if (round == 1) begin
        longint rejoin_at;
        longint at;

        // The rejoin point is the clock in which stream position start_u
        // leaves the ingest, a few clocks after start_u, and the link
        // aligns one hop later. The words below keep well clear of both
        // and of the end of the return-link discard, 256 clocks on.
        rejoin_at = start_u;
        while (env.cycle < rejoin_at + 20) env.clocks(1);

        // an update record inside the return-link discard of a middle chip
        if (middle) begin
          words = update_words(1, 0, 28'(env.rng.next()), 28'(env.rng.next()));
          for (int i = 0; i < 5; i++) put_ret(k, rejoin_at + 40 + i, {3'(ret_seq + i), words[i][28:0]});
          ret_seq += 5;
          drops++;
        end

        // a frozen record after the rejoin point is taken, waits alone at
        // the merge and leaves as a time-out void, numbered from 0
        snap = 28'(env.rng.next());
        words = contribution(0, 1, snap);
        at = rejoin_at + 64;
        for (int i = 0; i < 8; i++) put_rec(k, at + i, {3'(rec_seq + i), words[i][28:0]});
        env.clocks(int'(at - env.cycle) + 8 + env.num_chips * (merge + 40) + 2 * lead + 200);
        if (middle)
          check_contribution(k + 1, 0, 8, 0, 28'h1C, snap - 28'(offsets[k]),
                             "time-out void of a record after the rejoin point");
        env.check(env.links[k].ret_seen.size() == 5, $sformatf(
                  "chip %0d sent %0d words on ret_out after its rejoin point, expected one update record",
                  k, env.links[k].ret_seen.size()));
        if (!middle && env.links[k].ret_seen.size() > 0)
          env.check(env.links[k].ret_seen[0][31:29] == 3'd0, $sformatf(
                    "chip %0d numbered its first return word %0d after the soft reset, expected 0", k,
                    env.links[k].ret_seen[0][31:29]));
        check_update(snap, lead, 1, "void update of a record taken after the rejoin point");
        env.expect_counter(k, AddrCasMergeTimeoutCnt, 1, "after the rejoin point: CAS_MERGE_TIMEOUT_CNT");

        // an update record on a middle chip's ret_in after the discard is
        // forwarded with its indices moved by CAS_OFFSET
        if (middle) begin
          longint index;
          logic [27:0] apply;
          int from;
          from = env.links[k].ret_seen.size();
          snap = 28'(env.rng.next());
          env.chips[k].apb.rd64(AddrIndexLo, index);
          apply = 28'(index + 2 * 4000);
          words = update_words(1, 0, snap, apply);
          at = env.cycle + 20;
          for (int i = 0; i < 5; i++) put_ret(k, at + i, {3'(ret_seq + 5 + i), words[i][28:0]});
          env.clocks(200);
          check_update_at(from, 1, snap + 28'(offsets[k]), apply + 28'(offsets[k]),
                          "update record on the middle chip's ret_in after the discard");
          env.check(env.links[k].ret_seen.size() == from + 5, $sformatf(
                    "chip %0d forwarded %0d return words after the discard, expected 5", k,
                    env.links[k].ret_seen.size() - from));
        end

        env.expect_counter(k, AddrCasSeqErrCnt, 1, "after the rejoin point: CAS_SEQ_ERR_CNT");
        env.expect_counter(k, AddrCasRetSeqErrCnt, 1, "after the rejoin point: CAS_RET_SEQ_ERR_CNT");
        env.expect_counter(k, AddrCasRecDropCnt, drops, "after the rejoin point: CAS_REC_DROP_CNT");
        for (int c = 0; c < env.num_chips; c++) begin
          if (c == k) continue;
          env.expect_counter(c, AddrCasRetSeqErrCnt, 0, "after the rejoin point: CAS_RET_SEQ_ERR_CNT");
          if (c > k) env.expect_counter(c, AddrCasSeqErrCnt, 0, "after the rejoin point: CAS_SEQ_ERR_CNT");
        end
      end
      env.wait_u(start_u + 200);
    end
  endtask

  // A return-link word out of sequence at the first chip, and words on its
  // cas_in_rec, which a first chip ignores
  task automatic first_ret_seq();
    longint at;
    int seqs[4];
    start(-1);
    for (int c = 0; c < env.num_chips; c++) begin
      env.clear_cascade(c);
      env.chips[c].apb.wr(AddrIrqEnable, 32'(1) << IrqStatusCasLinkErrLsb);
    end
    seqs = '{1, 2, 5, 6};
    at = env.cycle + 10;
    foreach (seqs[i]) begin
      put_ret(0, at + 3 * i, {3'(seqs[i]), 1'b1, 28'(i)});
      put_rec(0, at + 3 * i, {3'(seqs[i]), 1'b1, 28'(i)});
    end
    repeat (60) begin
      env.clocks(1);
      if (env.chips[0].link_vif.ret_out_valid !== 1'b0 || env.chips[0].link_vif.ret_out_rec !== '0)
        ndb_log::error("chip 0: ret_out not zero in the first role");
    end
    ndb_log::info($sformatf("first chip rule: %0s", FirstCountsRetSeqErr ?
                            "counts a return-link word out of sequence" : "counts no link error"));
    env.expect_counter(0, AddrCasRetSeqErrCnt, longint'(FirstCountsRetSeqErr),
                       "first chip, return-link word out of sequence: CAS_RET_SEQ_ERR_CNT");
    env.expect_counter(0, AddrCasSeqErrCnt, 0, "first chip, words on cas_in_rec: CAS_SEQ_ERR_CNT");
    expect_irq(0, FirstCountsRetSeqErr, "first chip, return-link word out of sequence");
    for (int c = 0; c < env.num_chips; c++) begin
      expect_clean(c);
      if (c == 0) continue;
      env.expect_counter(c, AddrCasRetSeqErrCnt, 0, "CAS_RET_SEQ_ERR_CNT");
      env.expect_counter(c, AddrCasSeqErrCnt, 0, "CAS_SEQ_ERR_CNT");
      expect_irq(c, 0, "words at the first chip only");
    end
  endtask

  // The protocol checker's reset window, on a checker instance whose inputs
  // only the test drives: an output active in clock 1, 2 or 3 after the
  // release of rst_n fails, one active in clock 4 does not
  task automatic protocol_window();
    virtual ndb_probe_tb_if probe;
    int delay[MaxChips];
    int errors_before;
    int failures_before;
    int expected;
    foreach (delay[c]) delay[c] = 0;
    env.power_on(delay);
    probe = ndb_cas_vifs::probe;
    errors_before = ndb_log::errors;
    failures_before = int'(probe.failures);
    expected = 0;
    probe.enable = 1'b1;
    for (int signal = 0; signal < 4; signal++) begin
      for (int k = 1; k <= 4; k++) begin
        int seen;
        seen = int'(probe.failures);
        probe.rst_n = 1'b0;
        env.clocks(5);
        probe.rst_n = 1'b1;

        // clock 1 begins at the next rising edge, and clock k ends k edges on
        env.clocks(k);
        case (signal)
          0: probe.tvalid = 4'b0100;
          1: probe.pready = 1'b1;
          2: probe.awvalid = 1'b1;
          default: probe.rready = 1'b1;
        endcase
        env.clocks(1);
        probe.tvalid = '0;
        probe.pready = 1'b0;
        probe.awvalid = 1'b0;
        probe.rready = 1'b0;
        env.clocks(3);
        if (int'(probe.failures) - seen != (k <= 3 ? 1 : 0))
          ndb_log::error($sformatf("protocol checker: output %0d active in clock %0d after rst_n, %0d failures",
                                   signal, k, int'(probe.failures) - seen));
        if (k <= 3) expected++;
      end
    end
    probe.enable = 1'b0;

    // the failures the probe was meant to raise are taken back, and nothing else
    env.check(int'(probe.failures) - failures_before == expected, $sformatf(
              "protocol checker: %0d failures, expected %0d", int'(probe.failures) - failures_before,
              expected));
    if (ndb_log::errors - errors_before == int'(probe.failures) - failures_before) begin
      ndb_log::errors -= int'(probe.failures) - failures_before;
      ndb_log::info($sformatf("protocol checker: %0d expected failures of the probe taken back",
                              int'(probe.failures) - failures_before));
    end else
      ndb_log::error("protocol checker: errors other than the probe's");
  endtask

  // Shifts of 0 to 4 with full-scale weights, so that link samples, the
  // middle chips' sums and the beam outputs saturate in most beats
  task automatic saturation();
    longint swap;
    start(-1, 1, -1, 0, 0, 4);
    check_links();
    swap = 0;
    env.load_weights(swap);
    env.wait_u(swap + 50);
    for (int c = 0; c < env.num_chips; c++) begin
      env.clear_cascade(c);
      env.chips[c].checked = 0;
      env.chips[c].saturated = 0;
    end
    env.wait_u(now_u() + 2000);
    for (int c = 0; c < env.num_chips; c++) begin
      expect_clean(c);
      ndb_log::info($sformatf("chip %0d: %0d of %0d beats saturated", c, env.chips[c].saturated,
                              env.chips[c].checked));
      env.check(env.chips[c].checked > 1500 && env.chips[c].saturated > 500, $sformatf(
                "chip %0d: %0d beats checked, %0d of them saturated", c, env.chips[c].checked,
                env.chips[c].saturated));
    end
  endtask

  // The pairing looks back 127 clocks, so on the hop after the first chip a
  // marker beat at lag 128 is ignored and one at lag 127 pairs
  task automatic pairing_range();
    int delay[MaxChips];
    int mask;
    foreach (delay[c]) delay[c] = 0;
    for (int k = 1; k < env.num_chips; k++) env.hop_latency[k] = 0;
    env.power_on(delay);
    for (int round = 0; round < 2; round++) begin
      int lag;
      bit aligned;
      bit lag_valid;
      int measured;
      lag = 128 - round;
      env.links[1].latency = lag;
      mask = round == 0 ? (1 << env.num_chips) - 1 : 3;
      for (int c = 0; c < env.num_chips; c++) if (mask[c]) env.configure(c, c == 0 ? 0 : 127);
      env.release_all(mask, 0);
      env.clocks(3 * FramePeriod);
      env.chips[1].read_status(aligned, lag_valid, measured);
      if (lag == 128) begin
        env.check(!aligned && !lag_valid && measured == 0, $sformatf(
                  "lag 128: CAS_STATUS aligned %0b lag valid %0b lag %0d, the marker must be ignored",
                  aligned, lag_valid, measured));
        env.expect_counter(1, AddrCasAlignCnt, 0, "lag 128: CAS_ALIGN_CNT");
      end else begin
        env.check(aligned && lag_valid && measured == 127, $sformatf(
                  "lag 127: CAS_STATUS aligned %0b lag valid %0b lag %0d, expected aligned at 127",
                  aligned, lag_valid, measured));
        env.expect_counter(1, AddrCasAlignCnt, 1, "lag 127: CAS_ALIGN_CNT");
      end
      env.expect_counter(1, AddrCasIndexErrCnt, 0, $sformatf("lag %0d: CAS_INDEX_ERR_CNT", lag));
      env.expect_counter(1, AddrCasMarkerLostCnt, 0, $sformatf("lag %0d: CAS_MARKER_LOST_CNT", lag));

      // the first chip goes quiet in soft reset before the link latency changes
      if (round == 0) begin
        env.soft_reset_all(3);
        env.clocks(300);
      end
    end
  endtask

  // Missing beats are counted from the instant of the marker beat that
  // aligned the link, so beats dropped 1 and 40 beats after a realignment
  // count as missing
  task automatic missing_after_align();
    int k;
    longint u;
    longint frame;
    ndb_cas_link link;
    start(-1, 1);
    check_links();
    u = 0;
    env.load_weights(u);
    k = env.num_chips == 2 ? 1 : 2;
    link = env.links[k];
    for (int c = 0; c < env.num_chips; c++) begin
      env.chips[c].apb.wr(AddrIrqEnable, 32'(1) << IrqStatusCasLinkErrLsb);
      env.clear_cascade(c);
    end

    // a lost marker leaves the link unaligned for one frame, the next marker aligns it
    u = env.next_frame(now_u() + 100);
    frame = u + FramePeriod;
    link.unmark[env.chips[k-1].index_of(u)] = 1;
    link.drop[env.chips[k-1].index_of(frame + 1)] = 1;
    link.drop[env.chips[k-1].index_of(frame + 40)] = 1;
    env.wait_u(frame + 200);
    for (int c = 0; c < env.num_chips; c++) begin
      longint missing;
      if (c < k) begin
        expect_clean(c);
        continue;
      end
      missing = c == k ? 2 : FramePeriod + 2;
      env.expect_counter(c, AddrCasMissingCnt, missing, "CAS_MISSING_CNT after the realignment");
      env.expect_counter(c, AddrCasMarkerLostCnt, c == k ? 1 : 0, "CAS_MARKER_LOST_CNT");
      env.expect_counter(c, AddrCasAlignCnt, c == k ? 1 : 0, "CAS_ALIGN_CNT");
      env.expect_counter(c, AddrCasLateCnt, 0, "CAS_LATE_CNT");
      env.expect_counter(c, AddrCasIndexErrCnt, 0, "CAS_INDEX_ERR_CNT");
      for (int b = 0; b < env.num_beam; b++)
        env.expect_counter(c, AddrCasIncompleteCnt + 18'(4 * b), FramePeriod + 2,
                           $sformatf("CAS_INCOMPLETE_CNT[%0d]", b));
      env.check(env.chips[c].incomplete_u.size() == FramePeriod + 2, $sformatf(
                "chip %0d: %0d beats flagged incomplete, expected %0d", c, env.chips[c].incomplete_u.size(),
                FramePeriod + 2));
      if (env.chips[c].incomplete_u.size() == FramePeriod + 2)
        env.check(env.chips[c].incomplete_u[0] == u && env.chips[c].incomplete_u[FramePeriod] == frame + 1 &&
                  env.chips[c].incomplete_u[FramePeriod+1] == frame + 40, $sformatf(
                  "chip %0d: incomplete beats from %0d, then %0d and %0d, expected %0d, %0d and %0d", c,
                  env.chips[c].incomplete_u[0], env.chips[c].incomplete_u[FramePeriod],
                  env.chips[c].incomplete_u[FramePeriod+1], u, frame + 1, frame + 40));
      expect_irq(c, 1, "missing beats after a realignment");
    end
  endtask
endclass
