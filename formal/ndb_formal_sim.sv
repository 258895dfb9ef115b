// Every harness stimulus in one Verilator build, run side by side
module ndb_formal_sim;

  logic [4:0] done;

  ndb_weight_bank_sim u_weight_bank (.done(done[0]));
  ndb_schedule_sim u_schedule (.done(done[1]));
  ndb_snapshot_sim u_snapshot (.done(done[2]));
  ndb_engine_sim u_engine (.done(done[3]));
  ndb_cascade_merge_sim u_cascade_merge (.done(done[4]));

  initial begin
    wait (&done);
    $display("ndb_formal_sim: PASS");
    $finish;
  end

endmodule
