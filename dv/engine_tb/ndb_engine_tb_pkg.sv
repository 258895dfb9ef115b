// Engine testbench: model access and scoreboard
package ndb_engine_tb_pkg;

  localparam int unsigned TbBeams = 4;
  localparam int unsigned TbEntries = 64;
  localparam int unsigned TbMaxAux = 63;

  localparam int KindUpdate = 0;
  localparam int KindCommit = 1;
  localparam int KindTraj = 2;

  // Engine model
  import "DPI-C" function int ndb_em_init(
    input int num_elem,
    input int num_beam
  );
  import "DPI-C" function void ndb_em_reset();
  import "DPI-C" function void ndb_em_chain(input int chips);
  import "DPI-C" function void ndb_em_chain_event(
    input int chips,
    input int beam,
    input int run,
    input int clear_wa,
    input int page
  );
  import "DPI-C" function void ndb_em_loop_fault_set(
    input int snap,
    input int beam,
    input int kind
  );
  import "DPI-C" function int ndb_em_loop_fault(
    input int snap,
    input int beam
  );
  import "DPI-C" function void ndb_em_chain_snapshot(
    input int re[64],
    input int im[64],
    input int dropped,
    input int late_beams,
    input int index
  );
  import "DPI-C" function void ndb_em_chain_own(
    input  int beam,
    output int fields[13]
  );
  import "DPI-C" function void ndb_em_chain_update(
    input  int beam,
    output int fields[9]
  );
  import "DPI-C" function int ndb_em_chain_held(input int beam);
  import "DPI-C" function void ndb_em_chain_stale_trip(input int beam);
  import "DPI-C" function void ndb_em_chain_trip(
    input int chips,
    input int beam
  );
  import "DPI-C" function void ndb_em_chain_disagree(input int beams);

  localparam int LoopNormal = 0;
  localparam int LoopLate = 1;
  localparam int LoopLost = 2;
  import "DPI-C" function void ndb_em_soft_reset();
  import "DPI-C" function void ndb_em_soft_reset_abort(input int aborted);
  import "DPI-C" function void ndb_em_set_cfg(
    input int beam,
    input int num_aux,
    input int commit_period,
    input int auto_swap,
    input int acq_mu,
    input int acq_leak,
    input int trk_mu,
    input int trk_leak,
    input int smooth,
    input int acq_len,
    input int delta,
    input int guard
  );
  import "DPI-C" function void ndb_em_set_traj_per_update(input int per_update);
  import "DPI-C" function int ndb_em_page_blocked(
    input int beam,
    input int page,
    input int pending_pages
  );
  import "DPI-C" function int ndb_em_event_pending(
    input int beam,
    input int page,
    input int oldest_open
  );
  import "DPI-C" function int ndb_em_write_page(
    input int beam,
    input int page,
    input int word,
    input int re[64],
    input int im[64],
    input int pending_pages
  );
  import "DPI-C" function void ndb_em_event(
    input int beam,
    input int run,
    input int clear_wa,
    input int page
  );
  import "DPI-C" function void ndb_em_snapshot(
    input int re[64],
    input int im[64]
  );
  import "DPI-C" function int ndb_em_snapshots();
  import "DPI-C" function int ndb_em_pop(
    output int kind,
    output int beam,
    output int tripped,
    output int guard,
    output int swap,
    output int num_aux,
    output int snapshot,
    output int passes,
    output int wa_re[63],
    output int wa_im[63],
    output int w_re[64],
    output int w_im[64],
    output int id
  );
  import "DPI-C" function void ndb_em_print_pass(input int id);
  import "DPI-C" function void ndb_em_status(
    input  int beam,
    output int frozen,
    output int page,
    output int tripped,
    output int acquiring,
    output int updates,
    output int commits,
    output int trips
  );
  import "DPI-C" function void ndb_em_wa(
    input  int beam,
    output int re  [63],
    output int im  [63]
  );
  import "DPI-C" function int ndb_em_selfcheck();

  // Scenarios
  import "DPI-C" function int ndb_sc_uc1_setup(
    input int  num_elem,
    input int  seed,
    input int  users,
    input real snr_db,
    input real interferer_db,
    input real start_spread
  );
  import "DPI-C" function int ndb_sc_guard_setup(
    input int  num_elem,
    input int  seed,
    input real snr_db,
    input real interferer_db,
    input real interferer_deg
  );
  import "DPI-C" function void ndb_sc_guard_interferer(input int on);
  import "DPI-C" function int ndb_sc_sweep_setup(
    input int  num_elem,
    input int  seed,
    input real snr_db,
    input real interferer_db,
    input real static_deg,
    input real move_start_deg,
    input real move_rate
  );
  import "DPI-C" function real ndb_sc_sweep_crosscheck(input real angle_deg);
  import "DPI-C" function void ndb_sc_snapshot(
    output int re[64],
    output int im[64]
  );
  import "DPI-C" function void ndb_sc_noise_snapshot(
    output int re[64],
    output int im[64],
    input real sigma
  );
  import "DPI-C" function int ndb_sc_aux();
  import "DPI-C" function int ndb_sc_clipped();
  import "DPI-C" function void ndb_sc_page_word(
    input  int beam,
    input  int word,
    output int re  [64],
    output int im  [64]
  );
  import "DPI-C" function void ndb_sc_start_word(
    input  int beam,
    output int re  [64],
    output int im  [64]
  );
  import "DPI-C" function void ndb_sc_start_error(
    input int beam,
    input int wa_re[63],
    input int wa_im[63],
    output real target_rms,
    output real error_rms
  );
  import "DPI-C" function real ndb_sc_sinr_db(
    input int beam,
    input int w_re[64],
    input int w_im[64],
    input int snapshot
  );
  import "DPI-C" function real ndb_sc_optimum_db(
    input int beam,
    input int snapshot
  );
  import "DPI-C" function real ndb_sc_max_sinr_db(input int beam);
  import "DPI-C" function real ndb_sc_bound_db(input int beam);

  typedef struct {
    int kind;
    int beam;
    int tripped;
    int guard;
    int swap;
    int num_aux;
    int snapshot;
    int passes;
    int wa_re[63];
    int wa_im[63];
    int w_re[64];
    int w_im[64];
    int id;
  } record_t;

  function automatic int wa_re_of(logic [47:0] value);
    return int'($signed(value[23:0]));
  endfunction

  function automatic int wa_im_of(logic [47:0] value);
    return int'($signed(value[47:24]));
  endfunction

  function automatic int w_re_of(logic [31:0] value);
    return int'($signed(value[15:0]));
  endfunction

  function automatic int w_im_of(logic [31:0] value);
    return int'($signed(value[31:16]));
  endfunction

  // Expected updates, commits and trajectory records per beam, in model order
  class engine_scoreboard;
    record_t update_queue[TbBeams][$];
    record_t commit_queue[TbBeams][$];
    record_t traj_queue[TbBeams][$];
    longint snapshot_index[int];
    int errors;
    int reported;
    int checked_updates;
    int checked_commits;
    int checked_trajs;
    int updates_seen[TbBeams];
    int commits_seen[TbBeams];
    int commits_out[TbBeams];
    int trajs_seen[TbBeams];
    int guard_commits_seen[TbBeams];
    int guard_snapshot[TbBeams];
    int last_commit_snapshot[TbBeams];
    int last_commit_re[TbBeams][64];
    int last_commit_im[TbBeams][64];
    bit count_known[TbBeams];
    longint count_offset[TbBeams];

    function new();
      clear();
    endfunction

    function void clear();
      flush();
      for (int b = 0; b < TbBeams; b++) begin
        updates_seen[b] = 0;
        commits_seen[b] = 0;
        commits_out[b] = 0;
        trajs_seen[b] = 0;
        guard_commits_seen[b] = 0;
      end
    endfunction

    // Drops what a reset has cancelled and keeps the counts. The passes a
    // soft reset cancels are in the model's pass count, so the offset of the
    // trajectory count is taken again.
    function void flush();
      for (int b = 0; b < TbBeams; b++) begin
        count_known[b] = 0;
        update_queue[b].delete();
        commit_queue[b].delete();
        traj_queue[b].delete();
      end
    endfunction

    function void error(string text);
      errors++;
      if (reported < 20) $display("ERROR: %s", text);
      else if (reported == 20) $display("ERROR: further errors not shown");
      reported++;
    endfunction

    function void collect();
      record_t record;
      while (ndb_em_pop(
          record.kind,
          record.beam,
          record.tripped,
          record.guard,
          record.swap,
          record.num_aux,
          record.snapshot,
          record.passes,
          record.wa_re,
          record.wa_im,
          record.w_re,
          record.w_im,
          record.id
      ) != 0) begin
        case (record.kind)
          KindUpdate: update_queue[record.beam].push_back(record);
          KindCommit: commit_queue[record.beam].push_back(record);
          default: traj_queue[record.beam].push_back(record);
        endcase
      end
    endfunction

    function bit idle();
      for (int b = 0; b < TbBeams; b++) begin
        if (update_queue[b].size() != 0 || commit_queue[b].size() != 0 || traj_queue[b].size() != 0)
          return 0;
      end
      return 1;
    endfunction

    // Snapshot of the oldest expected record not yet seen, or none
    function int oldest_open(int none);
      int oldest = none;
      for (int b = 0; b < TbBeams; b++) begin
        if (update_queue[b].size() != 0 && update_queue[b][0].snapshot < oldest)
          oldest = update_queue[b][0].snapshot;
        if (commit_queue[b].size() != 0 && commit_queue[b][0].snapshot < oldest)
          oldest = commit_queue[b][0].snapshot;
        if (traj_queue[b].size() != 0 && traj_queue[b][0].snapshot < oldest)
          oldest = traj_queue[b][0].snapshot;
      end
      return oldest;
    endfunction

    function int outstanding_commits(int beam);
      return commit_queue[beam].size();
    endfunction

    function void check_update(int beam, logic [TbEntries-1:0][47:0] wa, longint cycle);
      record_t expect_record;
      if (update_queue[beam].size() == 0) begin
        error($sformatf("cycle %0d: update of beam %0d not expected", cycle, beam));
        return;
      end
      expect_record = update_queue[beam].pop_front();
      updates_seen[beam]++;
      checked_updates++;
      for (int l = 0; l < expect_record.num_aux; l++) begin
        if (wa_re_of(
                wa[l]
            ) != expect_record.wa_re[l] || wa_im_of(
                wa[l]
            ) != expect_record.wa_im[l]) begin
          if (reported < 20) ndb_em_print_pass(expect_record.id);
          error($sformatf(
                "cycle %0d: beam %0d update %0d%s wa_%0d is (%0d,%0d), expected (%0d,%0d)",
                cycle,
                beam,
                updates_seen[beam],
                expect_record.tripped != 0 ? " (tripped)" : "",
                l + 1,
                wa_re_of(
                    wa[l]
                ),
                wa_im_of(
                    wa[l]
                ),
                expect_record.wa_re[l],
                expect_record.wa_im[l]
                ));
          break;
        end
      end
    endfunction

    function void check_commit(int beam, logic swap, logic [TbEntries-1:0][31:0] weight,
                               longint cycle);
      record_t expect_record;
      commits_out[beam]++;
      for (int k = 0; k < TbEntries; k++) begin
        last_commit_re[beam][k] = w_re_of(weight[k]);
        last_commit_im[beam][k] = w_im_of(weight[k]);
      end
      if (commit_queue[beam].size() == 0) begin
        error($sformatf("cycle %0d: commit of beam %0d not expected", cycle, beam));
        return;
      end
      expect_record = commit_queue[beam].pop_front();
      commits_seen[beam]++;
      checked_commits++;
      if (expect_record.guard != 0) begin
        guard_commits_seen[beam]++;
        guard_snapshot[beam] = expect_record.snapshot;
      end
      if (swap !== expect_record.swap[0]) begin
        error($sformatf(
              "cycle %0d: beam %0d commit %0d swap %0d, expected %0d",
              cycle,
              beam,
              commits_seen[beam],
              swap,
              expect_record.swap
              ));
      end
      for (int k = 0; k < TbEntries; k++) begin
        if (w_re_of(
                weight[k]
            ) != expect_record.w_re[k] || w_im_of(
                weight[k]
            ) != expect_record.w_im[k]) begin
          error($sformatf(
                "cycle %0d: beam %0d commit %0d weight %0d is (%0d,%0d), expected (%0d,%0d)",
                cycle,
                beam,
                commits_seen[beam],
                k,
                w_re_of(
                    weight[k]
                ),
                w_im_of(
                    weight[k]
                ),
                expect_record.w_re[k],
                expect_record.w_im[k]
                ));
          break;
        end
      end
      last_commit_snapshot[beam] = expect_record.snapshot;
    endfunction

    // The update count must differ from the model's pass count by a fixed
    // offset per beam, as the specification leaves open whether the pass is
    // included
    function void check_traj(int beam, logic [31:0] count, longint index,
                             logic [TbEntries-1:0][31:0] weight, longint cycle);
      record_t expect_record;
      longint  expect_index;
      if (traj_queue[beam].size() == 0) begin
        error($sformatf("cycle %0d: trajectory record of beam %0d not expected", cycle, beam));
        return;
      end
      expect_record = traj_queue[beam].pop_front();
      trajs_seen[beam]++;
      checked_trajs++;
      expect_index = snapshot_index.exists(expect_record.snapshot) ?
          snapshot_index[expect_record.snapshot] : -1;
      if (index != expect_index) begin
        error($sformatf(
              "cycle %0d: beam %0d trajectory record %0d index %0d, expected %0d",
              cycle,
              beam,
              trajs_seen[beam],
              index,
              expect_index
              ));
      end
      if (!count_known[beam]) begin
        count_known[beam]  = 1;
        count_offset[beam] = longint'(count) - longint'(expect_record.passes);
      end else if (longint'(count) - longint'(expect_record.passes) != count_offset[beam]) begin
        error($sformatf(
              "cycle %0d: beam %0d trajectory record %0d count %0d after %0d passes",
              cycle,
              beam,
              trajs_seen[beam],
              count,
              expect_record.passes
              ));
      end
      for (int k = 0; k < TbEntries; k++) begin
        if (w_re_of(
                weight[k]
            ) != expect_record.w_re[k] || w_im_of(
                weight[k]
            ) != expect_record.w_im[k]) begin
          error($sformatf(
                "cycle %0d: beam %0d trajectory record %0d weight %0d is (%0d,%0d), expected (%0d,%0d)",
                cycle,
                beam,
                trajs_seen[beam],
                k,
                w_re_of(
                    weight[k]
                ),
                w_im_of(
                    weight[k]
                ),
                expect_record.w_re[k],
                expect_record.w_im[k]
                ));
          break;
        end
      end
    endfunction
  endclass

endpackage
