// Chain testbench: the tests, included in chain_env

    // Random settings and events that keep to what the specification settles
    function setting_t random_setting();
      setting_t s;
      int pick;
      s.num_aux = rand_range(0, 4) == 0 ? rand_range(1, 4) : rand_range(1, 63);
      pick = rand_range(0, 9);
      s.commit_period = pick < 3 ? 0 : pick < 5 ? rand_range(1, 3) : rand_range(4, 12);
      s.auto_swap = rand_range(0, 1);
      s.acq_mu = rand_range(0, 15);
      s.trk_mu = rand_range(0, 15);
      s.acq_leak = rand_range(0, 1) == 1 ? 0 : rand_range(1, 31);
      s.trk_leak = rand_range(0, 1) == 1 ? 0 : rand_range(1, 31);
      s.smooth = rand_range(0, 15);
      s.acq_len = rand_range(0, 3) == 0 ? 128 : rand_range(0, 24);
      pick = rand_range(0, 9);
      s.delta = pick < 7 ? (32'h0010_0000 + rand_range(0, 32'h0FFF_FFFF)) : int'($urandom);
      pick = rand_range(0, 9);
      s.guard = pick < 5 ? GuardOff : int'(32'd1 << rand_range(2, 24));
      return s;
    endfunction

    function void random_events(input int c, input int percent, output logic [NumBeam-1:0] valid,
                                output ectl_t ops[NumBeam]);
      valid = '0;
      for (int b = 0; b < NumBeam; b++) begin
        int frozen, page, tripped, applied, updates, commits, trips, voids, late, fault_count, acq;
        ops[b] = make_op(RUN_KEEP, 1'b0, 1'b0);
        if (rand_range(0, 99) >= percent) continue;
        ndb_ch_status(c, b, frozen, page, tripped, applied, updates, commits, trips, voids, late,
                      fault_count, acq);
        valid[b] = 1'b1;
        if (frozen != 0) begin
          bit thaw = rand_range(0, 9) < 6;
          bit clear = rand_range(0, 1) == 1;
          bit page_bit = rand_range(0, 1) == 1;
          if (thaw) ops[b] = make_op(RUN_THAW, tripped != 0 || clear, page_bit);
          else ops[b] = make_op(RUN_KEEP, clear, page_bit);
        end else begin
          case (rand_range(0, 3))
            0: ops[b] = make_op(RUN_FREEZE, rand_range(0, 3) == 0, page[0]);
            1: ops[b] = make_op(RUN_KEEP, 1'b1, page[0]);
            default: begin
              bit clear = rand_range(0, 1) == 1;
              bit page_bit = rand_range(0, 1) == 1;
              ops[b] = make_op(RUN_KEEP, clear, page_bit);
            end
          endcase
        end
      end
    endfunction

    // The chain of one: an engine in the last role whose own records come
    // back to it as its merged records, against the model's chain of one.
    // Random pages, settings, loop delays, snapshots and events, with guard
    // trips and dropped snapshots.
    task test_chain1_bitexact();
      int x_re[ArrayEntries];
      int x_im[ArrayEntries];
      logic [NumBeam-1:0] valid[Chips];
      ectl_t ops[Chips][NumBeam];
      int phases = 6;
      int close_behind = 0;

      bring_up(1, 1);
      random_pages(0, 64);
      for (int phase = 0; phase < phases; phase++) begin
        wait_idle();
        check_status($sformatf("phase %0d start", phase));
        for (int b = 0; b < NumBeam; b++) apply_setting(0, b, random_setting());
        tb.loop_delay[0] = rand_range(1, 40);
        tick(2);

        // rewrites of frozen beams' pages, the model deciding which are refused
        for (int n = 0; n < 4; n++) begin
          int re[64];
          int im[64];
          int beam = rand_range(0, NumBeam - 1);
          int page = rand_range(0, 1);
          int word = rand_range(0, 63);
          int bits = rand_range(12, 15);
          for (int k = 0; k < Entries; k++) begin
            re[k] = rand_signed(bits);
            im[k] = rand_signed(bits);
          end
          write_page_word(0, beam, page, word, re, im);
        end

        for (int n = 0; n < 60; n++) begin
          no_events(valid, ops);
          random_events(0, n == 0 ? 80 : 6, valid[0], ops[0]);
          random_array(rand_range(6, 14), x_re, x_im);
          take_snapshot(x_re, x_im, valid, ops);

          // Now and then two more snapshots close behind, so that the last
          // may find both buffers taken and be dropped
          if (close_behind == 0 && rand_range(0, 11) == 0) close_behind = 2;
          if (close_behind != 0) begin
            close_behind--;
            tick(rand_range(1, 32));
          end else begin
            tick(rand_range(520, 900));
          end
        end
        $display("phase %0d: loop %0d clocks, L %0d/%0d/%0d/%0d, updates %0d/%0d/%0d/%0d, trips %0d/%0d/%0d/%0d",
                 phase, tb.loop_delay[0], setting[0][0].num_aux, setting[0][1].num_aux, setting[0][2].num_aux,
                 setting[0][3].num_aux, updates_seen[0][0], updates_seen[0][1],
                 updates_seen[0][2], updates_seen[0][3], stat_trip[0][0], stat_trip[0][1],
                 stat_trip[0][2], stat_trip[0][3]);
      end
      wait_idle();
      check_status("end");
      expect_clean();
      $display("%0d snapshots, %0d dropped", snapshots, drops[0]);
      if (drops[0] == 0) error("no snapshot was dropped, the test missed its case");
      if (guard_commits[0][0] + guard_commits[0][1] + guard_commits[0][2] + guard_commits[0][3] == 0)
        error("no guard trip happened, the test missed its case");
    endtask

    // Use case 1 over the whole array
    task uc1_setup(input int n, input int commit_period);
      setting_t s;
      int status;
      bring_up(n, 16);
      status = ndb_ch_uc1_setup(n, 11 + n, 32'h57A7 + n, 0.25);
      if (status != 0) begin
        error($sformatf("scenario set-up failed (%0d)", status));
        finish_test();
      end
      all_uc1_pages();
      s = default_setting();
      s.num_aux = ndb_ch_uc1_aux();
      s.commit_period = commit_period;
      apply_all(s);
      tick(2);
    endtask

    // Thaw every beam on page 0 with the first snapshot
    function void thaw_all_events(input bit page, output logic [NumBeam-1:0] valid[Chips],
                                  output ectl_t ops[Chips][NumBeam]);
      common_events('1, make_op(RUN_THAW, 1'b1, page), valid, ops);
    endfunction

    task run_snapshots(input int count, input int interval, input bit scene,
                       input logic [NumBeam-1:0] first_valid[Chips],
                       input ectl_t first_ops[Chips][NumBeam]);
      int x_re[ArrayEntries];
      int x_im[ArrayEntries];
      longint start = cycle;
      logic [NumBeam-1:0] valid[Chips];
      ectl_t ops[Chips][NumBeam];
      for (int n = 0; n < count; n++) begin
        wait_until(start + longint'(n) * interval);
        if (scene) ndb_ch_uc1_snapshot(x_re, x_im);
        else ndb_ch_noise_snapshot(chips, x_re, x_im, 3000.0);
        if (n == 0) take_snapshot(x_re, x_im, first_valid, first_ops);
        else take_plain_snapshot(x_re, x_im);
      end
      wait_until(start + longint'(count) * interval);
    endtask

    task test_uc1(input int n);
      int x_re[ArrayEntries];
      int x_im[ArrayEntries];
      logic [NumBeam-1:0] valid[Chips];
      ectl_t ops[Chips][NumBeam];
      setting_t s;
      longint start;
      int stop_update = 0;
      bit done = 1'b0;
      int all_within = -1;
      real worst = -999.0;
      int worst_gap = 0;

      uc1_setup(n, 7);

      // settle every beam at its drawn start on page 1, white noise, no step scaling
      for (int c = 0; c < chips; c++) begin
        for (int b = 0; b < NumBeam; b++) begin
          s = setting[c][b];
          s.acq_mu = 0;
          s.acq_leak = 0;
          s.acq_len = SettleUpdates + 128;
          apply_setting(c, b, s);
        end
      end
      tick(2);

      // 640 updates, not snapshots, since drops leave some snapshots unused
      thaw_all_events(1'b1, valid, ops);
      start = cycle;
      for (int u = 0; u < MaxSnapshots; u++) begin
        int fewest = MaxUpdates;
        for (int b = 0; b < NumBeam; b++) begin
          if (updates_seen[last][b] < fewest) fewest = updates_seen[last][b];
        end
        if (fewest >= SettleUpdates) break;
        wait_until(start + longint'(u) * 256);
        ndb_ch_noise_snapshot(chips, x_re, x_im, 3000.0);
        if (u == 0) take_snapshot(x_re, x_im, valid, ops);
        else take_plain_snapshot(x_re, x_im);
      end
      wait_idle();
      for (int c = 0; c < chips; c++) begin
        for (int b = 0; b < NumBeam; b++) begin
          int wa_re[63];
          int wa_im[63];
          real target_rms;
          real error_rms;
          ndb_ch_wa(c, b, wa_re, wa_im);
          ndb_ch_uc1_start_error(c, b, wa_re, wa_im, target_rms, error_rms);
          $display("chip %0d beam %0d: start wa rms %.4f per component, %.4f from the drawn start after %0d updates",
                   c, b, target_rms, error_rms, updates_seen[last][b]);
          // the scenario starts with 128 acquisition updates
          s = setting[c][b];
          s.acq_mu = 3;
          s.acq_leak = 6;
          s.acq_len = updates_seen[last][b] + 128;
          apply_setting(c, b, s);
        end
      end
      tick(2);

      // the scenario, its first snapshot switching every beam to page 0 with wa kept
      target_db = ndb_ch_uc1_lcmv_db() > ndb_ch_uc1_block_db() ? ndb_ch_uc1_lcmv_db() :
          ndb_ch_uc1_block_db();
      common_events('1, make_op(RUN_KEEP, 1'b0, 1'b0), valid, ops);
      track_start();
      gap_start();
      start = cycle;
      for (int u = 0; u < MaxSnapshots && !done; u++) begin
        wait_until(start + longint'(u) * 256);
        ndb_ch_uc1_snapshot(x_re, x_im);
        if (u == 0) take_snapshot(x_re, x_im, valid, ops);
        else take_plain_snapshot(x_re, x_im);
        done = 1'b1;
        for (int b = 0; b < NumBeam; b++) begin
          if ((reach_update[b] < 0 || last_commit_update[b] - reach_update[b] < HoldUpdates) &&
              updates_seen[last][b] - track_base[b] < MaxUpdates)
            done = 1'b0;
        end
        stop_update = u + 1;
      end
      wait_idle();
      gap_enable = 1'b0;
      track = 1'b0;
      check_status("end");
      expect_clean();

      $display("scenario on %0d chips: target %.2f dB (whole-array LCMV %.2f dB, block-diagonal GSC %.2f dB, bound %.2f dB), %0d updates run, %0d clipped samples, %0d common drops",
               n, target_db, ndb_ch_uc1_lcmv_db(), ndb_ch_uc1_block_db(), ndb_ch_uc1_bound_db(),
               updates_seen[last][0] - track_base[0], ndb_ch_uc1_clipped(), common_drops);
      $display("%0d scenario snapshots offered", stop_update);
      for (int b = 0; b < NumBeam; b++) begin
        int gap = 0;
        for (int c = 0; c < chips; c++) if (gap_max[c][b] > gap) gap = gap_max[c][b];
        $display("beam %0d: from %.2f dB, last commit %.2f dB after %0d updates, within 3 dB from update %0d, longest update gap %0d clocks",
                 b, first_sinr[b], last_sinr[b], last_commit_update[b], reach_update[b], gap);
        if (reach_update[b] < 0 || reach_update[b] > MaxUpdates)
          error($sformatf("beam %0d not within 3 dB of the optimum within %0d updates", b, MaxUpdates));
        if (gap > UpdateGapLimit || gap == 0)
          error($sformatf("beam %0d longest update gap %0d clocks (limit %0d)", b, gap, UpdateGapLimit));
        if (reach_update[b] > all_within) all_within = reach_update[b];
        if (target_db - last_sinr[b] > worst) worst = target_db - last_sinr[b];
        if (gap > worst_gap) worst_gap = gap;
      end
      if (mixed_drops != 0) error($sformatf("%0d snapshots dropped on some chips only", mixed_drops));
      $display("figures: worst beam %.2f dB below the optimum, all beams within 3 dB from update %0d, longest update gap %0d clocks",
               worst, all_within, worst_gap);
    endtask

    // Snapshots every 64 clocks: the chips must drop the same snapshots
    task test_snap64();
      logic [NumBeam-1:0] valid[Chips];
      ectl_t ops[Chips][NumBeam];
      uc1_setup(4, 3);
      thaw_all_events(1'b0, valid, ops);
      run_snapshots(800, 64, 1'b1, valid, ops);
      wait_idle();
      check_status("end");
      expect_clean();
      $display("%0d snapshots, %0d dropped on every chip, %0d on some chips only", snapshots,
               common_drops, mixed_drops);
      if (mixed_drops != 0) error($sformatf("%0d snapshots dropped on some chips only", mixed_drops));
      if (common_drops == 0) error("no snapshot was dropped, the test missed its case");
    endtask

    // A freeze is seen only once the beam's earlier updates are written back
    task test_freeze_handover();
      logic [NumBeam-1:0] valid[Chips];
      ectl_t ops[Chips][NumBeam];
      int expected[Chips];
      int x_re[ArrayEntries];
      int x_im[ArrayEntries];
      longint start;
      uc1_setup(4, 0);
      thaw_all_events(1'b0, valid, ops);
      run_snapshots(30, 256, 1'b1, valid, ops);

      for (int round = 0; round < 3; round++) begin
        int beam = round % NumBeam;
        // freeze on every chip with a snapshot while the beam's last pass waits for its update
        common_events(4'(1 << beam), make_op(RUN_FREEZE, round == 2, 1'b0), valid, ops);
        ndb_ch_uc1_snapshot(x_re, x_im);
        take_snapshot(x_re, x_im, valid, ops);
        for (int c = 0; c < chips; c++) begin
          int frozen, page, tripped, applied, updates, commits, trips, voids, late, fault_count, acq;
          ndb_ch_status(c, beam, frozen, page, tripped, applied, updates, commits, trips, voids,
                        late, fault_count, acq);
          expected[c] = commits;
        end
        start = cycle;
        for (int n = 1; n < 8; n++) begin
          wait_until(start + longint'(n) * 256);
          ndb_ch_uc1_snapshot(x_re, x_im);
          take_plain_snapshot(x_re, x_im);
        end
        wait_until(start + 8 * 256);
        for (int c = 0; c < chips; c++) begin
          if (!tb.stat[c].frozen[beam]) error($sformatf("chip %0d: beam %0d not frozen", c, beam));
          else if (frozen_rise[c][beam] != expected[c])
            error($sformatf("chip %0d: beam %0d showed frozen after %0d commits, its passes before the freeze made %0d",
                            c, beam, frozen_rise[c][beam], expected[c]));
        end
        // the common thaw hands the beam back
        common_events(4'(1 << beam), make_op(RUN_THAW, 1'b0, 1'b0), valid, ops);
        run_snapshots(12, 256, 1'b1, valid, ops);
      end
      wait_idle();
      check_status("end");
      expect_clean();
    endtask

    // Commits beside engine-control events at every position between snapshots
    task test_sched_swap();
      logic [NumBeam-1:0] valid[Chips];
      ectl_t ops[Chips][NumBeam];
      int x_re[ArrayEntries];
      int x_im[ArrayEntries];
      longint start;
      uc1_setup(4, 0);
      thaw_all_events(1'b0, valid, ops);
      run_snapshots(8, 256, 1'b1, valid, ops);
      start = cycle;
      for (int n = 0; n < 160; n++) begin
        wait_until(start + longint'(n) * 256);
        ndb_ch_uc1_snapshot(x_re, x_im);
        case (n % 8)
          // freeze and thaw beam 3, switching its page while frozen
          1: common_events(4'b1000, make_op(RUN_FREEZE, 1'b0, 1'b0), valid, ops);
          3: common_events(4'b1000, make_op(RUN_KEEP, 1'b0, 1'(n / 8 % 2)), valid, ops);
          5: common_events(4'b1000, make_op(RUN_THAW, 1'b0, 1'(n / 8 % 2)), valid, ops);
          // clear-wa of beam 1 and a page reselect of beam 2 while running
          6: common_events(4'b0110, make_op(RUN_KEEP, 1'b1, 1'b0), valid, ops);
          default: no_events(valid, ops);
        endcase
        take_snapshot(x_re, x_im, valid, ops);
        // a lone event somewhere between this snapshot and the next
        if (n % 4 == 2) begin
          wait_until(start + longint'(n) * 256 + longint'(rand_range(1, 255)));
          send_common(4'b0001, RUN_KEEP, 1'b0, 1'b0);
        end
      end
      wait_idle();
      check_status("end");
      expect_clean();
      if (commit_groups == 0) error("no commit was compared across the chips");
    endtask

    // A lost update record, then a lost trip record
    task test_lost_update();
      logic [NumBeam-1:0] valid[Chips];
      ectl_t ops[Chips][NumBeam];
      int x_re[ArrayEntries];
      int x_im[ArrayEntries];
      uc1_setup(4, 3);
      thaw_all_events(1'b0, valid, ops);
      run_snapshots(12, 1024, 1'b1, valid, ops);

      // chip 0 misses beam 1's update; the next records disagree and trip the beam everywhere
      arm_drop(1'b1, 0, 1, DropRealUpdate, 3);
      plan_late[1] = 1 << 0;
      no_events(valid, ops);
      run_snapshots(4, 1024, 1'b1, valid, ops);
      for (int c = 0; c < chips; c++) begin
        if (!tb.stat[c].tripped[1]) error($sformatf("chip %0d: beam 1 not tripped after the lost update", c));
      end
      expect_count("cascade faults after the lost update", last, faults[last], 1);
      expect_count("hold time-outs after the lost update", 0, hold_timeouts[0], 1);
      if (rec_drops[0] == 0) error("chip 0 counted no record drop for the lost word");
      common_events(4'b0010, make_op(RUN_THAW, 1'b0, 1'b0), valid, ops);
      run_snapshots(10, 1024, 1'b1, valid, ops);

      // chips 0 and 1 miss beam 2's update, then chip 0 misses the trip
      arm_drop(1'b1, 1, 2, DropRealUpdate, 2);
      plan_late[2] = (1 << 0) | (1 << 1);
      no_events(valid, ops);
      run_snapshots(1, 1024, 1'b1, valid, ops);
      arm_drop(1'b1, 0, 2, DropTrip, 4);
      plan_late[2] = 1 << 0;
      run_snapshots(4, 1024, 1'b1, valid, ops);
      for (int c = 0; c < chips; c++) begin
        if (!tb.stat[c].tripped[2]) error($sformatf("chip %0d: beam 2 not tripped after the lost trip record", c));
      end
      common_events(4'b0100, make_op(RUN_THAW, 1'b0, 1'b0), valid, ops);
      run_snapshots(10, 1024, 1'b1, valid, ops);
      wait_idle();
      check_status("end");
      expect_count("cascade faults", last, faults[last], model_faults());
      for (int c = 0; c < chips; c++) begin
        expect_count("hold time-outs", c, hold_timeouts[c], model_late(c));
        expect_count("late updates", c, late_updates[c], 0);
        expect_count("merge time-outs", c, merge_timeouts[c], 0);
        expect_count("stale records", c, stales[c], 0);
      end
      if (words_dropped != 3) error($sformatf("%0d words dropped, the test planned 3", words_dropped));
    endtask

    // The acquisition-to-tracking switch of the last chip sets LEAK for every chip
    task test_leak_switch();
      logic [NumBeam-1:0] valid[Chips];
      ectl_t ops[Chips][NumBeam];
      setting_t s;
      uc1_setup(4, 2);
      for (int c = 0; c < chips; c++) begin
        for (int b = 0; b < NumBeam; b++) begin
          if (c == last) begin
            s = setting[c][b];
            s.acq_len = 20 + 4 * b;
            s.acq_mu = 3;
            s.acq_leak = 6;
            s.trk_mu = 7;
            s.trk_leak = 3;
          end else begin
            // the other chips' settings must not matter
            s = random_setting();
            s.num_aux = setting[c][b].num_aux;
          end
          apply_setting(c, b, s);
        end
      end
      tick(2);
      thaw_all_events(1'b0, valid, ops);
      run_snapshots(60, 256, 1'b1, valid, ops);
      // a common clear-wa starts acquisition again
      common_events('1, make_op(RUN_KEEP, 1'b1, 1'b0), valid, ops);
      run_snapshots(60, 256, 1'b1, valid, ops);
      wait_idle();
      check_status("end");
      expect_clean();
    endtask

    // Guard trips decided by the last chip: every chip's guard commit in one clock
    task test_guard_trip();
      logic [NumBeam-1:0] valid[Chips];
      ectl_t ops[Chips][NumBeam];
      setting_t s;
      uc1_setup(4, 5);
      for (int c = 0; c < chips; c++) begin
        for (int b = 0; b < NumBeam; b++) begin
          s = setting[c][b];
          s.guard = c == last ? 2 + 40 * b : 0;
          apply_setting(c, b, s);
        end
      end
      tick(2);
      thaw_all_events(1'b0, valid, ops);
      run_snapshots(12, 256, 1'b1, valid, ops);
      for (int round = 0; round < 4; round++) begin
        common_events('1, make_op(RUN_THAW, 1'b0, 1'b0), valid, ops);
        run_snapshots(12, 256, 1'b1, valid, ops);
      end
      wait_idle();
      check_status("end");
      expect_clean();
      for (int c = 0; c < chips; c++) begin
        for (int b = 0; b < NumBeam; b++) begin
          if (guard_commits[c][b] == 0) error($sformatf("chip %0d: beam %0d never tripped", c, b));
        end
      end
    endtask

    // A soft reset or rst_n of one chip during adaptation
    task test_chip_reset(input bit hard);
      logic [NumBeam-1:0] valid[Chips];
      ectl_t ops[Chips][NumBeam];
      int victim = hard ? 2 : 1;
      longint snap_at;
      longint release_at;
      longint rejoin_at;
      uc1_setup(4, 3);
      wait_until((cycle / 1024 + 1) * 1024);
      thaw_all_events(1'b0, valid, ops);
      run_snapshots(8, 2048, 1'b1, valid, ops);

      // The reset spans the next snapshot and ends 700 clocks after it. The
      // chip rejoins at the frame 1,024 clocks after the snapshot and takes
      // return words again 256 clocks later, so every update record of that
      // snapshot is lost to the chips before it and their held passes time
      // out.
      snap_at = cycle + 2048;
      tick(1400);
      $display("cycle %0d: chip %0d %s", cycle, victim, hard ? "rst_n" : "soft reset");
      if (hard) tb.rst_n[victim] = 1'b0;
      else tb.soft_rst[victim] = 1'b1;
      tb.aligned[victim] = 1'b0;
      former_clear(victim);
      ndb_ch_chip_reset(victim, hard);
      absent_mask = 1 << victim;
      no_events(valid, ops);
      wait_until(snap_at);
      run_snapshots(1, 700, 1'b1, valid, ops);

      // release, and after rst_n the role is set again in a soft reset
      if (hard) begin
        tb.role[victim] = RoleStandalone;
        tb.rst_n[victim] = 1'b1;
        base[victim] = -2 * (cycle + 3);
        tick(16);
        tb.soft_rst[victim] = 1'b1;
        tick(8);
        tb.role[victim] = role_of(victim);
        tb.soft_rst[victim] = 1'b0;
      end else begin
        tb.soft_rst[victim] = 1'b0;
      end
      release_at = cycle;
      former_clear(victim);

      // the chip rejoins at the next frame-marked beat, where both hops align
      rejoin_at = (release_at / FramePeriod + 1) * FramePeriod;
      wait_until(rejoin_at);
      tb.aligned[victim] = 1'b1;
      set_offset(victim);
      if (victim + 1 < chips) set_offset(victim + 1);
      absent_mask = 0;
      $display("cycle %0d: chip %0d rejoins", cycle, victim);
      wait_until(snap_at + 2048);

      run_snapshots(4, 2048, 1'b1, valid, ops);
      for (int c = 0; c < chips; c++) begin
        for (int b = 0; b < NumBeam; b++) begin
          if (!tb.stat[c].tripped[b]) error($sformatf("chip %0d: beam %0d not tripped after the reset", c, b));
        end
      end
      common_events('1, make_op(RUN_THAW, 1'b0, 1'b0), valid, ops);
      run_snapshots(12, 2048, 1'b1, valid, ops);
      wait_idle();
      check_status("end");
      expect_count("cascade faults", last, faults[last], model_faults());
      if (victim + 1 < chips)
        expect_count("merge time-outs", victim + 1, merge_timeouts[victim+1], NumBeam);
      for (int c = 0; c < chips; c++) begin
        if (c != victim) expect_count("hold time-outs", c, hold_timeouts[c], model_late(c));
      end
    endtask
