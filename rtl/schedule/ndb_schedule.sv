// Beam schedule: time-tagged command queue and armed event slots
//
// Firmware pushes commands in index order into a 32-entry queue. Once the
// head's index is within the lookahead of the ingest output index, the head
// moves into the armed slot of each of its targets, and the ingest fires the
// slot on the exact sample. Every 64-bit compare is split into registered
// halves: the push checks use halves compared in the clock before the push,
// and the next head is compared one clock before it is decided.
module ndb_schedule #(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 soft_rst,
    input  ndb_pkg::sched_cfg_t  cfg,
    output ndb_pkg::sched_stat_t stat,
           ndb_event_if.schedule events
);

  import ndb_pkg::*;

  localparam int unsigned HalfWidth = IndexWidth / 2;
  localparam int unsigned Depth = QueueDepth;
  localparam int unsigned LevelWidth = $clog2(Depth + 1);
  localparam int unsigned PendingWidth = $clog2(Depth + 2);
  localparam int unsigned LookaheadWidth = 16;
  localparam logic [LevelWidth-1:0] LevelOne = 1;

  // Targets, one armed slot each
  localparam int unsigned NumTarget = 2 * NumBeam + 3;
  localparam int unsigned TargetEngine = NumBeam;
  localparam int unsigned TargetEq = 2 * NumBeam;
  localparam int unsigned TargetMask = TargetEq + 1;
  localparam int unsigned TargetCapture = TargetEq + 2;

  // SCHED_STATUS.ARMED bit positions
  localparam int unsigned ArmedEngine = MaxBeam;
  localparam int unsigned ArmedEq = 2 * MaxBeam;
  localparam int unsigned ArmedMask = ArmedEq + 1;
  localparam int unsigned ArmedCapture = ArmedEq + 2;

  // CMD_OP fields
  localparam int unsigned OpBeamLsb = 4;
  localparam int unsigned OpPageBit = 6;
  localparam int unsigned OpClearWaBit = 7;
  localparam int unsigned OpRunLsb = 8;
  localparam int unsigned OpMaskLsb = 16;

  // The index thresholds are built from the index of two clocks ago, and the
  // head thresholds are used one clock early, so each offset adds those beats.
  localparam int unsigned MinLookahead = 16;
  localparam int unsigned LateSamples = 16;
  localparam int unsigned AgeSamples = 2 * SamplesPerClk;
  localparam int unsigned LateOffset = LateSamples + AgeSamples + SamplesPerClk;
  localparam int unsigned ImmOffset = LateSamples + AgeSamples;
  localparam int unsigned ArmOffset = AgeSamples + SamplesPerClk;

  typedef struct packed {
    logic [NumTarget-1:0] targets;
    ectl_t                engine_op;
    logic [NumElem-1:0]   mask_value;
  } action_t;

  typedef struct packed {
    index_t  index;
    action_t action;
  } entry_t;

  function automatic logic decode_op(input logic [31:0] op, output action_t action);
    logic [MaxBeam-1:0] beams;
    logic [1:0] beam;
    logic [1:0] run;
    logic ok;
    beams  = op[OpMaskLsb+:MaxBeam];
    beam   = op[OpBeamLsb+:2];
    run    = op[OpRunLsb+:2];
    action = '0;
    ok     = 1'b0;
    case (opcode_e'(op[3:0]))
      OP_BANK_SWAP: begin
        ok = beams[NumBeam-1:0] != '0;
        for (int unsigned b = NumBeam; b < MaxBeam; b++) begin
          if (beams[b]) begin
            ok = 1'b0;
          end
        end
        action.targets[NumBeam-1:0] = beams[NumBeam-1:0];
      end
      OP_EQ_SWAP: begin
        ok = 1'b1;
        action.targets[TargetEq] = 1'b1;
      end
      OP_MASK_SET: begin
        ok = 1'b1;
        action.targets[TargetMask] = 1'b1;
        action.mask_value = op[OpMaskLsb+:NumElem];
      end
      OP_ENGINE_CTL: begin
        ok = (run != RUN_RSVD) && (32'(beam) < NumBeam);
        for (int unsigned b = 0; b < NumBeam; b++) begin
          action.targets[TargetEngine+b] = ok && (32'(beam) == b);
        end
        action.engine_op.run = run_e'(run);
        action.engine_op.clear_wa = op[OpClearWaBit];
        action.engine_op.page = op[OpPageBit];
      end
      OP_CAPTURE_START: begin
        ok = 1'b1;
        action.targets[TargetCapture] = 1'b1;
      end
      OP_NOP:  ok = 1'b0;
      default: ok = 1'b0;
    endcase
    return ok;
  endfunction

  // Queue and slots
  entry_t  [         Depth-1:0]                   queue_behind;
  logic    [    LevelWidth-1:0]                   tail;
  entry_t  [         Depth-1:0]                   queue_q;
  logic    [    LevelWidth-1:0]                   level_q;
  entry_t                                         head;
  entry_t                                         new_entry;
  logic    [     NumTarget-1:0]                   slot_armed_q;
  index_t  [     NumTarget-1:0]                   slot_index_q;
  ectl_t   [       NumBeam-1:0]                   slot_engine_op_q;
  logic    [       NumElem-1:0]                   slot_mask_q;
  logic    [     NumTarget-1:0]                   load_head;
  logic    [     NumTarget-1:0]                   load_imm;
  logic    [     NumTarget-1:0]                   fired;
  logic    [     NumTarget-1:0]                   dropped;
  logic    [     NumTarget-1:0][PendingWidth-1:0] pending_q;
  logic    [     NumTarget-1:0][PendingWidth-1:0] pending_after;
  logic    [     NumTarget-1:0]                   busy;

  // Index thresholds
  logic    [LookaheadWidth-1:0]                   lookahead_eff;
  logic    [  LookaheadWidth:0]                   arm_offset_q;
  logic    [       HalfWidth:0]                   late_sum_q;
  logic    [       HalfWidth:0]                   arm_sum_q;
  logic    [       HalfWidth:0]                   imm_sum_q;
  logic    [     HalfWidth-1:0]                   now_hi_q;
  logic    [     HalfWidth-1:0]                   now_hi_inc_q;
  index_t                                         late_thr_q;
  index_t                                         arm_thr_q;
  index_t                                         imm_place_q;

  // Head decision
  index_t  [               1:0]                   candidate;
  logic    [               1:0]                   cand_late_lt_lo;
  logic    [               1:0]                   cand_late_lt_hi;
  logic    [               1:0]                   cand_late_eq_hi;
  logic    [               1:0]                   cand_arm_gt_lo;
  logic    [               1:0]                   cand_arm_gt_hi;
  logic    [               1:0]                   cand_arm_eq_hi;
  logic                                           late_lt_lo_q;
  logic                                           late_lt_hi_q;
  logic                                           late_eq_hi_q;
  logic                                           arm_gt_lo_q;
  logic                                           arm_gt_hi_q;
  logic                                           arm_eq_hi_q;
  logic                                           head_active;
  logic                                           late;
  logic                                           armable;
  logic                                           slots_free;
  logic                                           discard;
  logic                                           arm;
  logic                                           pop;

  // Push and immediate checks
  action_t                                        push_action;
  action_t                                        imm_action;
  logic                                           push_valid;
  logic                                           imm_valid;
  index_t                                         last_q;
  logic                                           has_last_q;
  index_t  [     NumTarget-1:0]                   target_last_q;
  logic    [     NumTarget-1:0][     HalfWidth:0] limit_lo_q;
  logic    [     NumTarget-1:0][     HalfWidth:0] limit_hi_inc_q;
  logic    [     NumTarget-1:0][     HalfWidth:0] limit_hi;
  logic    [     NumTarget-1:0]                   near_gt_lo_q;
  logic    [     NumTarget-1:0]                   near_gt_hi_q;
  logic    [     NumTarget-1:0]                   near_eq_hi_q;
  logic    [     NumTarget-1:0]                   near;
  logic                                           below_lt_lo_q;
  logic                                           below_lt_hi_q;
  logic                                           below_eq_hi_q;
  logic                                           below;
  logic                                           full;
  logic                                           push_ok;
  logic                                           imm_ok;

  // Status
  logic                                           push_accept_q;
  logic                                           push_reject_q;
  logic                                           imm_accept_q;
  logic                                           imm_reject_q;
  logic                                           late_q;
  logic    [               3:0]                   fired_count_q;
  index_t                                         imm_index_q;

  // Fired slots from the ingest
  assign fired[NumBeam-1:0] = events.bank_fired;
  assign fired[TargetEngine+:NumBeam] = events.engine_fired;
  assign fired[TargetEq] = events.eq_fired;
  assign fired[TargetMask] = events.mask_fired;
  assign fired[TargetCapture] = events.capture_fired;

  // Thresholds from the ingest output index
  assign lookahead_eff = (cfg.lookahead < LookaheadWidth'(MinLookahead)) ?
      LookaheadWidth'(MinLookahead) : cfg.lookahead;

  always_ff @(posedge clk) begin
    arm_offset_q <= {1'b0, lookahead_eff} + (LookaheadWidth + 1)'(ArmOffset);
    late_sum_q   <= {1'b0, events.index[HalfWidth-1:0]} + (HalfWidth + 1)'(LateOffset);
    arm_sum_q    <= {1'b0, events.index[HalfWidth-1:0]} + (HalfWidth + 1)'(arm_offset_q);
    imm_sum_q    <= {1'b0, events.index[HalfWidth-1:0]} + (HalfWidth + 1)'(ImmOffset);
    now_hi_q     <= events.index[IndexWidth-1:HalfWidth];
    now_hi_inc_q <= events.index[IndexWidth-1:HalfWidth] + 1'b1;
    late_thr_q   <= {late_sum_q[HalfWidth] ? now_hi_inc_q : now_hi_q, late_sum_q[HalfWidth-1:0]};
    arm_thr_q    <= {arm_sum_q[HalfWidth] ? now_hi_inc_q : now_hi_q, arm_sum_q[HalfWidth-1:0]};
    imm_place_q  <= {imm_sum_q[HalfWidth] ? now_hi_inc_q : now_hi_q, imm_sum_q[HalfWidth-1:0]};
  end

  // Command decode
  always_comb begin
    push_valid = decode_op(cfg.cmd_op, push_action);
    imm_valid  = decode_op(cfg.imm_op, imm_action);
  end

  assign new_entry    = '{index: cfg.cmd_index, action: push_action};

  // Head decision from the halves compared in the last clock
  assign head         = queue_q[0];
  assign head_active  = (level_q != '0) && !soft_rst && !cfg.flush;
  assign late         = late_lt_hi_q || (late_eq_hi_q && late_lt_lo_q);
  assign armable      = !(arm_gt_hi_q || (arm_eq_hi_q && arm_gt_lo_q));
  assign slots_free   = (head.action.targets & slot_armed_q) == '0;
  assign discard      = head_active && late;
  assign arm          = head_active && !late && armable && slots_free;
  assign pop          = discard || arm;

  // Next head: the entry behind the head after a pop, else the head. An empty
  // queue takes the pushed command, so both fall back to CMD_INDEX.
  assign candidate[0] = (level_q != '0) ? queue_q[0].index : cfg.cmd_index;
  assign candidate[1] = (level_q > LevelOne) ? queue_q[1].index : cfg.cmd_index;

  for (genvar k = 0; k < 2; k++) begin : g_candidate
    assign cand_late_lt_lo[k] = candidate[k][HalfWidth-1:0] < late_thr_q[HalfWidth-1:0];
    assign cand_late_lt_hi[k] = candidate[k][IndexWidth-1:HalfWidth] <
        late_thr_q[IndexWidth-1:HalfWidth];
    assign cand_late_eq_hi[k] = candidate[k][IndexWidth-1:HalfWidth] ==
        late_thr_q[IndexWidth-1:HalfWidth];
    assign cand_arm_gt_lo[k] = candidate[k][HalfWidth-1:0] > arm_thr_q[HalfWidth-1:0];
    assign cand_arm_gt_hi[k] = candidate[k][IndexWidth-1:HalfWidth] >
        arm_thr_q[IndexWidth-1:HalfWidth];
    assign cand_arm_eq_hi[k] = candidate[k][IndexWidth-1:HalfWidth] ==
        arm_thr_q[IndexWidth-1:HalfWidth];
  end

  always_ff @(posedge clk) begin
    late_lt_lo_q <= cand_late_lt_lo[pop];
    late_lt_hi_q <= cand_late_lt_hi[pop];
    late_eq_hi_q <= cand_late_eq_hi[pop];
    arm_gt_lo_q  <= cand_arm_gt_lo[pop];
    arm_gt_hi_q  <= cand_arm_gt_hi[pop];
    arm_eq_hi_q  <= cand_arm_eq_hi[pop];
  end

  // Per-target limit, last accepted index plus lookahead. The push checks use
  // halves of CMD_INDEX compared in the clock before the push, so they rely on
  // the register file: CMD_INDEX holds for that clock, and pushes and immediate
  // events come at least three clocks apart. Any APB write sequence gives both.
  for (genvar t = 0; t < NumTarget; t++) begin : g_limit
    assign limit_hi[t] = limit_lo_q[t][HalfWidth] ? limit_hi_inc_q[t] :
        {1'b0, target_last_q[t][IndexWidth-1:HalfWidth]};
    assign near[t] = near_gt_hi_q[t] || (near_eq_hi_q[t] && near_gt_lo_q[t]);
  end

  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < NumTarget; t++) begin
      limit_lo_q[t] <= {1'b0, target_last_q[t][HalfWidth-1:0]} + (HalfWidth + 1)'(lookahead_eff);
      limit_hi_inc_q[t] <= {1'b0, target_last_q[t][IndexWidth-1:HalfWidth]} + 1'b1;
      near_gt_lo_q[t] <= limit_lo_q[t][HalfWidth-1:0] > cfg.cmd_index[HalfWidth-1:0];
      near_gt_hi_q[t] <= limit_hi[t] > {1'b0, cfg.cmd_index[IndexWidth-1:HalfWidth]};
      near_eq_hi_q[t] <= limit_hi[t] == {1'b0, cfg.cmd_index[IndexWidth-1:HalfWidth]};
    end
    below_lt_lo_q <= cfg.cmd_index[HalfWidth-1:0] < last_q[HalfWidth-1:0];
    below_lt_hi_q <= cfg.cmd_index[IndexWidth-1:HalfWidth] < last_q[IndexWidth-1:HalfWidth];
    below_eq_hi_q <= cfg.cmd_index[IndexWidth-1:HalfWidth] == last_q[IndexWidth-1:HalfWidth];
  end

  // Commands still pending per target once this clock's leavers are gone
  assign dropped = discard ? head.action.targets : '0;

  for (genvar t = 0; t < NumTarget; t++) begin : g_pending
    assign pending_after[t] = pending_q[t] - PendingWidth'(fired[t]) - PendingWidth'(dropped[t]);
    assign busy[t] = pending_after[t] != '0;
  end

  // Push and immediate checks
  assign below = has_last_q && (below_lt_hi_q || (below_eq_hi_q && below_lt_lo_q));
  assign full = (level_q == LevelWidth'(Depth)) && !pop;
  assign push_ok = cfg.push && !soft_rst && !cfg.flush && push_valid && !full && !below &&
      ((push_action.targets & busy & near) == '0);
  assign imm_ok = cfg.imm && !cfg.push && !soft_rst && !cfg.flush && imm_valid &&
      ((imm_action.targets & busy) == '0);

  // Queue, entries shift toward the head
  always_comb begin
    for (int unsigned i = 0; i < Depth - 1; i++) begin
      queue_behind[i] = queue_q[i+1];
    end
    queue_behind[Depth-1] = queue_q[Depth-1];
  end

  assign tail = pop ? level_q - 1'b1 : level_q;

  for (genvar i = 0; i < Depth; i++) begin : g_entry
    localparam logic [LevelWidth-1:0] Position = LevelWidth'(unsigned'(i));

    always_ff @(posedge clk) begin
      if (push_ok && tail == Position) begin
        queue_q[i] <= new_entry;
      end else if (pop) begin
        queue_q[i] <= queue_behind[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst || cfg.flush) begin
      level_q <= '0;
    end else begin
      level_q <= level_q - LevelWidth'(pop) + LevelWidth'(push_ok);
    end
  end

  // Armed slots
  assign load_head = arm ? head.action.targets : '0;
  assign load_imm  = imm_ok ? imm_action.targets : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst || cfg.flush) begin
      slot_armed_q <= '0;
      pending_q    <= '0;
      has_last_q   <= 1'b0;
    end else begin
      slot_armed_q <= (slot_armed_q & ~fired) | load_head | load_imm;
      for (int unsigned t = 0; t < NumTarget; t++) begin
        pending_q[t] <= pending_after[t] + PendingWidth'(push_ok && push_action.targets[t]) +
            PendingWidth'(load_imm[t]);
      end
      if (push_ok) begin
        has_last_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < NumTarget; t++) begin
      if (load_head[t]) begin
        slot_index_q[t] <= head.index;
      end else if (load_imm[t]) begin
        slot_index_q[t] <= imm_place_q;
      end
      if (push_ok && push_action.targets[t]) begin
        target_last_q[t] <= cfg.cmd_index;
      end else if (load_imm[t]) begin
        target_last_q[t] <= imm_place_q;
      end
    end
    for (int unsigned b = 0; b < NumBeam; b++) begin
      if (load_head[TargetEngine+b]) begin
        slot_engine_op_q[b] <= head.action.engine_op;
      end else if (load_imm[TargetEngine+b]) begin
        slot_engine_op_q[b] <= imm_action.engine_op;
      end
    end
    if (load_head[TargetMask]) begin
      slot_mask_q <= head.action.mask_value;
    end else if (load_imm[TargetMask]) begin
      slot_mask_q <= imm_action.mask_value;
    end
    if (push_ok) begin
      last_q <= cfg.cmd_index;
    end
  end

  // Slots to the ingest
  for (genvar b = 0; b < NumBeam; b++) begin : g_beam_slot
    assign events.bank_armed[b]   = slot_armed_q[b];
    assign events.bank_index[b]   = slot_index_q[b];
    assign events.engine_armed[b] = slot_armed_q[TargetEngine+b];
    assign events.engine_index[b] = slot_index_q[TargetEngine+b];
    assign events.engine_op[b]    = slot_engine_op_q[b];
  end

  assign events.eq_armed      = slot_armed_q[TargetEq];
  assign events.eq_index      = slot_index_q[TargetEq];
  assign events.mask_armed    = slot_armed_q[TargetMask];
  assign events.mask_index    = slot_index_q[TargetMask];
  assign events.mask_value    = slot_mask_q;
  assign events.capture_armed = slot_armed_q[TargetCapture];
  assign events.capture_index = slot_index_q[TargetCapture];

  // Status
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_accept_q <= 1'b0;
      push_reject_q <= 1'b0;
      imm_accept_q  <= 1'b0;
      imm_reject_q  <= 1'b0;
      late_q        <= 1'b0;
      fired_count_q <= '0;
      imm_index_q   <= '0;
    end else begin
      push_accept_q <= push_ok;
      push_reject_q <= cfg.push && !push_ok;
      imm_accept_q  <= imm_ok;
      imm_reject_q  <= cfg.imm && !imm_ok;
      late_q        <= discard;
      fired_count_q <= 4'(unsigned'($countones(fired)));
      if (imm_ok) begin
        imm_index_q <= imm_place_q;
      end
    end
  end

  always_comb begin
    stat                             = '0;
    stat.push_accept                 = push_accept_q;
    stat.push_reject                 = push_reject_q;
    stat.imm_accept                  = imm_accept_q;
    stat.imm_reject                  = imm_reject_q;
    stat.late                        = late_q;
    stat.fired                       = fired_count_q;
    stat.level                       = level_q;
    stat.armed[NumBeam-1:0]          = slot_armed_q[NumBeam-1:0];
    stat.armed[ArmedEngine+:NumBeam] = slot_armed_q[TargetEngine+:NumBeam];
    stat.armed[ArmedEq]              = slot_armed_q[TargetEq];
    stat.armed[ArmedMask]            = slot_armed_q[TargetMask];
    stat.armed[ArmedCapture]         = slot_armed_q[TargetCapture];
    stat.next_index                  = (level_q != '0) ? queue_q[0].index : '1;
    stat.imm_index                   = imm_index_q;
  end

endmodule
