// Adaptation engine testbench
module ndb_engine_tb;
  import ndb_engine_env_pkg::*;

  ndb_engine_tb_if tb ();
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


  ndb_engine #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) dut (
      .clk(tb.clk),
      .rst_async_n(tb.rst_n),
      .rst_sync_n(tb.rst_n),
      .soft_rst_early(tb.soft_rst),
      .cfg(tb.cfg),
      .stat(tb.stat),
      .snap(snap_bus),
      .pending_pages(tb.pending_pages),
      .commit(commit_bus),
      .traj(traj_bus),
      .mem(mem_bus),
      .update_valid(tb.update_valid),
      .update_beam(tb.update_beam),
      .update_wa(tb.update_wa),
      .role(tb.role),
      .hold_timeout(HoldTimeout),
      .index(index),
      .contrib_valid(contrib_valid),
      .contrib(contrib),
      .merged_valid(merged_valid),
      .merged_ready(merged_ready),
      .merged(merged),
      .decided_valid(decided_valid),
      .decided(decided),
      .rec_update_valid(rec_update_valid),
      .rec_update(rec_update),
      .rec_update_apply(rec_update_apply),
      .rec_update_late(rec_update_late)
  );

  // Cascade loopback of one chip in the last role. The engine's own records
  // return as its merged records after tb.merge_delay clocks, and each
  // decision returns in the next clock as an update record with
  // A = I + 2 * ApplyLead, as the record path of a lone last chip would give.
  localparam int ApplyLead = 96;
  localparam logic [15:0] HoldTimeout = 16'd224;

  ndb_pkg::index_t index;
  logic contrib_valid;
  ndb_cascade_pkg::contrib_t contrib;
  logic merged_valid;
  logic merged_ready;
  ndb_cascade_pkg::contrib_t merged;
  logic decided_valid;
  ndb_cascade_pkg::update_t decided;
  logic rec_update_valid;
  ndb_cascade_pkg::update_t rec_update;
  ndb_pkg::index_t rec_update_apply;
  logic rec_update_late;

  ndb_cascade_pkg::contrib_t loop_records[$];
  longint loop_times[$];
  longint loop_cycle;

  initial begin
    index = '0;
    loop_cycle = 0;
    merged_valid = 1'b0;
    merged = '0;
    rec_update_valid = 1'b0;
    rec_update = '0;
    rec_update_apply = '0;
    rec_update_late = 1'b0;
  end

  assign tb.index = index;
  assign tb.contrib_valid = contrib_valid;
  assign tb.contrib = contrib;

  always @(posedge tb.clk) begin
    loop_cycle++;
    index <= index + 2;
    if (merged_valid && merged_ready) begin
      void'(loop_records.pop_front());
      void'(loop_times.pop_front());
    end
    if (contrib_valid) begin
      loop_records.push_back(contrib);
      loop_times.push_back(loop_cycle);
    end
    merged_valid <= 1'b0;
    if (loop_records.size() != 0) begin
      merged_valid <= loop_cycle + 1 - loop_times[0] >= longint'(tb.merge_delay);
      merged <= loop_records[0];
    end
    // A record the test marks late is taken after its A, and a lost one
    // never arrives. Below the last role the test sends the update records.
    rec_update_valid <= 1'b0;
    rec_update_late <= 1'b0;
    if (tb.role != ndb_cascade_pkg::RoleLast) begin
      rec_update_valid <= tb.ext_update_valid;
      rec_update <= tb.ext_update;
      rec_update_apply <= tb.ext_update_apply;
    end else if (decided_valid) begin
      int fault;
      fault = ndb_engine_tb_pkg::ndb_em_loop_fault(int'(decided.snap), int'(decided.beam));
      rec_update_valid <= fault != ndb_engine_tb_pkg::LoopLost;
      rec_update_late <= fault == ndb_engine_tb_pkg::LoopLate;
      rec_update_apply <= (fault == ndb_engine_tb_pkg::LoopLate) ? index
          : index + ndb_pkg::index_t'(2 * ApplyLead);
      rec_update <= decided;
    end
  end

  // The engine's reset stages release rst_n and act on the soft reset one
  // clock after its ports. Its outputs in a clock were formed in the clock
  // before, under the resets it saw then.
  always @(posedge tb.clk) begin
    tb.outputs_live <= dut.rst_n && !dut.soft_rst;
  end

  initial begin
    tb.clk = 1'b0;
    forever #1 tb.clk = ~tb.clk;
  end

  initial begin
    engine_env env;
    // A falling edge before the first clock edge clears the reset stages, as
    // a low rst_n would on silicon
    tb.rst_n = 1'b1;
    #0.1;
    tb.rst_n = 1'b0;
    env = new(tb, snap_bus, commit_bus, mem_bus, traj_bus);
    fork
      env.monitor();
    join_none
    env.run();
  end

endmodule
