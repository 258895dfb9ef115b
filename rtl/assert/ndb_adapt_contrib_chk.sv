// Checks on the contribution records of a cascade role
module ndb_adapt_contrib_chk
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned NumBeam = 4
) (
    input logic     clk,
    input logic     rst_n,
    input logic     flush,
    input logic     contrib_valid,
    input contrib_t contrib
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  logic seen;
  logic [RecPayloadWidth-1:0] last_snap;
  logic [1:0] last_beam;
  logic [RecPayloadWidth-1:0] snap_step;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      seen <= 1'b0;
    end else if (contrib_valid) begin
      seen      <= 1'b1;
      last_snap <= contrib.snap;
      last_beam <= contrib.beam;
    end
  end

  assign snap_step = contrib.snap - last_snap;

  // One record per snapshot and beam, beams in order within a snapshot and
  // snapshots in index order
  a_key_order :
  assert property (contrib_valid && seen |->
      (snap_step == '0 && 32'(contrib.beam) == 32'(last_beam) + 1)
      || (snap_step != '0 && !snap_step[RecPayloadWidth-1] && 32'(last_beam) == NumBeam - 1
          && contrib.beam == '0))
  else
    $error(
        "ndb_adapt_contrib_chk: record of beam %0d snapshot %0h after beam %0d snapshot %0h",
        contrib.beam,
        contrib.snap,
        last_beam,
        last_snap
    );

  a_first_beam :
  assert property (contrib_valid && !seen |-> contrib.beam == '0)
  else $error("ndb_adapt_contrib_chk: first record after a reset is of beam %0d", contrib.beam);

  // A void record carries no sums
  a_void_sums :
  assert property (contrib_valid && contrib.is_void |->
      contrib.e_re == '0 && contrib.e_im == '0 && contrib.q == '0 && contrib.norm == '0)
  else $error("ndb_adapt_contrib_chk: void record with sums");

  // The flags and the count are the sender's own and not checked here
  logic unused_fields;
  assign unused_fields = ^{contrib.frozen, contrib.timeout, contrib.applied};

  c_pass :
  cover property (contrib_valid && !contrib.is_void);

  c_fault :
  cover property (contrib_valid && contrib.fault);

endmodule
