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

  // The testbench forms no dropped-snapshot descriptors
  assign snap_bus.dropped = 1'b0;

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
      .pending_valid(tb.pending_valid),
      .pending_page(tb.pending_page),
      .commit(commit_bus),
      .traj(traj_bus),
      .mem(mem_bus),
      .update_valid(tb.update_valid),
      .update_beam(tb.update_beam),
      .update_wa(tb.update_wa),
      .role(ndb_cascade_pkg::RoleStandalone),
      .hold_timeout(16'd0),
      .index('0),
      .contrib_valid(),
      .contrib(),
      .merged_valid(1'b0),
      .merged_ready(),
      .merged('0),
      .decided_valid(),
      .decided(),
      .rec_update_valid(1'b0),
      .rec_update('0),
      .rec_update_apply('0),
      .rec_update_late(1'b0)
  );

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
