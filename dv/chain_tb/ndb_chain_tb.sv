// Chain testbench: four chips of engine and record unit, joined by link models
module ndb_chain_tb;
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
  import ndb_chain_env_pkg::*;

  ndb_chain_tb_if tb ();

  for (genvar c = 0; c < Chips; c++) begin : g_chip
    // The top's block reset synchronizer, which the record checker takes by
    // name. The engine and the record unit share one reset here.
    ndb_reset_sync u_reset_sync (
        .clk       (tb.clk),
        .rst_n     (tb.rst_n[c]),
        .rst_sync_n()
    );

    ndb_snap_if #(
        .NumElem(NumElem),
        .NumBeam(NumBeam)
    ) snap_bus ();
    ndb_commit_if #(
        .NumElem(NumElem),
        .NumBeam(NumBeam)
    ) commit_bus ();
    ndb_traj_if #(
        .NumElem(NumElem),
        .NumBeam(NumBeam)
    ) traj_bus ();
    ndb_mem_if mem_bus ();

    // snapshot former side
    assign snap_bus.valid = tb.snap_valid[c];
    assign snap_bus.has_data = tb.snap_has_data[c];
    assign snap_bus.dropped = tb.snap_dropped[c];
    assign snap_bus.buffer = tb.snap_buffer[c];
    assign snap_bus.index = tb.snap_index[c];
    assign snap_bus.event_valid = tb.snap_event_valid[c];
    assign snap_bus.event_op = tb.snap_event_op[c];
    assign snap_bus.event_pages = tb.snap_event_pages[c];
    assign snap_bus.x = tb.snap_x[c];
    assign tb.snap_ready[c] = snap_bus.ready;
    assign tb.snap_release[c] = snap_bus.release_buffer;

    // weight bank side
    assign tb.commit_valid[c] = commit_bus.valid;
    assign tb.commit_beam[c] = commit_bus.beam;
    assign tb.commit_swap[c] = commit_bus.swap;
    assign tb.commit_weight[c] = commit_bus.weight;
    assign tb.commit_owned[c] = commit_bus.owned;
    assign tb.traj_valid[c] = traj_bus.valid;

    // register file side
    assign mem_bus.req = tb.mem_req[c];
    assign mem_bus.write = tb.mem_write[c];
    assign mem_bus.addr = tb.mem_addr[c];
    assign mem_bus.wdata = tb.mem_wdata[c];
    assign mem_bus.strb = tb.mem_strb[c];
    assign tb.mem_done[c] = mem_bus.done;
    assign tb.mem_error[c] = mem_bus.error;
    assign tb.mem_rdata[c] = mem_bus.rdata;

    ndb_engine #(
        .NumElem(NumElem),
        .NumBeam(NumBeam)
    ) engine (
        .clk(tb.clk),
        .rst_async_n(tb.rst_n[c]),
        .rst_sync_n(tb.rst_n[c]),
        .soft_rst_early(tb.soft_rst[c]),
        .cfg(tb.cfg[c]),
        .stat(tb.stat[c]),
        .snap(snap_bus),
        .pending_pages(tb.pending_pages[c]),
        .commit(commit_bus),
        .traj(traj_bus),
        .mem(mem_bus),
        .update_valid(tb.update_valid[c]),
        .update_beam(tb.update_beam[c]),
        .update_wa(tb.update_wa[c]),
        .role(tb.role[c]),
        .hold_timeout(tb.timeout_hold[c]),
        .index(tb.index[c]),
        .contrib_valid(tb.contrib_valid[c]),
        .contrib(tb.contrib[c]),
        .merged_valid(tb.merged_valid[c]),
        .merged_ready(tb.merged_ready[c]),
        .merged(tb.merged[c]),
        .decided_valid(tb.decided_valid[c]),
        .decided(tb.decided[c]),
        .rec_update_valid(tb.rec_update_valid[c]),
        .rec_update(tb.rec_update[c]),
        .rec_update_apply(tb.rec_update_apply[c]),
        .rec_update_late(tb.rec_update_late[c])
    );

    logic unit_merged_valid;
    contrib_t unit_merged;
    logic unit_update_valid;
    update_t unit_update;
    index_t unit_update_apply;
    logic unit_update_late;

    ndb_cascade_records #(
        .NumBeam(NumBeam)
    ) records (
        .clk(tb.clk),
        .rst_n(tb.rst_n[c]),
        .soft_rst(tb.soft_rst[c]),
        .soft_rst_early(1'b0),
        .role(tb.role[c]),
        .apply_lead(tb.apply_lead[c]),
        .timeout_merge(tb.timeout_merge[c]),
        .aligned(tb.aligned[c]),
        .offset(tb.offset[c]),
        .index(tb.index[c]),
        .frame(tb.frame[c]),
        .in_valid(tb.cas_in_valid[c]),
        .in_rec(tb.cas_in_rec[c]),
        .out_valid(tb.cas_out_valid[c]),
        .out_rec(tb.cas_out_rec[c]),
        .ret_in_valid(tb.ret_in_valid[c]),
        .ret_in_rec(tb.ret_in_rec[c]),
        .ret_out_valid(tb.ret_out_valid[c]),
        .ret_out_rec(tb.ret_out_rec[c]),
        .contrib_valid(tb.contrib_valid[c] && !tb.loop[c]),
        .contrib(tb.contrib[c]),
        .snap_lost(1'b0),
        .merged_valid(unit_merged_valid),
        .merged_ready(tb.merged_ready[c]),
        .merged(unit_merged),
        .decided_valid(tb.decided_valid[c] && !tb.loop[c]),
        .decided(tb.decided[c]),
        .update_valid(unit_update_valid),
        .update(unit_update),
        .update_apply(unit_update_apply),
        .update_late(unit_update_late),
        .seq_err(tb.seq_err[c]),
        .ret_seq_err(tb.ret_seq_err[c]),
        .rec_drop(tb.rec_drop[c]),
        .stale(tb.stale[c]),
        .disagree(tb.disagree[c]),
        .merge_timeout(tb.merge_timeout[c]),
        .fault(tb.fault[c])
    );

    // Chain of one. The engine's own records come back unchanged as its
    // merged records tb.loop_delay clocks after they leave, and each decision
    // comes back in the next clock with A = I + 2 * CAS_APPLY_LEAD, as the
    // record unit of a last chip would stamp it. The record unit gets no
    // records and no decisions, so it stays idle.
    contrib_t loop_records[$];
    longint loop_times[$];
    longint loop_cycle = 0;
    logic loop_merged_valid = 1'b0;
    contrib_t loop_merged = '0;
    logic loop_update_valid = 1'b0;
    update_t loop_update = '0;
    index_t loop_update_apply = '0;

    always @(posedge tb.clk) begin
      loop_cycle++;
      if (!tb.loop[c] || !tb.rst_n[c]) begin
        loop_records.delete();
        loop_times.delete();
        loop_merged_valid <= 1'b0;
        loop_update_valid <= 1'b0;
      end else begin
        if (loop_merged_valid && tb.merged_ready[c]) begin
          void'(loop_records.pop_front());
          void'(loop_times.pop_front());
        end
        if (tb.contrib_valid[c]) begin
          loop_records.push_back(tb.contrib[c]);
          loop_times.push_back(loop_cycle);
        end
        loop_merged_valid <= 1'b0;
        if (loop_records.size() != 0) begin
          loop_merged_valid <= loop_cycle + 1 - loop_times[0] >= longint'(tb.loop_delay[c]);
          loop_merged <= loop_records[0];
        end
        loop_update_valid <= tb.decided_valid[c];
        loop_update <= tb.decided[c];
        loop_update_apply <= tb.index[c] + index_t'(2 * tb.apply_lead[c]);
      end
    end

    assign tb.merged_valid[c] = tb.loop[c] ? loop_merged_valid : unit_merged_valid;
    assign tb.merged[c] = tb.loop[c] ? loop_merged : unit_merged;
    assign tb.rec_update_valid[c] = tb.loop[c] ? loop_update_valid : unit_update_valid;
    assign tb.rec_update[c] = tb.loop[c] ? loop_update : unit_update;
    assign tb.rec_update_apply[c] = tb.loop[c] ? loop_update_apply : unit_update_apply;
    assign tb.rec_update_late[c] = tb.loop[c] ? 1'b0 : unit_update_late;

    // The engine's reset stages act one clock after its ports, as in the
    // engine testbench, so its outputs in a clock belong to the resets of the
    // clock before
    always @(posedge tb.clk) begin
      tb.outputs_live[c] <= tb.rst_n[c] && !tb.soft_rst[c];
    end
  end

  initial begin
    tb.clk = 1'b0;
    forever #1 tb.clk = ~tb.clk;
  end

  initial begin
    chain_env env;
    for (int c = 0; c < Chips; c++) tb.rst_n[c] = 1'b1;
    #0.1;
    for (int c = 0; c < Chips; c++) tb.rst_n[c] = 1'b0;
    env = new(tb);
    fork
      env.monitor();
    join_none
    env.run();
  end

endmodule
