// Snapshot former proof harness: descriptor handshake, buffer ownership, event delivery and dropped snapshots

// Harness state is read by one branch only, and the proof needs its first-clock flag
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off PROCASSINIT */
module ndb_snapshot_prop
  import ndb_pkg::*;
#(
    parameter  int unsigned NumElem     = 1,
    parameter  int unsigned NumBeam     = 2,
    parameter  int unsigned LoneBound   = 4,
    parameter  int unsigned DropDepth   = 3,
    localparam int unsigned Entries     = NumElem * StTaps,
    localparam int unsigned SampleWidth = 2 * CalWidth
) (
    input logic                                                         clk,
    input logic                                                         rst_n,
    input logic                                                         soft_rst,
    input logic                                                         cascade,
    input logic                                                         in_valid,
    input index_t                                                       in_index,
    input logic       [SamplesPerClk-1:0][NumElem-1:0][SampleWidth-1:0] in_data,
    input logic       [SamplesPerClk-1:0][NumBeam-1:0]                  ev_engine,
    input ectl_t      [      NumBeam-1:0]                               engine_op,
    input adapt_cfg_t                                                   cfg,
    input logic                                                         ready,
    input logic       [              1:0]                               release_buffer,
    input logic                                                         pick
);

  typedef logic [Entries-1:0][SampleWidth-1:0] buffer_t;

  ndb_elem_if #(
      .NumElem(NumElem),
      .NumBeam(NumBeam),
      .Width  (CalWidth)
  ) elem ();
  ndb_snap_if #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) snap ();

  logic                    drop;
  logic                    drop_lost;
  logic [NumBeam-1:0][1:0] pending_pages;

  // Free stimulus
  assign elem.valid          = in_valid;
  assign elem.index          = in_index;
  assign elem.frame          = 1'b0;
  assign elem.data           = in_data;
  assign elem.overrange      = '0;
  assign elem.ev_bank        = '0;
  assign elem.ev_engine      = ev_engine;
  assign elem.ev_eq          = '0;
  assign elem.ev_mask        = '0;
  assign elem.ev_capture     = '0;
  assign elem.engine_op      = engine_op;
  assign snap.ready          = ready;
  assign snap.release_buffer = release_buffer;

  ndb_snapshot #(
      .NumElem  (NumElem),
      .NumBeam  (NumBeam),
      .DropDepth(DropDepth)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .soft_rst     (soft_rst),
      .cascade      (cascade),
      .in           (elem),
      .cfg          (cfg),
      .drop         (drop),
      .drop_lost    (drop_lost),
      .snap         (snap),
      .pending_pages(pending_pages)
  );

  // Descriptor as one word
  localparam int unsigned DescWidth = 3 + IndexWidth + NumBeam * (3 + $bits(ectl_t));

  logic [DescWidth-1:0] desc;
  logic                 take;
  logic                 take_data;
  logic                 take_snapshot;
  logic                 take_dropped;

  assign desc = {
    snap.has_data,
    snap.dropped,
    snap.buffer,
    snap.index,
    snap.event_valid,
    snap.event_op,
    snap.event_pages
  };
  assign take = snap.valid && ready;
  assign take_data = take && snap.has_data;
  assign take_dropped = take && snap.dropped;
  assign take_snapshot = take_data || take_dropped;

  // Buffers the engine owns: offered in a descriptor, or taken and not yet
  // released. A soft reset flushes the engine too, so it gives both up.
  logic [1:0] held;
  logic [1:0] offered;
  logic [1:0] owned;

  for (genvar b = 0; b < 2; b++) begin : g_owned
    assign offered[b] = snap.valid && snap.has_data && 32'(snap.buffer) == b;
    assign owned[b]   = held[b] || offered[b];
  end

  logic         started = 1'b0;

  // Engine events of beam 0, one tracked from its arrival to its delivery. The
  // event spends one clock in the input register before the former reports it.
  // Later beam 0 events may arrive while it is tracked. The former can merge
  // one into the tracked event, and a second delivery of beam 0 is then no
  // duplicate, so the checks of a single event skip runs with a later event.
  // The page lock and the page mask of the delivery are checked in every run.
  logic         arrival;
  logic         arrival_q;
  logic         arrival_q2;
  logic         quiet;
  logic         token_start;
  logic         tracking;
  logic         in_slot;
  logic         delivered;
  logic         token_take;
  logic         newer;
  logic         merging;
  logic         merged;
  ectl_t        token_op;
  index_t       token_sample;
  logic   [3:0] lone_wait;
  logic   [3:0] lone_bound;

  // In a cascade role a lone event also waits behind the queued drops
  assign lone_bound = cascade ? 4'(LoneBound + DropDepth + 1) : 4'(LoneBound);

  assign arrival     = ev_engine[0][0] || ev_engine[1][0];
  assign quiet       = !arrival_q && !arrival_q2 && pending_pages[0] == '0;
  assign token_start = started && rst_n && !soft_rst && pick && !tracking && arrival && quiet;
  assign token_take  = tracking && take && snap.event_valid[0];

  // A later event meets the tracked one in the slot and is merged into it,
  // for the covers. Nothing older than the tracked event is pending, so it is
  // in the slot while the queue and the descriptor have no beam 0 event.
  logic tracked_in_slot;
  logic later_in;

  assign tracked_in_slot = in_slot && !delivered && dut.slot_valid[0]
      && dut.queued_events[0] == '0 && !(snap.valid && snap.event_valid[0]);
  assign later_in = dut.event_q[0][0] || dut.event_q[1][0];
  assign merging = tracked_in_slot && later_in
      && ((dut.capture || dut.drop_push) ? dut.event_q[0][0] || dut.hit_sample_q
                                         : !dut.displaced[0]);

  // History
  logic                    live;
  logic                    checking;
  logic                    live_q;
  logic                    rst_n_q;
  index_t                  index_q;
  logic                    hold_q;
  logic    [DescWidth-1:0] desc_q;
  logic    [          1:0] keep_q;
  buffer_t [          1:0] x_q;
  logic                    have_last;
  index_t                  last_index;
  logic                    cascade_q;
  logic    [          5:0] drops_owed;

  assign live     = rst_n && !soft_rst;
  assign checking = started && live && live_q;

  always_ff @(posedge clk) begin
    started    <= 1'b1;
    live_q     <= live;
    rst_n_q    <= rst_n;
    index_q    <= in_index;
    hold_q     <= snap.valid && !ready;
    desc_q     <= desc;
    keep_q     <= owned & ~release_buffer;
    x_q        <= snap.x;
    arrival_q  <= arrival;
    arrival_q2 <= arrival_q;
    cascade_q  <= cascade;
  end

  // Drops in a cascade role not yet taken by the engine or counted as lost
  always_ff @(posedge clk) begin
    if (!live) begin
      drops_owed <= '0;
    end else begin
      drops_owed <= drops_owed + 6'(drop && cascade) - 6'(take_dropped) - 6'(drop_lost);
    end
  end

  always_ff @(posedge clk) begin
    if (!live) begin
      held      <= '0;
      have_last <= 1'b0;
    end else begin
      held <= (held | (ready ? offered : '0)) & ~release_buffer;
      if (take) begin
        have_last  <= 1'b1;
        last_index <= snap.index;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!live) begin
      tracking  <= 1'b0;
      in_slot   <= 1'b0;
      delivered <= 1'b0;
      newer     <= 1'b0;
      merged    <= 1'b0;
      lone_wait <= '0;
    end else begin
      if (token_start) begin
        tracking     <= 1'b1;
        token_op     <= engine_op[0];
        token_sample <= in_index + index_t'(ev_engine[1][0] && !ev_engine[0][0]);
      end
      in_slot <= tracking;
      if (token_take) begin
        delivered <= 1'b1;
      end
      if (tracking && arrival) begin
        newer <= 1'b1;
      end
      if (merging) begin
        merged <= 1'b1;
      end
      if (tracking && !delivered && !token_take && !cfg.snap_en && ready) begin
        lone_wait <= lone_wait + 1'b1;
      end else begin
        lone_wait <= '0;
      end
    end
  end

`ifdef FORMAL
  // Environment
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    // Beat index counts from zero after rst_n
    if (started && !rst_n_q) begin
      assume (in_index == '0);
    end
    if (started && rst_n_q) begin
      assume (in_index == index_q + index_t'(SamplesPerClk));
    end
    assume (!(ev_engine[0][0] && ev_engine[1][0]));
    assume (!(ev_engine[0][1] && ev_engine[1][1]));
    assume ((release_buffer & ~held) == '0);
    assume (!tracking || !soft_rst);
    // The role changes only in rst_n
    if (started && rst_n_q) begin
      assume (cascade == cascade_q);
    end
  end

  always_comb begin
    if (checking) begin
      a_desc_held : assert (!hold_q || snap.valid);
      a_desc_stable : assert (!hold_q || desc == desc_q);
      a_owned_buffer_0 : assert (!keep_q[0] || snap.x[0] == x_q[0]);
      a_owned_buffer_1 : assert (!keep_q[1] || snap.x[1] == x_q[1]);
      a_sample_order : assert (!(take && have_last) || snap.index >= last_index);
      a_dropped_cascade : assert (!(snap.valid && snap.dropped) || cascade);
      a_drop_owed : assert (!take_dropped || drops_owed != '0);
      a_drop_bound : assert (drops_owed <= 6'(DropDepth + 2));
    end
    if (started && live) begin
      a_event_once : assert (!(token_take && delivered) || newer);
      a_event_op : assert (!token_take || snap.event_op[0] == token_op || newer);
      a_event_with_later_snapshot :
      assert (!(token_take && (snap.has_data || snap.dropped)) || snap.index >= token_sample);
      a_no_snapshot_overtakes :
      assert (!(tracking && !delivered && take_snapshot
          && !snap.event_valid[0]) || snap.index < token_sample);
      a_event_pending :
      assert (!(in_slot && !delivered) || pending_pages[0][token_op.page] || token_take);
`ifdef ORDER
      a_event_pages : assert (!(token_take && !delivered) || snap.event_pages[0][token_op.page]);
`endif
      a_lone_event_sent : assert (lone_wait < lone_bound);
    end
  end

  always_comb begin
    if (checking) begin
      c_token_attached : cover (token_take && snap.has_data);
      c_token_lone : cover (token_take && !snap.has_data);
      c_both_buffers_owned : cover (owned == 2'b11);
      c_token_dropped : cover (token_take && snap.dropped);
      c_drop_lost : cover (drop_lost);
      c_token_newer : cover (token_take && newer);
      c_both_pages : cover (pending_pages[0] == 2'b11);
      c_token_merged : cover (token_take && merged);
      c_token_merged_pages : cover (token_take && !delivered && snap.event_pages[0] == 2'b11);
      c_later_other_page :
      cover (in_slot && !delivered && !merged && pending_pages[0] == 2'b11 && token_take);
    end
  end
`else
  // Simulation copies of the proof properties
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || soft_rst); a_desc_stable_sva :
  assert property (snap.valid && !ready |=> snap.valid && $stable(desc))
  else $error("ndb_snapshot_prop: descriptor changed while waiting");

  for (genvar b = 0; b < 2; b++) begin : g_buffer
    a_owned_buffer_sva :
    assert property (owned[b] && !release_buffer[b] |=> $stable(snap.x[b]))
    else $error("ndb_snapshot_prop: buffer %0d written while the engine holds it", b);
  end

  a_sample_order_sva :
  assert property (take && have_last |-> snap.index >= last_index)
  else $error("ndb_snapshot_prop: descriptor index %0d below %0d", snap.index, last_index);

  a_event_once_sva :
  assert property (token_take && !newer |-> !delivered)
  else $error("ndb_snapshot_prop: tracked event delivered twice");

  a_event_op_sva :
  assert property (token_take && !newer |-> snap.event_op[0] == token_op)
  else $error("ndb_snapshot_prop: tracked event delivered with another operand");

  a_no_snapshot_overtakes_sva :
  assert property (tracking && !delivered && take_snapshot && !snap.event_valid[0]
      |-> snap.index < token_sample)
  else $error("ndb_snapshot_prop: snapshot %0d passed the event at %0d", snap.index, token_sample);

  a_event_with_later_snapshot_sva :
  assert property (token_take && (snap.has_data || snap.dropped) |-> snap.index >= token_sample)
  else $error("ndb_snapshot_prop: event at %0d sent with snapshot %0d", token_sample, snap.index);

  a_lone_event_sent_sva :
  assert property (lone_wait < lone_bound)
  else $error("ndb_snapshot_prop: lone event held for %0d ready clocks", lone_wait);

  a_dropped_cascade_sva :
  assert property (snap.valid && snap.dropped |-> cascade)
  else $error("ndb_snapshot_prop: dropped snapshot outside a cascade role");

  a_drop_owed_sva :
  assert property (take_dropped |-> drops_owed != '0)
  else $error("ndb_snapshot_prop: dropped snapshot taken that was never dropped");

  a_drop_bound_sva :
  assert property (drops_owed <= 6'(DropDepth + 2))
  else $error("ndb_snapshot_prop: %0d drops neither taken nor counted", drops_owed);

  a_event_pending_sva :
  assert property (in_slot && !delivered && !token_take |-> pending_pages[0][token_op.page])
  else
    $error(
        "ndb_snapshot_prop: page %0d of the tracked event unlocked before delivery", token_op.page
    );

  a_event_pages_sva :
  assert property (token_take && !delivered |-> snap.event_pages[0][token_op.page])
  else $error("ndb_snapshot_prop: tracked event delivered without page %0d", token_op.page);
`endif

endmodule
