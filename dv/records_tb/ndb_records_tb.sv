// Record path testbench
module ndb_records_tb;
  import ndb_records_tb_pkg::*;
  import ndb_records_env_pkg::*;

  parameter int unsigned NumBeam = 4;

  ndb_records_tb_if tb ();

  // The top's block reset synchronizer, which the record checker takes by
  // name. block_rst_n stands for the top's rst_n and falls two edges before
  // the unit's own reset.
  ndb_reset_sync u_reset_sync (
      .clk       (tb.clk),
      .rst_n     (tb.block_rst_n),
      .rst_sync_n()
  );

  ndb_cascade_records #(
      .NumBeam(NumBeam)
  ) dut (
      .clk(tb.clk),
      .rst_n(tb.rst_n),
      .soft_rst(tb.soft_rst),
      .soft_rst_early(1'b0),
      .role(tb.role),
      .apply_lead(tb.apply_lead),
      .timeout_merge(tb.timeout_merge),
      .aligned(tb.aligned),
      .offset(tb.offset),
      .index(tb.index),
      .frame(tb.frame),
      .in_valid(tb.in_valid),
      .in_rec(tb.in_rec),
      .out_valid(tb.out_valid),
      .out_rec(tb.out_rec),
      .ret_in_valid(tb.ret_in_valid),
      .ret_in_rec(tb.ret_in_rec),
      .ret_out_valid(tb.ret_out_valid),
      .ret_out_rec(tb.ret_out_rec),
      .contrib_valid(tb.contrib_valid),
      .contrib(tb.contrib),
      .snap_lost(1'b0),
      .merged_valid(tb.merged_valid),
      .merged_ready(tb.merged_ready),
      .merged(tb.merged),
      .decided_valid(tb.decided_valid),
      .decided(tb.decided),
      .update_valid(tb.update_valid),
      .update(tb.update),
      .update_apply(tb.update_apply),
      .update_late(tb.update_late),
      .seq_err(tb.pulse[PulseSeq]),
      .ret_seq_err(tb.pulse[PulseRetSeq]),
      .rec_drop(tb.pulse[PulseDrop]),
      .stale(tb.pulse[PulseStale]),
      .disagree(tb.pulse[PulseDisagree]),
      .merge_timeout(tb.pulse[PulseTimeout]),
      .fault(tb.pulse[PulseFault])
  );

  initial begin
    tb.block_rst_n = 1'b1;
    tb.clk = 1'b0;
    forever #1 tb.clk = ~tb.clk;
  end

  initial begin
    records_env env;
    env = new(tb, NumBeam);
    env.main();
  end

endmodule
