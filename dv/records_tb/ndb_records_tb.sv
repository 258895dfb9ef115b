// Record path testbench
`timescale 1ns / 1ps
module ndb_records_tb;
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
  import ndb_records_tb_pkg::*;

  parameter int unsigned NumBeam = 4;

  localparam int PulseSeq = 0;
  localparam int PulseRetSeq = 1;
  localparam int PulseDrop = 2;
  localparam int PulseStale = 3;
  localparam int PulseDisagree = 4;
  localparam int PulseTimeout = 5;
  localparam int PulseFault = 6;
  localparam int Pulses = 7;
  localparam string PulseName[Pulses] = '{
      "seq_err", "ret_seq_err", "rec_drop", "stale", "disagree", "merge_timeout", "fault"
  };

  // Latency bounds of this testbench where the specification gives none
  localparam int SendBound = 4;

  logic clk;
  logic rst_n;
  logic soft_rst;
  cas_role_e role;
  logic [15:0] apply_lead;
  logic [15:0] timeout_merge;
  logic aligned;
  index_t offset;
  index_t index;
  logic frame;
  logic in_valid;
  logic [RecWidth-1:0] in_rec;
  logic out_valid;
  logic [RecWidth-1:0] out_rec;
  logic ret_in_valid;
  logic [RecWidth-1:0] ret_in_rec;
  logic ret_out_valid;
  logic [RecWidth-1:0] ret_out_rec;
  logic contrib_valid;
  contrib_t contrib;
  logic merged_valid;
  logic merged_ready;
  contrib_t merged;
  logic decided_valid;
  update_t decided;
  logic update_valid;
  update_t update;
  index_t update_apply;
  logic update_late;
  logic [Pulses-1:0] pulse;

  ndb_cascade_records #(
      .NumBeam(NumBeam)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .soft_rst(soft_rst),
      .role(role),
      .apply_lead(apply_lead),
      .timeout_merge(timeout_merge),
      .aligned(aligned),
      .offset(offset),
      .index(index),
      .frame(frame),
      .in_valid(in_valid),
      .in_rec(in_rec),
      .out_valid(out_valid),
      .out_rec(out_rec),
      .ret_in_valid(ret_in_valid),
      .ret_in_rec(ret_in_rec),
      .ret_out_valid(ret_out_valid),
      .ret_out_rec(ret_out_rec),
      .contrib_valid(contrib_valid),
      .contrib(contrib),
      .merged_valid(merged_valid),
      .merged_ready(merged_ready),
      .merged(merged),
      .decided_valid(decided_valid),
      .decided(decided),
      .update_valid(update_valid),
      .update(update),
      .update_apply(update_apply),
      .update_late(update_late),
      .seq_err(pulse[PulseSeq]),
      .ret_seq_err(pulse[PulseRetSeq]),
      .rec_drop(pulse[PulseDrop]),
      .stale(pulse[PulseStale]),
      .disagree(pulse[PulseDisagree]),
      .merge_timeout(pulse[PulseTimeout]),
      .fault(pulse[PulseFault])
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  `include "ndb_records_env.svh"
  `include "ndb_records_tests.svh"

endmodule
