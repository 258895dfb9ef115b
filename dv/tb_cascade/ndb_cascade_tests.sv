// Multi-chip tests, selected by +TEST
class ndb_cas_tests;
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
                       int late_clocks = 0);
    int delay[MaxChips];
    for (int c = 0; c < MaxChips; c++) delay[c] = 0;
    for (int c = 1; c < env.num_chips; c++) if (spread_release) delay[c] = env.rng.range(0, 300);
    if (late_chip >= 0) delay[late_chip] = late_clocks;
    hops(latency);
    for (int b = 0; b < env.num_beam; b++) env.shift[b] = env.rng.range(14, 19);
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
      env.check(measured == env.chips[k].lag, $sformatf("chip %0d: lag %0d, CAS_LAG %0d", k, measured,
                                                        env.chips[k].lag));
      lags[k] = measured;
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
    logic [31:0] data;
    bit err;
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

      // room for the later registers stays unmapped
      chip.apb.read(18'h00714, data, err);
      env.check(err, "read of 0x00714 completed without PSLVERR");
      chip.apb.read(18'h00718, data, err);
      env.check(err, "read of 0x00718 completed without PSLVERR");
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
      chip.soft_reset(0);

      // back to back with the CTRL write that ended the soft reset
      chip.apb.write(AddrCasLag, 32'd10, err);
      env.check(err, $sformatf("chip %0d: CAS_LAG write in the first clock after the soft reset accepted", c));
      chip.apb.expect_read(AddrCasLag, 9, "CAS_LAG after a write in the first clock after soft reset");

      // rst_n, then a read started in the first clock after the release
      chip.lane_vif.rst_n = 1'b0;
      env.clocks(5);
      chip.lane_vif.rst_n = 1'b1;
      chip.apb.read(AddrCasCtrl, data, err, 8);
      env.check(!err && data == 0, $sformatf(
                "chip %0d: CAS_CTRL read in the first clock after rst_n gave %h err %0b", c, data, err));
      chip.apb.read(AddrCasLag, data, err);
      env.check(!err && data == 0, $sformatf("chip %0d: CAS_LAG after rst_n %h", c, data));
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

  // Record words forwarded in order, and sequence errors counted on every later hop
  task automatic records();
    logic [31:0] sent[$];
    logic [31:0] returned[$];
    longint at;
    int seq;
    start(-1, 1);
    for (int c = 0; c < env.num_chips; c++) env.clear_cascade(c);

    // down the chain, put on the first hop by the testbench
    at = env.cycle + 20;
    seq = 0;
    for (int i = 0; i < 40; i++) begin
      logic [31:0] word;
      word = {3'(seq), 1'(i % 8 == 0), 28'(env.rng.next())};
      env.links[1].inject[at] = word;
      sent.push_back(word);
      seq++;
      at += longint'(env.rng.range(1, 6));
    end
    for (int i = 0; i < 40; i++) begin
      logic [31:0] word;
      word = {3'(seq), 1'(i % 5 == 0), 28'(env.rng.next())};
      env.ret_inject[at] = word;
      returned.push_back(word);
      seq++;
      at += longint'(env.rng.range(1, 6));
    end
    env.clocks(int'(at - env.cycle) + 200);
    env.check(env.links[env.num_chips-1].rec_seen == sent, $sformatf(
              "words reaching the last chip: %0d of %0d, or out of order", env.links[env.num_chips-1].rec_seen.size(),
              sent.size()));
    env.check(env.links[1].ret_seen == returned, $sformatf(
              "words reaching the first chip: %0d of %0d, or out of order", env.links[1].ret_seen.size(),
              returned.size()));
    for (int c = 0; c < env.num_chips; c++) begin
      env.expect_counter(c, AddrCasSeqErrCnt, 0, "CAS_SEQ_ERR_CNT");
      env.expect_counter(c, AddrCasRetSeqErrCnt, 0, "CAS_RET_SEQ_ERR_CNT");
    end

    // one word lost on the first hop and one on the last return hop
    env.links[1].rec_drop[env.links[1].rec_passed + 3] = 1;
    env.links[env.num_chips-1].ret_drop[env.links[env.num_chips-1].ret_passed + 3] = 1;
    at = env.cycle + 20;
    for (int i = 0; i < 10; i++) begin
      env.links[1].inject[at] = {3'(seq), 1'b1, 28'(i)};
      env.ret_inject[at] = {3'(seq), 1'b1, 28'(i)};
      seq++;
      at += 3;
    end
    env.clocks(int'(at - env.cycle) + 200);
    for (int c = 0; c < env.num_chips; c++) begin
      env.expect_counter(c, AddrCasSeqErrCnt, c >= 1 ? 1 : 0, "CAS_SEQ_ERR_CNT after a lost word");
      env.expect_counter(c, AddrCasRetSeqErrCnt, c < env.num_chips - 1 ? 1 : 0,
                         "CAS_RET_SEQ_ERR_CNT after a lost word");
    end

    // a repeated word
    for (int c = 0; c < env.num_chips; c++) env.clear_cascade(c);
    at = env.cycle + 20;
    seq--;
    for (int i = 0; i < 4; i++) begin
      env.links[1].inject[at] = {3'(seq), 1'b1, 28'(i)};
      if (i != 1) seq++;
      at += 3;
    end
    env.clocks(int'(at - env.cycle) + 200);
    for (int c = 1; c < env.num_chips; c++)
      env.expect_counter(c, AddrCasSeqErrCnt, 2, "CAS_SEQ_ERR_CNT after a repeated word");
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
    longint frame_index;
    ndb_cas_chip chip;
    start(-1);
    swap = 0;
    env.load_weights(swap);
    env.wait_u(swap + 200);
    for (int c = 0; c < env.num_chips; c++) env.clear_cascade(c);
    r = env.num_chips == 2 ? 0 : 1;
    chip = env.chips[r];

    chip.lane_vif.rst_n = 1'b0;
    reset_u = env.cycle;
    chip.feed_to(env.cycle);
    chip.stop_range(env.cycle);
    chip.index_known = 0;
    ndb_cas_reset_chip(r);
    env.clocks(100 + env.rng.range(0, 40));
    chip.lane_vif.rst_n = 1'b1;
    chip.release_cycle = env.cycle;
    env.clocks(4);
    env.configure(r, chip.lag);
    env.release_all(1 << r, 0);
    rejoin = chip.ranges[$].start;
    while (env.cycle < rejoin + 64) env.clocks(1);
    chip.apb.rd64(AddrFrameIndexLo, frame_index);
    chip.index_offset = frame_index - 2 * rejoin;
    chip.fed_u = rejoin - 1;
    chip.index_known = 1;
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
endclass
