// Beam schedule proof harness: queue order, command fate, arming and firing

// Harness state is read by one branch only, and the proof needs its first-clock flag
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off PROCASSINIT */
module ndb_schedule_prop
  import ndb_pkg::*;
#(
    parameter  int unsigned NumElem   = 1,
    parameter  int unsigned NumBeam   = 2,
    localparam int unsigned NumTarget = 2 * NumBeam + 3,
    localparam int unsigned Depth     = QueueDepth
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     soft_rst,
    input sched_cfg_t               cfg,
    input index_t                   now_index,
    input logic       [NumBeam-1:0] bank_fired,
    input logic       [NumBeam-1:0] engine_fired,
    input logic                     eq_fired,
    input logic                     mask_fired,
    input logic                     capture_fired,
    input logic                     pick
);

  localparam int unsigned LevelWidth = $clog2(Depth + 1);
  localparam int unsigned LateSamples = 16;
  localparam logic [15:0] MinLookahead = 16'd16;

  sched_stat_t stat;

  ndb_event_if #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) events ();

  // Free stimulus
  assign events.bank_fired    = bank_fired;
  assign events.engine_fired  = engine_fired;
  assign events.eq_fired      = eq_fired;
  assign events.mask_fired    = mask_fired;
  assign events.capture_fired = capture_fired;
  assign events.index         = now_index;

  ndb_schedule #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .soft_rst(soft_rst),
      .cfg     (cfg),
      .stat    (stat),
      .events  (events)
  );

  // Slots and firings in target order
  logic   [NumTarget-1:0] armed;
  logic   [NumTarget-1:0] fired;
  index_t [NumTarget-1:0] slot_index;

  assign armed = {
    events.capture_armed, events.mask_armed, events.eq_armed, events.engine_armed, events.bank_armed
  };
  assign fired = {capture_fired, mask_fired, eq_fired, engine_fired, bank_fired};

  for (genvar b = 0; b < NumBeam; b++) begin : g_slot_index
    assign slot_index[b]         = events.bank_index[b];
    assign slot_index[NumBeam+b] = events.engine_index[b];
  end

  assign slot_index[2*NumBeam]   = events.eq_index;
  assign slot_index[2*NumBeam+1] = events.mask_index;
  assign slot_index[2*NumBeam+2] = events.capture_index;

  // History
  logic       [ 1:0]       age = 2'd0;
  logic                    started;
  logic                    clear;
  logic                    request_q;
  logic                    rst_n_q;
  logic       [ 1:0]       run_age;
  logic                    request_q2;
  index_t                  index_q;
  sched_cfg_t              cfg_q;
  logic       [15:0]       lookahead_eff;
  index_t                  arm_limit;
  index_t                  late_limit;

  // The arm threshold sees SCHED_LOOKAHEAD four clocks late
  logic       [ 3:0][15:0] lookahead_hist;

  assign started       = age == 2'd3;
  assign clear         = !rst_n || soft_rst || cfg.flush;
  assign lookahead_eff = (cfg.lookahead < MinLookahead) ? MinLookahead : cfg.lookahead;
  assign arm_limit     = now_index + index_t'(lookahead_hist[3]);
  assign late_limit    = now_index + index_t'(LateSamples);

  always_ff @(posedge clk) begin
    if (age != 2'd3) begin
      age <= age + 1'b1;
    end
    request_q <= cfg.push || cfg.imm;
    rst_n_q   <= rst_n;
    if (!rst_n) begin
      run_age <= '0;
    end else if (run_age != 2'd3) begin
      run_age <= run_age + 1'b1;
    end
    request_q2     <= request_q;
    index_q        <= now_index;
    cfg_q          <= cfg;
    lookahead_hist <= {lookahead_hist[2:0], lookahead_eff};
  end

  // Ingest firing rule: an armed slot fires in the clock after its index
  // matched the beat two ahead of the output, unless the slot was just loaded
  localparam int unsigned LeadSamples = 4;

  logic   [NumTarget-1:0] ingest_fire;
  logic   [NumTarget-1:0] armed_prev;
  logic   [NumTarget-1:0] match_q;
  index_t                 lead_index;

  assign lead_index  = now_index + index_t'(LeadSamples);
  assign ingest_fire = armed_prev & armed & match_q & {NumTarget{!soft_rst}};

  always_ff @(posedge clk) begin
    armed_prev <= armed;
    for (int unsigned t = 0; t < NumTarget; t++) begin
      match_q[t] <= slot_index[t][IndexWidth-1:1] == lead_index[IndexWidth-1:1];
    end
  end

  // One accepted command followed from its push to its end
  typedef enum logic [1:0] {
    TOKEN_IDLE,
    TOKEN_QUEUED,
    TOKEN_ARMED,
    TOKEN_DONE
  } token_e;

  token_e                  token_state;
  logic   [LevelWidth-1:0] token_pos;
  index_t                  token_index;
  logic   [ NumTarget-1:0] token_wait;
  logic                    token_start;
  logic                    token_queued;
  logic   [LevelWidth-1:0] token_at;
  logic                    token_head;
  index_t                  token_now;

  // The push came at least two clocks after any other request, so it is the tail
  assign token_start  = rst_n && !soft_rst && !cfg.flush && pick && token_state == TOKEN_IDLE
      && stat.push_accept;
  assign token_queued = token_start || token_state == TOKEN_QUEUED;
  assign token_at = token_start ? dut.level_q - 1'b1 : token_pos;
  assign token_head = token_queued && token_at == '0;
  assign token_now = token_start ? cfg_q.cmd_index : token_index;

  // Late discard of the tracked command, for the counter check
  logic token_discard_q;

  always_ff @(posedge clk) begin
    token_discard_q <= rst_n && token_head && dut.discard;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_state <= TOKEN_IDLE;
    end else begin
      if (token_start) begin
        token_state <= TOKEN_QUEUED;
        token_index <= cfg_q.cmd_index;
        token_wait  <= dut.queue_q[dut.level_q-1'b1].action.targets;
      end
      if (token_queued) begin
        token_pos <= token_at - LevelWidth'(dut.pop);
        if (token_head && dut.arm) begin
          token_state <= TOKEN_ARMED;
        end
        if (token_head && dut.discard) begin
          token_state <= TOKEN_DONE;
        end
      end
      if (token_state == TOKEN_ARMED) begin
        token_wait <= token_wait & ~fired;
        if ((token_wait & ~fired) == '0) begin
          token_state <= TOKEN_DONE;
        end
      end
      if (token_state != TOKEN_IDLE && (soft_rst || cfg.flush)) begin
        token_state <= TOKEN_DONE;
      end
    end
  end

  // Slot loads, for the fire-once check
  logic [NumTarget-1:0] load;
  logic [NumTarget-1:0] fired_q;
  logic [NumTarget-1:0] load_q;
  logic                 clear_q;

  assign load = dut.load_head | dut.load_imm;

  always_ff @(posedge clk) begin
    fired_q <= fired;
    load_q  <= load;
    clear_q <= clear;
  end

  // Head ready to arm: in the window, not late, its slots free
  logic ready_to_arm;
  logic late_head;

  assign late_head = started && rst_n && !soft_rst && !cfg.flush && dut.level_q != '0
      && dut.head.index < late_limit;

  assign ready_to_arm = started && rst_n && !soft_rst && !cfg.flush && dut.level_q != '0
      && dut.head.index <= arm_limit && dut.head.index >= late_limit
      && (dut.head.action.targets & armed) == '0;

`ifdef FORMAL
  // Environment
  always_comb begin
    if (age == 2'd0) begin
      assume (!rst_n);
    end
    if (age != 2'd0) begin
      assume (!cfg.push || cfg.cmd_index == cfg_q.cmd_index);
    end
`ifdef FREE_INDEX
    // Any even start, so the carry between the index halves is reached
    if (age != 2'd0) begin
      assume (now_index == index_q + index_t'(SamplesPerClk));
      assume (now_index > index_q);
    end
    assume (!now_index[0]);
    assume ((fired & ~armed) == '0);
`else
    // The index holds at zero in reset, so the thresholds are valid three
    // clocks after it. No register write can push a command that early.
    assume (!(cfg.push || cfg.imm) || run_age == 2'd3);

    // Beat index counts from zero after rst_n
    if (age != 2'd0 && !rst_n_q) begin
      assume (now_index == '0);
    end
    if (age != 2'd0 && rst_n_q) begin
      assume (now_index == index_q + index_t'(SamplesPerClk));
    end
    assume (fired == ingest_fire);
`endif
    assume (!((cfg.push || cfg.imm) && (request_q || request_q2)));
    assume (!(cfg.push && cfg.imm));
    assume (!(cfg.flush && (cfg.push || cfg.imm)));
  end

  // Queue order, with the last accepted index above the tail
  for (genvar i = 1; i < Depth; i++) begin : g_order
    always_comb begin
      if (started && rst_n) begin
        a_index_order :
        assert (!(32'(dut.level_q) > i) || dut.queue_q[i-1].index <= dut.queue_q[i].index);
      end
    end
  end

  always_comb begin
    if (started && rst_n) begin
      a_level_range : assert (32'(dut.level_q) <= Depth);
      a_tail_below_last :
      assert (dut.level_q == '0
          || (dut.has_last_q && dut.queue_q[dut.level_q-1'b1].index <= dut.last_q));
    end
  end

`ifndef ORDER_ONLY
  always_comb begin
    if (started && rst_n) begin
      // Never lost: a queued command stays in place until it leaves the head
      a_token_in_queue :
      assert (token_state != TOKEN_QUEUED || (token_pos < dut.level_q
          && dut.queue_q[token_pos].index == token_index
          && dut.queue_q[token_pos].action.targets == token_wait));
      a_token_pushed :
      assert (!token_start || dut.queue_q[dut.level_q-1'b1].index == cfg_q.cmd_index);
      a_token_armed :
      assert (token_state != TOKEN_ARMED || clear || ((armed & token_wait) == token_wait));
      a_token_discard_late : assert (!(token_head && dut.discard) || token_now < late_limit);
      a_token_arm_window :
      assert (!(token_head && dut.arm) || (token_now >= late_limit && token_now <= arm_limit));

      // A fired slot stays down unless a command was loaded into it
      a_fire_once : assert (clear_q || ((fired_q & ~load_q & armed) == '0));

      // The head arms in the clock it becomes ready
      a_head_arms : assert (!ready_to_arm || dut.arm);

      // Progress: a late head goes in the clock it is late and is counted,
      // and an armed command never outlives the beat that holds its index
      a_head_late_discards : assert (!late_head || dut.discard);
      a_token_late_counted : assert (!token_discard_q || stat.late);
      a_token_armed_in_time :
      assert (token_state != TOKEN_ARMED || clear
          || token_index >= now_index + index_t'(SamplesPerClk));
    end
  end

  for (genvar t = 0; t < NumTarget; t++) begin : g_token_slot
    always_comb begin
      if (started && rst_n && token_state == TOKEN_ARMED && token_wait[t] && !clear) begin
        a_token_slot_index : assert (slot_index[t] == token_index);
      end
    end
  end

  always_comb begin
    if (started && rst_n) begin
      c_token_armed : cover (token_state == TOKEN_ARMED);
      c_token_fired : cover (token_state == TOKEN_ARMED && (token_wait & fired) != '0);
      c_token_late : cover (token_head && dut.discard);
      c_two_queued : cover (dut.level_q == LevelWidth'(2));
      c_head_waits :
      cover (started && dut.level_q != '0 && !dut.discard && !dut.arm
          && dut.head.index <= arm_limit && dut.head.index >= late_limit);
      c_token_overdue_slot :
      cover (token_state == TOKEN_ARMED
          && (dut.head.action.targets & token_wait) != '0 && dut.level_q != '0
          && dut.head.index <= arm_limit);
    end
  end
`endif
`else
  // Simulation copies of the proof properties
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !started);

  for (genvar i = 1; i < Depth; i++) begin : g_order
    a_index_order_sva :
    assert property (32'(dut.level_q) > i |-> dut.queue_q[i-1].index <= dut.queue_q[i].index)
    else $error("ndb_schedule_prop: entry %0d above entry %0d", i - 1, i);
  end

  a_level_range_sva :
  assert property (32'(dut.level_q) <= Depth)
  else $error("ndb_schedule_prop: queue level %0d", dut.level_q);

  a_tail_below_last_sva :
  assert property (dut.level_q != '0 |-> dut.has_last_q
      && dut.queue_q[dut.level_q-1'b1].index <= dut.last_q)
  else $error("ndb_schedule_prop: tail above the last accepted index");

  a_token_in_queue_sva :
  assert property (token_state == TOKEN_QUEUED |-> token_pos < dut.level_q
      && dut.queue_q[token_pos].index == token_index
      && dut.queue_q[token_pos].action.targets == token_wait)
  else $error("ndb_schedule_prop: tracked command lost from the queue");

  a_token_pushed_sva :
  assert property (token_start |-> dut.queue_q[dut.level_q-1'b1].index == cfg_q.cmd_index)
  else $error("ndb_schedule_prop: tracked command not at the tail");

  a_token_armed_sva :
  assert property (token_state == TOKEN_ARMED && !clear |-> (armed & token_wait) == token_wait)
  else $error("ndb_schedule_prop: tracked command left its slot without firing");

  a_token_discard_late_sva :
  assert property (token_head && dut.discard |-> token_now < late_limit)
  else $error("ndb_schedule_prop: tracked command discarded while on time");

  a_token_arm_window_sva :
  assert property (token_head && dut.arm |-> token_now >= late_limit && token_now <= arm_limit)
  else $error("ndb_schedule_prop: tracked command armed outside its window");

  a_fire_once_sva :
  assert property (!clear_q |-> (fired_q & ~load_q & armed) == '0)
  else $error("ndb_schedule_prop: slot still armed after firing");

  a_head_arms_sva :
  assert property (ready_to_arm |-> dut.arm)
  else $error("ndb_schedule_prop: head in its window did not arm");

  a_head_late_discards_sva :
  assert property (late_head |-> dut.discard)
  else $error("ndb_schedule_prop: late head not discarded");

  a_token_late_counted_sva :
  assert property (token_discard_q |-> stat.late)
  else $error("ndb_schedule_prop: late discard not counted");

  a_token_armed_in_time_sva :
  assert property (token_state == TOKEN_ARMED && !clear
      |-> token_index >= now_index + index_t'(SamplesPerClk))
  else $error("ndb_schedule_prop: command %0d still armed at index %0d", token_index, now_index);

  for (genvar t = 0; t < NumTarget; t++) begin : g_token_slot
    a_token_slot_index_sva :
    assert property (token_state == TOKEN_ARMED && token_wait[t] && !clear
        |-> slot_index[t] == token_index)
    else $error("ndb_schedule_prop: slot %0d of the tracked command overwritten", t);
  end
`endif

endmodule
