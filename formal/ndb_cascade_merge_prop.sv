// Cascade record merge proof harness: key order, no record lost or repeated,
// no trip request discarded, merged sums, and the time-out of a head that
// waits alone

// Harness state is read by one branch only, and the proof needs its first-clock flag
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off PROCASSINIT */
module ndb_cascade_merge_prop
  import ndb_cascade_pkg::*;
#(
    parameter  int unsigned Depth      = 2,
    parameter  int unsigned NumBeam    = 2,
    parameter  int unsigned MaxTimeout = 4,
    localparam int unsigned FillWidth  = $clog2(Depth) + 1
) (
    input logic            clk,
    input logic            rst_n,
    input logic            clear,
    input logic            alone,
    input logic     [15:0] timeout,
    input logic            own_push,
    input contrib_t        own_rec,
    input logic            up_push,
    input contrib_t        up_rec,
    input logic            out_ready,
    input logic            pick_own,
    input logic            pick_up
);

  logic                     out_valid;
  contrib_t                 out;
  logic                     own_drop;
  logic                     up_drop;
  logic                     stale;
  logic                     disagree;
  logic                     merge_timeout;
  logic     [FillWidth-1:0] own_fill;
  logic     [FillWidth-1:0] up_fill;

  ndb_cascade_merge #(
      .Depth(Depth)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .alone        (alone),
      .timeout      (timeout),
      .own_push     (own_push),
      .own_rec      (own_rec),
      .up_push      (up_push),
      .up_rec       (up_rec),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out          (out),
      .own_drop     (own_drop),
      .up_drop      (up_drop),
      .stale        (stale),
      .disagree     (disagree),
      .merge_timeout(merge_timeout),
      .own_fill     (own_fill),
      .up_fill      (up_fill)
  );

  function automatic logic after(input rec_index_t a_snap, input logic [1:0] a_beam,
                                 input rec_index_t b_snap, input logic [1:0] b_beam);
    rec_index_t difference;
    difference = a_snap - b_snap;
    return difference[RecPayloadWidth-1] || (difference == '0 && a_beam < b_beam);
  endfunction

  // Keys of one side step forward by less than 2^20 snapshot indices, so that
  // the modular order is transitive over any run the proof reaches
  localparam int unsigned StepWidth = 20;
  localparam int unsigned KeyBits = 4;

  function automatic logic small_step(input rec_index_t a_snap, input logic [1:0] a_beam,
                                      input rec_index_t b_snap, input logic [1:0] b_beam);
    rec_index_t difference;
    difference = b_snap - a_snap;
    return difference[RecPayloadWidth-1:StepWidth] == '0 && (difference != '0 || b_beam > a_beam);
  endfunction

  function automatic logic [RecPayloadWidth-1:0] sat28(input logic signed [RecPayloadWidth:0] sum);
    if (sum > $signed((RecPayloadWidth + 1)'(2 ** (RecPayloadWidth - 1) - 1)))
      return RecPayloadWidth'(2 ** (RecPayloadWidth - 1) - 1);
    if (sum < -$signed((RecPayloadWidth + 1)'(2 ** (RecPayloadWidth - 1))))
      return RecPayloadWidth'(2 ** (RecPayloadWidth - 1));
    return sum[RecPayloadWidth-1:0];
  endfunction

  logic started = 1'b0;
  logic live;
  logic live_q;
  logic checking;

  assign live     = rst_n && !clear;
  assign checking = started && live && live_q;

  // Environment history: keys in order on each side, settings held
  logic              own_seen;
  rec_index_t        own_last_snap;
  logic       [ 1:0] own_last_beam;
  logic              up_seen;
  rec_index_t        up_last_snap;
  logic       [ 1:0] up_last_beam;
  logic              alone_q;
  logic       [15:0] timeout_q;

  always_ff @(posedge clk) begin
    started   <= 1'b1;
    live_q    <= live;
    alone_q   <= alone;
    timeout_q <= timeout;
    if (!live) begin
      own_seen <= 1'b0;
      up_seen  <= 1'b0;
    end else begin
      if (own_push) begin
        own_seen      <= 1'b1;
        own_last_snap <= own_rec.snap;
        own_last_beam <= own_rec.beam;
      end
      if (up_push) begin
        up_seen      <= 1'b1;
        up_last_snap <= up_rec.snap;
        up_last_beam <= up_rec.beam;
      end
    end
  end

  // Output order, one transfer after another. A trip request popped alone may
  // come at or before the last key when its head was stale, and it leaves
  // that key as it was.
  logic             out_take;
  logic             have_out;
  rec_index_t       out_last_snap;
  logic       [1:0] out_last_beam;
  logic             lone_trip;
  logic             out_lone_trip;
  logic             out_in_order;
  logic             out_stale_trip;

  assign out_take = out_valid && out_ready;
  assign lone_trip = dut.own_pop != dut.up_pop && (dut.own_pop ? dut.own_head.fault : dut.up_head.fault);
  assign out_in_order = !have_out || after(out_last_snap, out_last_beam, out.snap, out.beam);
  assign out_stale_trip = out_take && out_lone_trip && !out_in_order;

  always_ff @(posedge clk) begin
    if (!live) begin
      have_out <= 1'b0;
    end else if (out_take && out_in_order) begin
      have_out      <= 1'b1;
      out_last_snap <= out.snap;
      out_last_beam <= out.beam;
    end
  end

  always_ff @(posedge clk) begin
    if (dut.pair || dut.own_alone || dut.up_alone) out_lone_trip <= !alone && lone_trip;
  end

  // One tracked record per side, from its push to the pop that takes it out.
  // ahead counts the records in front of it.
  logic                     own_accept;
  logic                     up_accept;
  logic                     own_tracking;
  logic     [FillWidth-1:0] own_ahead;
  contrib_t                 own_token;
  logic                     own_leaves;
  logic                     own_left;
  logic                     up_tracking;
  logic     [FillWidth-1:0] up_ahead;
  contrib_t                 up_token;
  logic                     up_leaves;
  logic                     up_left;

  assign own_accept = live && own_push && !own_drop;
  assign up_accept  = live && up_push && !up_drop;
  assign own_leaves = own_tracking && dut.own_pop && own_ahead == '0;
  assign up_leaves  = up_tracking && dut.up_pop && up_ahead == '0;

  always_ff @(posedge clk) begin
    if (!live) begin
      own_tracking <= 1'b0;
      own_left     <= 1'b0;
      up_tracking  <= 1'b0;
      up_left      <= 1'b0;
    end else begin
      if (own_accept && pick_own && !own_tracking && !own_left) begin
        own_tracking <= 1'b1;
        own_ahead    <= own_fill - FillWidth'(dut.own_pop);
        own_token    <= own_rec;
      end else if (own_leaves) begin
        own_tracking <= 1'b0;
        own_left     <= 1'b1;
      end else if (own_tracking && dut.own_pop) begin
        own_ahead <= own_ahead - 1'b1;
      end
      if (up_accept && pick_up && !up_tracking && !up_left) begin
        up_tracking <= 1'b1;
        up_ahead    <= up_fill - FillWidth'(dut.up_pop);
        up_token    <= up_rec;
      end else if (up_leaves) begin
        up_tracking <= 1'b0;
        up_left     <= 1'b1;
      end else if (up_tracking && dut.up_pop) begin
        up_ahead <= up_ahead - 1'b1;
      end
    end
  end

  // What the output must hold after a pop, formed here from the heads
  logic     loaded;
  logic     expect_valid;
  contrib_t expect_out;
  logic     own_left_out;
  logic     up_left_out;
  logic     own_stale_left;
  logic     up_stale_left;

  assign loaded = dut.pair || dut.own_alone || dut.up_alone;

  always_ff @(posedge clk) begin
    if (!live) begin
      expect_valid   <= 1'b0;
      own_left_out   <= 1'b0;
      up_left_out    <= 1'b0;
      own_stale_left <= 1'b0;
      up_stale_left  <= 1'b0;
    end else begin
      expect_valid <= dut.pair && !alone;
      own_left_out <= own_leaves && loaded;
      up_left_out <= up_leaves && loaded;
      own_stale_left <= own_leaves && !loaded;
      up_stale_left <= up_leaves && !loaded;
      expect_out <= dut.own_head;
      expect_out.e_re <= sat28(
          $signed(
              {dut.own_head.e_re[RecPayloadWidth-1], dut.own_head.e_re}
          ) + $signed(
              {dut.up_head.e_re[RecPayloadWidth-1], dut.up_head.e_re})
      );
      expect_out.e_im <= sat28(
          $signed(
              {dut.own_head.e_im[RecPayloadWidth-1], dut.own_head.e_im}
          ) + $signed(
              {dut.up_head.e_im[RecPayloadWidth-1], dut.up_head.e_im})
      );
      expect_out.q <= dut.own_head.q + dut.up_head.q;
      expect_out.norm <= dut.own_head.norm + dut.up_head.norm;
      expect_out.is_void <= dut.own_head.is_void || dut.up_head.is_void ||
          dut.own_head.fault || dut.up_head.fault;
    end
  end

  // A head alone: the other FIFO empty and the head unchanged since the last
  // clock, and the output free
  logic own_alone_wait;
  logic up_alone_wait;
  logic own_waited_q;
  logic up_waited_q;

  assign own_alone_wait = dut.own_valid && !dut.up_valid;
  assign up_alone_wait  = dut.up_valid && !dut.own_valid;

  always_ff @(posedge clk) begin
    own_waited_q <= live && own_alone_wait && !dut.own_pop;
    up_waited_q  <= live && up_alone_wait && !dut.up_pop;
  end

  // Heads, tails and tracked slots of the FIFOs, read by the invariants below
  localparam int unsigned PtrWidth = $clog2(Depth);

  contrib_t own_first;
  contrib_t own_second;
  contrib_t own_tail;
  contrib_t own_tracked;
  contrib_t up_first;
  contrib_t up_second;
  contrib_t up_tail;
  contrib_t up_tracked;

  assign own_first   = contrib_t'(dut.u_own.data_q[dut.u_own.read_q]);
  assign own_second  = contrib_t'(dut.u_own.data_q[PtrWidth'(dut.u_own.read_q + 1'b1)]);
  assign own_tail    = contrib_t'(dut.u_own.data_q[PtrWidth'(dut.u_own.write_q - 1'b1)]);
  assign own_tracked = contrib_t'(dut.u_own.data_q[PtrWidth'(dut.u_own.read_q + own_ahead)]);
  assign up_first    = contrib_t'(dut.u_up.data_q[dut.u_up.read_q]);
  assign up_second   = contrib_t'(dut.u_up.data_q[PtrWidth'(dut.u_up.read_q + 1'b1)]);
  assign up_tail     = contrib_t'(dut.u_up.data_q[PtrWidth'(dut.u_up.write_q - 1'b1)]);
  assign up_tracked  = contrib_t'(dut.u_up.data_q[PtrWidth'(dut.u_up.read_q + up_ahead)]);

  // Keys inside the proof's window. The simulation draws keys anywhere, so
  // there only the beam is checked.
  function automatic logic in_window(input rec_index_t snap, input logic [1:0] beam);
`ifdef FORMAL
    return snap[RecPayloadWidth-1:KeyBits] == '0 && beam < 2'(NumBeam);
`else
    return beam < 2'(NumBeam);
`endif
  endfunction

  // Invariants that make the properties inductive. Without them a state that
  // no run reaches, such as FIFO entries out of order or an output waiting
  // behind the last key, breaks the properties however deep the induction
  // goes. The proof checks these like the properties.
  logic inv_own_pointers;
  logic inv_up_pointers;
  logic inv_own_seen;
  logic inv_up_seen;
  logic inv_own_last;
  logic inv_up_last;
  logic inv_own_first;
  logic inv_up_first;
  logic inv_own_order;
  logic inv_up_order;
  logic inv_own_tail;
  logic inv_up_tail;
  logic inv_key;
  logic inv_alone_head;
  logic inv_alone_last;
  logic inv_out_valid;
  logic inv_out_key;
  logic inv_out_last;
  logic inv_out_pending;
  logic inv_own_tracked;
  logic inv_up_tracked;

  // FIFO pointers, keys in the window and in order
  assign inv_own_pointers = dut.u_own.write_q == PtrWidth'(dut.u_own.read_q + dut.u_own.fill);
  assign inv_up_pointers = dut.u_up.write_q == PtrWidth'(dut.u_up.read_q + dut.u_up.fill);
  assign inv_own_seen = own_fill == '0 || own_seen;
  assign inv_up_seen = up_fill == '0 || up_seen;
  assign inv_own_last = !own_seen || in_window(own_last_snap, own_last_beam);
  assign inv_up_last = !up_seen || in_window(up_last_snap, up_last_beam);
  assign inv_own_first = own_fill == '0 || in_window(own_first.snap, own_first.beam);
  assign inv_up_first = up_fill == '0 || in_window(up_first.snap, up_first.beam);
  assign inv_own_order = own_fill < 2 || (in_window(own_second.snap, own_second.beam) &&
      after(own_first.snap, own_first.beam, own_second.snap, own_second.beam));
  assign inv_up_order = up_fill < 2 || (in_window(up_second.snap, up_second.beam) &&
      after(up_first.snap, up_first.beam, up_second.snap, up_second.beam));
  assign inv_own_tail = own_fill == '0 ||
      !after(own_last_snap, own_last_beam, own_tail.snap, own_tail.beam);
  assign inv_up_tail = up_fill == '0 ||
      !after(up_last_snap, up_last_beam, up_tail.snap, up_tail.beam);

  // Last key, and a first chip's head after it
  assign inv_key = !dut.last_valid_q || in_window(dut.last_snap_q, dut.last_beam_q);
  assign inv_alone_head = !alone || !dut.last_valid_q || own_fill == '0 ||
      after(dut.last_snap_q, dut.last_beam_q, own_first.snap, own_first.beam);
  assign inv_alone_last = !alone || !dut.last_valid_q || (own_seen &&
      !after(own_last_snap, own_last_beam, dut.last_snap_q, dut.last_beam_q));

  // Output against the last key and the last record taken
  assign inv_out_valid = !out_valid || (dut.last_valid_q && in_window(out.snap, out.beam) &&
      !after(dut.last_snap_q, dut.last_beam_q, out.snap, out.beam));
  assign inv_out_key = !out_valid || out_lone_trip || (dut.last_valid_q &&
      out.snap == dut.last_snap_q && out.beam == dut.last_beam_q);
  assign inv_out_last = !have_out || (dut.last_valid_q &&
      in_window(out_last_snap, out_last_beam) &&
      !after(dut.last_snap_q, dut.last_beam_q, out_last_snap, out_last_beam));
  assign inv_out_pending = !out_valid || out_lone_trip || !have_out ||
      after(out_last_snap, out_last_beam, out.snap, out.beam);

  // Tracked records still in their slots
  assign inv_own_tracked = !own_tracking || own_tracked == own_token;
  assign inv_up_tracked = !up_tracking || up_tracked == up_token;

`ifdef FORMAL
  // Environment
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (timeout <= 16'(MaxTimeout));
    assume (own_rec.beam < 2'(NumBeam));
    assume (up_rec.beam < 2'(NumBeam));
    assume (!own_push || !own_rec.timeout);
    // Keys in a small window and one bit of APPLIED cover every decision of
    // the merge
    assume (own_rec.snap[RecPayloadWidth-1:KeyBits] == '0 && up_rec.snap[RecPayloadWidth-1:KeyBits] == '0);
    assume (own_rec.applied[AppliedWidth-1:1] == '0 && up_rec.applied[AppliedWidth-1:1] == '0);
    // The sums do not steer the merge. They are compared with the C model in
    // simulation, and held at zero here to keep the proof small.
    assume (own_rec.e_re == '0 && own_rec.e_im == '0 && own_rec.q == '0 && own_rec.norm == '0);
    assume (up_rec.e_re == '0 && up_rec.e_im == '0 && up_rec.q == '0 && up_rec.norm == '0);
    if (started && live_q) begin
      assume (alone == alone_q);
      assume (timeout == timeout_q);
    end
    if (live && own_push && own_seen) begin
      assume (small_step(own_last_snap, own_last_beam, own_rec.snap, own_rec.beam));
    end
    if (live && up_push && up_seen) begin
      assume (small_step(up_last_snap, up_last_beam, up_rec.snap, up_rec.beam));
    end
  end

  always_comb begin
    if (checking) begin
      a_own_fill : assert (own_fill <= FillWidth'(Depth));
      a_up_fill : assert (up_fill <= FillWidth'(Depth));
      a_out_order : assert (!out_take || out_in_order || out_lone_trip);
      a_own_trip_kept : assert (!own_stale_left || !own_token.fault);
      a_up_trip_kept : assert (!up_stale_left || !up_token.fault);
      a_own_trip_out : assert (!own_left_out || !own_token.fault || (out.fault && (alone || out.is_void)));
      a_up_trip_out : assert (!up_left_out || !up_token.fault || (out.fault && (alone || out.is_void)));
      a_own_token_inside : assert (!own_tracking || own_ahead < own_fill);
      a_up_token_inside : assert (!up_tracking || up_ahead < up_fill);
      a_own_token_head : assert (!own_leaves || dut.own_head == own_token);
      a_up_token_head : assert (!up_leaves || dut.up_head == up_token);
      a_own_token_out :
      assert (!own_left_out || (out.snap == own_token.snap && out.beam == own_token.beam));
      a_up_token_out :
      assert (!up_left_out || (out.snap == up_token.snap && out.beam == up_token.beam));
      a_own_token_stale : assert (!own_stale_left || stale);
      a_up_token_stale : assert (!up_stale_left || stale);
      a_own_timeout :
      assert (!(!alone && own_alone_wait && own_waited_q &&
          (!out_valid || out_ready) && dut.own_age >= timeout) || dut.own_pop);
      a_up_timeout :
      assert (!(!alone && up_alone_wait && up_waited_q &&
          (!out_valid || out_ready) && dut.up_age >= timeout) || dut.up_pop);
    end
  end

  always_comb begin
    if (started) begin
      i_own_pointers : assert (inv_own_pointers);
      i_up_pointers : assert (inv_up_pointers);
      i_own_seen : assert (inv_own_seen);
      i_up_seen : assert (inv_up_seen);
      i_own_last : assert (inv_own_last);
      i_up_last : assert (inv_up_last);
      i_own_first : assert (inv_own_first);
      i_up_first : assert (inv_up_first);
      i_own_order : assert (inv_own_order);
      i_up_order : assert (inv_up_order);
      i_own_tail : assert (inv_own_tail);
      i_up_tail : assert (inv_up_tail);
      i_key : assert (inv_key);
      i_alone_head : assert (inv_alone_head);
      i_alone_last : assert (inv_alone_last);
      i_out_valid : assert (inv_out_valid);
      i_out_key : assert (inv_out_key);
      i_out_last : assert (inv_out_last);
      i_out_pending : assert (inv_out_pending);
      i_own_tracked : assert (inv_own_tracked);
      i_up_tracked : assert (inv_up_tracked);
    end
  end

  always_comb begin
    if (checking) begin
      c_pair : cover (dut.pair && !alone);
      c_stale : cover (stale);
      c_stale_trip : cover (out_stale_trip);
      c_disagree : cover (disagree);
      c_timeout : cover (merge_timeout);
      c_own_full : cover (own_drop);
      c_token_out : cover (own_left_out);
    end
  end
`else
  // Simulation copies of the proof properties
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!started || !rst_n || clear); a_fill_sva :
  assert property (own_fill <= FillWidth'(Depth) && up_fill <= FillWidth'(Depth))
  else $error("ndb_cascade_merge_prop: FIFO fill over %0d", Depth);

  a_out_order_sva :
  assert property (out_take && !out_lone_trip |-> out_in_order)
  else
    $error(
        "ndb_cascade_merge_prop: key %0d/%0d after %0d/%0d",
        out.snap,
        out.beam,
        out_last_snap,
        out_last_beam
    );

  a_own_token_inside_sva :
  assert property (own_tracking |-> own_ahead < own_fill)
  else $error("ndb_cascade_merge_prop: tracked own record lost");

  a_up_token_inside_sva :
  assert property (up_tracking |-> up_ahead < up_fill)
  else $error("ndb_cascade_merge_prop: tracked upstream record lost");

  a_own_token_head_sva :
  assert property (own_leaves |-> dut.own_head == own_token)
  else $error("ndb_cascade_merge_prop: own pop took another record");

  a_up_token_head_sva :
  assert property (up_leaves |-> dut.up_head == up_token)
  else $error("ndb_cascade_merge_prop: upstream pop took another record");

  a_own_token_out_sva :
  assert property (own_left_out |-> out.snap == own_token.snap && out.beam == own_token.beam)
  else $error("ndb_cascade_merge_prop: own record popped but not sent");

  a_up_token_out_sva :
  assert property (up_left_out |-> out.snap == up_token.snap && out.beam == up_token.beam)
  else $error("ndb_cascade_merge_prop: upstream record popped but not sent");

  a_own_trip_kept_sva :
  assert property (own_stale_left |-> !own_token.fault)
  else $error("ndb_cascade_merge_prop: own trip request discarded");

  a_up_trip_kept_sva :
  assert property (up_stale_left |-> !up_token.fault)
  else $error("ndb_cascade_merge_prop: upstream trip request discarded");

  a_own_trip_out_sva :
  assert property (own_left_out && own_token.fault |-> out.fault && (alone || out.is_void))
  else $error("ndb_cascade_merge_prop: own trip request sent as another kind");

  a_up_trip_out_sva :
  assert property (up_left_out && up_token.fault |-> out.fault && (alone || out.is_void))
  else $error("ndb_cascade_merge_prop: upstream trip request sent as another kind");

  a_token_stale_sva :
  assert property (own_stale_left || up_stale_left |-> stale)
  else $error("ndb_cascade_merge_prop: record discarded without a stale count");

  a_pair_sums_sva :
  assert property (expect_valid |-> (out.is_void == expect_out.is_void || out.fault) &&
      (out.is_void || (out.e_re == expect_out.e_re && out.e_im == expect_out.e_im &&
      out.q == expect_out.q && out.norm == expect_out.norm)))
  else $error("ndb_cascade_merge_prop: merged sums differ");

  a_own_timeout_sva :
  assert property (!alone && own_alone_wait && own_waited_q && (!out_valid || out_ready) &&
      dut.own_age >= timeout |-> dut.own_pop)
  else $error("ndb_cascade_merge_prop: own head waited %0d clocks", dut.own_age);

  a_up_timeout_sva :
  assert property (!alone && up_alone_wait && up_waited_q && (!out_valid || out_ready) &&
      dut.up_age >= timeout |-> dut.up_pop)
  else $error("ndb_cascade_merge_prop: upstream head waited %0d clocks", dut.up_age);

  i_invariants_sva :
  assert property (inv_own_pointers && inv_up_pointers && inv_own_seen && inv_up_seen &&
      inv_own_last && inv_up_last && inv_own_first && inv_up_first && inv_own_order &&
      inv_up_order && inv_own_tail && inv_up_tail && inv_key && inv_alone_head &&
      inv_alone_last && inv_out_valid && inv_out_key && inv_out_last && inv_out_pending &&
      inv_own_tracked && inv_up_tracked)
  else
    $error(
        "ndb_cascade_merge_prop: invariant broken (%b)",
        {
          inv_own_pointers,
          inv_up_pointers,
          inv_own_seen,
          inv_up_seen,
          inv_own_last,
          inv_up_last,
          inv_own_first,
          inv_up_first,
          inv_own_order,
          inv_up_order,
          inv_own_tail,
          inv_up_tail,
          inv_key,
          inv_alone_head,
          inv_alone_last,
          inv_out_valid,
          inv_out_key,
          inv_out_last,
          inv_out_pending,
          inv_own_tracked,
          inv_up_tracked
        }
    );
`endif

endmodule
