// Checks on the beam schedule: answers, queue order, slot firing and counts
module ndb_schedule_chk #(
    parameter int unsigned NumTarget = 11,
    parameter int unsigned EntryWidth = 64 + 11 + 4 + 16,
    parameter int unsigned Depth = 32,
    localparam int unsigned LevelWidth = $clog2(Depth + 1),
    localparam int unsigned PendingWidth = $clog2(Depth + 2)
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     push,
    input logic                                                     imm,
    input ndb_pkg::index_t                                          cmd_index,
    input logic            [                15:0]                   lookahead,
    input logic                                                     push_accept,
    input logic                                                     push_reject,
    input logic                                                     imm_accept,
    input logic                                                     imm_reject,
    input logic            [      LevelWidth-1:0]                   level,
    input logic            [Depth*EntryWidth-1:0]                   queue,
    input logic            [       NumTarget-1:0]                   slot_armed,
    input logic            [       NumTarget-1:0]                   slot_load,
    input logic            [       NumTarget-1:0]                   fired,
    input logic            [       NumTarget-1:0][PendingWidth-1:0] pending,
    input ndb_pkg::index_t                                          now_index,
    input ndb_pkg::index_t                                          late_thr,
    input ndb_pkg::index_t                                          imm_place
);

  import ndb_pkg::*;

  // Entry layout: index on top, then the target map
  localparam int unsigned TargetLsb = EntryWidth - IndexWidth - NumTarget;

  index_t [Depth-1:0]                queue_index;
  logic   [Depth-1:0][NumTarget-1:0] queue_targets;

  // Engine operand and mask value are not checked here
  logic unused_payload;
  assign unused_payload = ^queue;

  for (genvar i = 0; i < Depth; i++) begin : g_entry
    assign queue_index[i]   = queue[i*EntryWidth+EntryWidth-1-:IndexWidth];
    assign queue_targets[i] = queue[i*EntryWidth+TargetLsb+:NumTarget];
  end

  // Answers
  a_push_answered :
  assert property (@(posedge clk) disable iff (!rst_n) push |=> push_accept != push_reject)
  else $error("ndb_schedule_chk: push not answered exactly once");

  a_push_unasked :
  assert property (@(posedge clk) disable iff (!rst_n) !push |=> !push_accept && !push_reject)
  else $error("ndb_schedule_chk: push answer without a push");

  a_imm_answered :
  assert property (@(posedge clk) disable iff (!rst_n) imm |=> imm_accept != imm_reject)
  else $error("ndb_schedule_chk: immediate event not answered exactly once");

  a_imm_unasked :
  assert property (@(posedge clk) disable iff (!rst_n) !imm |=> !imm_accept && !imm_reject)
  else $error("ndb_schedule_chk: immediate answer without a request");

  // Register file timing the push checks rely on
  a_push_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !$past(
      push
  ) && !$past(
      push, 2
  ) && !$past(
      imm
  ) && !$past(
      imm, 2
  ))
  else $error("ndb_schedule_chk: push within two clocks of another request");

  a_cmd_index_stable :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> cmd_index == $past(cmd_index))
  else $error("ndb_schedule_chk: CMD_INDEX changed in the clock before a push");

  a_lookahead_stable :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> lookahead == $past(
      lookahead
  ) && lookahead == $past(
      lookahead, 2
  ))
  else $error("ndb_schedule_chk: SCHED_LOOKAHEAD changed just before a push");

  // Queue
  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(level) <= Depth)
  else $error("ndb_schedule_chk: queue level %0d", level);

  for (genvar i = 1; i < Depth; i++) begin : g_order
    localparam int unsigned Position = unsigned'(i);

    a_index_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(level) > Position |-> queue_index[i-1] <= queue_index[i])
    else
      $error(
          "ndb_schedule_chk: entry %0d index %0d above entry %0d index %0d",
          i - 1,
          queue_index[i-1],
          i,
          queue_index[i]
      );
  end

  // Slots fire only when armed, and once per load
  logic [NumTarget-1:0] spent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spent <= '0;
    end else begin
      spent <= (spent | fired) & ~slot_load;
    end
  end

  for (genvar t = 0; t < NumTarget; t++) begin : g_target
    logic [PendingWidth-1:0] count;

    always_comb begin
      count = PendingWidth'(slot_armed[t]);
      for (int unsigned i = 0; i < Depth; i++) begin
        if (32'(level) > i && queue_targets[i][t]) begin
          count = count + 1'b1;
        end
      end
    end

    a_fire_armed :
    assert property (@(posedge clk) disable iff (!rst_n) fired[t] |-> slot_armed[t])
    else $error("ndb_schedule_chk: target %0d fired while not armed", t);

    a_fire_once :
    assert property (@(posedge clk) disable iff (!rst_n) fired[t] |-> !spent[t])
    else $error("ndb_schedule_chk: target %0d fired twice for one command", t);

    a_load_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_load[t] |-> !slot_armed[t] || fired[t])
    else $error("ndb_schedule_chk: target %0d loaded while armed", t);

    a_pending_count :
    assert property (@(posedge clk) disable iff (!rst_n) pending[t] == count)
    else
      $error(
          "ndb_schedule_chk: target %0d pending %0d, queue and slot hold %0d", t, pending[t], count
      );

    c_fire :
    cover property (@(posedge clk) disable iff (!rst_n) fired[t]);
  end

  // Index thresholds follow the ingest index
  a_late_threshold :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, 3
  ) |-> late_thr == now_index + index_t'(18))
  else $error("ndb_schedule_chk: late threshold %0d at index %0d", late_thr, now_index);

  a_imm_place :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, 3
  ) |-> imm_place == now_index + index_t'(16))
  else $error("ndb_schedule_chk: immediate index %0d at index %0d", imm_place, now_index);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) 32'(level) == Depth);

endmodule
