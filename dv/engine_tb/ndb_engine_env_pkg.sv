// Engine testbench environment: stimulus, checks and the tests
package ndb_engine_env_pkg;
  import ndb_pkg::*;
  import ndb_regmap_pkg::AddrWidth;
  import ndb_regmap_pkg::AddrPageCmd;
  import ndb_regmap_pkg::WinStagingBase;
  import ndb_engine_tb_pkg::*;

  localparam int unsigned NumElem = 16;
  localparam int unsigned NumBeam = 4;
  localparam int unsigned Entries = NumElem * StTaps;
  localparam int SnapshotClocks = 256;
  localparam int PageCmdLimit = 80;
  localparam int UpdateGapLimit = 400;
  localparam int StallLimit = 20000;
  localparam int DefaultGuard = 32'h0010_0000;
  localparam int DefaultDelta = 32'h0010_0000;
  localparam int MaxUpdates = 4096;
  localparam int HoldUpdates = 1024;
  localparam realtime SamplePoint = 0.5ns;
  localparam int unsigned DigestStart = 32'h811C_9DC5;
  localparam int unsigned DigestBits = Entries * 48;

  // FNV-1a step on a whole word, with a shift that carries high bits down
  function automatic int unsigned digest_word(input int unsigned digest, input logic [31:0] word);
    int unsigned value = (digest ^ word) * 32'h0100_0193;
    return value ^ (value >> 15);
  endfunction

  function automatic int unsigned digest_bits(input int unsigned digest, input int bits,
                                              input logic [DigestBits-1:0] value);
    for (int low = 0; low < bits; low += 32) begin
      digest = digest_word(digest, value[low+:32]);
    end
    return digest;
  endfunction

  typedef struct {
    int num_aux;
    int commit_period;
    int auto_swap;
    int acq_mu;
    int acq_leak;
    int trk_mu;
    int trk_leak;
    int smooth;
    int acq_len;
    int delta;
    int guard;
  } setting_t;

  typedef virtual ndb_engine_tb_if tb_vif_t;
  typedef virtual ndb_snap_if #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) snap_vif_t;
  typedef virtual ndb_commit_if #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) commit_vif_t;
  typedef virtual ndb_traj_if #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) traj_vif_t;
  typedef virtual ndb_mem_if mem_vif_t;

  typedef enum int {
    TrackOff,
    TrackConverge,
    TrackWindow
  } track_e;

  class engine_env;
    tb_vif_t tb;
    snap_vif_t snap;
    commit_vif_t commit;
    mem_vif_t mem;
    traj_vif_t traj;

    engine_scoreboard board;
    setting_t setting[NumBeam];
    longint cycle;
    longint max_cycles;
    longint last_activity;
    bit buffer_free[2];
    bit buffer_released[2];
    longint index_next;
    string test_name;
    int unsigned seed;
    bit debug;
    bit traj_with_commit;
    int trajs_with_commit;
    int late_pulses;
    int timeout_pulses;
    bit send_dropped;
    int send_late_beams;
    int trip_extra[NumBeam];

    // Cascade tests: the chain model takes the snapshots, and below the last
    // role the test checks the contribution records and sends the updates
    bit chain_mode;
    bit first_role;
    int event_chips;
    int update_delay;
    ndb_cascade_pkg::contrib_t expect_contrib[$];
    ndb_cascade_pkg::update_t expect_update[$];
    ndb_cascade_pkg::update_t deliver_update[$];
    longint deliver_cycle[$];
    int contribs_checked;

    // An update record the test sends itself, ahead of the model's, and the
    // apply index of a model record set as a gap after the one before it
    bit inject_pending;
    ndb_cascade_pkg::update_t inject_update;
    index_t inject_apply;
    int apply_gap[NumBeam];
    index_t last_apply;
    index_t held_apply[NumBeam][$];
    int held_commits_timed;
    // Update records that a test times itself: each goes out once the index
    // reaches timed_at, with its own A. The replies to the records of beams
    // in hold_beams wait in held_reply for the test, beside the record seen.
    ndb_cascade_pkg::update_t timed_update[$];
    longint timed_at[$];
    longint timed_apply[$];
    logic [NumBeam-1:0] hold_beams;
    ndb_cascade_pkg::update_t held_reply[$];
    ndb_cascade_pkg::contrib_t held_record[$];
    int late_timed;

    // Indices of the clocks of descriptors, records and commit writes, and
    // the count of commit writes with swap set
    longint offer_index;
    longint accept_index;
    longint contrib_index[NumBeam];
    longint commit_at[NumBeam][$];
    int swap_count[NumBeam];
    int count_skew[NumBeam][4];

    int update_count[NumBeam];
    int stat_update_count[NumBeam];
    int stat_commit_count[NumBeam];
    int stat_trip_count[NumBeam];
    bit gap_enable;
    longint last_update_cycle[NumBeam];
    int update_gap_max[NumBeam];
    int page_cmd_max;
    int staging_max;
    int late_descriptors;

    // Digests of the random numbers drawn and of the engine's outputs
    int unsigned stimulus_digest;
    int unsigned output_digest;
    int draws;

    // SINR tracking of committed weights
    track_e track_mode;
    int track_first;
    int track_window;
    real last_sinr[NumBeam];
    real last_optimum[NumBeam];
    int reach_update[NumBeam];
    int last_commit_update[NumBeam];
    real window_sinr_sum[NumBeam];
    real window_optimum_sum[NumBeam];
    int window_count[NumBeam];
    real min_sinr[NumBeam];

    function new(tb_vif_t tb, snap_vif_t snap, commit_vif_t commit, mem_vif_t mem, traj_vif_t traj);
      this.tb = tb;
      this.snap = snap;
      this.commit = commit;
      this.mem = mem;
      this.traj = traj;
      board = new();
      cycle = 0;
      last_activity = 0;
      index_next = 0;
      page_cmd_max = 0;
      staging_max = 0;
      gap_enable = 1'b0;
      track_mode = TrackOff;
      late_descriptors = 0;
      traj_with_commit = 1'b0;
      trajs_with_commit = 0;
      late_pulses = 0;
      timeout_pulses = 0;
      chain_mode = 1'b0;
      first_role = 1'b0;
      event_chips = 0;
      update_delay = 40;
      contribs_checked = 0;
      inject_pending = 1'b0;
      last_apply = '0;
      held_commits_timed = 0;
      for (int b = 0; b < NumBeam; b++) apply_gap[b] = -1;
      hold_beams = '0;
      late_timed = 0;
      offer_index = 0;
      accept_index = 0;
      send_dropped = 1'b0;
      send_late_beams = 0;
      stimulus_digest = DigestStart;
      output_digest = DigestStart;
      draws = 0;
      if (!$value$plusargs("TEST=%s", test_name)) test_name = "bitexact_wa";
      debug = $test$plusargs("DEBUG");
      if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 64'd40_000_000;
      seed = 32'h5EED_0000;
      for (int i = 0; i < test_name.len(); i++) seed = seed * 31 + 32'(test_name[i]);
      // Another stimulus seed for a test run by hand
      begin
        int unsigned extra;
        if ($value$plusargs("STIMULUS_SEED=%d", extra)) seed = seed ^ (extra * 32'h9E37_79B9);
      end
    endfunction

    // Inputs are driven at the falling edge and outputs are sampled there
    // too, half a clock after the DUT updates them. Sampling at the rising
    // edge raced the DUT's own updates in Verilator.
    task monitor();
      forever begin
        @(negedge tb.clk);
        cycle++;
        if (cycle > max_cycles) begin
          board.error($sformatf("cycle limit %0d reached", max_cycles));
          finish_test();
        end

        if (debug && (snap.valid || snap.ready || snap.release_buffer != 0)) begin
          $display("cycle %0d: valid %0d ready %0d release %b", cycle, snap.valid, snap.ready,
                   snap.release_buffer);
        end
        // outputs in reset are not checked, the work they belong to is cancelled
        if (tb.outputs_live) begin
          if (tb.update_valid) begin
            board.check_update(int'(tb.update_beam), tb.update_wa, cycle);
            update_count[tb.update_beam]++;
            last_activity = cycle;
            if (gap_enable && last_update_cycle[tb.update_beam] >= 0) begin
              if (cycle - last_update_cycle[tb.update_beam] > longint'(update_gap_max[tb.update_beam]))
                update_gap_max[tb.update_beam] = int'(cycle - last_update_cycle[tb.update_beam]);
            end
            last_update_cycle[tb.update_beam] = cycle;
          end

          if (commit.valid) begin
            if (first_role) check_commit_index(int'(commit.beam));
            commit_at[commit.beam].push_back(longint'(tb.index));
            if (commit.swap) swap_count[commit.beam]++;
            board.check_commit(int'(commit.beam), commit.swap, commit.weight, cycle);
            last_activity = cycle;
            if (!commit.owned[commit.beam]) begin
              board.error(
                  $sformatf(
                  "cycle %0d: commit of beam %0d while the shadow is not owned", cycle, commit.beam
                  ));
            end
            if (track_mode != TrackOff) track_commit(int'(commit.beam));
          end

          // The chain model gives no trajectory records. In the cascade tests
          // each record must come with a commit write of its beam and weights.
          if (traj.valid && traj_with_commit) begin
            trajs_with_commit++;
            if (!commit.valid || commit.beam != traj.beam || commit.weight != traj.weight) begin
              board.error($sformatf(
                          "cycle %0d: trajectory record of beam %0d without its commit", cycle,
                          traj.beam));
            end
          end else if (traj.valid) begin
            board.check_traj(int'(traj.beam), traj.update_count, longint'(traj.index), traj.weight,
                             cycle);
            last_activity = cycle;
          end

          digest_outputs();

          if (first_role) first_role_records();
          if (tb.stat.late_update) late_pulses++;
          if (tb.stat.hold_timeout) timeout_pulses++;
          for (int b = 0; b < NumBeam; b++) begin
            if (tb.stat.update[b]) stat_update_count[b]++;
            if (tb.stat.commit[b]) stat_commit_count[b]++;
            if (tb.stat.trip[b]) stat_trip_count[b]++;
          end

          // a released buffer may be written from the next clock on
          for (int i = 0; i < 2; i++) begin
            if (buffer_released[i]) begin
              buffer_free[i] = 1'b1;
              buffer_released[i] = 1'b0;
            end
            if (snap.release_buffer[i]) begin
              if (buffer_free[i]) begin
                board.error($sformatf("cycle %0d: buffer %0d released while free", cycle, i));
              end
              buffer_released[i] = 1'b1;
              last_activity = cycle;
            end
          end

          if (!board.idle() && cycle - last_activity > longint'(StallLimit)) begin
            board.error(
                $sformatf(
                "cycle %0d: no engine output for %0d clocks with work pending", cycle, StallLimit));
            report_pending();
            finish_test();
          end
        end
      end
    endtask

    // Status and handshakes every clock, data only with its valid
    function void digest_outputs();
      adapt_stat_t stat = tb.stat;
      if (stat.swap == '0) stat.swap_index = '0;
      output_digest = digest_bits(output_digest, $bits(stat), DigestBits'(stat));
      output_digest = digest_word(
          output_digest, 32'({snap.ready, snap.release_buffer, commit.owned, mem.done, mem.error}));
      if (mem.done) output_digest = digest_word(output_digest, mem.rdata);
      if (tb.update_valid) begin
        output_digest = digest_word(output_digest, 32'(tb.update_beam));
        output_digest = digest_bits(output_digest, $bits(tb.update_wa), DigestBits'(tb.update_wa));
      end
      if (commit.valid) begin
        output_digest = digest_word(output_digest, 32'({commit.beam, commit.swap}));
        output_digest =
            digest_bits(output_digest, $bits(commit.weight), DigestBits'(commit.weight));
      end
      if (traj.valid) begin
        output_digest = digest_word(output_digest, 32'(traj.beam));
        output_digest = digest_word(output_digest, traj.update_count);
        output_digest = digest_bits(output_digest, $bits(traj.index), DigestBits'(traj.index));
        output_digest = digest_bits(output_digest, $bits(traj.weight), DigestBits'(traj.weight));
      end
    endfunction

    function void report_pending();
      for (int b = 0; b < NumBeam; b++) begin
        $display("  beam %0d: %0d updates and %0d commits outstanding", b,
                 board.update_queue[b].size(), board.commit_queue[b].size());
      end
    endfunction

    function void track_commit(int beam);
      int  snapshot = board.last_commit_snapshot[beam];
      int  updates = snapshot - track_first;
      real sinr;
      real optimum;
      if (updates < 0) return;
      if (track_mode == TrackWindow && updates < track_window) return;
      sinr = ndb_sc_sinr_db(beam, board.last_commit_re[beam], board.last_commit_im[beam], snapshot);
      optimum = ndb_sc_optimum_db(beam, snapshot);
      last_sinr[beam] = sinr;
      last_optimum[beam] = optimum;
      last_commit_update[beam] = updates;
      if (sinr < min_sinr[beam]) min_sinr[beam] = sinr;
      if (sinr >= optimum - 3.0) begin
        if (reach_update[beam] < 0) reach_update[beam] = updates;
      end else begin
        reach_update[beam] = -1;
      end
      if (track_mode == TrackWindow && updates >= track_window) begin
        window_sinr_sum[beam] += sinr;
        window_optimum_sum[beam] += optimum;
        window_count[beam]++;
      end
    endfunction

    function void gap_start();
      gap_enable = 1'b1;
      for (int b = 0; b < NumBeam; b++) begin
        last_update_cycle[b] = -1;
        update_gap_max[b] = 0;
      end
    endfunction

    function void track_start(track_e mode, int window);
      track_mode   = mode;
      track_first  = ndb_em_snapshots();
      track_window = window;
      for (int b = 0; b < NumBeam; b++) begin
        reach_update[b] = -1;
        last_commit_update[b] = -1;
        last_sinr[b] = -999.0;
        min_sinr[b] = 999.0;
        window_sinr_sum[b] = 0.0;
        window_optimum_sum[b] = 0.0;
        window_count[b] = 0;
      end
    endfunction

    // Small helpers
    task tick(input int count = 1);
      repeat (count) @(negedge tb.clk);
    endtask

    // Every random number of a test comes from draw(), and a draw never sits
    // in an operand of || or && or in an argument list beside another draw.
    // In Verilator 5.052 a function call on the right of || runs even when the
    // left side is true, but not once the file carries coverage counters, so
    // the same seed gave other stimulus in a build with testbench coverage.
    function int unsigned draw();
      int unsigned value = $urandom;
      stimulus_digest = digest_word(stimulus_digest, value);
      draws++;
      return value;
    endfunction

    function int rand_range(input int low, input int high);
      return low + int'(draw() % 32'(high - low + 1));
    endfunction

    function int rand_signed(input int bits);
      if (bits <= 0) return 0;
      return $signed(draw()) >>> (32 - bits);
    endfunction

    function bit rand_bit();
      return rand_range(0, 1) == 1;
    endfunction

    function ectl_t make_op(input run_e run, input bit clear, input bit page);
      ectl_t op;
      op.run = run;
      op.clear_wa = clear;
      op.page = page;
      return op;
    endfunction

    function setting_t default_setting();
      setting_t s;
      s.num_aux = 63;
      s.commit_period = 0;
      s.auto_swap = 0;
      s.acq_mu = 3;
      s.acq_leak = 6;
      s.trk_mu = 7;
      s.trk_leak = 0;
      s.smooth = 4;
      s.acq_len = 128;
      s.delta = DefaultDelta;
      s.guard = DefaultGuard;
      return s;
    endfunction

    // Configuration is changed only while the engine is idle, so the engine
    // and the model apply it to the same passes
    task apply_setting(input int beam, input setting_t s);
      setting[beam] = s;
      tb.cfg.beam[beam].num_aux = 6'(s.num_aux);
      tb.cfg.beam[beam].commit_period = 8'(s.commit_period);
      tb.cfg.beam[beam].auto_swap = s.auto_swap[0];
      tb.cfg.beam[beam].acq_mu = 4'(s.acq_mu);
      tb.cfg.beam[beam].acq_leak = 5'(s.acq_leak);
      tb.cfg.beam[beam].trk_mu = 4'(s.trk_mu);
      tb.cfg.beam[beam].trk_leak = 5'(s.trk_leak);
      tb.cfg.beam[beam].smooth = 4'(s.smooth);
      tb.cfg.beam[beam].acq_len = 16'(s.acq_len);
      tb.cfg.beam[beam].delta = 32'(s.delta);
      tb.cfg.beam[beam].guard = 32'(s.guard);
      ndb_em_set_cfg(beam, s.num_aux, s.commit_period, s.auto_swap, s.acq_mu, s.acq_leak, s.trk_mu,
                     s.trk_leak, s.smooth, s.acq_len, s.delta, s.guard);
    endtask

    task set_traj_per_update(input bit per_update);
      tb.cfg.traj_per_update = per_update;
      ndb_em_set_traj_per_update(int'(per_update));
    endtask

    task reset_dut();
      tb.rst_n = 1'b0;
      tb.soft_rst = 1'b0;
      tb.role = ndb_cascade_pkg::RoleStandalone;
      tb.merge_delay = 20;
      tb.ext_update_valid = 1'b0;
      tb.ext_update = '0;
      tb.ext_update_apply = '0;
      tb.pending_pages = '0;
      snap.valid = 1'b0;
      snap.has_data = 1'b0;
      snap.dropped = 1'b0;
      snap.buffer = 1'b0;
      snap.index = '0;
      snap.event_valid = '0;
      snap.event_op = '0;
      snap.event_pages = '0;
      snap.x = '0;
      mem.req = 1'b0;
      mem.write = 1'b0;
      mem.addr = '0;
      mem.wdata = '0;
      mem.strb = '0;
      tb.cfg = '0;
      tb.cfg.snap_interval = 16'(SnapshotClocks);
      tick(8);
      ndb_em_reset();
      ndb_em_set_traj_per_update(0);
      board.clear();
      buffer_free[0] = 1'b1;
      buffer_free[1] = 1'b1;
      buffer_released[0] = 1'b0;
      buffer_released[1] = 1'b0;
      for (int b = 0; b < NumBeam; b++) begin
        apply_setting(b, default_setting());
        update_count[b] = 0;
        stat_update_count[b] = 0;
        stat_commit_count[b] = 0;
        stat_trip_count[b] = 0;
        swap_count[b] = 0;
        count_skew[b] = '{default: 0};
        trip_extra[b] = 0;
        held_apply[b].delete();
        contrib_index[b] = -1;
        last_update_cycle[b] = -1;
        update_gap_max[b] = 0;
      end
      tb.rst_n = 1'b1;
      tick(8);
    endtask

    // Soft reset empties the engine's descriptors, so both buffers return. The
    // engine leaves rst_n and acts on tb.soft_rst one clock after they are
    // written, so each release waits that clock before it returns.
    task soft_reset(input int settle = 4);
      tb.soft_rst = 1'b1;
      tick(4);
      board.flush();
      ndb_em_soft_reset();
      buffer_free[0] = 1'b1;
      buffer_free[1] = 1'b1;
      buffer_released[0] = 1'b0;
      buffer_released[1] = 1'b0;
      tb.soft_rst = 1'b0;
      tick(1 + settle);
    endtask

    // rst_n with the configuration kept
    task hard_reset(input int settle = 0);
      tb.rst_n   = 1'b0;
      snap.valid = 1'b0;
      tick(4);
      ndb_em_reset();
      board.clear();
      buffer_free[0] = 1'b1;
      buffer_free[1] = 1'b1;
      buffer_released[0] = 1'b0;
      buffer_released[1] = 1'b0;
      for (int b = 0; b < NumBeam; b++) begin
        update_count[b] = 0;
        stat_update_count[b] = 0;
        stat_commit_count[b] = 0;
        stat_trip_count[b] = 0;
      end
      tb.rst_n = 1'b1;
      tick(1 + settle);
    endtask

    // Register and window accesses through the memory bus, with req held
    // through the clock of done and one idle clock after it
    task mem_write(input logic [AddrWidth-1:0] address, input logic [31:0] data, output bit error,
                   output int clocks);
      mem.req = 1'b1;
      mem.write = 1'b1;
      mem.addr = address;
      mem.wdata = data;
      mem.strb = 4'hF;
      clocks = 0;
      forever begin
        #(SamplePoint);
        clocks++;
        if (mem.done || clocks > 4 * PageCmdLimit) break;
        @(negedge tb.clk);
      end
      if (!mem.done) board.error($sformatf("memory write to 0x%0h not done", address));
      error = mem.error;
      @(negedge tb.clk);
      mem.req   = 1'b0;
      mem.write = 1'b0;
      @(negedge tb.clk);
    endtask

    // Stages one word and copies it into the page. When check is set the
    // outcome must match the model's write protection.
    task write_page_word(input int beam, input int page, input int word, input int re[64],
                         input int im[64], input bit check, output bit rejected);
      bit error;
      int clocks;
      int blocked;
      for (int k = 0; k < Entries; k++) begin
        mem_write(WinStagingBase + AddrWidth'(4 * k), {im[k][15:0], re[k][15:0]}, error, clocks);
        if (error) board.error($sformatf("staging write %0d rejected", k));
        if (clocks > staging_max) staging_max = clocks;
      end
      blocked = ndb_em_page_blocked(beam, page, int'(tb.pending_pages));
      mem_write(AddrPageCmd, 32'(word) | (32'(page) << 8) | (32'(beam) << 12), rejected, clocks);
      if (clocks > page_cmd_max) page_cmd_max = clocks;
      if (clocks > PageCmdLimit) begin
        board.error($sformatf("PAGE_CMD took %0d clocks, limit %0d", clocks, PageCmdLimit));
      end
      if (check && rejected != (blocked != 0)) begin
        board.error($sformatf(
                    "page write beam %0d page %0d word %0d: rejected %0d, expected %0d",
                    beam,
                    page,
                    word,
                    rejected,
                    blocked
                    ));
      end
      if (!rejected) void'(ndb_em_write_page(beam, page, word, re, im, 0));
    endtask

    task write_random_word(input int beam, input int page, input int word, input int bits,
                           input bit check, output bit rejected);
      int re[64];
      int im[64];
      for (int k = 0; k < Entries; k++) begin
        re[k] = rand_signed(bits);
        im[k] = rand_signed(bits);
      end
      write_page_word(beam, page, word, re, im, check, rejected);
    endtask

    task load_scenario_pages(input int page, input bit start_page);
      int re[64];
      int im[64];
      bit rejected;
      for (int b = 0; b < NumBeam; b++) begin
        for (int w = 0; w <= ndb_sc_aux(); w++) begin
          if (w == 0 && start_page) ndb_sc_start_word(b, re, im);
          else ndb_sc_page_word(b, w, re, im);
          write_page_word(b, page, w, re, im, 1'b1, rejected);
        end
      end
    endtask

    // Descriptors. The model takes the events and the snapshot when the
    // descriptor is offered, so its records are queued before the engine
    // can produce them.
    task send(input bit has_data, input int x_re[64], input int x_im[64],
              input logic [NumBeam-1:0] event_valid, input ectl_t event_op[NumBeam]);
      int chosen = 0;
      longint offered = cycle;
      last_activity = cycle;
      if (has_data) begin
        while (!buffer_free[0] && !buffer_free[1]) @(negedge tb.clk);
        chosen = buffer_free[0] ? 0 : 1;
        buffer_free[chosen] = 1'b0;
        for (int k = 0; k < Entries; k++) begin
          snap.x[chosen][k] = {x_im[k][15:0], x_re[k][15:0]};
        end
      end

      for (int b = 0; b < NumBeam; b++) begin
        if (event_valid[b] && event_chips != 0) begin
          ndb_em_chain_event(event_chips, b, int'(event_op[b].run), int'(event_op[b].clear_wa),
                             int'(event_op[b].page));
        end else if (event_valid[b]) begin
          ndb_em_event(b, int'(event_op[b].run), int'(event_op[b].clear_wa),
                       int'(event_op[b].page));
        end
      end
      if (has_data) begin
        board.snapshot_index[ndb_em_snapshots()] = index_next;
        if (chain_mode) ndb_em_chain_snapshot(x_re, x_im, 0, send_late_beams, int'(index_next));
        else ndb_em_snapshot(x_re, x_im);
      end else if (send_dropped) begin
        ndb_em_chain_snapshot(x_re, x_im, 1, 0, int'(index_next));
      end
      if (first_role && (has_data || send_dropped)) chain_records();
      board.collect();

      if (debug) begin
        $display("cycle %0d: descriptor data %0d buffer %0d events %b", cycle, has_data, chosen,
                 event_valid);
      end
      snap.valid = 1'b1;
      snap.has_data = has_data;
      snap.dropped = !has_data && send_dropped;
      snap.buffer = chosen[0];
      snap.index = index_t'(index_next);
      snap.event_valid = event_valid;
      for (int b = 0; b < NumBeam; b++) begin
        snap.event_op[b] = event_op[b];
        // A beam without an event gets a stale mask, as the former can leave one
        snap.event_pages[b] = event_valid[b] ? 2'b01 << event_op[b].page :
            2'($urandom_range(3, 1));
      end
      index_next += 2 * SnapshotClocks;
      offer_index = longint'(tb.index);

      // ready is looked at a quarter clock after the drive, so a ready that
      // follows valid combinationally is seen in the same clock
      forever begin
        #(SamplePoint);
        if (snap.ready) break;
        @(negedge tb.clk);
      end
      accept_index = longint'(tb.index);
      @(negedge tb.clk);
      snap.valid = 1'b0;
      snap.dropped = 1'b0;
      snap.event_valid = '0;
      if (cycle - offered > longint'(SnapshotClocks)) late_descriptors++;
      last_activity = cycle;
    endtask

    task send_snapshot(input int x_re[64], input int x_im[64]);
      ectl_t none[NumBeam];
      for (int b = 0; b < NumBeam; b++) none[b] = make_op(RUN_KEEP, 1'b0, 1'b0);
      send(1'b1, x_re, x_im, '0, none);
    endtask

    task send_events(input logic [NumBeam-1:0] event_valid, input ectl_t event_op[NumBeam]);
      int zero[64];
      for (int k = 0; k < Entries; k++) zero[k] = 0;
      send(1'b0, zero, zero, event_valid, event_op);
    endtask

    task send_all(input run_e run, input bit clear, input bit page);
      ectl_t ops[NumBeam];
      for (int b = 0; b < NumBeam; b++) ops[b] = make_op(run, clear, page);
      send_events('1, ops);
    endtask

    task random_snapshot(output int x_re[64], output int x_im[64]);
      int pick = rand_range(0, 19);
      int bits = pick < 7 ? 16 : pick < 12 ? 14 : pick < 16 ? 11 : pick < 19 ? 6 : 0;
      for (int k = 0; k < Entries; k++) begin
        x_re[k] = rand_signed(bits);
        x_im[k] = rand_signed(bits);
      end
    endtask

    // Waits until every expected record is seen and both buffers are back
    task wait_idle(input int settle = 64);
      longint start = cycle;
      while (!(board.idle() && buffer_free[0] && buffer_free[1])) begin
        @(negedge tb.clk);
        if (cycle - start > longint'(4 * StallLimit)) begin
          board.error("engine did not finish its work");
          report_pending();
          break;
        end
      end
      tick(settle);
    endtask

    task check_status(input string where);
      int frozen, page, tripped, acquiring, updates, commits, trips;
      for (int b = 0; b < NumBeam; b++) begin
        ndb_em_status(b, frozen, page, tripped, acquiring, updates, commits, trips);
        if (tb.stat.frozen[b] !== frozen[0] || tb.stat.page[b] !== page[0] ||
          tb.stat.tripped[b] !== tripped[0] || tb.stat.acquiring[b] !== acquiring[0]) begin
          board.error($sformatf(
                      "%s: beam %0d status frozen/page/tripped/acquiring %0d%0d%0d%0d, expected %0d%0d%0d%0d",
                      where,
                      b,
                      tb.stat.frozen[b],
                      tb.stat.page[b],
                      tb.stat.tripped[b],
                      tb.stat.acquiring[b],
                      frozen,
                      page,
                      tripped,
                      acquiring
                      ));
        end
        if (commit.owned[b] !== !frozen[0]) begin
          board.error($sformatf(
                      "%s: beam %0d owned %0d, expected %0d", where, b, commit.owned[b], !frozen[0]
                      ));
        end
        if (stat_trip_count[b] != trips + trip_extra[b]) begin
          board.error($sformatf(
                      "%s: beam %0d shows %0d trip pulses, expected %0d",
                      where,
                      b,
                      stat_trip_count[b],
                      trips + trip_extra[b]
                      ));
        end
        if (stat_commit_count[b] != board.commits_seen[b]) begin
          board.error($sformatf(
                      "%s: beam %0d shows %0d commit pulses for %0d commits",
                      where,
                      b,
                      stat_commit_count[b],
                      board.commits_seen[b]
                      ));
        end
        if (stat_update_count[b] != update_count[b]) begin
          board.error($sformatf(
                      "%s: beam %0d shows %0d update pulses for %0d updates",
                      where,
                      b,
                      stat_update_count[b],
                      update_count[b]
                      ));
        end
      end
    endtask

    function void finish_test();
      $display("compared with the model: %0d updates, %0d commits and %0d trajectory records",
               board.checked_updates, board.checked_commits, board.checked_trajs);
      if (board.count_known[0]) begin
        $display("trajectory update count of beam 0 is the model's pass count plus %0d",
                 board.count_offset[0]);
      end
      $display("PAGE_CMD longest %0d clocks, staging write longest %0d clocks, cycles %0d",
               page_cmd_max, staging_max, cycle);
      $display("stimulus digest %08h after %0d draws", stimulus_digest, draws);
      $display("output digest %08h", output_digest);
      if (board.errors == 0) $display("TEST RESULT: PASS %s", test_name);
      else $display("TEST RESULT: FAIL %s (%0d errors)", test_name, board.errors);
      $finish;
    endfunction

    // Random events that keep to what the specification settles
    function void random_events(input int percent, output logic [NumBeam-1:0] valid,
                                output ectl_t ops[NumBeam]);
      int frozen, page, tripped, acquiring, updates, commits, trips;
      valid = '0;
      for (int b = 0; b < NumBeam; b++) begin
        ops[b] = make_op(RUN_KEEP, 1'b0, 1'b0);
        if (rand_range(0, 99) >= percent) continue;
        ndb_em_status(b, frozen, page, tripped, acquiring, updates, commits, trips);
        valid[b] = 1'b1;
        if (frozen != 0) begin
          bit thaw = rand_range(0, 9) < 6;
          bit clear = rand_bit();
          bit page_bit = rand_bit();
          if (thaw) ops[b] = make_op(RUN_THAW, tripped != 0 || clear, page_bit);
          else ops[b] = make_op(RUN_KEEP, clear, page_bit);
        end else begin
          case (rand_range(
              0, 3
          ))
            0: begin
              bit clear = rand_range(0, 3) == 0;
              ops[b] = make_op(RUN_FREEZE, clear, page[0]);
            end
            1: ops[b] = make_op(RUN_KEEP, 1'b1, page[0]);
            default: begin
              bit clear = rand_bit();
              bit page_bit = rand_bit();
              ops[b] = make_op(RUN_KEEP, clear, page_bit);
            end
          endcase
        end
      end
    endfunction

    function setting_t random_setting(input int phase);
      setting_t s;
      int pick;
      s.num_aux = phase == 0 ? 63 : (rand_range(0, 4) == 0 ? rand_range(1, 4) : rand_range(1, 63));
      pick = rand_range(0, 9);
      s.commit_period = pick < 3 ? 0 :
          pick < 5 ? rand_range(1, 3) : pick < 9 ? rand_range(4, 9) : rand_range(10, 255);
      s.auto_swap = rand_range(0, 1);
      s.acq_mu = rand_range(0, 15);
      s.trk_mu = rand_range(0, 15);
      s.acq_leak = rand_range(0, 1) == 1 ? 0 : rand_range(1, 31);
      s.trk_leak = rand_range(0, 1) == 1 ? 0 : rand_range(1, 31);
      s.smooth = rand_range(0, 15);
      s.acq_len = rand_range(0, 3) == 0 ? 128 : rand_range(0, 24);
      pick = rand_range(0, 9);
      s.delta = pick < 6 ? (32'h0010_0000 + rand_range(0, 32'h0FFF_FFFF)) :
          pick < 8 ? int'(draw()) : rand_range(0, 32'h000F_FFFF);
      pick = rand_range(0, 9);
      s.guard = pick < 5 ? -1 : int'(32'd1 << rand_range(2, 24));
      return s;
    endfunction

    // Tests
    task test_model_selfcheck();
      int failures = ndb_em_selfcheck();
      if (failures != 0) board.error($sformatf("model self-check: %0d failures", failures));
    endtask

    task test_bitexact_wa();
      int x_re[64];
      int x_im[64];
      logic [NumBeam-1:0] valid;
      ectl_t ops[NumBeam];
      bit rejected;
      bit with_data;
      int phases = 8;
      int descriptors = 80;

      reset_dut();
      for (int b = 0; b < NumBeam; b++) begin
        for (int page = 0; page < 2; page++) begin
          for (int w = 0; w < 64; w++)
          write_random_word(b, page, w, rand_range(12, 16), 1'b1, rejected);
        end
      end

      for (int phase = 0; phase < phases; phase++) begin
        wait_idle();
        check_status($sformatf("phase %0d start", phase));
        if (phase == 3) soft_reset();
        for (int b = 0; b < NumBeam; b++) apply_setting(b, random_setting(phase));
        set_traj_per_update(phase % 2 == 1);
        tick(2);

        // rewrites and rejected writes, with the model deciding which is which
        for (int n = 0; n < 4; n++) begin
          int beam = rand_range(0, NumBeam - 1);
          int page = rand_range(0, 1);
          int word = rand_range(0, 63);
          int bits = rand_range(12, 16);
          write_random_word(beam, page, word, bits, 1'b1, rejected);
        end

        for (int d = 0; d < descriptors; d++) begin
          if (d == 0) begin
            random_events(80, valid, ops);
          end else begin
            random_events(6, valid, ops);
          end
          random_snapshot(x_re, x_im);
          with_data = rand_range(0, 9) < 7;
          send(valid == '0 || with_data, x_re, x_im, valid, ops);
          if (rand_range(0, 2) != 0) tick(rand_range(0, 300));
        end
        $display("phase %0d: L %0d/%0d/%0d/%0d, updates %0d/%0d/%0d/%0d", phase, setting[0].num_aux,
                 setting[1].num_aux, setting[2].num_aux, setting[3].num_aux, board.updates_seen[0],
                 board.updates_seen[1], board.updates_seen[2], board.updates_seen[3]);
      end
      wait_idle();
      check_status("end");
      for (int b = 0; b < NumBeam; b++) begin
        int frozen, page, tripped, acquiring, updates, commits, trips;
        ndb_em_status(b, frozen, page, tripped, acquiring, updates, commits, trips);
        $display("beam %0d: %0d updates, %0d commits, %0d trips checked", b, board.updates_seen[b],
                 board.commits_seen[b], trips);
      end
    endtask

    // One engine in the last role, looped back on itself, against the cascade
    // model's chain of one chip. Some snapshots are dropped, and some update
    // records are taken late or lost, only on beams whose guard never trips,
    // because the model does not act on a late trip.
    task test_cascade_loop();
      int x_re[64];
      int x_im[64];
      logic [NumBeam-1:0] valid;
      ectl_t ops[NumBeam];
      bit rejected;
      bit with_data;
      int phases = 6;
      int descriptors = 60;
      int expect_late = 0;
      int expect_timeouts = 0;
      int dropped_snapshots = 0;
      int lost[NumBeam];

      ndb_em_chain(1);
      reset_dut();
      tb.role = ndb_cascade_pkg::RoleLast;
      chain_mode = 1'b1;
      traj_with_commit = 1'b1;
      for (int b = 0; b < NumBeam; b++) begin
        for (int page = 0; page < 2; page++) begin
          for (int w = 0; w < 64; w++)
          write_random_word(b, page, w, rand_range(12, 16), 1'b1, rejected);
        end
      end

      // A clear-wa with the thaw ends the marks that rst_n left
      send_all(RUN_THAW, 1'b1, 1'b0);

      for (int phase = 0; phase < phases; phase++) begin
        wait_idle();
        check_status($sformatf("phase %0d start", phase));
        for (int b = 0; b < NumBeam; b++) apply_setting(b, random_setting(phase));
        tb.merge_delay = rand_range(1, 40);
        tick(2);

        for (int d = 0; d < descriptors; d++) begin
          random_events(5, valid, ops);
          random_snapshot(x_re, x_im);
          with_data = rand_range(0, 9) < 8;
          send_dropped = 1'b0;
          send_late_beams = 0;
          for (int b = 0; b < NumBeam; b++) lost[b] = 0;
          if (rand_range(0, 29) == 0) begin
            send_dropped = 1'b1;
            with_data = 1'b0;
            dropped_snapshots++;
          end else if (valid == '0 || with_data) begin
            with_data = 1'b1;
            for (int b = 0; b < NumBeam; b++) begin
              int pick = rand_range(0, 99);
              if (setting[b].guard != -1) continue;
              if (pick < 4) begin
                ndb_em_loop_fault_set(int'(index_next), b, LoopLate);
                send_late_beams |= 1 << b;
                expect_late++;
              end else if (pick < 7) begin
                ndb_em_loop_fault_set(int'(index_next), b, LoopLost);
                send_late_beams |= 1 << b;
                lost[b] = 1;
              end
            end
          end
          send(with_data, x_re, x_im, valid, ops);
          for (int b = 0; b < NumBeam; b++) begin
            if (lost[b] != 0 && ndb_em_chain_held(b) != 0) expect_timeouts++;
          end
          send_dropped = 1'b0;
          send_late_beams = 0;
          if (rand_range(0, 2) != 0) tick(rand_range(0, 300));
        end
        $display("phase %0d: L %0d/%0d/%0d/%0d, updates %0d/%0d/%0d/%0d", phase, setting[0].num_aux,
                 setting[1].num_aux, setting[2].num_aux, setting[3].num_aux, board.updates_seen[0],
                 board.updates_seen[1], board.updates_seen[2], board.updates_seen[3]);
      end
      wait_idle();
      check_status("end");
      for (int b = 0; b < NumBeam; b++) begin
        int frozen, page, tripped, acquiring, updates, commits, trips;
        ndb_em_status(b, frozen, page, tripped, acquiring, updates, commits, trips);
        $display("beam %0d: %0d updates, %0d commits, %0d trips checked", b, board.updates_seen[b],
                 board.commits_seen[b], trips);
      end
      check_commit_records();
      $display("%0d dropped snapshots, %0d late update records, %0d held passes given up",
               dropped_snapshots, late_pulses, timeout_pulses);
      if (late_pulses != expect_late) begin
        board.error($sformatf("%0d late-update pulses, expected %0d", late_pulses, expect_late));
      end
      if (timeout_pulses != expect_timeouts) begin
        board.error($sformatf(
                    "%0d hold time-out pulses, expected %0d", timeout_pulses, expect_timeouts));
      end
    endtask

    // A soft reset of a chip in the last role marks every beam, and a marked
    // beam sends a trip request for its next snapshot instead of its pass or
    // frozen record, which trips it. On a frozen beam the trip clears wa and
    // sets TRIPPED but runs no guard commit. A clear-wa also ends the mark.
    // The chain model has no marks. The test gives it the soft reset's clears
    // as clear-wa events and freezes the marked beams there, and it expects
    // for a beam that adapted the guard commit (w = word 0 of the beam's
    // page, as the test wrote it) itself. A marked beam holds no pass, so no
    // trip shows an update.
    task test_cascade_mark();
      int x_re[64];
      int x_im[64];
      int word0_re[NumBeam][2][64];
      int word0_im[NumBeam][2][64];
      int re[64];
      int im[64];
      int pages[NumBeam];
      bit rejected;
      bit marked_run[NumBeam];
      setting_t s;

      ndb_em_chain(1);
      reset_dut();
      tb.role = ndb_cascade_pkg::RoleLast;
      chain_mode = 1'b1;
      traj_with_commit = 1'b1;
      for (int b = 0; b < NumBeam; b++) begin
        for (int page = 0; page < 2; page++) begin
          for (int w = 0; w < 64; w++) begin
            int bits = rand_range(12, 16);
            for (int k = 0; k < Entries; k++) begin
              re[k] = rand_signed(bits);
              im[k] = rand_signed(bits);
            end
            if (w == 0) begin
              word0_re[b][page] = re;
              word0_im[b][page] = im;
            end
            write_page_word(b, page, w, re, im, 1'b1, rejected);
          end
        end
        s = default_setting();
        s.num_aux = rand_range(1, 63);
        s.commit_period = rand_range(0, 3);
        s.guard = -1;
        apply_setting(b, s);
      end
      tick(2);

      // Beam 3 stays frozen through the soft reset
      send_all(RUN_THAW, 1'b1, 1'b0);
      begin
        ectl_t ops[NumBeam];
        for (int b = 0; b < NumBeam; b++) ops[b] = make_op(RUN_KEEP, 1'b0, 1'b0);
        ops[3] = make_op(RUN_FREEZE, 1'b0, 1'b1);
        send_events(4'b1000, ops);
      end
      for (int n = 0; n < 24; n++) begin
        random_snapshot(x_re, x_im);
        send_snapshot(x_re, x_im);
        tick(rand_range(0, 300));
      end
      wait_idle();
      check_status("before the soft reset");

      // Soft reset, and its clears in the model. A clear-wa ends the mark of
      // frozen beam 3, which then sends frozen records.
      soft_reset();
      for (int b = 0; b < NumBeam; b++) begin
        int frozen, page, tripped, acquiring, updates, commits, trips;
        ndb_em_status(b, frozen, page, tripped, acquiring, updates, commits, trips);
        ndb_em_event(b, int'(RUN_KEEP), 1, page);
        marked_run[b] = frozen == 0;
        if (marked_run[b]) begin
          expect_mark_trip(b, page, 1'b1, word0_re[b][page], word0_im[b][page]);
          ndb_em_event(b, int'(RUN_FREEZE), 0, page);
        end
      end
      begin
        ectl_t ops[NumBeam];
        for (int b = 0; b < NumBeam; b++) ops[b] = make_op(RUN_KEEP, 1'b0, 1'b0);
        ops[3] = make_op(RUN_KEEP, 1'b1, 1'b1);
        send_events(4'b1000, ops);
      end

      // The marked beams trip on this snapshot
      random_snapshot(x_re, x_im);
      send_snapshot(x_re, x_im);
      wait_idle();
      wait_mark_trips();
      for (int b = 0; b < NumBeam; b++) begin
        if (marked_run[b] && !(tb.stat.frozen[b] && tb.stat.tripped[b])) begin
          board.error($sformatf("beam %0d not frozen and tripped after its trip request", b));
        end
      end
      if (!tb.stat.frozen[3] || tb.stat.tripped[3]) begin
        board.error("beam 3 tripped although a clear-wa ended its mark");
      end

      // A second soft reset with every beam frozen. Each beam sends a trip
      // request, and each trip clears wa with no guard commit.
      soft_reset();
      for (int b = 0; b < NumBeam; b++) begin
        int frozen, page, tripped, acquiring, updates, commits, trips;
        ndb_em_status(b, frozen, page, tripped, acquiring, updates, commits, trips);
        pages[b] = page;
        ndb_em_event(b, int'(RUN_KEEP), 1, page);
        expect_mark_trip(b, page, 1'b0, word0_re[b][page], word0_im[b][page]);
      end
      random_snapshot(x_re, x_im);
      send_snapshot(x_re, x_im);
      wait_idle();
      wait_mark_trips();
      for (int b = 0; b < NumBeam; b++) begin
        if (!(tb.stat.frozen[b] && tb.stat.tripped[b])) begin
          board.error($sformatf("frozen beam %0d not tripped after its trip request", b));
        end
        if (commit.owned[b]) begin
          board.error($sformatf("frozen beam %0d owned by the engine after its trip", b));
        end
      end

      // A thaw with a clear-wa, and all beams adapt
      begin
        ectl_t ops[NumBeam];
        for (int b = 0; b < NumBeam; b++) ops[b] = make_op(RUN_THAW, 1'b1, pages[b][0]);
        send_events('1, ops);
      end
      for (int n = 0; n < 24; n++) begin
        random_snapshot(x_re, x_im);
        send_snapshot(x_re, x_im);
        tick(rand_range(0, 300));
      end
      wait_idle();
      check_status("end");
      for (int b = 0; b < NumBeam; b++) begin
        $display("beam %0d: %0d updates, %0d commits, %0d trips from marks", b,
                 board.updates_seen[b], board.commits_seen[b], trip_extra[b]);
      end
      check_commit_records();
    endtask

    // A trip of a frozen or marked beam shows no update and, on a frozen beam,
    // no commit, so idle outputs do not show that it is done. The trip
    // pulses do.
    task wait_mark_trips();
      int frozen, page, tripped, acquiring, updates, commits, trips;
      longint start = cycle;
      for (int b = 0; b < NumBeam; b++) begin
        ndb_em_status(b, frozen, page, tripped, acquiring, updates, commits, trips);
        while (stat_trip_count[b] < trips + trip_extra[b]) begin
          @(negedge tb.clk);
          if (cycle - start > longint'(StallLimit)) begin
            board.error($sformatf("beam %0d shows %0d trip pulses after %0d clocks, expected %0d",
                                  b, stat_trip_count[b], StallLimit, trips + trip_extra[b]));
            return;
          end
        end
      end
      tick(64);
    endtask

    // One trajectory record per commit, the model having none of its own
    function void check_commit_records();
      int commits = 0;
      for (int b = 0; b < NumBeam; b++) commits += board.commits_seen[b];
      $display("%0d trajectory records, each with its commit write, for %0d commits",
               trajs_with_commit, commits);
      if (trajs_with_commit != commits) begin
        board.error($sformatf("%0d trajectory records for %0d commits", trajs_with_commit,
                              commits));
      end
    endfunction

    // A trip the chain model does not give: on a beam that adapted, the guard
    // commit of word 0, swapped. A marked beam holds no pass, so its trip
    // shows no update.
    function void expect_mark_trip(input int beam, input int page, input bit with_guard,
                                   input int w_re[64], input int w_im[64]);
      record_t guard;
      guard = '{default: 0};
      guard.kind = KindCommit;
      guard.beam = beam;
      guard.guard = 1;
      guard.swap = 1;
      guard.w_re = w_re;
      guard.w_im = w_im;
      if (with_guard) board.commit_queue[beam].push_back(guard);
      trip_extra[beam]++;
    endfunction

    // Chip 0's records of the snapshot just given to the chain model
    function void chain_records();
      int own[13];
      int update[9];
      ndb_cascade_pkg::contrib_t record;
      ndb_cascade_pkg::update_t reply;
      for (int b = 0; b < NumBeam; b++) begin
        ndb_em_chain_own(b, own);
        record = '0;
        record.beam = 2'(own[0]);
        record.is_void = own[1][0];
        record.frozen = own[2][0];
        record.timeout = own[3][0];
        record.fault = own[4][0];
        record.applied = 8'(own[5]);
        record.snap = 28'(own[6]);
        record.e_re = 28'(own[7]);
        record.e_im = 28'(own[8]);
        record.q = {28'(own[10]), 28'(own[9])};
        record.norm = {28'(own[12]), 28'(own[11])};
        expect_contrib.push_back(record);
        ndb_em_chain_update(b, update);
        reply = '0;
        reply.beam = 2'(update[0]);
        reply.is_void = update[1][0];
        reply.trip = update[2][0];
        reply.commit = update[3][0];
        reply.leak = 5'(update[4]);
        reply.shift = 6'(update[5]);
        reply.snap = 28'(update[6]);
        reply.g_re = 24'(update[7]);
        reply.g_im = 24'(update[8]);
        // A trip answers the key of this chip's record, also when the last
        // chip's own record carried another index (ndb_em_chain_disagree)
        if (reply.trip) reply.snap = record.snap;
        expect_update.push_back(reply);
      end
    endfunction

    function string contrib_text(input ndb_cascade_pkg::contrib_t record);
      return $sformatf(
          "beam %0d snap %h void %0d frozen %0d timeout %0d fault %0d applied %0d e (%0d,%0d) q %0d norm %0d",
          record.beam, record.snap, record.is_void, record.frozen, record.timeout, record.fault,
          record.applied, record.e_re, record.e_im, record.q, record.norm);
    endfunction

    // Below the last role: each contribution record is checked, and its
    // update record goes back update_delay clocks later. A held commit must
    // be written in the clock of its A, which the monitor checks.
    function void first_role_records();
      tb.ext_update_valid = 1'b0;
      if (inject_pending) begin
        tb.ext_update_valid = 1'b1;
        tb.ext_update = inject_update;
        tb.ext_update_apply = inject_apply;
        inject_pending = 1'b0;
      end else if (deliver_cycle.size() != 0 && deliver_cycle[0] <= cycle) begin
        ndb_cascade_pkg::update_t reply;
        index_t apply;
        reply = deliver_update.pop_front();
        apply = tb.index + index_t'(2 * 96);
        if (apply_gap[reply.beam] >= 0) apply = last_apply + index_t'(2 * apply_gap[reply.beam]);
        tb.ext_update_valid = 1'b1;
        tb.ext_update = reply;
        tb.ext_update_apply = apply;
        last_apply = apply;
        if (reply.commit && !reply.trip && !reply.is_void) held_apply[reply.beam].push_back(apply);
        void'(deliver_cycle.pop_front());
      end else if (timed_at.size() != 0 && timed_at[0] <= longint'(tb.index)) begin
        // the engine takes it in the next clock, which must be before A
        if (longint'(tb.index) + 2 >= timed_apply[0]) begin
          late_timed++;
          board.error($sformatf("cycle %0d: timed update record of beam %0d sent at index %0d, A %0d",
                                cycle, timed_update[0].beam, tb.index, timed_apply[0]));
        end
        tb.ext_update_valid = 1'b1;
        tb.ext_update = timed_update.pop_front();
        tb.ext_update_apply = index_t'(timed_apply.pop_front());
        void'(timed_at.pop_front());
        if (tb.ext_update.commit && !tb.ext_update.trip && !tb.ext_update.is_void) begin
          held_apply[tb.ext_update.beam].push_back(tb.ext_update_apply);
        end
      end
      if (!tb.contrib_valid) return;
      contrib_index[tb.contrib.beam] = longint'(tb.index);
      if (expect_contrib.size() == 0) begin
        board.error($sformatf("cycle %0d: contribution record not expected", cycle));
        return;
      end
      if (tb.contrib !== expect_contrib[0]) begin
        board.error($sformatf("cycle %0d: contribution record %s, expected %s", cycle,
                              contrib_text(tb.contrib), contrib_text(expect_contrib[0])));
      end
      contribs_checked++;
      void'(expect_contrib.pop_front());
      if (hold_beams[tb.contrib.beam]) begin
        held_reply.push_back(expect_update.pop_front());
        held_record.push_back(tb.contrib);
        return;
      end
      deliver_update.push_back(expect_update.pop_front());
      deliver_cycle.push_back(cycle + longint'(update_delay));
    endfunction

    // An update record sent once the index reaches at, with apply index A.
    // The queue is kept in the order of at.
    function void send_timed(input ndb_cascade_pkg::update_t record, input longint at,
                             input longint apply);
      int slot = timed_at.size();
      while (slot > 0 && timed_at[slot-1] > at) slot--;
      timed_update.insert(slot, record);
      timed_at.insert(slot, at);
      timed_apply.insert(slot, apply);
    endfunction

    // One engine in the first role, chip 0 of the chain model's chain of two
    // chips. The second chip has empty pages, so the sums are chip 0's own,
    // and it decides with the same settings. Snapshots dropped on chip 0 alone
    // make records that disagree, which trip the beam. A middle chip's engine
    // does the same, its merge being outside the engine.
    //
    // The model applies each snapshot's updates before the next snapshot's
    // records. The engine sends dropped and frozen records, and starts a pass
    // after a dropped record, without waiting for the earlier update, so a
    // trip that such a disagreement brings back can come after the next
    // record has left. The test therefore lets every update record arrive
    // after a drop or freeze on chip 0 alone before it sends more snapshots.
    task test_cascade_first(input ndb_cascade_pkg::cas_role_e role);
      int x_re[64];
      int x_im[64];
      logic [NumBeam-1:0] valid;
      ectl_t ops[NumBeam];
      bit rejected;
      bit with_data;
      int phases = 6;
      int descriptors = 50;
      int dropped_snapshots = 0;
      int chip_freezes = 0;
      int settle_sends = 0;

      ndb_em_chain(2);
      reset_dut();
      tb.role = role;
      tb.ext_update_valid = 1'b0;
      chain_mode = 1'b1;
      first_role = 1'b1;
      traj_with_commit = 1'b1;
      for (int b = 0; b < NumBeam; b++) begin
        for (int page = 0; page < 2; page++) begin
          for (int w = 0; w < 64; w++)
          write_random_word(b, page, w, rand_range(12, 16), 1'b1, rejected);
        end
      end
      send_all(RUN_THAW, 1'b1, 1'b0);

      for (int phase = 0; phase < phases; phase++) begin
        wait_idle();
        while (expect_contrib.size() != 0 || deliver_cycle.size() != 0) @(negedge tb.clk);
        tick(400);
        check_status($sformatf("phase %0d start", phase));
        for (int b = 0; b < NumBeam; b++) apply_setting(b, random_setting(phase));
        update_delay = rand_range(1, 60);
        tick(2);

        for (int d = 0; d < descriptors; d++) begin
          random_events(5, valid, ops);
          random_snapshot(x_re, x_im);
          with_data = rand_range(0, 9) < 8;
          send_dropped = 1'b0;
          if (rand_range(0, 19) == 0) begin
            send_dropped = 1'b1;
            with_data = 1'b0;
            dropped_snapshots++;
          end else if (valid == '0) begin
            with_data = 1'b1;
          end
          send(with_data, x_re, x_im, valid, ops);
          if (send_dropped || settle_sends != 0) begin
            drain_records();
            if (settle_sends != 0) settle_sends--;
          end
          send_dropped = 1'b0;
          if (rand_range(0, 2) != 0) tick(rand_range(0, 300));

          // Once a phase a beam freezes on this chip alone. Its frozen record
          // disagrees with the other chip's pass, and the trip acts on the
          // frozen beam here.
          if (d == descriptors / 2) begin
            int beam = rand_range(0, NumBeam - 1);
            int frozen, page, tripped, acquiring, updates, commits, trips;
            ndb_em_status(beam, frozen, page, tripped, acquiring, updates, commits, trips);
            for (int b = 0; b < NumBeam; b++) ops[b] = make_op(RUN_KEEP, 1'b0, 1'b0);
            ops[beam] = make_op(RUN_FREEZE, 1'b0, page[0]);
            event_chips = 1;
            send_events(NumBeam'(1) << beam, ops);
            event_chips = 0;
            chip_freezes++;
            settle_sends = 2;
          end
        end
        $display("phase %0d: L %0d/%0d/%0d/%0d, updates %0d/%0d/%0d/%0d", phase, setting[0].num_aux,
                 setting[1].num_aux, setting[2].num_aux, setting[3].num_aux, board.updates_seen[0],
                 board.updates_seen[1], board.updates_seen[2], board.updates_seen[3]);
      end
      wait_idle();
      while (expect_contrib.size() != 0 || deliver_cycle.size() != 0) @(negedge tb.clk);
      tick(400);
      check_status("end");
      for (int b = 0; b < NumBeam; b++) begin
        int frozen, page, tripped, acquiring, updates, commits, trips;
        ndb_em_status(b, frozen, page, tripped, acquiring, updates, commits, trips);
        $display("beam %0d: %0d updates, %0d commits, %0d trips checked", b, board.updates_seen[b],
                 board.commits_seen[b], trips);
      end
      $display("%0d contribution records checked, %0d dropped snapshots, %0d freezes of one chip",
               contribs_checked, dropped_snapshots, chip_freezes);
      if (expect_contrib.size() != 0) begin
        board.error($sformatf("%0d contribution records missing", expect_contrib.size()));
      end
      check_commit_records();
    endtask

    // A commit that the model does not mark as a guard commit is the held
    // commit of the oldest update record with COMMIT of its beam
    function void check_commit_index(int beam);
      if (board.commit_queue[beam].size() == 0 || board.commit_queue[beam][0].guard != 0) return;
      if (held_apply[beam].size() == 0) begin
        board.error($sformatf("cycle %0d: held commit of beam %0d without its update record", cycle,
                              beam));
        return;
      end
      if (tb.index != held_apply[beam][0]) begin
        board.error($sformatf("cycle %0d: held commit of beam %0d written at index %0d, its A is %0d",
                              cycle, beam, tb.index, held_apply[beam][0]));
      end
      held_commits_timed++;
      void'(held_apply[beam].pop_front());
    endfunction

    // Chip 0 of the model's chain of two in the first role, with L of each
    // beam from aux and commit period K, the guard off and random words of
    // page 0 (all 64, or words 0 to L), then a common thaw with clear-wa.
    // Update records go back delay clocks after their contribution records.
    task first_role_setup(input int aux[NumBeam], input bit full_page, input int commit_period,
                          input int delay = 40, input int settle = 0);
      bit rejected;
      setting_t s;
      ndb_em_chain(2);
      reset_dut();
      tb.role = ndb_cascade_pkg::RoleFirst;
      chain_mode = 1'b1;
      first_role = 1'b1;
      traj_with_commit = 1'b1;
      update_delay = delay;
      for (int b = 0; b < NumBeam; b++) begin
        int words = full_page ? 64 : aux[b] + 1;
        for (int w = 0; w < words; w++) write_random_word(b, 0, w, rand_range(12, 16), 1'b1, rejected);
        s = default_setting();
        s.num_aux = aux[b];
        s.commit_period = commit_period;
        s.guard = -1;
        apply_setting(b, s);
      end
      tick(2);
      send_all(RUN_THAW, 1'b1, 1'b0);
      if (settle > 0) wait_idle(settle);
    endtask

    // Engine in the first role with the model's chain of two chips, as in
    // cascade_first, beams 0 to 2 at L = 1 and beam 3 at L = 63. Before a
    // snapshot the next chip returns a stale trip request for beam 3 (a TRIP
    // with an old key) whose A falls 4 to 40 clocks after the snapshot is
    // offered, so from before beam 3's pass to the middle of it, and in one
    // more round 200 clocks before the snapshot. In every round the beam
    // trips with its guard commit, holds no pass, counts no update and sends
    // a frozen record for the snapshot, as the model gives. A common thaw
    // restarts the beam after each round.
    task test_cascade_trip_window();
      int aux[NumBeam] = '{1, 1, 1, 63};
      int rounds = 0;

      first_role_setup(aux, 1'b1, 1, 20);

      trip_window_round(-200);
      rounds++;
      for (int lead = 4; lead <= 40; lead++) begin
        trip_window_round(lead);
        rounds++;
      end
      wait_idle();
      check_status("end");
      $display("%0d trips, %0d contribution records checked, %0d held commits at their A", rounds,
               contribs_checked, held_commits_timed);
      if (expect_contrib.size() != 0) begin
        board.error($sformatf("%0d contribution records missing", expect_contrib.size()));
      end
      check_commit_records();
    endtask

    // One round: three snapshots to bring beam 3's updates up to date, the
    // stale trip with A lead clocks after the next snapshot is offered, and
    // the common thaw
    task trip_window_round(input int lead);
      int x_re[64];
      int x_im[64];
      ectl_t ops[NumBeam];
      for (int n = 0; n < 3; n++) begin
        random_snapshot(x_re, x_im);
        send_snapshot(x_re, x_im);
        drain_records();
      end
      wait_idle();
      check_status($sformatf("before the trip at %0d clocks", lead));

      ndb_em_chain_stale_trip(3);
      board.collect();
      inject_update = '0;
      inject_update.beam = 2'd3;
      inject_update.trip = 1'b1;
      inject_update.snap = 28'(index_next - 64'(4 * SnapshotClocks));
      inject_apply = tb.index + index_t'(2 * (lead < 0 ? 8 : lead));
      inject_pending = 1'b1;
      if (lead < 0) tick(8 - lead);
      random_snapshot(x_re, x_im);
      send_snapshot(x_re, x_im);
      drain_records();
      wait_idle();
      check_status($sformatf("after the trip at %0d clocks", lead));
      if (!tb.stat.frozen[3] || !tb.stat.tripped[3]) begin
        board.error($sformatf("beam 3 not frozen and tripped after the trip at %0d clocks", lead));
      end

      for (int b = 0; b < NumBeam; b++) ops[b] = make_op(RUN_KEEP, 1'b0, 1'b0);
      ops[3] = make_op(RUN_THAW, 1'b1, 1'b0);
      send_events(4'b1000, ops);
    endtask

    // Engine in the first role with the model's chain of two chips, every
    // beam at L = 3 and committing on every update. For one snapshot the
    // other chip has beam 0 frozen, so beam 0 trips, and the update record of
    // beam 1 applies g clocks after beam 0's trip, g from 6 to 20, so that
    // the guard commit of beam 0 meets beam 1's held commit. Beams 2 and 3
    // apply 8 clocks apart after that. Every held commit must be written in
    // the clock of its A (first_role_records), and each trip is followed by
    // a common thaw.
    // Beside cascade_commit_at_apply, this test sends the update records on
    // the ordinary reply path, each A spaced from the one before, with the
    // trip coming from a freeze on the other chip and plain snapshots between.
    task test_cascade_guard_meets_commit();
      int aux[NumBeam] = '{3, 3, 3, 3};
      int x_re[64];
      int x_im[64];
      ectl_t ops[NumBeam];

      first_role_setup(aux, 1'b0, 0, 20);
      for (int b = 0; b < NumBeam; b++) ops[b] = make_op(RUN_KEEP, 1'b0, 1'b0);
      ops[0] = make_op(RUN_THAW, 1'b1, 1'b0);

      for (int gap = 6; gap <= 20; gap++) begin
        for (int n = 0; n < 3; n++) begin
          random_snapshot(x_re, x_im);
          send_snapshot(x_re, x_im);
          drain_records();
        end
        wait_idle();
        check_status($sformatf("before the trip with beam 1 %0d clocks later", gap));

        ndb_em_chain_event(2, 0, int'(RUN_FREEZE), 0, 0);
        apply_gap[1] = gap;
        apply_gap[2] = 8;
        apply_gap[3] = 8;
        random_snapshot(x_re, x_im);
        send_snapshot(x_re, x_im);
        drain_records();
        for (int b = 0; b < NumBeam; b++) apply_gap[b] = -1;
        wait_idle();
        check_status($sformatf("after the trip with beam 1 %0d clocks later", gap));
        if (!tb.stat.frozen[0] || !tb.stat.tripped[0]) begin
          board.error($sformatf("beam 0 not frozen and tripped with beam 1 %0d clocks later", gap));
        end

        send_events(4'b0001, ops);
      end
      wait_idle();
      check_status("end");
      $display("%0d contribution records checked, %0d held commits at their A", contribs_checked,
               held_commits_timed);
      if (expect_contrib.size() != 0) begin
        board.error($sformatf("%0d contribution records missing", expect_contrib.size()));
      end
      check_commit_records();
    endtask

    // Every expected record of chip 0 seen and its update record applied
    task drain_records();
      while (expect_contrib.size() != 0 || deliver_cycle.size() != 0) @(negedge tb.clk);
      tick(400);
    endtask

    // Every record answered and applied, and the engine idle
    task settle_records(input int clocks = 400);
      longint start = cycle;
      while (expect_contrib.size() != 0 || deliver_cycle.size() != 0 || timed_at.size() != 0) begin
        @(negedge tb.clk);
        if (cycle - start > longint'(StallLimit)) begin
          board.error($sformatf("%0d records and %0d update records still outstanding",
                                expect_contrib.size(), deliver_cycle.size() + timed_at.size()));
          break;
        end
      end
      wait_idle(clocks);
    endtask

    task cascade_snapshot();
      int x_re[64];
      int x_im[64];
      random_snapshot(x_re, x_im);
      send_snapshot(x_re, x_im);
      settle_records();
    endtask

    // The record of a beam held back for the test
    task take_held(output ndb_cascade_pkg::contrib_t record, output ndb_cascade_pkg::update_t reply);
      longint start = cycle;
      while (held_record.size() == 0 && cycle - start < longint'(StallLimit)) @(negedge tb.clk);
      if (held_record.size() == 0) begin
        board.error("no record of the held beam");
        finish_test();
      end
      record = held_record.pop_front();
      reply = held_reply.pop_front();
    endtask

    task thaw_beam(input int beam);
      ectl_t ops[NumBeam];
      for (int b = 0; b < NumBeam; b++) ops[b] = make_op(RUN_KEEP, 1'b0, 1'b0);
      ops[beam] = make_op(RUN_THAW, 1'b1, 1'b0);
      send_events(NumBeam'(1) << beam, ops);
      wait_idle(8);
    endtask

    // Freeze on this chip alone, so its next record disagrees with the other
    // chip's pass
    task freeze_own(input int beam);
      ectl_t ops[NumBeam];
      for (int b = 0; b < NumBeam; b++) ops[b] = make_op(RUN_KEEP, 1'b0, 1'b0);
      ops[beam] = make_op(RUN_FREEZE, 1'b0, 1'b0);
      event_chips = 1;
      send_events(NumBeam'(1) << beam, ops);
      event_chips = 0;
      wait_idle(8);
    endtask

    function void clear_output_logs();
      for (int b = 0; b < NumBeam; b++) commit_at[b].delete();
    endfunction

    // Update, commit and trip pulses and swapping commit writes against the
    // model's counts. In a cascade role every commit swaps. A difference is
    // reported once and then taken as the new base.
    function void check_counts(input string where);
      int frozen, page, tripped, acquiring, updates, commits, trips;
      int seen[4];
      int expect_count[4];
      bit differ;
      for (int b = 0; b < NumBeam; b++) begin
        ndb_em_status(b, frozen, page, tripped, acquiring, updates, commits, trips);
        seen = '{stat_update_count[b], stat_commit_count[b], stat_trip_count[b], swap_count[b]};
        expect_count = '{updates, commits, trips, commits};
        differ = 1'b0;
        for (int n = 0; n < 4; n++) begin
          expect_count[n] += count_skew[b][n];
          if (seen[n] != expect_count[n]) differ = 1'b1;
        end
        if (differ) begin
          board.error($sformatf(
                      "%s: beam %0d counted updates/commits/trips/swaps %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d",
                      where, b, seen[0], seen[1], seen[2], seen[3], expect_count[0], expect_count[1],
                      expect_count[2], expect_count[3]));
          for (int n = 0; n < 4; n++) count_skew[b][n] += seen[n] - expect_count[n];
        end
      end
    endfunction

    function ndb_cascade_pkg::update_t stale_trip(input int beam, input longint key);
      ndb_cascade_pkg::update_t record = '0;
      record.beam = 2'(beam);
      record.trip = 1'b1;
      record.snap = ndb_cascade_pkg::rec_index_t'(key);
      return record;
    endfunction

    // A stale TRIP of beam 3 (the key of an older snapshot) whose A falls
    // from 4 clocks before the snapshot is taken to 70 clocks after, one
    // trial per clock. Beams 0 to 2 pass at L = 1 ahead of beam 3 at L = 63,
    // so beam 3's pass starts at least 9 clocks after the snapshot is taken
    // (three passes of two page reads and an idle clock) and at least 64
    // clocks before its record, which needs all 64 page reads. Every A of
    // the sweep is then before the pass has read its last word: the beam
    // trips at A, the pass is abandoned or never starts, the snapshot gets
    // a frozen record (Record protocol, Apply) and nothing commits to the
    // beam after its guard commit. The calibration measures the record's
    // clock and checks that the sweep reaches 8 clocks past the latest
    // start that this allows.
    task test_cascade_trip_pass_start();
      int aux[NumBeam] = '{1, 1, 1, 63};
      int x_re[64];
      int x_im[64];
      longint record_lead[2];
      longint latency = 0;
      longint start_latest;
      longint old_key;
      int lowest = -4;
      int highest = 70;
      int frozen_records = 0;
      string pass_offsets = "";

      first_role_setup(aux, 1'b0, 0, 40, 8);
      cascade_snapshot();

      // calibration, the same on two snapshots
      for (int n = 0; n < 2; n++) begin
        random_snapshot(x_re, x_im);
        send_snapshot(x_re, x_im);
        latency = accept_index - offer_index;
        settle_records();
        record_lead[n] = contrib_index[3] - accept_index;
      end
      start_latest = record_lead[0] / 2 - 64;
      $display("beam 3 record %0d clocks after the snapshot is taken, its pass starts %0d to %0d clocks after",
               record_lead[0] / 2, 9, start_latest);
      if (record_lead[0] != record_lead[1]) begin
        board.error($sformatf("record of beam 3 %0d and %0d clocks after the snapshot on two calibrations",
                              record_lead[0] / 2, record_lead[1] / 2));
      end
      if (start_latest < 9) board.error("beam 3's record comes too early for a pass of 64 page reads");
      if (start_latest + 8 > longint'(highest)) begin
        board.error($sformatf("sweep ends %0d clocks after the snapshot, before the latest pass start %0d plus 8",
                              highest, start_latest));
      end
      check_status("after the calibration");
      check_counts("after the calibration");

      for (int k = lowest; k <= highest; k++) begin
        ndb_cascade_pkg::contrib_t record;
        ndb_cascade_pkg::update_t reply;
        longint base = longint'(tb.index);
        longint apply = base + 2 * 8 + latency + 2 * longint'(k);
        string where = $sformatf("A at %0d clocks after the snapshot is taken", k);
        int updates = stat_update_count[3];
        string kind = "frozen";

        clear_output_logs();
        old_key = index_next - 2 * SnapshotClocks;
        send_timed(stale_trip(3, old_key), base + 2, apply);
        ndb_em_chain_trip(3, 3);
        board.collect();
        tick(8);
        hold_beams = 4'b1000;
        random_snapshot(x_re, x_im);
        send_snapshot(x_re, x_im);
        if (k >= 0 && accept_index != base + 2 * 8 + latency) begin
          board.error($sformatf("%s: snapshot taken at index %0d, planned %0d", where, accept_index,
                                base + 2 * 8 + latency));
        end
        take_held(record, reply);
        hold_beams = '0;

        // The chain answers what it got. A pass record finds the beam
        // tripped on the last chip with its countdown zero, so its answer
        // is a real update with COMMIT.
        if (record.is_void && record.frozen && !record.fault) begin
          frozen_records++;
        end else begin
          kind = record.is_void ? "void" : "pass";
          $display("%s: %s record of beam 3", where, kind);
          pass_offsets = {pass_offsets, $sformatf(" %0d", k)};
          board.error($sformatf(
                      "%s: beam 3 sent %s for the snapshot, but a pass still running in the clock of A is abandoned and its snapshot gets a frozen record",
                      where, contrib_text(record)));
          reply = '0;
          reply.beam = 2'd3;
          reply.commit = 1'b1;
          reply.snap = record.snap;
        end
        send_timed(reply, longint'(tb.index) + 2 * longint'(update_delay),
                   longint'(tb.index) + 2 * longint'(update_delay + 96));
        settle_records();
        $display("%s: %s record, %0d updates counted, %0d commit writes", where, kind,
                 stat_update_count[3] - updates, commit_at[3].size());

        // the guard commit at or after A, and no commit after it
        if (commit_at[3].size() != 1) begin
          board.error($sformatf("%s: %0d commits to beam 3, expected its guard commit alone", where,
                                commit_at[3].size()));
        end else if (commit_at[3][0] < apply) begin
          board.error($sformatf("%s: guard commit of beam 3 at index %0d, before A %0d", where,
                                commit_at[3][0], apply));
        end
        if (!tb.stat.frozen[3] || !tb.stat.tripped[3]) begin
          board.error($sformatf("%s: beam 3 frozen %0d tripped %0d after the trip", where,
                                tb.stat.frozen[3], tb.stat.tripped[3]));
        end
        check_status(where);
        check_counts(where);
        thaw_beam(3);
      end

      $display("%0d of %0d trials gave beam 3 a frozen record", frozen_records, highest - lowest + 1);
      if (pass_offsets != "") $display("pass records at A (clocks after the snapshot is taken):%s", pass_offsets);
      if (timeout_pulses != 0) board.error($sformatf("%0d held passes given up", timeout_pulses));
    endtask

    // Beam 0 takes a TRIP at A1 and beam 1 a real update with COMMIT at A2,
    // A2 - A1 from 2 to 40 clocks (the last chip decides at most every other
    // clock), and beams 2 and 3 real updates 12 and 24 clocks after A2. The
    // commit of every update is written in the clock of its A with swap set
    // (Record protocol, Apply), so it is live from the same sample on every
    // chip. The guard commit of beam 0 goes to the first free slot at or
    // after A1, so it is written at or after A1, in a clock of its own. In
    // the second sweep beam 0 is frozen on this chip alone, so it takes the
    // TRIP with no guard pass and no commit.
    // Beside cascade_guard_meets_commit, this test holds the four records and
    // times every A itself, down to 2 clocks apart, and adds the sweep with
    // beam 0 frozen on this chip and the pulse counts.
    task test_cascade_commit_at_apply();
      int aux[NumBeam] = '{3, 3, 3, 3};
      int guard_latency_low = 1 << 30;
      int guard_latency_high = -1;
      int trials = 0;
      int late_commits = 0;

      first_role_setup(aux, 1'b0, 0, 40, 8);
      cascade_snapshot();
      cascade_snapshot();
      check_status("before the sweep");
      check_counts("before the sweep");

      for (int frozen = 0; frozen < 2; frozen++) begin
        for (int offset = 2; offset <= 40; offset += (frozen != 0) ? 2 : 1) begin
          ndb_cascade_pkg::contrib_t record[NumBeam];
          ndb_cascade_pkg::update_t reply[NumBeam];
          longint apply[NumBeam];
          longint base;
          string where = $sformatf("A2 - A1 %0d clocks%s", offset, (frozen != 0) ? ", beam 0 frozen" : "");
          string seen = "";

          if (frozen != 0) freeze_own(0);
          else ndb_em_chain_disagree(1);
          clear_output_logs();
          hold_beams = '1;
          cascade_snapshot_held(record, reply);
          hold_beams = '0;

          base = longint'(tb.index);
          apply[0] = base + 2 * 24;
          apply[1] = apply[0] + 2 * longint'(offset);
          apply[2] = apply[1] + 2 * 12;
          apply[3] = apply[2] + 2 * 12;
          if (!reply[0].trip) board.error($sformatf("%s: the model gave beam 0 no trip", where));
          for (int b = 1; b < NumBeam; b++) begin
            if (!reply[b].commit || reply[b].trip || reply[b].is_void)
              board.error($sformatf("%s: the model gave beam %0d no update with COMMIT", where, b));
          end
          for (int b = 0; b < NumBeam; b++) send_timed(reply[b], base + 2 * longint'(b + 1), apply[b]);
          settle_records(64);
          trials++;

          for (int b = 0; b < NumBeam; b++) begin
            for (int n = 0; n < commit_at[b].size(); n++)
              seen = {seen, $sformatf(" beam %0d at A1 + %0d", b, (commit_at[b][n] - apply[0]) / 2)};
          end
          for (int b = 1; b < NumBeam; b++) begin
            if (commit_at[b].size() != 1) begin
              board.error($sformatf("%s: beam %0d has %0d commit writes, expected one", where, b,
                                    commit_at[b].size()));
            end else if (commit_at[b][0] != apply[b]) begin
              late_commits++;
              board.error($sformatf(
                          "%s: beam %0d commit written %0d clocks after the clock of its A, which is A1 + %0d",
                          where, b, (commit_at[b][0] - apply[b]) / 2, (apply[b] - apply[0]) / 2));
            end
          end

          if (frozen != 0) begin
            if (commit_at[0].size() != 0) begin
              board.error($sformatf("%s: %0d commit writes of frozen beam 0 after its trip", where,
                                    commit_at[0].size()));
            end
          end else if (commit_at[0].size() != 1) begin
            board.error($sformatf("%s: beam 0 has %0d commit writes, expected its guard commit", where,
                                  commit_at[0].size()));
          end else begin
            int latency = int'((commit_at[0][0] - apply[0]) / 2);
            if (latency < 0) begin
              board.error($sformatf("%s: guard commit of beam 0 written %0d clocks before A1", where,
                                    -latency));
            end
            if (latency < guard_latency_low) guard_latency_low = latency;
            if (latency > guard_latency_high) guard_latency_high = latency;
          end
          $display("%s: commits in clocks%s", where, seen);
          if (!tb.stat.frozen[0] || !tb.stat.tripped[0]) begin
            board.error($sformatf("%s: beam 0 frozen %0d tripped %0d after the trip", where,
                                  tb.stat.frozen[0], tb.stat.tripped[0]));
          end
          check_status(where);
          check_counts(where);
          thaw_beam(0);
        end
      end
      $display("%0d trials, %0d commits of updates not in the clock of their A, guard commits %0d to %0d clocks after A1",
               trials, late_commits, guard_latency_low, guard_latency_high);
      if (timeout_pulses != 0) board.error($sformatf("%0d held passes given up", timeout_pulses));
    endtask

    // One snapshot whose records all wait for the test, one per beam
    task cascade_snapshot_held(output ndb_cascade_pkg::contrib_t record[NumBeam],
                               output ndb_cascade_pkg::update_t reply[NumBeam]);
      int x_re[64];
      int x_im[64];
      random_snapshot(x_re, x_im);
      send_snapshot(x_re, x_im);
      for (int b = 0; b < NumBeam; b++) begin
        take_held(record[b], reply[b]);
        if (int'(record[b].beam) != b) board.error($sformatf("record of beam %0d in place %0d", record[b].beam, b));
      end
    endtask

    // A TRIP counts one update only when it discards a held pass of the
    // beam, whatever that pass's key. On a frozen beam, on a beam that holds
    // no pass and for a running pass that it abandons it counts none. Four
    // cases on beam 0 at L = 63, each followed by a common thaw with
    // clear-wa and a snapshot. The model counts by this rule, and each case
    // also states the counts it must give.
    task test_cascade_trip_update_count();
      int aux[NumBeam] = '{63, 2, 2, 2};
      int x_re[64];
      int x_im[64];
      longint record_lead;
      longint latency;
      int updates;
      int commits;
      int trips;
      int swaps;

      first_role_setup(aux, 1'b0, 0, 40, 8);
      cascade_snapshot();
      random_snapshot(x_re, x_im);
      send_snapshot(x_re, x_im);
      latency = accept_index - offer_index;
      settle_records();
      record_lead = contrib_index[0] - accept_index;
      $display("beam 0 record %0d clocks after the snapshot is taken", record_lead / 2);
      check_status("before the trips");
      check_counts("before the trips");

      for (int mode = 0; mode < 4; mode++) begin
        string where;
        int expect_updates = mode == 3 ? 1 : 0;
        int expect_commits = mode == 0 ? 0 : 1;
        updates = stat_update_count[0];
        commits = stat_commit_count[0];
        trips = stat_trip_count[0];
        swaps = swap_count[0];
        clear_output_logs();
        case (mode)
          // frozen by an event on this chip, its frozen record answered by a TRIP
          0: begin
            where = "TRIP on a frozen beam";
            freeze_own(0);
            cascade_snapshot();
          end
          // a stale TRIP 200 clocks before the next snapshot
          1: begin
            longint apply = longint'(tb.index) + 2 * 40;
            where = "TRIP on a running beam that holds no pass";
            send_timed(stale_trip(0, index_next - 2 * SnapshotClocks), longint'(tb.index) + 2, apply);
            ndb_em_chain_trip(3, 0);
            board.collect();
            while (longint'(tb.index) < apply + 2 * 200) @(negedge tb.clk);
            cascade_snapshot();
          end
          // a stale TRIP 40 clocks after the snapshot is taken, inside the
          // pass of beam 0, which starts at the earliest when the snapshot is
          // taken and at the latest 64 clocks before its record, and then
          // reads 64 words
          2: begin
            longint base = longint'(tb.index);
            longint apply = base + 2 * 8 + latency + 2 * 40;
            where = "TRIP that abandons a running pass";
            if (record_lead / 2 - 64 > 40) begin
              board.error($sformatf("A 40 clocks after the snapshot may miss the pass of beam 0 (record at %0d clocks)",
                                    record_lead / 2));
            end
            send_timed(stale_trip(0, index_next - 2 * SnapshotClocks), base + 2, apply);
            ndb_em_chain_trip(3, 0);
            board.collect();
            tick(8);
            random_snapshot(x_re, x_im);
            send_snapshot(x_re, x_im);
            if (accept_index != base + 2 * 8 + latency) begin
              board.error($sformatf("%s: snapshot taken at index %0d, planned %0d", where, accept_index,
                                    base + 2 * 8 + latency));
            end
            settle_records();
          end
          // the TRIP of the snapshot's own pass, which the engine holds
          default: begin
            where = "TRIP that discards a held pass";
            ndb_em_chain_disagree(1);
            cascade_snapshot();
          end
        endcase

        $display("%s: AD_UPDATE_CNT %0d to %0d, AD_TRIP_CNT %0d to %0d, %0d commits, %0d swaps", where,
                 updates, stat_update_count[0], trips, stat_trip_count[0],
                 stat_commit_count[0] - commits, swap_count[0] - swaps);
        if (stat_update_count[0] - updates != expect_updates) begin
          board.error($sformatf("%s: AD_UPDATE_CNT counted %0d, expected %0d", where,
                                stat_update_count[0] - updates, expect_updates));
        end
        if (stat_trip_count[0] - trips != 1) begin
          board.error($sformatf("%s: AD_TRIP_CNT counted %0d, expected 1", where,
                                stat_trip_count[0] - trips));
        end
        if (stat_commit_count[0] - commits != expect_commits || commit_at[0].size() != expect_commits ||
            swap_count[0] - swaps != expect_commits) begin
          board.error($sformatf("%s: %0d commit pulses, %0d commit writes and %0d swaps, expected %0d",
                                where, stat_commit_count[0] - commits, commit_at[0].size(),
                                swap_count[0] - swaps, expect_commits));
        end
        if (!tb.stat.tripped[0] || !tb.stat.frozen[0]) begin
          board.error($sformatf("%s: beam 0 frozen %0d tripped %0d after the trip", where,
                                tb.stat.frozen[0], tb.stat.tripped[0]));
        end
        check_status(where);
        check_counts(where);
        thaw_beam(0);
        cascade_snapshot();
      end
      check_status("end");
      check_counts("end");
      if (timeout_pulses != 0) board.error($sformatf("%0d held passes given up", timeout_pulses));
    endtask

    task test_update_rate();
      int x_re[64];
      int x_im[64];
      bit rejected;
      longint start;
      setting_t s;

      reset_dut();
      for (int b = 0; b < NumBeam; b++) begin
        for (int w = 0; w < 64; w++) write_random_word(b, 0, w, 14, 1'b1, rejected);
        s = default_setting();
        s.num_aux = 63;
        s.commit_period = 3;
        s.auto_swap = 1;
        s.guard = -1;
        apply_setting(b, s);
      end
      tick(2);
      send_all(RUN_THAW, 1'b1, 1'b0);
      wait_idle(8);

      gap_start();
      late_descriptors = 0;
      start = cycle;
      for (int n = 0; n < 512; n++) begin
        while (cycle < start + longint'(n) * SnapshotClocks) @(negedge tb.clk);
        for (int k = 0; k < Entries; k++) begin
          x_re[k] = rand_signed(13);
          x_im[k] = rand_signed(13);
        end
        send_snapshot(x_re, x_im);
      end
      wait_idle();
      gap_enable = 1'b0;
      check_status("end");
      for (int b = 0; b < NumBeam; b++) begin
        $display(
            "beam %0d: L = 63, snapshot every %0d clocks, longest gap between updates %0d clocks (limit %0d)",
            b, SnapshotClocks, update_gap_max[b], UpdateGapLimit);
        if (update_gap_max[b] > UpdateGapLimit || update_gap_max[b] == 0) begin
          board.error($sformatf("beam %0d update gap %0d clocks", b, update_gap_max[b]));
        end
      end
      $display("%0d of 512 snapshots waited longer than one interval for the engine",
               late_descriptors);
    endtask

    // Use case 1: random start, then the scenario at one snapshot per 256 clocks
    task run_uc1(input int users, input bit assert_target);
      int x_re[64];
      int x_im[64];
      int wa_re[63];
      int wa_im[63];
      real target_rms;
      real error_rms;
      longint start;
      setting_t s;
      ectl_t ops[NumBeam];
      int status;
      int pre_updates = 640;
      int aux;
      int stop_update;
      bit done;

      reset_dut();
      status = ndb_sc_uc1_setup(NumElem, 11, users, 10.0, 10.0, 0.25);
      if (status != 0) begin
        board.error($sformatf("scenario setup failed (%0d)", status));
        return;
      end
      aux = ndb_sc_aux();
      load_scenario_pages(0, 1'b0);
      load_scenario_pages(1, 1'b1);

      // settle wa on the start page with white noise
      for (int b = 0; b < NumBeam; b++) begin
        s = default_setting();
        s.num_aux = aux;
        s.commit_period = 7;
        s.auto_swap = 1;
        s.acq_mu = 0;
        s.acq_leak = 0;
        s.acq_len = pre_updates + 128;
        apply_setting(b, s);
      end
      tick(2);
      send_all(RUN_THAW, 1'b1, 1'b1);
      for (int n = 0; n < pre_updates; n++) begin
        ndb_sc_noise_snapshot(x_re, x_im, 3000.0);
        send_snapshot(x_re, x_im);
      end
      wait_idle();

      for (int b = 0; b < NumBeam; b++) begin
        ndb_em_wa(b, wa_re, wa_im);
        ndb_sc_start_error(b, wa_re, wa_im, target_rms, error_rms);
        $display("beam %0d: start wa rms %.4f per component, %.4f from the drawn target", b,
                 target_rms, error_rms);
        s = setting[b];
        s.acq_mu = 3;
        s.acq_leak = 6;
        apply_setting(b, s);
      end
      tick(2);

      // scenario, first snapshot switches every beam to page 0 keeping wa
      for (int b = 0; b < NumBeam; b++) ops[b] = make_op(RUN_KEEP, 1'b0, 1'b0);
      track_start(TrackConverge, 0);
      gap_start();
      late_descriptors = 0;
      start = cycle;
      stop_update = MaxUpdates;
      done = 1'b0;
      for (int n = 0; n < MaxUpdates && !done; n++) begin
        while (cycle < start + longint'(n) * SnapshotClocks) @(negedge tb.clk);
        ndb_sc_snapshot(x_re, x_im);
        send(1'b1, x_re, x_im, n == 0 ? '1 : '0, ops);

        // stop once every beam has held within 3 dB for the hold length
        done = 1'b1;
        for (int b = 0; b < NumBeam; b++) begin
          if (reach_update[b] < 0 || last_commit_update[b] - reach_update[b] < HoldUpdates)
            done = 1'b0;
        end
        if (done) stop_update = n + 1;
      end
      wait_idle();
      gap_enable = 1'b0;
      track_mode = TrackOff;
      check_status("end");

      $display(
          "scenario: %0d user(s) at 10 dB SNR per element, two interferers 10 dB above, %0d updates run, %0d clipped samples",
          users, stop_update, ndb_sc_clipped());
      for (int b = 0; b < NumBeam; b++) begin
        $display(
            "beam %0d: optimum %.2f dB (constrained max %.2f dB, bound %.2f dB), last commit %.2f dB after %0d updates, within 3 dB from update %0d, longest update gap %0d clocks",
            b, last_optimum[b], ndb_sc_max_sinr_db(b), ndb_sc_bound_db(b), last_sinr[b],
            last_commit_update[b], reach_update[b], update_gap_max[b]);
        if (update_gap_max[b] > UpdateGapLimit || update_gap_max[b] == 0) begin
          board.error(
              $sformatf(
              "beam %0d update gap %0d clocks (limit %0d)", b, update_gap_max[b], UpdateGapLimit));
        end
        if (assert_target && (reach_update[b] < 0 || reach_update[b] > MaxUpdates)) begin
          board.error($sformatf(
                      "beam %0d not within 3 dB of the optimum within %0d updates", b, MaxUpdates));
        end
      end
      $display("%0d snapshots waited longer than one interval for the engine", late_descriptors);
    endtask

    // Interferer angular rate against the tracking step
    task test_mu_sweep();
      real rates[3] = '{0.0, 0.001, 0.004};
      int steps[2][NumBeam] = '{'{3, 4, 5, 6}, '{7, 8, 9, 7}};
      real table_sinr[3][10];
      real table_optimum[3][10];
      int x_re[64];
      int x_im[64];
      setting_t s;
      int aux;
      int status;
      int updates = 3072;
      int window = 2048;
      real check;

      reset_dut();
      status = ndb_sc_sweep_setup(NumElem, 21, 10.0, 10.0, -35.0, 20.0, 0.0);
      if (status != 0) begin
        board.error($sformatf("scenario setup failed (%0d)", status));
        return;
      end
      check = ndb_sc_sweep_crosscheck(20.0);
      $display("moving source covariance against the scene library: largest difference %.3g",
               check);
      if (check > 1e-9) board.error("moving source covariance differs from the scene library");
      aux = ndb_sc_aux();
      load_scenario_pages(0, 1'b0);

      for (int r = 0; r < 3; r++) begin
        for (int run = 0; run < 2; run++) begin
          wait_idle(8);
          status = ndb_sc_sweep_setup(NumElem, 21, 10.0, 10.0, -35.0, 20.0, rates[r]);
          for (int b = 0; b < NumBeam; b++) begin
            s = default_setting();
            s.num_aux = aux;
            s.commit_period = 7;
            s.auto_swap = 1;
            s.trk_mu = steps[run][b];
            apply_setting(b, s);
          end
          tick(2);
          if (run == 0) send_all(RUN_THAW, 1'b1, 1'b0);
          else begin
            ectl_t ops[NumBeam];
            for (int b = 0; b < NumBeam; b++)
            ops[b] = make_op(b == 3 ? RUN_FREEZE : RUN_THAW, 1'b1, 1'b0);
            send_events('1, ops);
          end
          track_start(TrackWindow, window);
          for (int n = 0; n < updates; n++) begin
            ndb_sc_snapshot(x_re, x_im);
            send_snapshot(x_re, x_im);
          end
          wait_idle(8);
          track_mode = TrackOff;
          for (int b = 0; b < NumBeam; b++) begin
            if (run == 1 && b == 3) continue;
            table_sinr[r][steps[run][b]] = window_count[b] > 0 ? window_sinr_sum[b] / window_count[b] : -999.0;
            table_optimum[r][steps[run][b]] = window_count[b] > 0 ?
              window_optimum_sum[b] / window_count[b] : -999.0;
          end
          send_all(RUN_FREEZE, 1'b0, 1'b0);
        end
      end
      wait_idle();
      check_status("end");

      $display("mean SINR in dB of commits from update %0d to %0d (optimum in brackets)", window,
               updates);
      $display("  rate deg/update |  k=3   |  k=4   |  k=5   |  k=6   |  k=7   |  k=8   |  k=9");
      for (int r = 0; r < 3; r++) begin
        string line = $sformatf("  %15.4f |", rates[r]);
        for (int k = 3; k <= 9; k++) begin
          line = {line, $sformatf(" %6.2f |", table_sinr[r][k])};
          if (!(table_sinr[r][k] > -100.0 && table_sinr[r][k] < 100.0)) begin
            board.error($sformatf("no SINR for rate %f, k = %0d", rates[r], k));
          end
        end
        $display("%s (%.2f)", line, table_optimum[r][7]);
      end
      if (table_sinr[0][7] < table_optimum[0][7] - 3.0) begin
        board.error($sformatf(
                    "default tracking step k = 7 is %.2f dB below the static optimum",
                    table_optimum[0][7] - table_sinr[0][7]
                    ));
      end
    endtask

    // Largest step against an interferer 30 dB above the user that appears at once
    task test_guard_trip();
      int x_re[64];
      int x_im[64];
      int guards[NumBeam] = '{32'h0010_0000, 32'h0008_0000, 32'h0020_0000, 32'h0040_0000};
      setting_t s;
      int aux;
      int status;
      int appear = 300;
      int frozen, page, tripped, acquiring, updates, commits, trips;
      int trips_before[NumBeam];
      int appear_snapshot = 0;
      int re[64];
      int im[64];

      reset_dut();
      status = ndb_sc_guard_setup(NumElem, 31, 10.0, 30.0, 35.0);
      if (status != 0) begin
        board.error($sformatf("scenario setup failed (%0d)", status));
        return;
      end
      aux = ndb_sc_aux();
      load_scenario_pages(0, 1'b0);
      for (int b = 0; b < NumBeam; b++) begin
        s = default_setting();
        s.num_aux = aux;
        s.commit_period = 7;
        s.auto_swap = b < 2 ? 1 : 0;
        s.acq_mu = 0;
        s.trk_mu = 0;
        s.guard = guards[b];
        apply_setting(b, s);
      end
      tick(2);
      send_all(RUN_THAW, 1'b1, 1'b0);

      for (int n = 0; n < appear + 40; n++) begin
        if (n == appear) begin
          wait_idle(8);
          check_status("before the interferer");
          for (int b = 0; b < NumBeam; b++) begin
            ndb_em_status(b, frozen, page, tripped, acquiring, updates, commits, trips);
            trips_before[b] = trips;
          end
          ndb_sc_guard_interferer(1);
          appear_snapshot = ndb_em_snapshots();
        end
        ndb_sc_snapshot(x_re, x_im);
        send_snapshot(x_re, x_im);
      end
      wait_idle();
      check_status("after the interferer");

      for (int b = 0; b < NumBeam; b++) begin
        ndb_em_status(b, frozen, page, tripped, acquiring, updates, commits, trips);
        $display(
            "beam %0d: guard %0d, tripped on snapshot %0d after the interferer appeared, model trips before %0d, after %0d, trip pulses %0d, guard commits %0d, frozen %0d tripped %0d",
            b, guards[b], board.guard_snapshot[b] - appear_snapshot + 1, trips_before[b], trips,
            stat_trip_count[b], board.guard_commits_seen[b], tb.stat.frozen[b], tb.stat.tripped[b]);
        if (trips_before[b] != 0)
          board.error($sformatf("beam %0d tripped before the interferer", b));
        if (trips != 1 || tripped == 0 || frozen == 0) begin
          board.error($sformatf("beam %0d: the model does not trip once", b));
        end
        if (board.guard_commits_seen[b] != 1) begin
          board.error($sformatf("beam %0d: %0d guard commits seen", b, board.guard_commits_seen[b]
                      ));
        end
        if (stat_trip_count[b] != 1 || !tb.stat.tripped[b] || !tb.stat.frozen[b]) begin
          board.error($sformatf("beam %0d: trip not shown in the status", b));
        end

        // guard commit is wd of the page
        ndb_sc_page_word(b, 0, re, im);
        for (int k = 0; k < Entries; k++) begin
          if (board.last_commit_re[b][k] != re[k] || board.last_commit_im[b][k] != im[k]) begin
            board.error($sformatf("beam %0d: last commit entry %0d is not wd", b, k));
            break;
          end
        end
      end

      // thaw with clear-wa and adapt again
      send_all(RUN_THAW, 1'b1, 1'b0);
      ndb_sc_guard_interferer(0);
      for (int n = 0; n < 40; n++) begin
        ndb_sc_snapshot(x_re, x_im);
        send_snapshot(x_re, x_im);
      end
      wait_idle();
      check_status("after the thaw");
    endtask

    // A converged beam frozen and thawed without and then with clear-wa
    task test_thaw_resume();
      int x_re[64];
      int x_im[64];
      setting_t s;
      int aux;
      int status;
      real sinr_before[NumBeam];
      int re[64];
      int im[64];
      int converge = 1600;
      int after = 512;
      int tracking = 5;

      reset_dut();
      status = ndb_sc_uc1_setup(NumElem, 41, 1, 10.0, 10.0, 0.25);
      if (status != 0) begin
        board.error($sformatf("scenario setup failed (%0d)", status));
        return;
      end
      aux = ndb_sc_aux();
      load_scenario_pages(0, 1'b0);
      for (int b = 0; b < NumBeam; b++) begin
        s = default_setting();
        s.num_aux = aux;
        s.commit_period = b % 2 == 0 ? 7 : 3;
        s.auto_swap = b < 2 ? 1 : 0;
        s.trk_mu = tracking;
        apply_setting(b, s);
      end
      tick(2);
      send_all(RUN_THAW, 1'b1, 1'b0);
      track_start(TrackConverge, 0);
      for (int n = 0; n < converge; n++) begin
        ndb_sc_snapshot(x_re, x_im);
        send_snapshot(x_re, x_im);
      end
      wait_idle();
      for (int b = 0; b < NumBeam; b++) begin
        sinr_before[b] = last_sinr[b];
        $display("beam %0d: %.2f dB after %0d updates with tracking k = %0d, optimum %.2f dB", b,
                 last_sinr[b], converge, tracking, last_optimum[b]);
        if (last_sinr[b] < last_optimum[b] - 3.0) begin
          board.error($sformatf("beam %0d did not converge before the freeze", b));
        end
      end

      // freeze, snapshots go by, thaw keeping wa
      send_all(RUN_FREEZE, 1'b0, 1'b0);
      for (int n = 0; n < 16; n++) begin
        ndb_sc_snapshot(x_re, x_im);
        send_snapshot(x_re, x_im);
      end
      wait_idle();
      check_status("frozen");
      send_all(RUN_THAW, 1'b0, 1'b0);
      wait_idle(8);
      check_status("thawed");
      track_start(TrackConverge, 0);
      for (int n = 0; n < after; n++) begin
        ndb_sc_snapshot(x_re, x_im);
        send_snapshot(x_re, x_im);
      end
      wait_idle();
      check_status("after the thaw");
      for (int b = 0; b < NumBeam; b++) begin
        $display(
            "beam %0d: SINR %.2f dB before the freeze, lowest %.2f dB in %0d updates after the thaw, acquiring %0d",
            b, sinr_before[b], min_sinr[b], after, tb.stat.acquiring[b]);
        if (min_sinr[b] < sinr_before[b] - 1.0) begin
          board.error($sformatf(
                      "beam %0d lost %.2f dB across the thaw", b, sinr_before[b] - min_sinr[b]));
        end
        if (tb.stat.acquiring[b]) board.error($sformatf("beam %0d acquiring after a thaw", b));
      end

      // thaw with clear-wa restarts acquisition from w = wd
      send_all(RUN_FREEZE, 1'b0, 1'b0);
      send_all(RUN_THAW, 1'b1, 1'b0);
      wait_idle(8);
      check_status("thawed with clear-wa");
      for (int b = 0; b < NumBeam; b++) begin
        if (!tb.stat.acquiring[b])
          board.error($sformatf("beam %0d not acquiring after clear-wa", b));
      end
      ndb_sc_snapshot(x_re, x_im);
      send_snapshot(x_re, x_im);
      wait_idle(8);
      for (int b = 0; b < NumBeam; b++) begin
        ndb_sc_page_word(b, 0, re, im);
        for (int k = 0; k < Entries; k++) begin
          if (board.last_commit_re[b][k] != re[k] || board.last_commit_im[b][k] != im[k]) begin
            board.error($sformatf("beam %0d: first commit after clear-wa is not wd", b));
            break;
          end
        end
      end
      for (int n = 0; n < 160; n++) begin
        ndb_sc_snapshot(x_re, x_im);
        send_snapshot(x_re, x_im);
      end
      wait_idle();
      check_status("after acquisition");
    endtask

    // Guard trips at commit periods 3, 7 and 0, each thawed with or without
    // clear-wa. After the thaw the first pass commits and then every K-th, in
    // the engine and in the model, and a commit on wa = 0 is w = wd.
    task test_guard_thaw_commit();
      int periods[4][NumBeam] = '{'{3, 7, 3, 7}, '{7, 3, 7, 3}, '{3, 7, 7, 3}, '{0, 0, 0, 0}};
      bit clears[4][NumBeam] = '{'{0, 0, 0, 0}, '{0, 0, 0, 0}, '{1, 1, 1, 1}, '{0, 1, 0, 1}};
      int after = 20;
      int aux = 12;
      int wd_re[NumBeam][64];
      int wd_im[NumBeam][64];
      int x_re[64];
      int x_im[64];
      int re[64];
      int im[64];
      int model_commits[NumBeam];
      int engine_commits[NumBeam];
      int frozen, page, tripped, acquiring, updates, commits, trips;
      ectl_t ops[NumBeam];
      setting_t s;
      bit rejected;

      reset_dut();
      for (int b = 0; b < NumBeam; b++) begin
        for (int w = 0; w <= aux; w++) begin
          for (int k = 0; k < Entries; k++) begin
            re[k] = rand_signed(14);
            im[k] = rand_signed(14);
          end
          if (w == 0) begin
            wd_re[b] = re;
            wd_im[b] = im;
          end
          write_page_word(b, 0, w, re, im, 1'b1, rejected);
        end
      end

      for (int round = 0; round < 4; round++) begin
        int warmup = rand_range(1, 12);
        int tripping = 0;

        // adapt with the guard off
        for (int b = 0; b < NumBeam; b++) begin
          s = default_setting();
          s.num_aux = aux;
          s.commit_period = periods[round][b];
          s.auto_swap = (b + round) % 2;
          s.guard = -1;
          apply_setting(b, s);
        end
        tick(2);
        send_all(RUN_THAW, 1'b1, 1'b0);
        for (int n = 0; n < warmup; n++) begin
          random_snapshot(x_re, x_im);
          send_snapshot(x_re, x_im);
        end
        wait_idle(8);

        // AD_GUARD 0 trips on the first norm of 2^24 or more
        for (int b = 0; b < NumBeam; b++) begin
          s = setting[b];
          s.guard = 0;
          apply_setting(b, s);
        end
        tick(2);
        for (int n = 0; n < 16; n++) begin
          int waiting = 0;
          for (int b = 0; b < NumBeam; b++) begin
            ndb_em_status(b, frozen, page, tripped, acquiring, updates, commits, trips);
            if (tripped == 0) waiting++;
          end
          if (waiting == 0) break;
          for (int k = 0; k < Entries; k++) begin
            x_re[k] = rand_signed(14);
            x_im[k] = rand_signed(14);
          end
          send_snapshot(x_re, x_im);
          tripping++;
        end
        wait_idle(8);
        check_status($sformatf("round %0d after the trips", round));
        for (int b = 0; b < NumBeam; b++) begin
          ndb_em_status(b, frozen, page, tripped, acquiring, updates, commits, trips);
          if (tripped == 0 || tb.stat.tripped[b] !== 1'b1) begin
            board.error($sformatf("round %0d: beam %0d did not trip", round, b));
          end
        end

        // thaw with the guard off again
        for (int b = 0; b < NumBeam; b++) begin
          s = setting[b];
          s.guard = -1;
          apply_setting(b, s);
          ops[b] = make_op(RUN_THAW, clears[round][b], 1'b0);
        end
        tick(2);
        send_events('1, ops);
        wait_idle(8);
        check_status($sformatf("round %0d thawed", round));

        // one snapshot at a time, commits counted per pass
        for (int pass = 0; pass < after; pass++) begin
          for (int b = 0; b < NumBeam; b++) begin
            ndb_em_status(b, frozen, page, tripped, acquiring, updates, commits, trips);
            model_commits[b] = commits;
            engine_commits[b] = board.commits_out[b];
          end
          for (int k = 0; k < Entries; k++) begin
            x_re[k] = rand_signed(14);
            x_im[k] = rand_signed(14);
          end
          send_snapshot(x_re, x_im);
          wait_idle(8);
          for (int b = 0; b < NumBeam; b++) begin
            int expected = pass % (periods[round][b] + 1) == 0 ? 1 : 0;
            ndb_em_status(b, frozen, page, tripped, acquiring, updates, commits, trips);
            model_commits[b] = commits - model_commits[b];
            engine_commits[b] = board.commits_out[b] - engine_commits[b];
            if (engine_commits[b] != expected || model_commits[b] != expected) begin
              board.error($sformatf(
                          "round %0d: beam %0d (K = %0d, clear-wa %0d) pass %0d after the thaw: engine %0d commits, model %0d, expected %0d",
                          round,
                          b,
                          periods[round][b] + 1,
                          clears[round][b],
                          pass,
                          engine_commits[b],
                          model_commits[b],
                          expected
                          ));
            end
            if (pass == 0 && engine_commits[b] == 1) begin
              for (int k = 0; k < Entries; k++) begin
                if (board.last_commit_re[b][k] != wd_re[b][k] ||
                    board.last_commit_im[b][k] != wd_im[b][k]) begin
                  board.error($sformatf("round %0d: beam %0d first commit after the thaw is not wd",
                                        round, b));
                  break;
                end
              end
            end
          end
        end
        check_status($sformatf("round %0d end", round));
        $display("round %0d: %0d warm-up snapshots, trips after %0d more, K %0d/%0d/%0d/%0d, clear-wa %b, commits %0d/%0d/%0d/%0d",
                 round, warmup, tripping, periods[round][0] + 1, periods[round][1] + 1,
                 periods[round][2] + 1, periods[round][3] + 1,
                 {clears[round][3], clears[round][2], clears[round][1], clears[round][0]},
                 board.commits_out[0], board.commits_out[1], board.commits_out[2],
                 board.commits_out[3]);
        send_all(RUN_FREEZE, 1'b0, 1'b0);
        wait_idle(8);
      end
      check_status("end");
    endtask

    // Freeze with work in flight: no later commit, ownership and page writes
    // change only once the earlier work is done
    task test_freeze_then_write();
      int x_re[64];
      int x_im[64];
      setting_t s;
      bit rejected;
      ectl_t ops[NumBeam];
      int before_commits;
      int accepted_writes = 0;
      int rejected_writes = 0;
      bit owned_dropped = 1'b0;
      longint drop_cycle = 0;

      reset_dut();
      for (int b = 0; b < NumBeam; b++) begin
        for (int page = 0; page < 2; page++) begin
          for (int w = 0; w < 64; w++) write_random_word(b, page, w, 14, 1'b1, rejected);
        end
        s = default_setting();
        s.commit_period = 0;
        s.auto_swap = 0;
        s.guard = -1;
        apply_setting(b, s);
      end
      tick(2);
      send_all(RUN_THAW, 1'b1, 1'b0);

      // page in use by an unfrozen beam, and a page a pending event selects
      wait_idle(8);
      write_random_word(2, 0, 5, 14, 1'b1, rejected);
      if (!rejected) board.error("write to the page of an unfrozen beam accepted");
      write_random_word(2, 1, 5, 14, 1'b1, rejected);
      if (rejected) board.error("write to the free page of a beam rejected");
      tb.pending_pages[1][1] = 1'b1;
      tick(2);
      write_random_word(1, 1, 7, 14, 1'b1, rejected);
      if (!rejected) board.error("write to a page selected by a pending event accepted");
      tb.pending_pages = '0;
      tick(2);
      write_random_word(1, 1, 7, 14, 1'b1, rejected);
      if (rejected) board.error("write rejected after the pending event went away");

      // four snapshots, then a lone freeze of beam 0 and four more
      for (int n = 0; n < 4; n++) begin
        random_snapshot(x_re, x_im);
        send_snapshot(x_re, x_im);
      end
      for (int b = 0; b < NumBeam; b++) ops[b] = make_op(RUN_FREEZE, 1'b0, 1'b0);
      send_events(4'b0001, ops);
      before_commits = board.commits_seen[0] + board.outstanding_commits(0);

      fork
        begin
          for (int n = 0; n < 4; n++) begin
            random_snapshot(x_re, x_im);
            send_snapshot(x_re, x_im);
          end
        end
        begin
          // firmware keeps trying to write the frozen beam's page
          for (int attempt = 0; attempt < 400 && accepted_writes == 0; attempt++) begin
            write_random_word(0, 0, 9, 14, 1'b0, rejected);
            if (rejected) begin
              rejected_writes++;
            end else begin
              accepted_writes++;
              if (board.outstanding_commits(0) != 0 || commit.owned[0]) begin
                board.error("page write accepted before the freeze took effect");
              end
            end
          end
        end
        begin
          while (!owned_dropped) begin
            @(negedge tb.clk);
            #(SamplePoint);
            if (!commit.owned[0]) begin
              owned_dropped = 1'b1;
              drop_cycle = cycle;
              if (board.outstanding_commits(0) != 0) begin
                board.error($sformatf(
                            "owned[0] dropped with %0d commits of earlier snapshots outstanding",
                            board.outstanding_commits(
                                0
                            )
                            ));
              end
            end
            if (cycle > last_activity + longint'(StallLimit)) break;
          end
        end
      join
      wait_idle();
      check_status("after the freeze");
      $display(
          "beam 0: %0d commits before the freeze, %0d seen, owned dropped at cycle %0d, %0d page writes rejected before one was accepted",
          before_commits, board.commits_seen[0], drop_cycle, rejected_writes);
      if (board.commits_seen[0] != before_commits) begin
        board.error("beam 0 commit count differs from the snapshots before the freeze");
      end
      if (!owned_dropped || commit.owned[0]) board.error("owned[0] did not drop");
      if (accepted_writes != 1) board.error("the page write was never accepted after the freeze");
      for (int b = 1; b < NumBeam; b++) begin
        if (!commit.owned[b]) board.error($sformatf("owned[%0d] dropped", b));
      end

      // a freeze attached to a snapshot, then thaw beam 0 on the rewritten page
      for (int b = 0; b < NumBeam; b++) ops[b] = make_op(RUN_FREEZE, 1'b0, 1'b0);
      random_snapshot(x_re, x_im);
      send(1'b1, x_re, x_im, 4'b0100, ops);
      for (int b = 0; b < NumBeam; b++) ops[b] = make_op(RUN_THAW, 1'b1, 1'b0);
      random_snapshot(x_re, x_im);
      send(1'b1, x_re, x_im, 4'b0001, ops);
      for (int n = 0; n < 8; n++) begin
        random_snapshot(x_re, x_im);
        send_snapshot(x_re, x_im);
      end
      wait_idle();
      check_status("end");
    endtask

    // rst_n and soft reset while passes are in flight, and an access in the
    // first clock after each
    task test_reset_midflight();
      int x_re[64];
      int x_im[64];
      setting_t s;
      bit rejected;
      int aux = 20;

      reset_dut();
      for (int b = 0; b < NumBeam; b++) begin
        for (int w = 0; w <= aux; w++) write_random_word(b, 0, w, 14, 1'b1, rejected);
        s = default_setting();
        s.num_aux = aux;
        s.commit_period = b;
        s.auto_swap = b % 2;
        s.guard = -1;
        apply_setting(b, s);
      end
      tick(2);

      for (int round = 0; round < 3; round++) begin
        send_all(RUN_THAW, 1'b1, 1'b0);
        for (int n = 0; n < 6; n++) begin
          random_snapshot(x_re, x_im);
          send_snapshot(x_re, x_im);
        end
        wait_idle(8);
        check_status($sformatf("round %0d before the resets", round));

        // rst_n in the middle of a round
        random_snapshot(x_re, x_im);
        send_snapshot(x_re, x_im);
        random_snapshot(x_re, x_im);
        send_snapshot(x_re, x_im);
        tick(rand_range(1, 400));
        hard_reset();
        write_random_word(round, 0, 3, 14, 1'b1, rejected);
        if (rejected) board.error("page write after rst_n rejected");
        tick(2);
        check_status($sformatf("round %0d after rst_n", round));
        if (tb.stat.frozen != '1 || tb.stat.page != '0 || commit.owned != '0) begin
          board.error("rst_n did not leave every beam frozen on page 0");
        end

        // soft reset in the middle of a round, then a snapshot in the next clock
        send_all(RUN_THAW, 1'b0, 1'b0);
        random_snapshot(x_re, x_im);
        send_snapshot(x_re, x_im);
        random_snapshot(x_re, x_im);
        send_snapshot(x_re, x_im);
        tick(rand_range(1, 400));
        soft_reset(0);
        random_snapshot(x_re, x_im);
        send_snapshot(x_re, x_im);
        for (int n = 0; n < 6; n++) begin
          random_snapshot(x_re, x_im);
          send_snapshot(x_re, x_im);
        end
        wait_idle(8);
        check_status($sformatf("round %0d after the soft reset", round));
        send_all(RUN_FREEZE, 1'b0, 1'b0);
      end
      wait_idle();
      check_status("end");
    endtask


    // Soft reset on every clock around a guard trip. A trip whose update has
    // been reported before the soft reset must still end with wd committed
    // and swapped, the beam frozen and tripped, and one trip pulse. A soft
    // reset before the report aborts the pass, and the beam keeps running.
    task test_guard_soft_reset();
      int x_re[16][64];
      int x_im[16][64];
      int wd_re[64];
      int wd_im[64];
      int re[64];
      int im[64];
      setting_t s;
      bit rejected;
      int aux = 8;
      int trip_snapshot = -1;
      int report_at;
      int pulse_at;
      int first;
      int runs = 0;
      int completed = 0;
      bit done;

      reset_dut();
      for (int w = 0; w <= aux; w++) begin
        for (int k = 0; k < Entries; k++) begin
          re[k] = rand_signed(14);
          im[k] = rand_signed(14);
        end
        if (w == 0) begin
          wd_re = re;
          wd_im = im;
        end
        write_page_word(0, 0, w, re, im, 1'b1, rejected);
      end
      s = default_setting();
      s.num_aux = aux;
      s.commit_period = 1;
      s.acq_mu = 0;
      s.guard = 0;
      apply_setting(0, s);
      for (int n = 0; n < 16; n++) begin
        for (int k = 0; k < Entries; k++) begin
          x_re[n][k] = rand_signed(16);
          x_im[n][k] = rand_signed(16);
        end
      end

      // First the snapshot that trips, then the clocks of the trip without a soft reset
      guard_soft_run(x_re, x_im, wd_re, wd_im, -1, 0, trip_snapshot, report_at, pulse_at, done);
      if (trip_snapshot < 0) begin
        board.error("no snapshot trips the guard");
        return;
      end
      guard_soft_run(x_re, x_im, wd_re, wd_im, 0, 0, trip_snapshot, report_at, pulse_at, done);
      if (!done || report_at < 0 || pulse_at < 0) begin
        board.error($sformatf("reference run: update report %0d, trip pulse %0d", report_at,
                              pulse_at));
        return;
      end
      $display("trip on snapshot %0d, update reported %0d and trip pulse %0d clocks after the hand-over",
               trip_snapshot, report_at, pulse_at);

      // Every clock from before the report to after the pulse, and every
      // eighth clock of the pass before that, with soft resets of 1 and 4 clocks
      first = report_at - 24;
      for (int offset = 1; offset <= pulse_at + 4; offset++) begin
        int unused_report;
        int unused_pulse;
        if (offset < first && offset % 8 != 1) continue;
        guard_soft_run(x_re, x_im, wd_re, wd_im, offset, 1 + 3 * (offset % 2), trip_snapshot,
                       unused_report, unused_pulse, done);
        runs++;
        if (done) completed++;
        if ((offset >= report_at) != done) begin
          board.error($sformatf("soft reset %0d clocks after the hand-over: trip %s", offset,
                                done ? "kept" : "lost"));
        end
      end
      $display("%0d soft reset offsets, the trip completed in %0d", runs, completed);
    endtask

    // One run from rst_n: beam 0 is thawed and takes the snapshots up to the
    // one that trips. With trip_snapshot unknown, snapshots are sent until the
    // model trips. With an offset of 1 or more, soft reset is raised that many
    // clocks after the tripping snapshot is handed over, for length clocks.
    task guard_soft_run(input int x_re[16][64], input int x_im[16][64], input int wd_re[64],
                        input int wd_im[64], input int offset, input int length,
                        inout int trip_snapshot, output int report_at, output int pulse_at,
                        output bit done);
      ectl_t ops[NumBeam];
      int frozen, page, tripped, acquiring, updates, commits, trips;
      int swap_commits = 0;
      int pulses = 0;
      int clocks = 0;
      bit aborted;
      bit watch;
      int last_re[64];
      int last_im[64];
      record_t keep_commit;
      record_t keep_traj;
      bit keep;
      int seen_report = -1;
      int seen_pulse = -1;
      int released = -1;

      report_at = -1;
      pulse_at = -1;
      done = 0;
      hard_reset(2);
      for (int b = 0; b < NumBeam; b++) ops[b] = make_op(RUN_KEEP, 1'b0, 1'b0);
      ops[0] = make_op(RUN_THAW, 1'b1, 1'b0);
      send_events(4'b0001, ops);

      if (trip_snapshot < 0) begin
        for (int n = 0; n < 16; n++) begin
          send_snapshot(x_re[n], x_im[n]);
          wait_idle(8);
          ndb_em_status(0, frozen, page, tripped, acquiring, updates, commits, trips);
          if (trips != 0) begin
            trip_snapshot = n;
            break;
          end
        end
        return;
      end

      for (int n = 0; n < trip_snapshot; n++) begin
        send_snapshot(x_re[n], x_im[n]);
        wait_idle(8);
      end
      send_snapshot(x_re[trip_snapshot], x_im[trip_snapshot]);

      // Update reports, swapping commits and trip pulses of beam 0 in every
      // clock, in soft reset or not
      watch = 1;
      fork
        begin
          while (watch) begin
            @(negedge tb.clk);
            clocks++;
            if (tb.update_valid && tb.update_beam == 2'd0 && seen_report < 0) seen_report = clocks;
            if (commit.valid && commit.beam == 2'd0 && commit.swap) begin
              swap_commits++;
              for (int k = 0; k < Entries; k++) begin
                last_re[k] = w_re_of(commit.weight[k]);
                last_im[k] = w_im_of(commit.weight[k]);
              end
            end
            if (tb.stat.trip[0]) begin
              pulses++;
              if (seen_pulse < 0) seen_pulse = clocks;
            end
          end
        end
      join_none

      if (offset >= 1) begin
        tick(offset - 1);
        tb.soft_rst = 1'b1;
        tick(1);
        #(SamplePoint);
        aborted = seen_report < 0;
        tick(length);

        // The guard commit is expected again if the soft reset caught it in flight
        keep = 0;
        if (!aborted && swap_commits == 0 && board.commit_queue[0].size() != 0
            && board.traj_queue[0].size() != 0) begin
          keep_commit = board.commit_queue[0][$];
          keep_traj = board.traj_queue[0][$];
          keep = keep_commit.guard != 0;
        end
        board.flush();
        if (keep) begin
          board.commit_queue[0].push_back(keep_commit);
          board.traj_queue[0].push_back(keep_traj);
        end
        ndb_em_soft_reset_abort(aborted ? 1 : 0);
        buffer_free[0] = 1'b1;
        buffer_free[1] = 1'b1;
        buffer_released[0] = 1'b0;
        buffer_released[1] = 1'b0;
        tb.soft_rst = 1'b0;
        @(negedge tb.clk);
        released = clocks;
      end
      wait_idle(64);
      watch = 0;
      tick(2);
      report_at = seen_report;
      pulse_at = seen_pulse;

      // Against the model
      ndb_em_status(0, frozen, page, tripped, acquiring, updates, commits, trips);
      done = trips != 0;
      if (tb.stat.frozen[0] !== frozen[0] || tb.stat.tripped[0] !== tripped[0]
          || tb.stat.page[0] !== page[0] || commit.owned[0] !== !frozen[0]) begin
        board.error($sformatf(
                    "offset %0d: beam 0 frozen/tripped/page/owned %0d%0d%0d%0d, expected %0d%0d%0d%0d",
                    offset, tb.stat.frozen[0], tb.stat.tripped[0], tb.stat.page[0],
                    commit.owned[0], frozen, tripped, page, !frozen[0]));
      end
      if (pulses != trips || swap_commits != trips) begin
        board.error($sformatf("offset %0d: %0d trip pulses and %0d swapping commits, expected %0d",
                              offset, pulses, swap_commits, trips));
      end
      if (released >= 0 && seen_pulse > released && seen_pulse - released > 16 + 1) begin
        board.error($sformatf("offset %0d: trip pulse %0d clocks after the soft reset ended", offset,
                              seen_pulse - released - 1));
      end
      if (trips != 0) begin
        for (int k = 0; k < Entries; k++) begin
          if (last_re[k] != wd_re[k] || last_im[k] != wd_im[k]) begin
            board.error($sformatf("offset %0d: swapped commit entry %0d is (%0d,%0d), wd is (%0d,%0d)",
                                  offset, k, last_re[k], last_im[k], wd_re[k], wd_im[k]));
            break;
          end
        end
      end
    endtask

    // Stages a random word and returns it, for a PAGE_CMD written later
    task stage_random(output int re[64], output int im[64]);
      bit error;
      int clocks;
      for (int k = 0; k < Entries; k++) begin
        re[k] = rand_signed(14);
        im[k] = rand_signed(14);
        mem_write(WinStagingBase + AddrWidth'(4 * k), {im[k][15:0], re[k][15:0]}, error, clocks);
        if (error) board.error($sformatf("staging write %0d rejected", k));
      end
    endtask

    // PAGE_CMD of the staged word, checked against the given expectation
    task page_cmd_checked(input int beam, input int page, input int word, input int re[64],
                          input int im[64], input bit expect_rejected, input string where);
      bit rejected;
      int clocks;
      mem_write(AddrPageCmd, 32'(word) | (32'(page) << 8) | (32'(beam) << 12), rejected, clocks);
      if (rejected != expect_rejected) begin
        board.error($sformatf("%s: page write beam %0d page %0d rejected %0d, expected %0d", where,
                              beam, page, rejected, expect_rejected));
      end
      if (!rejected) void'(ndb_em_write_page(beam, page, word, re, im, 0));
    endtask

    // Once an event is applied, the pages held for it are free again while
    // the passes of its snapshot run. A frozen beam's page that no event
    // selects can be written at any time.
    task test_held_page_release();
      int x_re[64];
      int x_im[64];
      int re[64];
      int im[64];
      setting_t s;
      bit rejected;
      ectl_t ops[NumBeam];
      int blocked;

      reset_dut();
      for (int w = 0; w < 64; w++) write_random_word(0, 0, w, 14, 1'b1, rejected);
      s = default_setting();
      s.guard = -1;
      apply_setting(0, s);
      tick(2);

      for (int delay = 87; delay >= 0; delay -= 3) begin
        for (int b = 0; b < NumBeam; b++) ops[b] = make_op(RUN_KEEP, 1'b0, 1'b0);
        ops[0] = make_op(delay == 87 ? RUN_THAW : RUN_KEEP, delay == 87, 1'b0);
        stage_random(re, im);
        random_snapshot(x_re, x_im);
        send(1'b1, x_re, x_im, 4'b0001, ops);
        tick(delay);
        blocked = ndb_em_page_blocked(1, 0, int'(tb.pending_pages));
        page_cmd_checked(1, 0, delay % 64, re, im, blocked != 0,
                         $sformatf("%0d clocks after the snapshot", delay));
        wait_idle(8);
      end
      check_status("end");
    endtask

    // A PAGE_CMD write with the engine idle writes the RAM two clocks after
    // its request is taken and checks the locks of the clock before. An event
    // that becomes pending in that clock already blocks the write.
    task test_pending_lock_edge();
      int re[64];
      int im[64];
      int blocked;
      logic [NumBeam-1:0][1:0] seen_pages;

      reset_dut();
      for (int rise = 0; rise < 4; rise++) begin
        stage_random(re, im);
        tb.pending_pages = '0;
        fork
          begin
            tick(rise);
            tb.pending_pages[1][1] = 1'b1;
          end
          begin
            seen_pages = '0;
            seen_pages[1][1] = rise <= 1;
            blocked = ndb_em_page_blocked(1, 1, int'(seen_pages));
            page_cmd_checked(1, 1, 7 + rise, re, im, blocked != 0,
                             $sformatf("event pending %0d clocks after the request", rise));
          end
        join
        tb.pending_pages = '0;
        tick(4);
      end
      check_status("end");
    endtask

    // Two lone events of beam 0 for different pages reach the engine while it
    // still runs the passes of two earlier snapshots, so its queue merges
    // them. Each write is judged by the model after it completes, because the
    // work of those snapshots can end while the write waits.
    task test_pending_lock_merged();
      int x_re[64];
      int x_im[64];
      int re[64];
      int im[64];
      setting_t s;
      ectl_t ops[NumBeam];
      int refused[2];
      int page;
      int word;
      int blocked;
      bit rejected;
      int clocks;

      reset_dut();
      s = default_setting();
      s.guard = -1;
      for (int b = 0; b < NumBeam; b++) apply_setting(b, s);

      // Every beam runs on page 1
      stage_random(re, im);
      for (int b = 0; b < NumBeam; b++) begin
        for (int w = 0; w < 64; w++) page_cmd_checked(b, 1, w, re, im, 1'b0, "setup");
      end
      send_all(RUN_THAW, 1'b1, 1'b1);
      wait_idle(8);

      // Work on two snapshots, then freeze on page 0 and freeze on page 1
      for (int n = 0; n < 2; n++) begin
        random_snapshot(x_re, x_im);
        send_snapshot(x_re, x_im);
      end
      for (int b = 0; b < NumBeam; b++) ops[b] = make_op(RUN_KEEP, 1'b0, 1'b0);
      ops[0] = make_op(RUN_FREEZE, 1'b0, 1'b0);
      send_events(NumBeam'(1), ops);
      ops[0] = make_op(RUN_FREEZE, 1'b0, 1'b1);
      send_events(NumBeam'(1), ops);
      board.collect();

      // Writes to both pages while the events wait
      stage_random(re, im);
      refused = '{0, 0};
      for (int attempt = 0; attempt < 64; attempt++) begin
        page = attempt % 2;
        word = 1 + attempt % 63;
        mem_write(AddrPageCmd, 32'(word) | (32'(page) << 8), rejected, clocks);
        if (!rejected) void'(ndb_em_write_page(0, page, word, re, im, 0));
        board.collect();
        if (ndb_em_event_pending(0, page, board.oldest_open(ndb_em_snapshots())) == 0) break;
        if (rejected) refused[page]++;
        else board.error($sformatf("write %0d to page %0d of beam 0 taken while its event waits",
                                   attempt, page));
      end
      if (refused[0] == 0 || refused[1] == 0) begin
        board.error($sformatf("writes refused while the events waited: page 0 %0d, page 1 %0d",
                              refused[0], refused[1]));
      end
      $display("writes refused while the events waited: page 0 %0d, page 1 %0d", refused[0],
               refused[1]);

      // Both pages free once the merged event is applied
      wait_idle(64);
      for (int p = 0; p < 2; p++) begin
        blocked = ndb_em_page_blocked(0, p, int'(tb.pending_pages))
            | ndb_em_event_pending(0, p, board.oldest_open(ndb_em_snapshots()));
        page_cmd_checked(0, p, 0, re, im, blocked != 0, "after the merged event");
      end
      check_status("end");
    endtask

    // A soft reset clears every event that waits for the engine, and the page
    // it selects stays locked through S + 1, S being the first clock of the
    // engine's soft reset (Pages). Beam 0 runs on page 0 and a lone event for
    // page 1 waits in one of four places when the soft reset begins: in the
    // former (the tb drives its report), behind two snapshots, attached to the
    // second of two snapshots, or at the head while the pass before it writes
    // back. A PAGE_CMD write to page 1 then checks its lock in S - 1 to S + 3.
    task test_pending_lock_soft_reset();
      const int NumPlaces = 4;
      const int FirstOffset = -1;
      const int LastOffset = 3;
      const int LockWord = 9;
      string place_name[4] = '{"in the former", "behind two snapshots", "with a snapshot",
                               "at the head"};
      int x_re[64];
      int x_im[64];
      int re[64];
      int im[64];
      setting_t s;
      ectl_t ops[NumBeam];
      ectl_t none[NumBeam];
      bit rejected;
      int refused[4][5];
      int taken[4][5];

      reset_dut();
      s = default_setting();
      s.guard = -1;
      apply_setting(0, s);
      for (int w = 0; w < 64; w++) write_random_word(0, 0, w, 14, 1'b1, rejected);
      for (int b = 0; b < NumBeam; b++) begin
        none[b] = make_op(RUN_KEEP, 1'b0, 1'b0);
        ops[b] = none[b];
      end
      ops[0] = make_op(RUN_THAW, 1'b1, 1'b0);
      send_events(NumBeam'(1), ops);
      wait_idle(8);
      check_status("beam 0 running on page 0");
      refused = '{default: 0};
      taken = '{default: 0};

      for (int place = 0; place < NumPlaces; place++) begin
        for (int offset = FirstOffset; offset <= LastOffset; offset++) begin
          int clocks;
          int lock_clock;
          bit expect_refused;
          string what;
          what = $sformatf("event %s, write %0d clocks from S", place_name[place], offset);
          stage_random(re, im);
          ops[0] = make_op(RUN_KEEP, 1'b0, 1'b1);

          // The event and the work ahead of it
          case (place)
            0: tb.pending_pages[0][1] = 1'b1;
            1: begin
              for (int n = 0; n < 2; n++) begin
                random_snapshot(x_re, x_im);
                send_snapshot(x_re, x_im);
              end
              send_events(NumBeam'(1), ops);
              tick(20);
            end
            2: begin
              random_snapshot(x_re, x_im);
              send_snapshot(x_re, x_im);
              random_snapshot(x_re, x_im);
              send(1'b1, x_re, x_im, NumBeam'(1), ops);
              tick(20);
            end
            default: begin
              random_snapshot(x_re, x_im);
              send_snapshot(x_re, x_im);
              send_events(NumBeam'(1), ops);
              tick(120);
            end
          endcase

          // The engine's soft reset begins in the clock after tb.soft_rst is
          // driven, and a write whose request is driven k clocks after it
          // checks the lock of S + k plus any clocks it waited for the RAM
          fork
            begin
              if (offset < 0) tick(-offset);
              tb.soft_rst = 1'b1;
              if (place == 0) begin
                tick(2);
                tb.pending_pages = '0;
              end
            end
            begin
              if (offset > 0) tick(offset);
              mem_write(AddrPageCmd, 32'(LockWord) | (32'(1) << 8), rejected, clocks);
            end
          join
          lock_clock = offset + clocks - 4;
          expect_refused = lock_clock <= 1;
          if (rejected != expect_refused) begin
            board.error($sformatf("%s: lock checked in S%0s%0d, write refused %0d, expected %0d",
                                  what, lock_clock < 0 ? " - " : " + ",
                                  lock_clock < 0 ? -lock_clock : lock_clock, rejected,
                                  expect_refused));
          end
          if (lock_clock - FirstOffset >= 0 && lock_clock - FirstOffset < $size(refused, 2)) begin
            if (rejected) refused[place][lock_clock-FirstOffset]++;
            else taken[place][lock_clock-FirstOffset]++;
          end
          if (!rejected) void'(ndb_em_write_page(0, 1, LockWord, re, im, 0));

          // The cleared event leaves beam 0 on page 0, which the model
          // learns by an event of its own
          tick(4);
          board.flush();
          ndb_em_soft_reset();
          ndb_em_event(0, int'(RUN_KEEP), 0, 0);
          buffer_free[0] = 1'b1;
          buffer_free[1] = 1'b1;
          buffer_released[0] = 1'b0;
          buffer_released[1] = 1'b0;
          tb.soft_rst = 1'b0;
          tick(2);
          if (tb.stat.page[0] !== 1'b0 || tb.stat.frozen[0] !== 1'b0) begin
            board.error($sformatf("%s: beam 0 frozen %0d on page %0d after the soft reset", what,
                                  tb.stat.frozen[0], tb.stat.page[0]));
          end
          wait_idle(8);
          check_status(what);
        end
      end

      for (int place = 0; place < NumPlaces; place++) begin
        string line;
        line = $sformatf("event %s, lock checked in S - 1 to S + %0d:", place_name[place],
                         LastOffset);
        for (int k = 0; k <= LastOffset - FirstOffset; k++) begin
          line = {line, $sformatf(" %0d/%0d", refused[place][k], taken[place][k])};
          if (refused[place][k] + taken[place][k] == 0 && k + FirstOffset >= 0) begin
            board.error($sformatf("event %s: no write checked its lock in S + %0d",
                                  place_name[place], k + FirstOffset));
          end
        end
        $display("%s (refused/taken)", line);
      end
      check_status("end");
    endtask

    // The pages of a pending event stay locked through the clock in which the
    // engine applies it and are free from the next one, which is the first
    // clock whose status shows the change (Pages). Beam 0 runs on page 0, and
    // a freeze on page 1 follows a snapshot, alone or merged with a later
    // event for page 0. PAGE_CMD writes to both pages run back to back until
    // the freeze shows, and each is judged by the clock of its lock check.
    task test_pending_lock_apply_edge();
      const int Rounds = 24;
      int x_re[64];
      int x_im[64];
      int re[64];
      int im[64];
      setting_t s;
      ectl_t ops[NumBeam];
      bit rejected;
      bit watch;
      longint now;
      longint shown;
      int edge_hits[2];
      int refused_total;
      int taken_total;
      int done_clock[$];
      bit done_error[$];

      reset_dut();
      s = default_setting();
      s.guard = -1;
      apply_setting(0, s);
      for (int w = 0; w < 64; w++) write_random_word(0, 0, w, 14, 1'b1, rejected);
      edge_hits = '{0, 0};

      // Clocks are counted a quarter clock after each falling edge, after the
      // monitor and the drivers, and a write checks the lock two clocks
      // before the clock of its done
      watch = 1'b0;
      fork
        forever begin
          @(negedge tb.clk);
          #(SamplePoint);
          if (watch) begin
            now++;
            if (shown < 0 && tb.stat.frozen[0] === 1'b1) shown = now;
            if (mem.done) begin
              done_clock.push_back(int'(now));
              done_error.push_back(mem.error);
            end
          end
        end
      join_none
      refused_total = 0;
      taken_total = 0;

      for (int round = 0; round < Rounds; round++) begin
        bit merged;
        int writes;
        string what;
        merged = round % 2 == 1;
        what = $sformatf("round %0d, freeze on page 1%s", round,
                         merged ? " merged with a keep on page 0" : "");

        for (int b = 0; b < NumBeam; b++) ops[b] = make_op(RUN_KEEP, 1'b0, 1'b0);
        ops[0] = make_op(RUN_THAW, 1'b1, 1'b0);
        send_events(NumBeam'(1), ops);
        wait_idle(8);
        if (tb.stat.frozen[0] !== 1'b0 || tb.stat.page[0] !== 1'b0) begin
          board.error($sformatf("%s: beam 0 not running on page 0", what));
        end
        stage_random(re, im);

        now = 0;
        shown = -1;
        done_clock.delete();
        done_error.delete();
        watch = 1'b1;
        random_snapshot(x_re, x_im);
        send_snapshot(x_re, x_im);
        ops[0] = make_op(RUN_FREEZE, 1'b0, 1'b1);
        send_events(NumBeam'(1), ops);
        if (merged) begin
          tick(2);
          ops[0] = make_op(RUN_KEEP, 1'b0, 1'b0);
          send_events(NumBeam'(1), ops);
        end
        tick(rand_range(0, 5));

        writes = 0;
        while (shown < 0 || now < shown + 8) begin
          int page;
          int clocks;
          page = rand_range(0, 1);
          mem_write(AddrPageCmd, 32'(1 + writes % 63) | (32'(page) << 8), rejected, clocks);
          if (!rejected) void'(ndb_em_write_page(0, page, 1 + writes % 63, re, im, 0));
          writes++;
          if (now > 4 * StallLimit) break;
          // The writes meet the pass's one free RAM clock, so a random pause
          // after each one moves them against the apply clock
          tick(rand_range(0, 4));
        end
        watch = 1'b0;
        tick(2);
        if (shown < 0) begin
          board.error($sformatf("%s: the freeze never showed", what));
          continue;
        end

        // Applied in shown - 1, so locked through it and free from shown
        foreach (done_clock[i]) begin
          longint lock_clock;
          bit expect_refused;
          lock_clock = done_clock[i] - 2;
          expect_refused = lock_clock < shown;
          if (done_error[i] != expect_refused) begin
            board.error($sformatf(
                        "%s: lock checked %0d clocks from the apply clock, write refused %0d, expected %0d",
                        what, lock_clock - (shown - 1), done_error[i], expect_refused));
          end
          if (lock_clock == shown - 1) edge_hits[0]++;
          if (lock_clock == shown) edge_hits[1]++;
          if (done_error[i]) refused_total++;
          else taken_total++;
        end
        wait_idle(8);
        check_status(what);
      end

      $display("writes %0d refused and %0d taken, %0d checked in the apply clock, %0d in the next",
               refused_total, taken_total, edge_hits[0], edge_hits[1]);
      if (edge_hits[0] == 0 || edge_hits[1] == 0) begin
        board.error("no write checked its lock in the apply clock or in the clock after it");
      end
      check_status("end");
    endtask

    task run();
      void'($urandom(seed));
      if (ndb_em_init(NumElem, NumBeam) != 0) begin
        board.error("model init failed");
        finish_test();
      end
      case (test_name)
        "model_selfcheck": test_model_selfcheck();
        "bitexact_wa": test_bitexact_wa();
        "update_rate": test_update_rate();
        "uc1_converge": run_uc1(1, 1'b1);
        "uc1_multiuser": run_uc1(NumBeam, 1'b1);
        "mu_sweep": test_mu_sweep();
        "guard_trip": test_guard_trip();
        "thaw_resume": test_thaw_resume();
        "guard_thaw_commit": test_guard_thaw_commit();
        "freeze_then_write": test_freeze_then_write();
        "reset_midflight": test_reset_midflight();
        "guard_soft_reset": test_guard_soft_reset();
        "held_page_release": test_held_page_release();
        "pending_lock_edge": test_pending_lock_edge();
        "pending_lock_merged": test_pending_lock_merged();
        "pending_lock_soft_reset": test_pending_lock_soft_reset();
        "pending_lock_apply_edge": test_pending_lock_apply_edge();
        "cascade_loop": test_cascade_loop();
        "cascade_mark": test_cascade_mark();
        "cascade_first": test_cascade_first(ndb_cascade_pkg::RoleFirst);
        "cascade_middle": test_cascade_first(ndb_cascade_pkg::RoleMiddle);
        "cascade_trip_window": test_cascade_trip_window();
        "cascade_guard_meets_commit": test_cascade_guard_meets_commit();
        "cascade_trip_pass_start": test_cascade_trip_pass_start();
        "cascade_commit_at_apply": test_cascade_commit_at_apply();
        "cascade_trip_update_count": test_cascade_trip_update_count();
        default: board.error($sformatf("unknown test %s", test_name));
      endcase
      finish_test();
    endtask
  endclass

endpackage
