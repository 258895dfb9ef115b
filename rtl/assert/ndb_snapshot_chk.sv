// Checks on the snapshot former's descriptor channel and buffers
module ndb_snapshot_chk
  import ndb_pkg::*;
#(
    parameter  int unsigned NumElem = 16,
    parameter  int unsigned NumBeam = 4,
    parameter  int unsigned DropDepth = 8,
    localparam int unsigned Entries = NumElem * StTaps,
    localparam int unsigned DropPtrWidth = $clog2(DropDepth),
    localparam int unsigned DropCountWidth = $clog2(DropDepth + 1),
    localparam int unsigned DropEntryWidth = IndexWidth + NumBeam * (3 + $bits(ectl_t))
) (
    input logic                                                                clk,
    input logic                                                                rst_n,
    input logic                                                                soft_rst,
    input logic                                                                cascade,
    input logic                                                                valid,
    input logic                                                                ready,
    input logic                                                                has_data,
    input logic                                                                dropped,
    input logic                                                                buffer,
    input index_t                                                              index,
    input logic   [       NumBeam-1:0]                                         event_valid,
    input ectl_t  [       NumBeam-1:0]                                         event_op,
    input logic   [       NumBeam-1:0][               1:0]                     event_pages,
    input logic   [               1:0]                                         release_buffer,
    input logic   [               1:0]                                         busy,
    input logic                                                                capture,
    input logic                                                                capture_buffer,
    input logic                                                                capture_drop,
    input index_t                                                              drop_index,
    input logic                                                                drop_push,
    input logic                                                                drop_full,
    input logic   [DropCountWidth-1:0]                                         drop_count,
    input logic                                                                drop_lost,
    input logic   [               1:0][       Entries-1:0][    2*CalWidth-1:0] x,
    input logic   [       NumBeam-1:0]                                         slot_valid,
    input ectl_t  [       NumBeam-1:0]                                         slot_op,
    input logic   [       NumBeam-1:0][               1:0]                     slot_pages,
    input logic   [     DropDepth-1:0][DropEntryWidth-1:0]                     drop_queue,
    input logic   [  DropPtrWidth-1:0]                                         drop_read,
    input logic   [       NumBeam-1:0][               1:0][DropCountWidth-1:0] queued_events,
    input logic   [       NumBeam-1:0][               1:0]                     pending_pages
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || soft_rst);

  // Handshake: held until taken, unchanged meanwhile
  a_valid_held :
  assert property (valid && !ready |=> valid)
  else $error("ndb_snapshot_chk: descriptor withdrawn before ready");

  a_desc_stable :
  assert property (valid && !ready |=> $stable(
      {has_data, dropped, buffer, index, event_valid, event_op, event_pages}
  ))
  else $error("ndb_snapshot_chk: descriptor changed while waiting");

  // A descriptor carries a snapshot or an event, or in a cascade role a
  // dropped snapshot, which has neither
  a_desc_not_empty :
  assert property (valid |-> has_data || event_valid != '0 || (cascade && dropped))
  else $error("ndb_snapshot_chk: descriptor with neither snapshot nor event");

  a_dropped_cascade :
  assert property (valid && dropped |-> cascade)
  else $error("ndb_snapshot_chk: dropped snapshot outside a cascade role");

  a_dropped_no_data :
  assert property (valid && dropped |-> !has_data)
  else $error("ndb_snapshot_chk: dropped snapshot with data");

  // Snapshots reach the engine in sample order
  logic   take_snapshot;
  logic   have_last;
  index_t last_index;

  assign take_snapshot = valid && ready && (has_data || dropped);

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      have_last <= 1'b0;
    end else if (take_snapshot) begin
      have_last  <= 1'b1;
      last_index <= index;
    end
  end

  a_snapshot_order :
  assert property (take_snapshot && have_last |-> index > last_index)
  else $error("ndb_snapshot_chk: snapshot %0d after snapshot %0d", index, last_index);

  // Dropped snapshot queue. Every drop in a cascade role is queued or, with
  // the queue full, counted as lost, and the engine gets the queued ones in
  // order, each once.
  a_drop_queued :
  assert property (cascade && capture_drop |-> drop_push || drop_full)
  else $error("ndb_snapshot_chk: drop in a cascade role neither queued nor counted");

  a_drop_no_push_full :
  assert property (drop_push |-> !drop_full)
  else $error("ndb_snapshot_chk: push into the full drop queue");

  a_drop_count_bound :
  assert property (drop_count <= DropCountWidth'(DropDepth))
  else $error("ndb_snapshot_chk: drop queue holds %0d of %0d", drop_count, DropDepth);

  a_drop_lost_counted :
  assert property (cascade && capture_drop && drop_full |=> drop_lost)
  else $error("ndb_snapshot_chk: drop with the queue full not counted");

  a_drop_lost_cause :
  assert property (drop_lost |-> $past(cascade && capture_drop && drop_full))
  else $error("ndb_snapshot_chk: lost drop counted without an overflow");

  // Shadow of the queue and the descriptor register, by index alone
  localparam int unsigned ShadowDepth = DropDepth + 1;

  index_t shadow[ShadowDepth];
  int unsigned shadow_count;
  logic take_dropped;

  assign take_dropped = valid && ready && dropped;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      shadow_count <= 0;
    end else begin
      automatic int unsigned count = shadow_count;
      if (take_dropped && count > 0) begin
        for (int position = 0; position < ShadowDepth - 1; position++) begin
          shadow[position] <= shadow[position+1];
        end
        count--;
      end
      if (drop_push && count < ShadowDepth) begin
        shadow[count] <= drop_index;
        count++;
      end
      shadow_count <= count;
    end
  end

  a_drop_shadow_bound :
  assert property (drop_push |-> shadow_count < ShadowDepth || take_dropped)
  else $error("ndb_snapshot_chk: more than %0d dropped snapshots on their way", ShadowDepth);

  a_dropped_expected :
  assert property (take_dropped |-> shadow_count > 0)
  else $error("ndb_snapshot_chk: dropped snapshot %0d that was never queued", index);

  a_dropped_in_order :
  assert property (take_dropped && shadow_count > 0 |-> index == shadow[0])
  else $error("ndb_snapshot_chk: dropped snapshot %0d where %0d is next", index, shadow[0]);

  // Buffer ownership
  a_capture_free :
  assert property (capture |-> !busy[capture_buffer] || release_buffer[capture_buffer])
  else $error("ndb_snapshot_chk: capture into buffer %0d owned by the engine", capture_buffer);

  a_desc_buffer_busy :
  assert property (valid && has_data |-> busy[buffer])
  else $error("ndb_snapshot_chk: descriptor for a buffer that is not filled");

  a_release_owned :
  assert property (release_buffer != '0 |-> (release_buffer & ~busy) == '0)
  else $error("ndb_snapshot_chk: release of a free buffer %b", release_buffer);

  for (genvar index_buffer = 0; index_buffer < 2; index_buffer++) begin : g_buffer
    a_buffer_stable :
    assert property (busy[index_buffer] && !release_buffer[index_buffer] |=> $stable(
        x[index_buffer]
    ))
    else $error("ndb_snapshot_chk: buffer %0d changed while owned", index_buffer);
  end

  // Page locks of waiting events. Each queued entry is read back here, so the
  // former's per-page counts are checked against the entries themselves. An
  // event that holds merged ones carries a mask of all their pages, and its
  // op has the page of the newest.
  typedef struct packed {
    index_t index;
    logic [NumBeam-1:0] event_valid;
    ectl_t [NumBeam-1:0] event_op;
    logic [NumBeam-1:0][1:0] event_pages;
  } drop_entry_t;

  drop_entry_t [DropDepth-1:0] entries;
  logic [NumBeam-1:0][1:0][DropCountWidth-1:0] entry_events;
  logic [NumBeam-1:0] entry_mask_ok;
  logic [NumBeam-1:0][1:0] waiting;
  logic both_pages;
  logic slot_merged;
  logic unused_index;

  assign entries = drop_queue;

  always_comb begin
    entry_events  = '0;
    entry_mask_ok = '1;
    unused_index  = 1'b0;
    for (int position = 0; position < DropDepth; position++) begin
      int unsigned place;
      place = (int'(drop_read) + position) % DropDepth;
      unused_index = unused_index ^ (^entries[position].index);
      for (int beam = 0; beam < NumBeam; beam++) begin
        if (position < int'(drop_count) && entries[place].event_valid[beam]
            && !entries[place].event_pages[beam][entries[place].event_op[beam].page]) begin
          entry_mask_ok[beam] = 1'b0;
        end
        for (int page = 0; page < 2; page++) begin
          if (position < int'(drop_count) && entries[place].event_valid[beam]
              && entries[place].event_pages[beam][page]) begin
            entry_events[beam][page] = entry_events[beam][page] + 1'b1;
          end
        end
      end
    end

    waiting = '0;
    both_pages = 1'b0;
    slot_merged = 1'b0;
    for (int beam = 0; beam < NumBeam; beam++) begin
      for (int page = 0; page < 2; page++) begin
        waiting[beam][page] = (slot_valid[beam] && slot_pages[beam][page])
            || entry_events[beam][page] != '0
            || (valid && event_valid[beam] && event_pages[beam][page]);
      end
      both_pages  = both_pages || pending_pages[beam] == 2'b11;
      slot_merged = slot_merged || (slot_valid[beam] && slot_pages[beam] == 2'b11);
    end
  end

  for (genvar beam = 0; beam < NumBeam; beam++) begin : g_beam
    // Mask of every waiting event holds its op's page, so it is never empty
    a_slot_pages :
    assert property (slot_valid[beam] |-> slot_pages[beam][slot_op[beam].page])
    else
      $error(
          "ndb_snapshot_chk: slot of beam %0d has pages %b for an event on page %0d",
          beam,
          slot_pages[beam],
          slot_op[beam].page
      );

    a_entry_pages :
    assert property (entry_mask_ok[beam])
    else
      $error("ndb_snapshot_chk: queued event of beam %0d without its own page in its mask", beam);

    a_desc_pages :
    assert property (valid && event_valid[beam] |-> event_pages[beam][event_op[beam].page])
    else
      $error(
          "ndb_snapshot_chk: descriptor of beam %0d has pages %b for an event on page %0d",
          beam,
          event_pages[beam],
          event_op[beam].page
      );

    for (genvar page = 0; page < 2; page++) begin : g_page
      a_queued_events :
      assert property (queued_events[beam][page] == entry_events[beam][page])
      else
        $error(
            "ndb_snapshot_chk: %0d queued events counted for beam %0d page %0d, %0d in the queue",
            queued_events[beam][page],
            beam,
            page,
            entry_events[beam][page]
        );

      a_event_locks_page :
      assert property (waiting[beam][page] |-> pending_pages[beam][page])
      else
        $error("ndb_snapshot_chk: waiting event leaves page %0d of beam %0d unlocked", page, beam);

      a_lock_has_event :
      assert property (pending_pages[beam][page] |-> waiting[beam][page])
      else
        $error("ndb_snapshot_chk: page %0d of beam %0d locked with no event waiting", page, beam);
    end
  end

  c_capture :
  cover property (capture);

  c_lone_event :
  cover property (valid && ready && !has_data);

  c_dropped :
  cover property (valid && ready && dropped);

  c_attached_event :
  cover property (valid && ready && has_data && event_valid != '0);

  c_both_busy :
  cover property (busy == 2'b11);

  c_drops_queued :
  cover property (drop_count >= DropCountWidth'(2));

  c_drop_event :
  cover property (take_dropped && event_valid != '0);

  c_drop_lost :
  cover property (drop_lost);

  c_both_pages_pending :
  cover property (both_pages);

  c_slot_merged_pages :
  cover property (slot_merged);

endmodule
