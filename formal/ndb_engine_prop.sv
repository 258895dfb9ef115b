// Adaptation engine proof harness: engine-control events wait for every earlier commit write, and
// the engine holds exactly the pages of the events it has taken and not yet applied

// Harness state is read by one branch only, and the proof needs its first-clock flag
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off PROCASSINIT */
module ndb_engine_prop
  import ndb_pkg::*;
  import ndb_regmap_pkg::*;
#(
    parameter  int unsigned NumElem     = 1,
    parameter  int unsigned NumBeam     = 2,
    localparam int unsigned Entries     = NumElem * StTaps,
    localparam int unsigned SampleWidth = 2 * CalWidth
) (
    input logic                                                     clk,
    input logic                                                     rst_sync_n,
    input logic                                                     soft_rst_early,
    input adapt_cfg_t                                               cfg,
    input logic                                                     snap_valid,
    input logic                                                     snap_has_data,
    input logic                                                     snap_buffer,
    input index_t                                                   snap_index,
    input logic       [  NumBeam-1:0]                               snap_event_valid,
    input ectl_t      [  NumBeam-1:0]                               snap_event_op,
    input logic       [  NumBeam-1:0][        1:0]                  snap_event_pages,
    input logic       [          1:0][Entries-1:0][SampleWidth-1:0] snap_x,
    input logic       [  NumBeam-1:0][        1:0]                  pending_pages,
    input logic                                                     mem_req,
    input logic                                                     mem_write,
    input logic       [AddrWidth-1:0]                               mem_addr,
    input logic       [         31:0]                               mem_wdata,
    input logic       [          3:0]                               mem_strb,
    input logic                                                     pick,
    input logic                                                     pick_event,
    input logic       [          1:0]                               pick_beam
);

  localparam int unsigned BeamIndexWidth = (NumBeam > 1) ? $clog2(NumBeam) : 1;

  // Issue of a word to the commit write that it ends: two clocks to the page
  // bus, then the commit pipeline
  localparam int unsigned PageDelay = 2;
  localparam int unsigned WriteDelay = PageDelay + 6;

  ndb_snap_if #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) snap ();
  ndb_commit_if #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) commit ();
  ndb_traj_if #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) traj ();
  ndb_mem_if mem ();

  adapt_stat_t                              stat;
  logic                                     update_valid;
  logic        [        1:0]                update_beam;
  logic        [Entries-1:0][2*WaWidth-1:0] update_wa;

  // Free stimulus
  assign snap.valid       = snap_valid;
  assign snap.has_data    = snap_has_data;
  assign snap.dropped     = 1'b0;
  assign snap.buffer      = snap_buffer;
  assign snap.index       = snap_index;
  assign snap.event_valid = snap_event_valid;
  assign snap.event_op    = snap_event_op;
  assign snap.event_pages = snap_event_pages;
  assign snap.x           = snap_x;

  assign mem.req          = mem_req;
  assign mem.write        = mem_write;
  assign mem.addr         = mem_addr;
  assign mem.wdata        = mem_wdata;
  assign mem.strb         = mem_strb;

  ndb_engine #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) dut (
      .clk             (clk),
      .rst_async_n     (rst_sync_n),
      .rst_sync_n      (rst_sync_n),
      .soft_rst_early  (soft_rst_early),
      .cfg             (cfg),
      .stat            (stat),
      .snap            (snap),
      .pending_pages   (pending_pages),
      .commit          (commit),
      .traj            (traj),
      .mem             (mem),
      .update_valid    (update_valid),
      .update_beam     (update_beam),
      .update_wa       (update_wa),
      .role            (ndb_cascade_pkg::RoleStandalone),
      .hold_timeout    (16'd0),
      .index           ('0),
      .contrib_valid   (),
      .contrib         (),
      .merged_valid    (1'b0),
      .merged_ready    (),
      .merged          ('0),
      .decided_valid   (),
      .decided         (),
      .rec_update_valid(1'b0),
      .rec_update      ('0),
      .rec_update_apply('0),
      .rec_update_late (1'b0)
  );

  // Resets as the engine acts on them. The reset port clears the engine's
  // stage at once and releases it a clock later, and the soft reset acts a
  // clock after its port.
  logic rst_n;
  logic soft_rst;

  assign rst_n    = dut.rst_n;
  assign soft_rst = dut.soft_rst;

  // Sequencer and tail signals
  logic       live;
  logic       applied;
  logic       iss_valid;
  logic       iss_first;
  logic       iss_guard;
  logic [1:0] iss_beam;
  logic       word_valid;
  logic       word_last;
  logic       word_guard;
  logic [1:0] word_beam;
  logic       ctx_write;
  logic       ctx_slot;
  logic [1:0] slot_release;
  logic       done_valid;
  logic [1:0] done_beam;
  logic       done_trip;

  assign live         = rst_n && !soft_rst;
  assign applied      = live && dut.u_adapt.u_seq.apply_events;
  assign iss_valid    = dut.u_adapt.u_seq.iss_valid;
  assign iss_first    = dut.u_adapt.u_seq.iss_first;
  assign iss_guard    = dut.u_adapt.u_seq.iss_guard;
  assign iss_beam     = dut.u_adapt.u_seq.iss_beam;
  assign word_valid   = dut.u_adapt.u_seq.word_valid;
  assign word_last    = dut.u_adapt.u_seq.word_tag.last;
  assign word_guard   = dut.u_adapt.u_seq.word_tag.guard;
  assign word_beam    = dut.u_adapt.u_seq.word_tag.beam;
  assign ctx_write    = dut.u_adapt.tail_ctx_write;
  assign ctx_slot     = dut.u_adapt.tail_ctx_slot;
  assign slot_release = dut.u_adapt.tail_slot_release;
  assign done_valid   = dut.u_adapt.tail_done_valid;
  assign done_beam    = dut.u_adapt.tail_done_beam;
  assign done_trip    = dut.u_adapt.tail_done_trip;

  // One applied event tracked from its clock on
  logic token_start;
  logic token_active;
  logic checking;

  assign token_start = applied && pick && !token_active;
  assign checking    = token_active || token_start;

  always_ff @(posedge clk) begin
    if (!live) begin
      token_active <= 1'b0;
    end else if (token_start) begin
      token_active <= 1'b1;
    end
  end

  // Every issued word carries the age of its pass: old when the pass started
  // before the tracked event was applied, or when it is the guard pass of a
  // trip in an old pass
  logic [ NumBeam-1:0]      guard_old;
  logic [ NumBeam-1:0]      owed_old;
  logic [ NumBeam-1:0][1:0] owed;
  logic                     pass_old_q;
  logic                     iss_old;
  logic [WriteDelay:0]      pipe_valid;
  logic [WriteDelay:0]      pipe_old;
  logic                     streamed;
  logic                     commit_old;

  assign iss_old = iss_first ? (!checking || (iss_guard && guard_old[BeamIndexWidth'(iss_beam)]))
                             : pass_old_q;
  assign pipe_valid[0] = iss_valid;
  assign pipe_old[0] = iss_old;
  assign commit_old = pipe_old[WriteDelay];
  assign streamed = word_valid && word_last && !word_guard;

  always_ff @(posedge clk) begin
    if (!live) begin
      pipe_valid[WriteDelay:1] <= '0;
    end else begin
      pipe_valid[WriteDelay:1] <= pipe_valid[WriteDelay-1:0];
    end
    pipe_old[WriteDelay:1] <= pipe_old[WriteDelay-1:0];
    if (iss_valid) begin
      pass_old_q <= iss_old;
    end
  end

  // Tail passes owed a report per beam, and the age a trip hands to the guard pass
  always_ff @(posedge clk) begin
    if (!live) begin
      owed      <= '0;
      guard_old <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBeam; b++) begin
        logic streamed_b;
        logic done_b;
        streamed_b = streamed && 32'(word_beam) == b;
        done_b = done_valid && 32'(done_beam) == b;
        owed[b] <= owed[b] + 2'(streamed_b) - 2'(done_b);
        if (streamed_b) begin
          owed_old[b] <= pipe_old[PageDelay];
        end
        if (done_b && done_trip) begin
          guard_old[b] <= owed_old[b];
        end
      end
    end
  end

  // Tail slots holding a streamed pass, not yet handed back
  logic [1:0] slot_ctx;
  logic [1:0] slot_streamed;

  always_ff @(posedge clk) begin
    if (!live) begin
      slot_ctx      <= '0;
      slot_streamed <= '0;
    end else begin
      for (int unsigned s = 0; s < 2; s++) begin
        if (ctx_write && 32'(ctx_slot) == s) begin
          slot_ctx[s]      <= 1'b1;
          slot_streamed[s] <= 1'b0;
        end
        if (streamed && 32'(dut.u_adapt.u_seq.word_tag.slot) == s) begin
          slot_streamed[s] <= 1'b1;
        end
        if (slot_release[s]) begin
          slot_ctx[s] <= 1'b0;
        end
      end
    end
  end

  // Descriptor held while not taken
  logic                      started = 1'b0;
  logic                      hold_q;
  logic   [        1:0]      desc_q;
  logic                      desc_same;
  index_t                    index_q;
  logic   [NumBeam-1:0]      ev_valid_q;
  ectl_t  [NumBeam-1:0]      ev_op_q;
  logic   [NumBeam-1:0][1:0] ev_pages_q;

  assign desc_same = {snap_has_data, snap_buffer} == desc_q && snap_index == index_q
      && snap_event_valid == ev_valid_q && snap_event_op == ev_op_q
      && snap_event_pages == ev_pages_q;

  always_ff @(posedge clk) begin
    started    <= 1'b1;
    hold_q     <= live && snap_valid && !snap.ready;
    desc_q     <= {snap_has_data, snap_buffer};
    index_q    <= snap_index;
    ev_valid_q <= snap_event_valid;
    ev_op_q    <= snap_event_op;
    ev_pages_q <= snap_event_pages;
  end

  // Snapshots in the order they were taken from the former. Each accepted
  // descriptor with data leaves a note of its buffer and the low bits of its
  // index, and the sequencer must take them back in the same order. The low
  // bits suffice, since the solver can give every descriptor its own.
  localparam int unsigned NoteCount = 4;
  localparam int unsigned NoteBits = 4;

  logic [          2:0]               accepted_count;
  logic [          2:0]               taken_count;
  logic [NoteCount-1:0][NoteBits-1:0] note_index;
  logic [NoteCount-1:0]               note_buffer;
  logic                               accept_data;
  logic                               take_item;

  assign accept_data = live && snap_valid && snap.ready && snap_has_data;
  assign take_item   = live && dut.u_adapt.u_seq.take_item;

  always_ff @(posedge clk) begin
    if (!live) begin
      accepted_count <= '0;
      taken_count    <= '0;
    end else begin
      accepted_count <= accepted_count + 3'(accept_data);
      taken_count    <= taken_count + 3'(take_item);
    end
    if (accept_data) begin
      note_index[accepted_count[1:0]]  <= snap_index[NoteBits-1:0];
      note_buffer[accepted_count[1:0]] <= snap_buffer;
    end
  end

  // Engine-control events taken and not yet applied, as page masks of the
  // places an event can wait: lone, in one of the two queued snapshots, or
  // in the sequencer's current snapshot. A snapshot takes the lone events
  // with it, and a lone event meets no snapshot once the sequencer took it.
  logic                                   accept_any;
  logic                                   take_loose;
  logic [      2:0]                       queue_level;
  logic                                   queue_slot;
  logic [NumBeam-1:0][        1:0]        snap_mask;
  logic [NumBeam-1:0][        1:0]        pend_loose;
  logic [      1:0][NumBeam-1:0][1:0]     pend_item;
  logic [NumBeam-1:0][        1:0]        pend_cur;
  logic [NumBeam-1:0][        1:0]        pend_any;
  logic [NumBeam-1:0][        1:0]        pend_cleared;
  logic [NumBeam-1:0][        1:0]        pend_held;
  logic [NumBeam-1:0][        1:0]        page_held;

  assign accept_any  = live && snap_valid && snap.ready;
  assign take_loose  = live && dut.u_adapt.u_seq.take_loose;
  assign queue_level = accepted_count - taken_count;
  assign queue_slot  = queue_level[0] ^ take_item;
  assign page_held   = dut.page_held;

  for (genvar b = 0; b < NumBeam; b++) begin : g_pend
    assign snap_mask[b] = snap_event_valid[b] ? snap_event_pages[b] : 2'b00;
    assign pend_any[b]  = pend_loose[b] | pend_item[0][b] | pend_item[1][b] | pend_cur[b];
    assign pend_held[b] = pend_any[b] | pend_cleared[b];
  end

  // Pages of the events that a soft reset clears stay held one clock longer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_cleared <= '0;
    end else begin
      pend_cleared <= soft_rst ? pend_any : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!live) begin
      pend_loose <= '0;
      pend_item  <= '0;
      pend_cur   <= '0;
    end else begin
      logic [NumBeam-1:0][1:0] loose;
      loose = take_loose ? '0 : pend_loose;
      if (applied) begin
        pend_cur <= '0;
      end
      if (take_item) begin
        pend_cur     <= pend_item[0];
        pend_item[0] <= pend_item[1];
        pend_item[1] <= '0;
      end else if (take_loose) begin
        pend_cur <= pend_loose;
      end
      if (accept_data) begin
        pend_item[queue_slot] <= loose | snap_mask;
        loose = '0;
      end else if (accept_any) begin
        loose = loose | snap_mask;
      end
      pend_loose <= loose;
    end
  end

  // One event tracked from the clock after the engine takes it to the clock
  // in which it is applied, or to the soft reset that discards it
  typedef enum logic [1:0] {
    AtLoose,
    AtItem0,
    AtItem1,
    AtCurrent
  } place_e;

  logic       tracked_start;
  logic       tracked_active;
  logic       tracked_applied;
  place_e     tracked_place;
  logic [1:0] tracked_beam;
  logic [1:0] tracked_pages;
  logic       tracked_merged;
  logic       tracked_waited;
  logic [1:0] tracked_held;
  logic       tracked_cur_valid;
  logic [1:0] tracked_cur_pages;
  logic       pass_running;
  place_e     item_place;

  assign tracked_start = accept_any && pick_event && !tracked_active && 32'(pick_beam) < NumBeam
      && snap_event_valid[BeamIndexWidth'(pick_beam)];
  assign tracked_applied = tracked_active && applied && tracked_place == AtCurrent;
  assign tracked_held = page_held[BeamIndexWidth'(tracked_beam)];
  assign tracked_cur_valid = dut.u_adapt.u_seq.cur_ev_valid[BeamIndexWidth'(tracked_beam)];
  assign tracked_cur_pages = dut.u_adapt.u_seq.cur_ev_pages[BeamIndexWidth'(tracked_beam)];
  assign pass_running = iss_valid && !iss_guard;
  assign item_place = queue_slot ? AtItem1 : AtItem0;

  always_ff @(posedge clk) begin
    if (!live) begin
      tracked_active <= 1'b0;
    end else if (tracked_start) begin
      tracked_active <= 1'b1;
      tracked_place  <= snap_has_data ? item_place : AtLoose;
      tracked_beam   <= pick_beam;
      tracked_pages  <= snap_event_pages[BeamIndexWidth'(pick_beam)];
      tracked_merged <= 1'b0;
      tracked_waited <= 1'b0;
    end else if (tracked_active) begin
      unique case (tracked_place)
        AtLoose: begin
          if (take_loose) begin
            tracked_place <= AtCurrent;
          end else if (accept_data) begin
            tracked_place <= item_place;
          end
        end
        AtItem0: if (take_item) tracked_place <= AtCurrent;
        AtItem1: if (take_item) tracked_place <= AtItem0;
        default: if (applied) tracked_active <= 1'b0;
      endcase

      // A newer event of the beam merges into a lone one
      if (tracked_place == AtLoose && accept_any && !take_loose
          && snap_event_valid[BeamIndexWidth'(tracked_beam)]) begin
        tracked_merged <= 1'b1;
      end
      if (pass_running) begin
        tracked_waited <= 1'b1;
      end
    end
  end

`ifdef FORMAL
  // Environment
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (started && hold_q) begin
      assume (snap_valid && desc_same);
    end
  end

  // Page mask of merged events, the op's page among them
  for (genvar b = 0; b < NumBeam; b++) begin : g_event_pages
    always_comb begin
      if (snap_valid && snap_event_valid[b]) begin
        assume (snap_event_pages[b][snap_event_op[b].page]);
      end
    end
  end

  // Contract of the tail, which the proof cuts out
  for (genvar b = 0; b < NumBeam; b++) begin : g_tail_env
    always_comb begin
      if (live && done_valid && 32'(done_beam) == b) begin
        assume (owed[b] != '0);
      end
    end
  end

  always_comb begin
    if (live) begin
      assume (32'(done_beam) < NumBeam || !done_valid);
      assume ((slot_release & ~(slot_ctx & slot_streamed)) == '0);
    end
  end

`ifdef PAGES
  // The tracked event's pages are held through the clock of its apply, also
  // in the first clock of a soft reset, and the apply carries them
  always_comb begin
    if (started && rst_n) begin
      a_tracked_held : assert (!tracked_active || (tracked_held & tracked_pages) == tracked_pages);
      a_tracked_applied :
      assert (!tracked_applied || (tracked_cur_valid
          && (tracked_cur_pages & tracked_pages) == tracked_pages));
    end
  end

  // No page held without a pending event of the beam that selects it, or one
  // that a soft reset cleared in the clock before
  for (genvar b = 0; b < NumBeam; b++) begin : g_held_pending
    always_comb begin
      if (started && rst_n) begin
        a_held_pending : assert ((page_held[b] & ~pend_held[b]) == '0);
      end
    end
  end
`else
  always_comb begin
    if (started && rst_n) begin
      // Harness pipeline against the unit
      a_page_tracked : assert (!live || pipe_valid[PageDelay] == dut.page_bus.valid);
      a_write_tracked : assert (!live || !commit.valid || pipe_valid[WriteDelay]);

      // No commit write of an earlier pass in the clock of the event or after it
      a_event_after_commits : assert (!(checking && commit.valid && commit_old));

      // Snapshots are taken in order, and a snapshot's passes start only
      // once the events that came with it are applied
      a_snapshots_in_order :
      assert (!take_item || (taken_count != accepted_count
          && dut.u_adapt.u_seq.items[0].index[NoteBits-1:0] == note_index[taken_count[1:0]]
          && dut.u_adapt.u_seq.items[0].buffer == note_buffer[taken_count[1:0]]));
      a_queue_bound : assert (!live || 3'(accepted_count - taken_count) <= 3'd2);
      a_passes_after_events : assert (!(dut.u_adapt.u_seq.start_pass && dut.u_adapt.u_seq.cur_ev_valid != '0));

    end
  end

  // One tail pass per beam at a time
  for (genvar b = 0; b < NumBeam; b++) begin : g_one_pass
    always_comb begin
      if (started && live) begin
        a_one_pass_per_beam : assert (owed[b] < 2'd2);
      end
    end
  end
`endif

  always_comb begin
    if (started && live) begin
      c_event_applied : cover (token_start && dut.u_adapt.u_seq.cur_has_data);
      c_old_write_before : cover (token_active && commit.valid && !commit_old);
      c_guard_commit : cover (commit.valid && commit.swap && !token_active && started);
      c_event_after_guard : cover (token_start && guard_old != '0);
      c_tracked_merged : cover (tracked_applied && tracked_merged);
      c_tracked_waits_pass : cover (tracked_applied && tracked_waited);
    end
    if (started && rst_n) begin
      c_tracked_discarded : cover (tracked_active && soft_rst);
    end
  end
`else
  // Simulation copies of the proof properties and of the tail contract
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || soft_rst); a_page_tracked_sva :
  assert property (pipe_valid[PageDelay] == dut.page_bus.valid)
  else $error("ndb_engine_prop: page bus word not where the harness expects it");

  a_write_tracked_sva :
  assert property (commit.valid |-> pipe_valid[WriteDelay])
  else $error("ndb_engine_prop: commit write without a tracked pass");

  a_event_after_commits_sva :
  assert property (checking && commit.valid |-> !commit_old)
  else $error("ndb_engine_prop: commit write of an earlier pass after the event");

  a_snapshots_in_order_sva :
  assert property (take_item |-> taken_count != accepted_count
      && dut.u_adapt.u_seq.items[0].index[NoteBits-1:0] == note_index[taken_count[1:0]]
      && dut.u_adapt.u_seq.items[0].buffer == note_buffer[taken_count[1:0]])
  else $error("ndb_engine_prop: snapshot taken out of order");

  a_queue_bound_sva :
  assert property (3'(accepted_count - taken_count) <= 3'd2)
  else $error("ndb_engine_prop: more than two snapshots queued");

  a_passes_after_events_sva :
  assert property (dut.u_adapt.u_seq.start_pass |-> dut.u_adapt.u_seq.cur_ev_valid == '0)
  else $error("ndb_engine_prop: pass started before the snapshot's events were applied");

  for (genvar b = 0; b < NumBeam; b++) begin : g_tail
    a_one_pass_per_beam_sva :
    assert property (owed[b] < 2'd2)
    else $error("ndb_engine_prop: beam %0d has two tail passes", b);

    a_tail_done_owed_sva :
    assert property (done_valid && 32'(done_beam) == b |-> owed[b] != '0)
    else $error("ndb_engine_prop: tail report for beam %0d without a streamed pass", b);
  end

  a_tracked_held_sva :
  assert property (disable iff (!rst_n)
      tracked_active |-> (tracked_held & tracked_pages) == tracked_pages)
  else $error("ndb_engine_prop: pages %b of the tracked event of beam %0d not held", tracked_pages,
              tracked_beam);

  a_tracked_applied_sva :
  assert property (tracked_applied |-> tracked_cur_valid
      && (tracked_cur_pages & tracked_pages) == tracked_pages)
  else $error("ndb_engine_prop: tracked event of beam %0d applied without its pages", tracked_beam);

  for (genvar b = 0; b < NumBeam; b++) begin : g_held
    a_held_pending_sva :
    assert property (disable iff (!rst_n) (page_held[b] & ~pend_held[b]) == '0)
    else $error("ndb_engine_prop: beam %0d holds pages %b without a pending event", b,
                page_held[b] & ~pend_held[b]);
  end

  a_tail_release_sva :
  assert property ((slot_release & ~(slot_ctx & slot_streamed)) == '0)
  else $error("ndb_engine_prop: tail slot handed back before its pass streamed");
`endif

endmodule
