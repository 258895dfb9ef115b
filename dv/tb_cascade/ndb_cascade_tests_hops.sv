// Multi-chip tests of the hop rules at alignment changes, resets and dropped snapshots
class ndb_cas_hop_tests extends ndb_cas_adapt_tests;
  // Rising edge of clk, counted from an rst_n assertion between two edges,
  // from which every link output of the reset chip is zero
  localparam int ResetZeroEdge = 3;

  // Edges watched after the assertion
  localparam int ResetEdgesWatched = ResetZeroEdge + 3;

  typedef logic [515:0] link_bits_t;

  // Snapshot index of the next record put on a link, which goes up from
  // record to record so that no merge finds it stale
  logic [27:0] next_key;

  function new(ndb_cas_env env);
    super.new(env);
  endfunction

  task automatic run(string name);
    case (name)
      "cas_ret_forward_align": ret_forward_align();
      "cas_link_rst_async": link_rst_async();
      "cas_snap_drop_first": snap_drop_first();
      default: super.run(name);
    endcase
  endtask

  // Return-link forwarding and record taking at a change of alignment

  // Frame markers on hop k: the clock and sender's index of a marked beat
  // that has just arrived, after which markers come every frame
  task automatic next_marker(int k, output longint at, output logic [63:0] index);
    ndb_cas_link link;
    int seen;
    link = env.links[k];
    seen = link.marker_seen_at.size();
    while (link.marker_seen_at.size() == seen) env.clocks(1);
    at = link.marker_seen_at[$];
    index = link.marker_seen_index[$];
  endtask

  task automatic clear_counts_all();
    for (int c = 0; c < env.num_chips; c++) begin
      env.clear_cascade(c);
      clear_record_counts(c);
    end
  endtask

  // Whether middle chip k's partial-sum link is aligned in clock t, for a
  // marker lost in clock lost and the marker beat that aligns it again in
  // clock aligned_at. The beat that loses the marker is sorted on an
  // aligned link and leaves it unaligned for the next beat, so we count the
  // clock of the lost marker as aligned, as the clock of the aligning
  // marker beat is.
  function automatic bit aligned_in(longint t, longint lost, longint aligned_at);
    return t <= lost || t >= aligned_at;
  endfunction

  // An update record on chip k's ret_in from clock at. Every word that
  // arrives while the partial-sum link is aligned must leave on ret_out one
  // clock later with the offset added in positions 1 and 2, and no other.
  task automatic ret_case(int k, longint at, longint lost, longint aligned_at, longint offset,
                          inout int seq, input string name);
    ndb_cas_link up_link;
    logic [31:0] words[$];
    logic [31:0] sent[5];
    int expected;
    int forwarded;
    int forwarded_mask;
    longint index;
    longint drops;
    up_link = env.links[k];
    index = env.chips[k].index_of(env.cycle);
    words = update_words(1, 0, 28'(env.rng.next()), 28'(index + 2 * 4000));
    up_link.ret_seen.delete();
    up_link.ret_seen_at.delete();
    for (int i = 0; i < 5; i++) begin
      sent[i] = {3'(seq + i), words[i][28:0]};
      put_ret(k, at + i, sent[i]);
    end
    seq += 5;
    while (env.cycle < at + 5 + env.hop_latency[k] + 40) env.clocks(1);

    expected = 0;
    forwarded = 0;
    forwarded_mask = 0;
    for (int i = 0; i < 5; i++) begin
      bit rule;
      int found;
      logic [31:0] out;
      rule = aligned_in(at + i, lost, aligned_at);
      out = sent[i];
      if (i == 1 || i == 2) out[27:0] = sent[i][27:0] + 28'(offset);
      found = -1;
      foreach (up_link.ret_seen_at[j])
        if (up_link.ret_seen_at[j] - env.hop_latency[k] == at + i + 1) found = j;
      if (rule) expected++;
      if (found >= 0) begin
        forwarded++;
        forwarded_mask |= 1 << i;
        env.check(up_link.ret_seen[found] == out, $sformatf(
                  "%s: word %0d forwarded as 0x%08h, expected 0x%08h", name, i, up_link.ret_seen[found], out));
      end
      if (rule)
        env.check(found >= 0, $sformatf(
                  "%s: word %0d arrived in clock %0d with the link aligned, not forwarded in the next clock",
                  name, i, at + i));
      else
        env.check(found < 0, $sformatf(
                  "%s: word %0d arrived in clock %0d with the link unaligned, forwarded", name, i, at + i));
    end
    env.check(up_link.ret_seen.size() == forwarded, $sformatf(
              "%s: %0d words reached chip %0d, %0d of them in the clock after a word arrived", name,
              up_link.ret_seen.size(), k - 1, forwarded));
    ndb_log::info($sformatf("%s: %0d of 5 words forwarded, %0d required", name, forwarded, expected));

    // chip k takes the record whole and counts it once if it could not forward it whole
    env.chips[k].read_counter(AddrCasRecDropCnt, drops);
    env.check(drops == (forwarded == 5 ? 0 : 1), $sformatf(
              "%s: chip %0d CAS_REC_DROP_CNT %0d with %0d of 5 words forwarded", name, k, drops, forwarded));
    env.expect_counter(k, AddrCasRetSeqErrCnt, 0, {name, ": CAS_RET_SEQ_ERR_CNT"});
    env.expect_counter(k, AddrCasLateUpdateCnt, 0, {name, ": CAS_LATE_UPDATE_CNT"});

    // the chip before sees the forwarded part as a broken record
    env.chips[k-1].read_counter(AddrCasRecDropCnt, drops);
    if (forwarded == 5 || forwarded == 0)
      env.check(drops == 0, $sformatf("%s: chip %0d CAS_REC_DROP_CNT %0d with %0d of 5 words forwarded", name,
                                      k - 1, drops, forwarded));
    else if (forwarded_mask == (1 << forwarded) - 1)
      env.check(drops == 1, $sformatf("%s: chip %0d CAS_REC_DROP_CNT %0d for the first %0d words alone", name,
                                      k - 1, drops, forwarded));
    else
      env.check(drops >= 1, $sformatf("%s: chip %0d counted no broken record for the last %0d words", name,
                                      k - 1, forwarded));
  endtask

  // A frozen contribution record on chip k's cas_in_rec from clock at. It is
  // taken only when every word arrives with the link aligned, and then
  // leaves alone as a time-out void
  task automatic rec_case(int k, longint at, longint lost, longint aligned_at, longint offset,
                          int merge, inout int seq, input string name);
    logic [27:0] snap;
    logic [31:0] words[$];
    int aligned_words;
    int unaligned_words;
    longint drops;
    snap = next_key;
    next_key += 28'(4096);
    words = contribution(0, 1, snap);
    env.links[k+1].rec_seen.delete();
    env.links[k+1].rec_seen_at.delete();
    aligned_words = 0;
    unaligned_words = 0;
    for (int i = 0; i < 8; i++) begin
      put_rec(k, at + i, {3'(seq + i), words[i][28:0]});
      if (aligned_in(at + i, lost, aligned_at)) aligned_words++;
      else unaligned_words++;
    end
    seq += 8;
    while (env.cycle < at + 8 + merge + env.hop_latency[k+1] + 60) env.clocks(1);
    ndb_log::info($sformatf("%s: %0d words aligned, %0d unaligned, %0d words sent on", name, aligned_words,
                            unaligned_words, env.links[k+1].rec_seen.size()));

    if (aligned_words == 8) begin
      check_contribution(k + 1, 0, 8,
                         env.links[k+1].rec_seen.size() > 0 ? int'(env.links[k+1].rec_seen[0][31:29]) : 0,
                         28'h1C, snap - 28'(offset), name);
      env.expect_counter(k, AddrCasMergeTimeoutCnt, 1, {name, ": CAS_MERGE_TIMEOUT_CNT"});
      env.expect_counter(k, AddrCasRecDropCnt, 0, {name, ": CAS_REC_DROP_CNT"});
    end else begin
      env.check(env.links[k+1].rec_seen.size() == 0, $sformatf(
                "%s: %0d words sent on although %0d of 8 arrived with the link unaligned", name,
                env.links[k+1].rec_seen.size(), unaligned_words));
      env.expect_counter(k, AddrCasMergeTimeoutCnt, 0, {name, ": CAS_MERGE_TIMEOUT_CNT"});
      env.chips[k].read_counter(AddrCasRecDropCnt, drops);

      // While the link is unaligned only a START word counts. Words that
      // arrive aligned and belong to no open record count too, but the
      // specification does not say whether once or each.
      if (unaligned_words == 8)
        env.check(drops == 1, $sformatf("%s: chip %0d CAS_REC_DROP_CNT %0d for a record that arrived unaligned",
                                        name, k, drops));
      else
        env.check(drops >= 1, $sformatf("%s: chip %0d counted no discarded record", name, k));
    end
  endtask

  function automatic bit marker_at(int k, longint at);
    foreach (env.links[k].marker_seen_at[i]) if (env.links[k].marker_seen_at[i] == at) return 1;
    return 0;
  endfunction

  // Middle chip 1 loses one frame marker on its partial-sum link and aligns
  // again at the next one, in clock X. Update records on its ret_in
  // straddle X and the clock of the lost marker, and contribution records
  // on its cas_in_rec straddle X.
  task automatic ret_forward_align();
    int k;
    int merge;
    int ret_seq;
    int rec_seq;
    int lost_shifts[$];
    bit lost_records[$];
    int x_shifts[$];
    bit x_records[$];
    longint offset;
    longint base_at;
    logic [63:0] base_index;
    logic [31:0] data;
    if (env.num_chips < 4) begin
      ndb_log::error("cas_ret_forward_align needs a middle chip with a middle chip after it, four chips");
      return;
    end
    start(-1, 1);
    check_links();
    k = 1;
    env.chips[k].read_offset(offset);
    env.chips[k].apb.rd(AddrCasTimeout, data);
    merge = int'(data[CasTimeoutMergeLsb+:CasTimeoutMergeWidth]);
    ret_seq = env.links[k+1].ret_total;
    rec_seq = 0;
    next_key = 28'(env.rng.next());

    // Update records from X - 5 to X + 4, then contribution records. Around
    // the lost marker, update records in the first three rounds,
    // contribution records in the next two, then update records whose last
    // or first word arrives with the lost marker.
    lost_shifts = '{-3, -1, 1, -3, 1, -4, 0};
    lost_records = '{0, 0, 0, 1, 1, 0, 0};
    for (int shift = -5; shift <= 4; shift++) begin
      x_shifts.push_back(shift);
      x_records.push_back(0);
    end
    x_shifts = {x_shifts, -9, -1, 0, 2, 4};
    x_records = {x_records, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1};

    // one lost marker every third frame, from two frames on
    next_marker(k, base_at, base_index);
    foreach (x_shifts[round]) begin
      longint lost;
      longint aligned_at;
      string name;
      lost = base_at + longint'(FramePeriod) * (2 + 3 * round);
      aligned_at = lost + FramePeriod;
      env.links[k].unmark[base_index + 64'(2 * FramePeriod * (2 + 3 * round))] = 1;
      while (env.cycle < lost - 200) env.clocks(1);
      clear_counts_all();

      if (round < lost_shifts.size()) begin
        if (lost_records[round]) begin
          name = $sformatf("contribution record from the lost marker %0d", lost_shifts[round]);
          rec_case(k, lost + lost_shifts[round], lost, aligned_at, offset, merge, rec_seq, name);
        end else begin
          name = $sformatf("update record from the lost marker %0d", lost_shifts[round]);
          ret_case(k, lost + lost_shifts[round], lost, aligned_at, offset, ret_seq, name);
        end
        clear_counts_all();
      end

      while (env.cycle < aligned_at - 100) env.clocks(1);
      if (x_records[round]) begin
        name = $sformatf("contribution record from X %0d", x_shifts[round]);
        rec_case(k, aligned_at + x_shifts[round], lost, aligned_at, offset, merge, rec_seq, name);
      end else begin
        name = $sformatf("update record from X %0d", x_shifts[round]);
        ret_case(k, aligned_at + x_shifts[round], lost, aligned_at, offset, ret_seq, name);
      end
      env.check(marker_at(k, aligned_at) && !marker_at(k, lost), $sformatf(
                "%s: marked beats did not arrive in clock %0d alone, the marker lost in %0d", name, aligned_at,
                lost));
      env.expect_counter(k, AddrCasAlignCnt, 1, {name, ": CAS_ALIGN_CNT"});
    end
  endtask

  // Link outputs of chip r at an asynchronous rst_n

  function automatic link_bits_t link_bits(int c);
    virtual ndb_link_tb_if link;
    link = env.chips[c].link_vif;
    return {link.out_valid, link.out_marker, link.out_index, link.out_data, link.out_rec_valid, link.out_rec,
            link.ret_out_valid, link.ret_out_rec};
  endfunction

  // Asserts rst_n of chip r delay ps after a rising edge and watches every
  // link output from the edge before to the last edge watched
  task automatic reset_between_edges(int r, int delay, int period, bit marked, string name);
    virtual ndb_link_tb_if link;
    link_bits_t after_edge;
    link_bits_t now;
    link = env.chips[r].link_vif;
    @(posedge link.clk);
    #1;
    after_edge = link_bits(r);
    env.check(link.out_valid === 1'b1 && link.out_rec_valid === 1'b1 && link.ret_out_valid === 1'b1, $sformatf(
              "%s: not every link busy at rst_n (cas_out %b, cas_out_rec %b, ret_out %b)", name, link.out_valid,
              link.out_rec_valid, link.ret_out_valid));
    env.check(link.out_marker === marked, $sformatf("%s: cas_out_marker %b at rst_n", name, link.out_marker));
    #(delay - 1);
    env.chips[r].lane_vif.rst_n = 1'b0;
    env.stop_chip(r);
    #1;
    now = link_bits(r);
    if (now !== after_edge)
      ndb_log::error($sformatf("%s: link outputs changed at the assertion, %0d ps after the edge", name,
                               delay));
    #(period - delay - 2);
    now = link_bits(r);
    if (now !== after_edge)
      ndb_log::error($sformatf("%s: link outputs changed between the assertion and the next edge", name));
    for (int edge_count = 1; edge_count <= ResetEdgesWatched; edge_count++) begin
      @(posedge link.clk);
      #1;
      after_edge = link_bits(r);
      if (edge_count >= ResetZeroEdge && after_edge !== '0)
        ndb_log::error($sformatf("%s: link outputs not zero after rising edge %0d from the assertion", name,
                                 edge_count));
      #(period / 2);
      now = link_bits(r);
      if (now !== after_edge)
        ndb_log::error($sformatf("%s: link outputs changed between rising edges %0d and %0d", name, edge_count,
                                 edge_count + 1));
      #(period / 2 - 2);
      now = link_bits(r);
      if (now !== after_edge)
        ndb_log::error($sformatf("%s: link outputs changed before rising edge %0d", name, edge_count + 1));
    end
  endtask

  // The cut update record as the chip before received it. One word left on
  // the edge before the assertion, at most two more can follow on the edges
  // before the outputs fall to zero, and nothing after that until the reset
  // chip has rejoined.
  task automatic check_cut_record(int r, longint reset_u, longint rejoin, string name);
    ndb_cas_link link;
    longint first_at;
    longint zero_from;
    longint drops;
    int cut_words;
    link = env.links[r];
    first_at = reset_u + 1 + link.latency;
    zero_from = reset_u + 1 + ResetZeroEdge + link.latency;
    cut_words = 0;
    foreach (link.ret_seen_at[i]) begin
      if (link.ret_seen_at[i] >= first_at && link.ret_seen_at[i] < zero_from) cut_words++;
      else if (link.ret_seen_at[i] >= zero_from && link.ret_seen_at[i] <= rejoin)
        ndb_log::error($sformatf("%s: chip %0d took a return word in clock %0d, outputs zero from %0d", name,
                                 r - 1, link.ret_seen_at[i], zero_from));
    end
    env.check(cut_words >= 1 && cut_words <= ResetZeroEdge, $sformatf(
              "%s: %0d words of the cut update record reached chip %0d", name, cut_words, r - 1));
    env.chips[r-1].read_counter(AddrCasRecDropCnt, drops);
    env.check(drops >= 1, $sformatf("%s: chip %0d counted no discarded record for the cut one", name, r - 1));
    ndb_log::info($sformatf("%s: %0d words of the cut record reached chip %0d, CAS_REC_DROP_CNT %0d", name,
                            cut_words, r - 1, drops));
  endtask

  // rst_n of a middle chip at three points of the clock period while a
  // beat, a record word and a return-link word are on its outputs, first on
  // a beat without the frame marker and then on the frame-marked beat
  task automatic link_rst_async();
    int r;
    int merge;
    int delays[$];
    int period;
    int record_delay;
    int ret_seq;
    longint t0;
    longint t1;
    longint swap;
    ndb_cas_chip chip;
    if (env.num_chips < 4) begin
      ndb_log::error("cas_link_rst_async needs a middle chip between two middle chips, four chips");
      return;
    end
    r = 1;
    chip = env.chips[r];
    start(-1);
    swap = 0;
    env.load_weights(swap);
    env.wait_u(swap + 200);
    begin
      logic [31:0] data;
      chip.apb.rd(AddrCasTimeout, data);
      merge = int'(data[CasTimeoutMergeLsb+:CasTimeoutMergeWidth]);
    end

    // the clock period, from two rising edges
    @(posedge chip.link_vif.clk);
    t0 = longint'($time);
    @(posedge chip.link_vif.clk);
    t1 = longint'($time);
    period = int'(t1 - t0);
    env.clocks(1);

    // The half period sits 4 ps before the falling edge, at which the link
    // models sample, to keep the order of the two fixed
    delays = '{period / 4, period / 2 - 4, 3 * period / 4};
    ndb_log::info($sformatf("clock period %0d ps, rst_n at %0d, %0d and %0d ps after a rising edge", period,
                            delays[0], delays[1], delays[2]));

    // clocks from a frozen record on cas_in_rec to its time-out void on cas_out_rec
    record_delay = -1;
    next_key = 28'(env.rng.next());
    begin
      longint at;
      logic [31:0] words[$];
      at = env.cycle + 10;
      words = contribution(0, 1, next_key);
      next_key += 28'(4096);
      for (int i = 0; i < 8; i++) put_rec(r, at + i, {3'(i), words[i][28:0]});
      while (env.cycle < at + 8 + merge + 100 && record_delay < 0) begin
        env.clocks(1);
        if (chip.link_vif.out_rec_valid === 1'b1) record_delay = int'(env.cycle - at);
      end
      env.check(record_delay > 0, "no time-out void left the middle chip");
      env.clocks(2 * merge + 600);
    end
    ret_seq = env.links[r+1].ret_total + 16;

    for (int round = 0; round < 2 * delays.size(); round++) begin
      string name;
      bit marked;
      int delay;
      longint at;
      longint reset_u;
      longint rejoin;
      longint offset;
      int before_seq;
      logic [31:0] words[$];
      marked = round >= delays.size();
      delay = delays[round%delays.size()];
      name = $sformatf("rst_n %0d ps after a rising edge%s", delay, marked ? " on a marked beat" : "");
      for (int c = 0; c < env.num_chips; c++) env.clear_cascade(c);
      clear_record_counts(r - 1);
      env.links[r].ret_seen.delete();
      env.links[r].ret_seen_at.delete();

      // The time-out void is on cas_out_rec from clock at + record_delay.
      // Return words arrive from one clock after that, so ret_out carries
      // them from two clocks on, and rst_n falls in the third clock. On a
      // marked round that clock is the one after the clock before a marked
      // beat is seen on cas_out, taken from the next chip's arrivals.
      at = env.cycle + 10;
      if (marked) begin
        longint marker_out;
        marker_out = env.links[r+1].marker_seen_at[$] - env.links[r+1].latency;
        while (marker_out - 1 - record_delay - 2 < env.cycle + 10) marker_out += FramePeriod;
        at = marker_out - 1 - record_delay - 2;
      end
      words = contribution(0, 1, next_key);
      next_key += 28'(4096);
      for (int w = 0; w < 8; w++) put_rec(r, at + w, {3'(w), words[w][28:0]});
      words = update_words(1, 0, 28'(env.rng.next()), 28'(env.rng.next()));
      for (int w = 0; w < 5; w++) put_ret(r, at + record_delay + 1 + w, {3'(ret_seq + w), words[w][28:0]});
      ret_seq += 5;
      while (env.cycle < at + record_delay + 2) env.clocks(1);
      reset_u = env.cycle;
      reset_between_edges(r, delay, period, marked, name);

      env.clocks(100 + env.rng.range(0, 40));
      env.rejoin(r, rejoin);
      env.wait_u(rejoin + 1000);

      check_links();
      expect_clean(0);
      begin
        int c;
        c = r + 1;
        env.expect_counter(c, AddrCasIndexErrCnt, 1, {name, ": CAS_INDEX_ERR_CNT"});
        env.expect_counter(c, AddrCasAlignCnt, 1, {name, ": CAS_ALIGN_CNT"});
        env.expect_counter(c, AddrCasLateCnt, 0, {name, ": CAS_LATE_CNT"});
        env.expect_counter(c, AddrCasMarkerLostCnt, 0, {name, ": CAS_MARKER_LOST_CNT"});
        if (env.chips[c].incomplete_u.size() == 0) begin
          ndb_log::error($sformatf("%s: chip %0d flagged no incomplete beat", name, c));
        end else begin
          env.check(env.chips[c].incomplete_u[$] == rejoin - 1, $sformatf(
                    "%s: chip %0d last incomplete beat %0d, the reset chip rejoined at %0d", name, c,
                    env.chips[c].incomplete_u[$], rejoin));
          env.check(env.chips[c].incomplete_u[0] >= reset_u - 64 && env.chips[c].incomplete_u[0] <= reset_u + 1,
                    $sformatf("%s: chip %0d first incomplete beat %0d, rst_n in clock %0d", name, c,
                              env.chips[c].incomplete_u[0], reset_u));
          env.check(longint'(env.chips[c].incomplete_u.size()) == env.chips[c].incomplete_u[$] -
                    env.chips[c].incomplete_u[0] + 1, $sformatf("%s: chip %0d incomplete beats not one run",
                                                               name, c));
          env.expect_counter(c, AddrCasMissingCnt, env.chips[c].incomplete_u.size(), {name, ": CAS_MISSING_CNT"});
          for (int b = 0; b < env.num_beam; b++)
            env.expect_counter(c, AddrCasIncompleteCnt + 18'(4 * b), env.chips[c].incomplete_u.size(),
                               $sformatf("%s: CAS_INCOMPLETE_CNT[%0d]", name, b));
          ndb_log::info($sformatf("%s: chip %0d incomplete from %0d to %0d, rst_n in clock %0d", name, c,
                                  env.chips[c].incomplete_u[0], env.chips[c].incomplete_u[$], reset_u));
        end
      end

      // the return link of the chip before: the cut record, then a whole
      // one forwarded with the new offset once the 256-clock discard is over
      check_cut_record(r, reset_u, rejoin, name);
      before_seq = env.links[r].ret_seen.size() > 0 ? int'(env.links[r].ret_seen[$][31:29]) + 1 : 0;
      for (int c = 0; c < env.num_chips; c++) env.clear_cascade(c);
      clear_record_counts(r - 1);
      clear_record_counts(r);
      chip.read_offset(offset);
      ret_case(r, env.cycle + 20, -1, 0, offset, before_seq, {name, ", after the rejoin"});
      ret_seq = before_seq;
      env.expect_counter(r - 1, AddrCasRetSeqErrCnt, 0, {name, ", after the rejoin: CAS_RET_SEQ_ERR_CNT"});
    end
  endtask

  // Dropped snapshots on a first chip whose chain the testbench plays

  // A first chip alone adapts every beam. The testbench stands in for the
  // chips after it with the chained model, whose chip 1 is their merged
  // last chip with an offset of zero. It decides on each record that chip 0
  // sends, returns the update record 96 to 136 clocks after its decision,
  // and the model takes or drops each snapshot as the records say. A lies
  // 200 clocks after the decision, so every update record is on time even
  // queued behind another, and HOLD covers MERGE and that lead as the
  // Timing rule asks.
  localparam int DropLead = 200;
  localparam int DropHold = 400;
  localparam int ReturnLow = 96;
  localparam int ReturnHigh = 136;

  longint drop_snap_index;
  longint drop_interval;
  int drop_beam;
  int drop_read;
  int drop_dropped;
  int drop_taken;
  int drop_records;
  int drop_missing;
  int drop_ret_seq;
  longint drop_ret_free;
  bit drop_current;
  longint drop_must[$];
  int drop_lead = DropLead;

  // Per snapshot index: dropped or not, and for passes the latest apply
  // index sent and the clock in which the first pass record arrived
  bit drop_kind[longint];
  longint drop_pass_apply[longint];
  longint drop_pass_at[longint];

  // Takes every whole record that chip 0 has sent so far, frozen records
  // too where the test freezes beams
  task automatic drop_collect(string phase, bit frozen_ok = 0);
    ndb_cas_link link;
    link = env.links[1];
    while (link.rec_seen.size() - drop_read >= 8) begin
      logic [31:0] words[8];
      longint last_at;
      longint instant;
      longint decision;
      longint send_at;
      longint apply;
      bit dropped;
      bit bad;
      bad = 0;
      for (int i = 0; i < 8; i++) words[i] = link.rec_seen[drop_read+i];
      last_at = link.rec_seen_at[drop_read+7];
      for (int i = 1; i < 8; i++) begin
        if (link.rec_seen_at[drop_read+i] != link.rec_seen_at[drop_read+i-1] + 1 ||
            words[i][31:29] != words[i-1][31:29] + 3'd1 || words[i][28])
          bad = 1;
      end
      if (!words[0][28] || bad) begin
        ndb_log::error($sformatf("%s: chip 0 sent a broken record, words from clock %0d", phase,
                                 link.rec_seen_at[drop_read]));
        drop_read += 8;
        continue;
      end
      drop_read += 8;
      drop_records++;

      // A snapshot of the schedule without a record is an error, and the
      // model drops it so that the records after it are still compared
      if (drop_beam == 0 && words[1][27:0] != 28'(drop_snap_index)) begin
        logic [27:0] ahead;
        ahead = words[1][27:0] - 28'(drop_snap_index);
        if (!ahead[27] && longint'(ahead) % (2 * drop_interval) == 0 && longint'(ahead) / (2 * drop_interval) <= 64) begin
          for (longint j = longint'(ahead) / (2 * drop_interval); j > 0; j--) begin
            ndb_log::error($sformatf("%s: no record of snapshot 0x%07h", phase, 28'(drop_snap_index)));
            ndb_casad_snapshot(drop_snap_index - env.chips[0].index_offset, 1);
            drop_missing++;
            drop_snap_index += 2 * drop_interval;
          end
        end
      end

      // key order: every beam of every snapshot of the schedule in turn
      if (words[0][1:0] != 2'(drop_beam) || words[1][27:0] != 28'(drop_snap_index))
        ndb_log::error($sformatf("%s: record of beam %0d snapshot 0x%07h, expected beam %0d snapshot 0x%07h",
                                 phase, words[0][1:0], words[1][27:0], drop_beam, 28'(drop_snap_index)));
      dropped = words[0][2] && !words[0][3];
      if (words[0][5:4] != 2'b00 || (words[0][3] && !(frozen_ok && words[0][2])))
        ndb_log::error($sformatf("%s: snapshot 0x%07h beam %0d: word 0 0x%08h is no record of an allowed kind",
                                 phase, words[1][27:0], drop_beam, words[0]));
      if (drop_beam == 0) begin
        instant = drop_snap_index - env.chips[0].index_offset;
        ndb_casad_snapshot(instant, int'(dropped));
        drop_current = dropped;
        if (dropped) drop_dropped++;
        else drop_taken++;
        foreach (drop_must[i])
          if (drop_must[i] == drop_snap_index && !dropped)
            ndb_log::error($sformatf("%s: snapshot %0d on an invalid beat was taken", phase, drop_snap_index));
      end else if (dropped != drop_current) begin
        ndb_log::error($sformatf("%s: snapshot 0x%07h dropped on some beams only", phase, words[1][27:0]));
      end
      if (drop_records <= 6)
        ndb_log::info($sformatf("%s: %0s record of snapshot 0x%07h beam %0d, APPLIED %0d", phase,
                                dropped ? "dropped" : "pass", words[1][27:0], drop_beam, words[0][15:8]));
      for (int i = 0; i < 8; i++) begin
        logic [28:0] expected;
        expected = 29'(ndb_casad_own_word(0, drop_beam, i));
        if (words[i][28:0] != expected)
          ndb_log::error($sformatf("%s: snapshot 0x%07h beam %0d %0s record word %0d 0x%07h, model 0x%07h", phase,
                                   words[1][27:0], drop_beam, dropped ? "dropped" : "pass", i, words[i][28:0],
                                   expected));
      end

      // the update record, in the order of the decisions
      decision = last_at + 2;
      apply = env.chips[0].index_of(decision) + 2 * drop_lead;
      send_at = decision + longint'(env.rng.range(ReturnLow, ReturnHigh));
      if (send_at < drop_ret_free) send_at = drop_ret_free;
      if (send_at <= env.cycle) ndb_log::error($sformatf("%s: update record planned in the past", phase));
      for (int i = 0; i < 5; i++)
        put_ret(0, send_at + i, {3'(drop_ret_seq + i), 29'(ndb_casad_update_word(drop_beam, int'(apply[27:0]), i))});
      drop_ret_seq += 5;
      drop_ret_free = send_at + 5;
      drop_kind[drop_snap_index] = dropped;
      if (!dropped) begin
        if (!drop_pass_apply.exists(drop_snap_index) || apply > drop_pass_apply[drop_snap_index])
          drop_pass_apply[drop_snap_index] = apply;
        if (!drop_pass_at.exists(drop_snap_index)) drop_pass_at[drop_snap_index] = link.rec_seen_at[drop_read-8];
      end

      drop_beam++;
      if (drop_beam == env.num_beam) begin
        drop_beam = 0;
        drop_snap_index += 2 * drop_interval;
      end
    end
  endtask

  task automatic drop_run_until(longint stop, string phase, bit frozen_ok = 0);
    while (env.cycle < stop) begin
      env.clocks(1);
      drop_collect(phase, frozen_ok);
    end
  endtask

  task automatic drop_snapshots(longint first_u, int interval);
    longint index;
    index = env.chips[0].index_of(first_u);
    env.chips[0].apb.wr(AddrSnapInterval, 32'(interval));
    env.chips[0].apb.wr(AddrSnapNextLo, index[31:0]);
    env.chips[0].apb.wr(AddrSnapNextHi, index[63:32]);
    env.chips[0].apb.wr(AddrEngCtrl, 32'(1) << EngCtrlSnapEnLsb);
    drop_snap_index = index;
    drop_interval = interval;
    drop_beam = 0;
  endtask

  // Snapshots off, and every record that was on its way taken
  task automatic drop_stop(string phase);
    env.chips[0].apb.wr(AddrEngCtrl, 0);
    drop_run_until(env.cycle + 1500, phase);
    env.check(env.links[1].rec_seen.size() == drop_read, $sformatf("%s: %0d words of a record left over", phase,
                                                                    env.links[1].rec_seen.size() - drop_read));
  endtask

  // Chip 0 in the first role, every other chip standalone, with the
  // given HOLD and pages 0 to pages - 1 of every beam written while frozen.
  // Every beam is then thawed with clear-wa on page 0.
  task automatic drop_start(int hold, int pages, output longint thaw_u);
    int delay[MaxChips];
    look_deg = real'(env.rng.range(-300, 300)) / 10.0;
    num_aux = 4 * env.num_elem - 1;
    if (ndb_casad_init(2, env.num_elem, env.num_beam) != 0) ndb_log::error("adaptation model not built");
    if (ndb_casad_page(look_deg, num_aux) != num_aux) ndb_log::error("pages not built");

    foreach (delay[c]) delay[c] = 0;
    hops(-1);
    env.links[1].latency = env.hop_latency[1];
    env.cas_timeout[0] = {16'(hold), 16'(SpecMergeTimeout)};
    env.power_on(delay);
    env.configure(0, 0);
    env.release_all(1, 0);
    env.learn_indices(env.chips[0].ranges[$].start);
    clear_adapt_counts(0);
    env.chips[0].apb.wr(AddrIrqStatus, 32'hFFFF_FFFF);
    ndb_casad_base(0, env.chips[0].index_offset);
    ndb_casad_base(1, env.chips[0].index_offset);
    ndb_casad_offset(1, 0);

    configure_engine(0);
    for (int page = 0; page < pages; page++) write_pages(0, 1, page);
    for (int b = 0; b < env.num_beam; b++) begin
      ndb_casad_cfg(1, b, num_aux, commit_period(b), 3, 6, 7, 0, 4, AcqLen, Delta, GuardOff);
      for (int page = 0; page < pages; page++)
        for (int word = 0; word <= num_aux; word++)
          if (ndb_casad_model_page(1, b, page, word) != 0) ndb_log::error("model refused a page of its last chip");
    end
    thaw_u = env.cycle + 400;
    for (int b = 0; b < env.num_beam; b++) begin
      engine_at(thaw_u, 1, b, 1, RunThaw);
      ndb_casad_event(2 * thaw_u, 2, b, RunThaw, 1, 0);
    end
    drop_read = env.links[1].rec_seen.size();
    drop_ret_seq = 0;
    drop_ret_free = 0;
    drop_records = 0;
    drop_missing = 0;
    drop_dropped = 0;
    drop_taken = 0;
    ndb_log::info($sformatf("look %0.1f deg, %0d aux, hop latency %0d, HOLD %0d, CAS_APPLY_LEAD %0d played, thaw at %0d",
                            look_deg, num_aux, env.hop_latency[1], hold, drop_lead, thaw_u));
  endtask

  task automatic snap_drop_first();
    localparam int ShortInterval = 64;
    localparam int LongInterval = 110;
    localparam int Snapshots = 40;
    int dropped_before;
    longint thaw_u;
    longint first_u;
    longint realign_at;
    longint frame;
    env.max_cycles = 200000;
    drop_start(DropHold, 1, thaw_u);

    // snapshots every 64 clocks
    first_u = thaw_u + 200;
    drop_snapshots(first_u, ShortInterval);
    drop_run_until(first_u + longint'(ShortInterval) * Snapshots, "64-clock interval");
    drop_stop("64-clock interval");
    ndb_log::info($sformatf("64-clock interval: %0d snapshots taken, %0d dropped", drop_taken, drop_dropped));
    env.check(drop_taken >= 2 && drop_dropped >= 1, $sformatf(
              "64-clock interval: %0d snapshots taken and %0d dropped, the test needs both", drop_taken, drop_dropped));
    env.expect_counter(0, AddrSnapDropCnt, drop_dropped + drop_missing, "SNAP_DROP_CNT after the 64-clock interval");

    // snapshots every 110 clocks with a CMD.REALIGN between two frame starts
    dropped_before = drop_dropped;
    env.away_from_frame();
    first_u = env.cycle + 100;
    drop_snapshots(first_u, LongInterval);
    drop_run_until(first_u + longint'(LongInterval) * (Snapshots / 2), "110-clock interval");
    while (env.cycle % FramePeriod < 64 || env.cycle % FramePeriod > 128) begin
      env.clocks(1);
      drop_collect("110-clock interval");
    end
    env.chips[0].apb.wr(AddrCmd, 32'(1) << CmdRealignLsb);
    realign_at = env.cycle;
    frame = env.next_frame(realign_at);
    for (longint index = drop_snap_index; index < env.chips[0].index_of(frame - 16); index += 2 * LongInterval)
      if (index >= env.chips[0].index_of(realign_at + 16)) drop_must.push_back(index);
    ndb_log::info($sformatf("CMD.REALIGN in clock %0d, next frame start %0d, %0d snapshots on invalid beats",
                            realign_at, frame, drop_must.size()));
    env.check(drop_must.size() > 0, "no snapshot falls between the CMD.REALIGN and the next frame start");
    drop_run_until(frame + FramePeriod + longint'(LongInterval) * (Snapshots / 2), "110-clock interval");
    drop_stop("110-clock interval");
    ndb_log::info($sformatf("110-clock interval: %0d snapshots taken, %0d dropped in all", drop_taken,
                            drop_dropped));
    env.check(drop_dropped - dropped_before >= drop_must.size(), $sformatf(
              "110-clock interval: %0d snapshots dropped, %0d of them on invalid beats", drop_dropped - dropped_before,
              drop_must.size()));

    drop_finish();
  endtask

  // Counts, interrupt and the engine of the first chip against the model,
  // once the last update has been applied
  task automatic drop_finish();
    logic [31:0] status;
    env.clocks(2 * drop_lead + 400);
    env.expect_counter(0, AddrSnapDropCnt, drop_dropped + drop_missing, "SNAP_DROP_CNT");
    env.chips[0].apb.rd(AddrIrqStatus, status);
    env.check(status[IrqStatusSnapDropLsb] == 1'b1, "IRQ_STATUS.SNAP_DROP not set after dropped snapshots");
    expect_counts(0, no_counts(), "of the first chip");
    env.expect_counter(0, AddrCasRetSeqErrCnt, 0, "CAS_RET_SEQ_ERR_CNT");
    check_chip_engine(0, "after the run", 1);
    ndb_log::info($sformatf("%0d records, %0d snapshots taken, %0d dropped, %0d without a record", drop_records,
                            drop_taken, drop_dropped, drop_missing));
  endtask
endclass
