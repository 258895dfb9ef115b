// Snapshot former: decimated space-time snapshots and engine-control events
//
// The former compares the next snapshot index with each beat of the calibrated
// stream and, on a hit, copies x[4e+t] = z_e[n-t] from the last three beats
// into a free ping-pong buffer one clock later. Engine-control events wait in
// one slot per beam and leave attached to the next accepted snapshot, or alone
// when that snapshot is dropped or snapshots are off. Descriptors go to the
// engine in sample order, and a buffer stays busy until the engine releases it.
// In cascade roles a dropped snapshot also goes to the engine, as a descriptor
// without data that carries the events left before it, so that the engine can
// send its dropped records in order. Dropped snapshots that the engine cannot
// take yet wait in a queue, and a capture waits until it is empty.
module ndb_snapshot
  import ndb_pkg::*;
#(
    parameter int unsigned NumElem   = 16,
    parameter int unsigned NumBeam   = 4,
    parameter int unsigned DropDepth = 24
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic cascade,

    ndb_elem_if.sink in,

    input  adapt_cfg_t cfg,
    output logic       drop,
    output logic       drop_lost,

    ndb_snap_if.former snap,

    output logic [NumBeam-1:0][1:0] pending_pages
);

  localparam int unsigned Entries = NumElem * StTaps;
  localparam int unsigned SampleWidth = 2 * CalWidth;
  localparam logic [15:0] MinInterval = 16'd8;
  localparam int unsigned DropPtrWidth = $clog2(DropDepth);
  localparam int unsigned DropCountWidth = $clog2(DropDepth + 1);

  typedef logic [NumElem-1:0][SampleWidth-1:0] samples_t;

  // Same composition as the engine applies to two events in a row
  function automatic ectl_t compose(input logic earlier_clear_wa, input run_e earlier_run,
                                    input ectl_t later);
    ectl_t result;
    result.page = later.page;
    result.clear_wa = earlier_clear_wa | later.clear_wa;
    unique case (later.run)
      RUN_KEEP: result.run = earlier_run;
      RUN_THAW: result.run = RUN_THAW;
      RUN_FREEZE:
      result.run = (earlier_run == RUN_THAW || earlier_run == RUN_RSVD) ? RUN_RSVD : RUN_FREEZE;
      default: result.run = RUN_RSVD;
    endcase
    return result;
  endfunction

  // Next snapshot index, carried from the low to the high half one clock
  // later. Compares are blocked for the clock after every change.
  logic [31:0] next_low;
  logic [31:0] next_high;
  logic next_carry;
  logic settle;
  logic [16:0] step;
  logic hit_now;
  logic lt_high_q;
  logic eq_high_q;
  logic lt_low_q;
  logic compare_ok_q;
  logic passed;

  assign step = {(cfg.snap_interval < MinInterval) ? MinInterval : cfg.snap_interval, 1'b0};
  assign hit_now = cfg.snap_en && !settle && !soft_rst
      && {next_high, next_low[31:1]} == in.index[63:1];
  assign passed = compare_ok_q && !settle && cfg.snap_en && (lt_high_q || (eq_high_q && lt_low_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_low     <= '0;
      next_high    <= '0;
      next_carry   <= 1'b0;
      settle       <= 1'b1;
      compare_ok_q <= 1'b0;
    end else if (cfg.snap_next_write) begin
      next_low     <= cfg.snap_next[31:0];
      next_high    <= cfg.snap_next[63:32];
      next_carry   <= 1'b0;
      settle       <= 1'b1;
      compare_ok_q <= 1'b0;
    end else begin
      next_high    <= next_high + 32'(next_carry);
      next_carry   <= 1'b0;
      settle       <= 1'b0;
      compare_ok_q <= !settle;
      if (hit_now || passed) begin
        {next_carry, next_low} <= 33'(next_low) + 33'(step);
        settle <= 1'b1;
        compare_ok_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    lt_high_q <= next_high < in.index[63:32];
    eq_high_q <= next_high == in.index[63:32];
    lt_low_q  <= next_low[31:1] < in.index[31:1];
  end

  // Beat history: hist_1 is the beat of the compare, hist_2 the one before,
  // and hist_3 keeps sample 1 of the beat before that
  samples_t [SamplesPerClk-1:0] hist_1;
  samples_t [SamplesPerClk-1:0] hist_2;
  samples_t hist_3;
  logic valid_q;
  index_t index_q;
  logic hit_q;
  logic hit_sample_q;
  index_t hit_index_q;
  logic [SamplesPerClk-1:0][NumBeam-1:0] event_q;
  ectl_t [NumBeam-1:0] event_op_q;

  always_ff @(posedge clk) begin
    hist_1       <= in.data;
    hist_2       <= hist_1;
    hist_3       <= hist_2[1];
    valid_q      <= in.valid;
    index_q      <= in.index;
    hit_sample_q <= next_low[0];
    hit_index_q  <= {next_high, next_low};
    event_op_q   <= in.engine_op;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      hit_q   <= 1'b0;
      event_q <= '0;
    end else begin
      hit_q   <= hit_now;
      event_q <= in.ev_engine;
    end
  end

  // Capture decision
  logic [1:0] busy;
  logic [1:0] free;
  logic desc_free;
  logic capture;
  logic capture_drop;
  logic capture_buffer;

  assign free = ~busy | snap.release_buffer;
  assign desc_free = !snap.valid || snap.ready;

  // Dropped snapshots still waiting for the descriptor channel go ahead of
  // the next capture and of lone events, which keeps the descriptors in
  // sample order
  logic drop_empty;
  logic drop_full;
  logic drop_push;
  logic send_drop;
  logic lone_free;

  assign capture = hit_q && valid_q && (free != '0) && desc_free && drop_empty;
  assign capture_drop = hit_q && !capture;
  assign capture_buffer = !free[0];
  assign drop_push = cascade && capture_drop && !drop_full;
  // A drop pushed in this clock goes ahead of any lone event, although the
  // queue still reads empty
  assign lone_free = desc_free && drop_empty && !drop_push;

  // Event slots
  logic [NumBeam-1:0] slot_valid;
  logic [NumBeam-1:0] slot_lone;
  ectl_t [NumBeam-1:0] slot_op;
  logic [NumBeam-1:0][1:0] slot_pages;

  logic [NumBeam-1:0] slot_valid_next;
  logic [NumBeam-1:0] slot_lone_next;
  ectl_t [NumBeam-1:0] slot_op_next;
  logic [NumBeam-1:0][1:0] slot_pages_next;
  logic [NumBeam-1:0] attach_valid;
  ectl_t [NumBeam-1:0] attach_op;
  logic [NumBeam-1:0][1:0] attach_pages;
  logic [NumBeam-1:0] displaced;
  logic [NumBeam-1:0] lone_valid;
  ectl_t [NumBeam-1:0] lone_op;
  logic [NumBeam-1:0][1:0] lone_pages;
  logic send_lone;

  always_comb begin
    for (int beam = 0; beam < NumBeam; beam++) begin
      logic arrived;
      logic early;
      logic [1:0] arrived_page;
      arrived               = event_q[0][beam] || event_q[1][beam];
      arrived_page          = event_op_q[beam].page ? 2'b10 : 2'b01;
      // An event on sample 1 comes after a snapshot on sample 0 of its beat
      early                 = arrived && (event_q[0][beam] || hit_sample_q);

      attach_valid[beam]    = 1'b0;
      attach_op[beam]       = event_op_q[beam];
      attach_pages[beam]    = arrived_page;
      displaced[beam]       = 1'b0;
      lone_op[beam]         = slot_op[beam];
      lone_pages[beam]      = slot_pages[beam];
      slot_valid_next[beam] = slot_valid[beam];
      slot_lone_next[beam]  = slot_lone[beam];
      slot_op_next[beam]    = slot_op[beam];
      slot_pages_next[beam] = slot_pages[beam];

      if (capture || drop_push) begin
        // Both go with the snapshot, the same as sending the older one alone just before it
        attach_valid[beam] = slot_valid[beam] || early;
        if (slot_valid[beam] && early) begin
          attach_op[beam]    = compose(slot_op[beam].clear_wa, slot_op[beam].run, event_op_q[beam]);
          attach_pages[beam] = slot_pages[beam] | arrived_page;
        end else if (slot_valid[beam]) begin
          attach_op[beam]    = slot_op[beam];
          attach_pages[beam] = slot_pages[beam];
        end
        slot_valid_next[beam] = arrived && !early;
        slot_lone_next[beam]  = 1'b0;
        slot_op_next[beam]    = event_op_q[beam];
        slot_pages_next[beam] = arrived_page;
      end else if (slot_valid[beam] && arrived && lone_free) begin
        // A second event sends the first one alone
        displaced[beam]       = 1'b1;
        slot_op_next[beam]    = event_op_q[beam];
        slot_pages_next[beam] = arrived_page;
        slot_lone_next[beam]  = capture_drop && early;
      end else begin
        // With the channel busy the two are combined, which has the same effect
        if (slot_valid[beam] && arrived) begin
          slot_op_next[beam] = compose(slot_op[beam].clear_wa, slot_op[beam].run, event_op_q[beam]);
          slot_pages_next[beam] = slot_pages[beam] | arrived_page;
        end else if (arrived) begin
          slot_op_next[beam]    = event_op_q[beam];
          slot_pages_next[beam] = arrived_page;
          slot_lone_next[beam]  = 1'b0;
        end
        slot_valid_next[beam] = slot_valid[beam] || arrived;
        if (capture_drop && (slot_valid[beam] || early)) begin
          slot_lone_next[beam] = 1'b1;
        end
      end

      if (!cfg.snap_en) begin
        slot_lone_next[beam] = slot_valid_next[beam];
      end

      lone_valid[beam] = displaced[beam] || (slot_valid_next[beam] && slot_lone_next[beam]);
      if (!displaced[beam]) begin
        lone_op[beam]    = slot_op_next[beam];
        lone_pages[beam] = slot_pages_next[beam];
      end
    end

    send_lone = !capture && lone_free && (lone_valid != '0);
  end

  // Dropped snapshot queue, cascade roles only. Each entry keeps its index
  // and the events attached to it.
  typedef struct packed {
    index_t index;
    logic [NumBeam-1:0] event_valid;
    ectl_t [NumBeam-1:0] event_op;
    logic [NumBeam-1:0][1:0] event_pages;
  } drop_entry_t;

  drop_entry_t [DropDepth-1:0] drop_queue;
  logic [DropPtrWidth-1:0] drop_write;
  logic [DropPtrWidth-1:0] drop_read;
  logic [DropCountWidth-1:0] drop_count;
  drop_entry_t drop_head;

  assign drop_empty = drop_count == '0;
  assign drop_full = drop_count == DropCountWidth'(DropDepth);
  assign drop_head = drop_queue[drop_read];
  assign send_drop = !drop_empty && desc_free;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      drop_write <= '0;
      drop_read  <= '0;
      drop_count <= '0;
    end else begin
      if (drop_push) begin
        drop_write <= (drop_write == DropPtrWidth'(DropDepth - 1)) ? '0 : drop_write + 1'b1;
      end
      if (send_drop) begin
        drop_read <= (drop_read == DropPtrWidth'(DropDepth - 1)) ? '0 : drop_read + 1'b1;
      end
      drop_count <= drop_count + DropCountWidth'(drop_push) - DropCountWidth'(send_drop);
    end
  end

  always_ff @(posedge clk) begin
    if (drop_push) begin
      drop_queue[drop_write] <= '{
          index: hit_index_q,
          event_valid: attach_valid,
          event_op: attach_op,
          event_pages: attach_pages
      };
    end
  end

  // Events per beam and page waiting in the queue
  logic [NumBeam-1:0][1:0][DropCountWidth-1:0] queued_events;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      queued_events <= '0;
    end else begin
      for (int beam = 0; beam < NumBeam; beam++) begin
        for (int page = 0; page < 2; page++) begin
          queued_events[beam][page] <= queued_events[beam][page]
              + DropCountWidth'(drop_push && attach_valid[beam] && attach_pages[beam][page])
              - DropCountWidth'(send_drop && drop_head.event_valid[beam]
                                && drop_head.event_pages[beam][page]);
        end
      end
    end
  end

  // A drop that finds the queue full gets no descriptor. Its events stay in
  // the slots and leave with a later descriptor.
  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      drop_lost <= 1'b0;
    end else begin
      drop_lost <= cascade && capture_drop && drop_full;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      slot_valid <= '0;
      slot_lone  <= '0;
    end else if (send_lone) begin
      slot_valid <= slot_valid_next & ~(lone_valid & ~displaced);
      slot_lone  <= slot_lone_next & ~(lone_valid & ~displaced);
    end else begin
      slot_valid <= slot_valid_next;
      slot_lone  <= slot_lone_next;
    end
  end

  always_ff @(posedge clk) begin
    slot_op    <= slot_op_next;
    slot_pages <= slot_pages_next;
  end

  // Buffers
  logic [1:0][Entries-1:0][SampleWidth-1:0] buffers;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      busy <= '0;
    end else begin
      busy <= busy & ~snap.release_buffer;
      if (capture) begin
        busy[capture_buffer] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      for (int elem = 0; elem < NumElem; elem++) begin
        if (hit_sample_q) begin
          buffers[capture_buffer][4*elem+0] <= hist_1[1][elem];
          buffers[capture_buffer][4*elem+1] <= hist_1[0][elem];
          buffers[capture_buffer][4*elem+2] <= hist_2[1][elem];
          buffers[capture_buffer][4*elem+3] <= hist_2[0][elem];
        end else begin
          buffers[capture_buffer][4*elem+0] <= hist_1[0][elem];
          buffers[capture_buffer][4*elem+1] <= hist_2[1][elem];
          buffers[capture_buffer][4*elem+2] <= hist_2[0][elem];
          buffers[capture_buffer][4*elem+3] <= hist_3[elem];
        end
      end
    end
  end

  assign snap.x = buffers;

  // Descriptor
  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      snap.valid <= 1'b0;
    end else if (capture || send_lone || send_drop) begin
      snap.valid <= 1'b1;
    end else if (snap.ready) begin
      snap.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      snap.has_data    <= 1'b1;
      snap.dropped     <= 1'b0;
      snap.buffer      <= capture_buffer;
      snap.index       <= hit_index_q;
      snap.event_valid <= attach_valid;
      snap.event_op    <= attach_op;
      snap.event_pages <= attach_pages;
    end else if (send_lone) begin
      snap.has_data    <= 1'b0;
      snap.dropped     <= 1'b0;
      snap.buffer      <= 1'b0;
      snap.index       <= index_q;
      snap.event_valid <= lone_valid;
      snap.event_op    <= lone_op;
      snap.event_pages <= lone_pages;
    end else if (send_drop) begin
      snap.has_data    <= 1'b0;
      snap.dropped     <= 1'b1;
      snap.buffer      <= 1'b0;
      snap.index       <= drop_head.index;
      snap.event_valid <= drop_head.event_valid;
      snap.event_op    <= drop_head.event_op;
      snap.event_pages <= drop_head.event_pages;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      drop <= 1'b0;
    end else begin
      drop <= capture_drop;
    end
  end

  // Pages of every event not yet taken by the engine. A beam can have an
  // event in its slot, others in the drop queue and one in the descriptor at
  // once, and each locks its own page. Events merged into one keep the
  // pages of all of them.
  always_comb begin
    for (int beam = 0; beam < NumBeam; beam++) begin
      for (int page = 0; page < 2; page++) begin
        pending_pages[beam][page] = (slot_valid[beam] && slot_pages[beam][page])
            || queued_events[beam][page] != '0
            || (snap.valid && snap.event_valid[beam] && snap.event_pages[beam][page]);
      end
    end
  end

  logic unused_in;
  assign unused_in = ^{in.frame, in.overrange, in.ev_bank, in.ev_eq, in.ev_mask, in.ev_capture,
                       cfg.traj_per_update, cfg.beam};

endmodule
