// Checks on the record path of ndb_cascade: FIFO fill, words of a record in
// consecutive clocks and in sequence, merge pops in key order, stale trip
// requests kept, the merge time-out and one update record per decision
module ndb_cascade_records_chk
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter  int unsigned FifoDepth = RecFifoDepth,
    localparam int unsigned FillWidth = $clog2(FifoDepth) + 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       block_rst_n,
    input logic                       soft_rst,
    input cas_role_e                  role,
    input logic       [         15:0] timeout_merge,
    input logic                       out_valid,
    input logic       [ RecWidth-1:0] out_rec,
    input logic                       ret_out_valid,
    input logic       [ RecWidth-1:0] ret_out_rec,
    input logic                       merged_valid,
    input logic                       merged_ready,
    input contrib_t                   merged,
    input logic                       decided_valid,
    input logic                       update_valid,
    input logic                       received,
    input logic       [FillWidth-1:0] own_fill,
    input logic       [FillWidth-1:0] up_fill,
    input logic                       own_valid,
    input logic                       up_valid,
    input logic                       own_fault,
    input logic                       up_fault,
    input logic       [         15:0] own_age,
    input logic       [         15:0] up_age,
    input logic                       own_pop,
    input logic                       up_pop,
    input logic                       out_free,
    input logic                       popped,
    input rec_index_t                 popped_snap,
    input logic       [          1:0] popped_beam,
    input logic                       last_valid,
    input rec_index_t                 last_snap,
    input logic       [          1:0] last_beam
);

  // Cascade rst_n known from the fourth clock
  logic powered;

  ndb_cascade_power_up u_power_up (
      .clk,
      .powered
  );

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !powered || soft_rst);

  // rst_n clears the register file and the engine on the first edge and the
  // unit on the third. In between, the role and CAS_TIMEOUT hold their reset
  // values and the engine takes nothing, while the merge still holds what
  // it was doing, so the checks that compare the two stop on the block reset.
  logic block_off;

  assign block_off = !rst_n || !block_rst_n || !powered || soft_rst;

  logic sends;
  logic merges;
  logic lone_trip;

  assign sends  = role == RoleFirst || role == RoleMiddle;
  assign merges = role == RoleMiddle || role == RoleLast;
  assign lone_trip = own_pop != up_pop && (own_pop ? own_fault : up_fault);

  function automatic logic after(input rec_index_t a_snap, input logic [1:0] a_beam,
                                 input rec_index_t b_snap, input logic [1:0] b_beam);
    rec_index_t difference;
    difference = a_snap - b_snap;
    return difference[RecPayloadWidth-1] || (difference == '0 && a_beam < b_beam);
  endfunction

  // FIFOs
  a_own_fill :
  assert property (own_fill <= FillWidth'(FifoDepth))
  else $error("ndb_cascade_records_chk: own record FIFO over %0d", FifoDepth);

  a_up_fill :
  assert property (up_fill <= FillWidth'(FifoDepth))
  else $error("ndb_cascade_records_chk: upstream record FIFO over %0d", FifoDepth);

  a_own_pop_valid :
  assert property (own_pop |-> own_valid)
  else $error("ndb_cascade_records_chk: pop of an empty own FIFO");

  a_up_pop_valid :
  assert property (up_pop |-> up_valid)
  else $error("ndb_cascade_records_chk: pop of an empty upstream FIFO");

  // Words of a record on cas_out_rec and on a last chip's ret_out_rec
  logic                   out_start;
  logic                   ret_start;
  logic [RecSeqWidth-1:0] out_seq;
  logic [RecSeqWidth-1:0] ret_seq;

  assign out_start = out_rec[RecStartBit];
  assign ret_start = ret_out_rec[RecStartBit];
  assign out_seq   = out_rec[RecSeqLsb+:RecSeqWidth];
  assign ret_seq   = ret_out_rec[RecSeqLsb+:RecSeqWidth];

  a_out_record_whole :
  assert property (sends && out_valid && out_start |=> (out_valid && !out_start) [* ContribWords - 1])
  else $error("ndb_cascade_records_chk: contribution record not sent in consecutive clocks");

  a_out_no_stray :
  assert property (sends && out_valid && !out_start |-> $past(out_valid))
  else $error("ndb_cascade_records_chk: word sent outside a record");

  a_out_seq :
  assert property (sends && out_valid && $past(out_valid) |-> out_seq == $past(out_seq) + 1'b1)
  else $error("ndb_cascade_records_chk: sequence number skipped on cas_out_rec");

  a_ret_record_whole :
  assert property (role == RoleLast && ret_out_valid && ret_start |=>
      (ret_out_valid && !ret_start) [* UpdateWords - 1])
  else $error("ndb_cascade_records_chk: update record not sent in consecutive clocks");

  a_ret_no_stray :
  assert property (role == RoleLast && ret_out_valid && !ret_start |-> $past(ret_out_valid))
  else $error("ndb_cascade_records_chk: word sent outside a record on ret_out");

  a_ret_seq :
  assert property (role == RoleLast && ret_out_valid && $past(
      ret_out_valid
  ) |-> ret_seq == $past(
      ret_seq
  ) + 1'b1)
  else $error("ndb_cascade_records_chk: sequence number skipped on ret_out_rec");

  // The output flops hold for a clock what the role before loaded, as rst_n
  // reaches the register file, and so the role, before the cascade's reset
  a_idle_standalone :
  assert property (role == RoleStandalone && $past(
      role == RoleStandalone
  ) |-> !out_valid && !ret_out_valid && !merged_valid && !update_valid)
  else $error("ndb_cascade_records_chk: record output active in the standalone role");

  // Merge order: every pop comes after the one before, so none repeats. A
  // stale trip request is the one exception, and it leaves the key as it was.
  a_pop_order :
  assert property (merges && popped && last_valid && !lone_trip |-> after(
      last_snap, last_beam, popped_snap, popped_beam
  ))
  else
    $error(
        "ndb_cascade_records_chk: key %0d/%0d popped after %0d/%0d",
        popped_snap,
        popped_beam,
        last_snap,
        last_beam
    );

  a_stale_trip_key :
  assert property (merges && popped && last_valid && !after(
      last_snap, last_beam, popped_snap, popped_beam
  ) |=> !last_valid || last_snap == $past(
      last_snap
  ) && last_beam == $past(
      last_beam
  ))
  else $error("ndb_cascade_records_chk: stale trip request moved the key of the last pop");

  // A trip request is never discarded
  a_own_trip_kept :
  assert property (merges && own_pop && !popped |-> !own_fault)
  else $error("ndb_cascade_records_chk: own trip request discarded");

  a_up_trip_kept :
  assert property (merges && up_pop && !popped |-> !up_fault)
  else $error("ndb_cascade_records_chk: upstream trip request discarded");

  // A head alone is popped in the first clock at which it has waited
  // CAS_TIMEOUT.MERGE clocks, once the other FIFO has been empty and the head
  // unchanged for a clock and the output is free
  a_own_timeout :
  assert property (disable iff (block_off) merges && own_valid && !up_valid && $past(
      own_valid && !up_valid && !own_pop
  ) && out_free && own_age >= timeout_merge && own_age != '1 |-> own_pop)
  else $error("ndb_cascade_records_chk: own head waited %0d clocks", own_age);

  a_up_timeout :
  assert property (disable iff (block_off) merges && up_valid && !own_valid && $past(
      up_valid && !own_valid && !up_pop
  ) && out_free && up_age >= timeout_merge && up_age != '1 |-> up_pop)
  else $error("ndb_cascade_records_chk: upstream head waited %0d clocks", up_age);

  // Hand-off to the engine
  a_merged_held :
  assert property (disable iff (block_off) merged_valid && !merged_ready |=> merged_valid && $stable(merged))
  else $error("ndb_cascade_records_chk: merged record changed before it was taken");

  // One update record per decision on a last chip, in the next clock
  a_update_per_decision :
  assert property (role == RoleLast && $past(
      role == RoleLast
  ) && $past(
      rst_n && !soft_rst
  ) |-> update_valid == $past(
      decided_valid
  ))
  else $error("ndb_cascade_records_chk: update records and decisions differ");

  // An update record is taken by the role of the clock before, which also
  // holds while the role has its reset value and the unit not yet
  a_update_received :
  assert property ($past(role != RoleLast) |-> update_valid == received)
  else $error("ndb_cascade_records_chk: update record without a received record");

  c_pair :
  cover property (merges && own_pop && up_pop);
  c_timeout :
  cover property (merges && own_pop && !up_valid);
  c_back_to_back :
  cover property (sends && out_valid && out_start && $past(out_valid));

endmodule
