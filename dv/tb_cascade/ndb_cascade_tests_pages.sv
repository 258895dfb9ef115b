// Multi-chip tests of the page locks of a first chip
class ndb_cas_page_tests extends ndb_cas_reset_tests;
  // The chain behind chip 0 is played as in cas_snap_drop_first, with a last
  // chip whose CAS_APPLY_LEAD is 400. HOLD covers MERGE plus that lead.
  localparam int LockLead = 400;
  localparam int LockHold = 700;
  localparam int LockInterval = 64;
  localparam int LockCases = 5;

  // Clocks between the write attempts that follow the second event
  localparam int AttemptGap = 120;

  typedef struct {
    string label;
    longint done;
    bit err;
    int seen;
  } attempt_t;

  attempt_t attempts[$];
  bit collecting;

  // The staging window holds the page word apart from entry 0
  bit staging_whole;

  function new(ndb_cas_env env);
    super.new(env);
  endfunction

  task automatic run(string name);
    case (name)
      "cas_page_lock_queued": page_lock_queued();
      default: super.run(name);
    endcase
  endtask

  // Testbench clock in which a sample index of chip 0 is at its ingest output
  function longint ingest_clock(longint index);
    return (index - env.chips[0].index_offset) / 2 + 4;
  endfunction

  function string relative(string base, longint clocks);
    return clocks < 0 ? $sformatf("%s - %0d", base, -clocks) : $sformatf("%s + %0d", base, clocks);
  endfunction

  function string seen_text(int seen);
    string text;
    if (seen == 0) text = "unchanged";
    else if (seen == 1) text = "written";
    else text = "neither";
    return text;
  endfunction

  // Records answered in the background while the firmware accesses run
  task automatic collect_start(string phase, bit frozen_ok = 0);
    collecting = 1;
    fork
      while (collecting) begin
        env.clocks(1);
        drop_collect(phase, frozen_ok);
      end
    join_none
  endtask

  task automatic collect_stop();
    collecting = 0;
    env.clocks(2);
  endtask

  task automatic wait_clock(longint at);
    while (env.cycle < at) env.clocks(1);
  endtask

  // Entry k of a page word as written at set-up, or marked by entry 0
  // complemented. Only entry 0 is staged between attempts, because a full
  // word takes about 200 clocks of APB writes in the full build.
  function logic [31:0] lock_entry(int word, int k, bit marked);
    logic [31:0] entry;
    entry = 32'(ndb_casad_page_word(0, word, k));
    return marked && k == 0 ? ~entry : entry;
  endfunction

  task automatic stage(int word, bit marked);
    if (staging_whole) begin
      env.chips[0].apb.wr(WinStagingBase, lock_entry(word, 0, marked));
      return;
    end
    for (int k = 0; k < 4 * env.num_elem; k++)
      env.chips[0].apb.wr(WinStagingBase + 18'(4 * k), lock_entry(word, k, marked));
    staging_whole = 1;
  endtask

  // PAGE_CMD write of page 1 of beam 0 from the staging window
  task automatic page_write(int word, output bit err, output longint done);
    env.chips[0].apb.write(AddrPageCmd, 32'(word | (1 << PageCmdPageLsb)), err, 4'hF, PageCmdWaitLimit);
    done = env.chips[0].apb.last_done;
  endtask

  // Page 1 word of beam 0 read back: 0 as written at set-up, 1 marked, 2 neither
  task automatic read_back(int word, output int seen);
    bit err;
    bit plain;
    bit marked;
    env.chips[0].apb.write(AddrPageCmd, 32'(word | (1 << PageCmdPageLsb)) | (32'(1) << PageCmdReadLsb), err, 4'hF,
                           PageCmdWaitLimit);
    if (err) ndb_log::error($sformatf("PAGE_CMD read of beam 0 page 1 word %0d got PSLVERR", word));
    plain = 1;
    marked = 1;
    for (int k = 0; k < 4 * env.num_elem; k++) begin
      logic [31:0] data;
      env.chips[0].apb.rd(WinStagingBase + 18'(4 * k), data);
      if (data != lock_entry(word, k, 0)) plain = 0;
      if (data != lock_entry(word, k, 1)) marked = 0;
    end
    seen = plain ? 0 : marked ? 1 : 2;
    staging_whole = seen != 2;
  endtask

  // One marked word written to page 1 and read back. A write that is
  // taken is undone at once, so that page 1 is whole whenever the beam
  // could use it.
  task automatic attempt(string name, string label, int word, bit staged = 0);
    attempt_t entry;
    if (!staged) stage(word, 1);
    page_write(word, entry.err, entry.done);
    read_back(word, entry.seen);
    entry.label = label;
    attempts.push_back(entry);
    if (!entry.err) begin
      bit err;
      longint done;
      int seen;
      stage(word, 0);
      page_write(word, err, done);
      read_back(word, seen);
      if (err || seen != 0)
        ndb_log::error($sformatf("%s: %s, page 1 word %0d not restored (PSLVERR %0b in clock %0d)", name, label,
                                 word, err, done));
    end
  endtask

  // Engine control of beam 0 with a page and nothing else, placed through
  // IMM_EVENT and given to the model at the index that the chip chose
  task automatic imm_page(int page, output longint index);
    int op;
    bit err;
    op = int'(OpEngineCtl) | (page << CmdOpPageLsb);
    env.chips[0].apb.write(AddrImmEvent, 32'(op), err);
    env.chips[0].apb.rd64(AddrImmIndexLo, index);
    if (err) begin
      ndb_log::error($sformatf("IMM_EVENT 0x%08h got PSLVERR", op));
      return;
    end
    if (ndb_cas_event(0, index, op) != 0) ndb_log::error("chip model refused the event");
    ndb_casad_event(index - env.chips[0].index_offset, 3, 0, 0, 0, page);
  endtask

  // The snapshot of the schedule that an event at index goes with
  function longint snapshot_of(longint first, longint index);
    longint step;
    step = 2 * LockInterval;
    if (index <= first) return first;
    return first + (index - first + step - 1) / step * step;
  endfunction

  // Clock of the latest apply index sent for a pass of a snapshot before the index
  function longint last_apply_before(longint index);
    longint clock;
    clock = -1;
    foreach (drop_pass_apply[snap])
      if (snap < index && ingest_clock(drop_pass_apply[snap]) > clock) clock = ingest_clock(drop_pass_apply[snap]);
    return clock;
  endfunction

  // Arrival of the first pass record of a snapshot at or after the index
  function longint first_pass_after(longint index);
    longint at;
    at = -1;
    foreach (drop_pass_at[snap])
      if (snap >= index && (at < 0 || drop_pass_at[snap] < at)) at = drop_pass_at[snap];
    return at;
  endfunction

  // E1 (page 1) on a dropped snapshot, then E2 (page 0) on a later dropped
  // snapshot, with PAGE_CMD writes to page 1 of beam 0 after each.
  task automatic lock_case(int number, int e1_after, int c1_offset, int c2_offset, int word);
    string name;
    longint first_u;
    longint first;
    longint e1;
    longint e2;
    longint c1;
    longint c2;
    longint lock_low;
    longint free_from;
    longint refused_from;
    attempt_t unchanged;
    int logged;
    name = $sformatf("case %0d", number);
    attempts.delete();
    staging_whole = 0;

    first_u = env.cycle + 100;
    drop_snapshots(first_u, LockInterval);
    first = drop_snap_index;
    collect_start(name);
    stage(word, 0);

    // E1, a write of the unchanged word that completes in c1 + 10 or c1 + 11,
    // and a marked one after it
    wait_clock(first_u + e1_after);
    imm_page(1, e1);
    c1 = ingest_clock(e1);
    wait_clock(c1 + c1_offset - 5);
    unchanged.label = "unchanged word after E1";
    unchanged.seen = 0;
    page_write(word, unchanged.err, unchanged.done);
    attempts.push_back(unchanged);
    attempt(name, "first write after E1", word);

    // E2 once the snapshot of E1 has passed, then the swept write
    stage(word, 1);
    wait_clock(ingest_clock(snapshot_of(first, e1)) + 2);
    imm_page(0, e2);
    c2 = ingest_clock(e2);
    wait_clock(c2 + c2_offset - 5);
    attempt(name, $sformatf("write at c2 + %0d", c2_offset), word, 1);

    // further writes until a pass after E2 has shown that E2 was applied
    do begin
      wait_clock(env.cycle + AttemptGap);
      free_from = first_pass_after(e2);
      attempt(name, $sformatf("write %0d after E2", attempts.size()), word);
    end while (free_from < 0 || attempts[$].done - 3 < free_from);
    collect_stop();
    drop_stop(name);

    // lock window from the apply indices sent and the pass records seen
    lock_low = last_apply_before(e2);
    refused_from = c1 + 11;
    ndb_log::info($sformatf(
                  "%s: E1 at %0d (snapshot %0d, c1 %0d), E2 at %0d (snapshot %0d, c2 %0d), word %0d",
                  name, e1, snapshot_of(first, e1), c1, e2, snapshot_of(first, e2), c2, word));
    ndb_log::info($sformatf("%s: page 1 locked at least from clock %0d through %0d, free from %0d", name,
                            c1 + 8, lock_low, free_from));
    env.check(drop_kind.exists(snapshot_of(first, e1)) && drop_kind[snapshot_of(first, e1)], $sformatf(
              "%s: the snapshot of E1 was not dropped, the case does not hold", name));
    env.check(drop_kind.exists(snapshot_of(first, e2)) && drop_kind[snapshot_of(first, e2)], $sformatf(
              "%s: the snapshot of E2 was not dropped, the case does not hold", name));
    env.check(lock_low >= 0 && lock_low > c2 + c2_offset, $sformatf(
              "%s: last update before E2 applied in clock %0d, not after the swept write", name, lock_low));
    logged = 0;
    foreach (attempts[i]) begin
      string rule;
      bit locked;
      bit free;
      locked = attempts[i].done >= refused_from && attempts[i].done - 3 <= lock_low;
      free = attempts[i].done <= c1 + 10 || (free_from >= 0 && attempts[i].done - 3 >= free_from);
      rule = locked ? "locked" : free ? "free" : "open";
      ndb_log::info($sformatf("%s: %s completed in clock %0d (%s, %s), PSLVERR %0b, read back %s, %s", name,
                              attempts[i].label, attempts[i].done, relative("c1", attempts[i].done - c1),
                              relative("c2", attempts[i].done - c2), attempts[i].err, seen_text(attempts[i].seen),
                              rule));
      if (locked) begin
        env.check(attempts[i].err, $sformatf(
                  "%s: %s to page 1 of beam 0 completed in clock %0d without PSLVERR, E1 pending from %0d and page 1 locked through at least %0d",
                  name, attempts[i].label, attempts[i].done, c1 + 8, lock_low));
        env.check(attempts[i].seen == 0, $sformatf("%s: page 1 word read back %s after the %s in clock %0d", name,
                                                   seen_text(attempts[i].seen), attempts[i].label,
                                                   attempts[i].done));
      end else if (free) begin
        env.check(!attempts[i].err, $sformatf("%s: %s completed in clock %0d with PSLVERR, page 1 not locked",
                                              name, attempts[i].label, attempts[i].done));
        if (i > 0)
          env.check(attempts[i].seen == 1, $sformatf("%s: %s was taken in clock %0d, read back %s", name,
                                                     attempts[i].label, attempts[i].done,
                                                     seen_text(attempts[i].seen)));
      end else if (attempts[i].err != (attempts[i].seen == 0)) begin
        ndb_log::error($sformatf("%s: %s in clock %0d, PSLVERR %0b, and page 1 word read back %s", name,
                                 attempts[i].label, attempts[i].done, attempts[i].err,
                                 seen_text(attempts[i].seen)));
      end
      if (locked) logged++;
    end
    env.check(logged >= 2, $sformatf("%s: only %0d writes fell while page 1 was surely locked", name, logged));
    env.check(attempts[$].done - 3 >= free_from && !attempts[$].err, $sformatf(
              "%s: the last write, in clock %0d, was not taken after the lock had ended", name, attempts[$].done));
  endtask

  task automatic page_lock_queued();
    int e1_after[LockCases] = '{460, 400, 500, 360, 420};
    int c1_offset[LockCases] = '{10, 11, 10, 11, 12};
    int c2_offset[LockCases] = '{45, 11, 200, 400, 14};
    int words[LockCases] = '{5, 1, 9, 0, 14};
    longint thaw_u;
    logic [31:0] status;
    env.max_cycles = 200000;
    drop_lead = LockLead;
    drop_start(LockHold, 2, thaw_u);
    wait_clock(thaw_u + 200);

    for (int i = 0; i < LockCases; i++) begin
      lock_case(i, e1_after[i], c1_offset[i], c2_offset[i], words[i] % (num_aux + 1));
      env.chips[0].apb.rd(AddrAdStatus, status);
      env.check(status[AdStatusPageLsb] == 1'b0 && status[AdStatusFrozenLsb] == 1'b0, $sformatf(
                "case %0d: AD_STATUS 0x%0h at the end, beam 0 should run on page 0", i, status));
    end

    drop_finish();
  endtask
endclass
