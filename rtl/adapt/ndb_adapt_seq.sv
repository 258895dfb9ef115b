// Pass sequencer of the adaptation engine
//
// Descriptors from the snapshot former are queued, and each snapshot gives one
// pass to every unfrozen beam in beam order. A pass streams the beam's page,
// words 0 to L, one per clock, followed by one idle RAM clock. The page words
// go to the MAC array and the commit path, and each pass's context goes to the
// NLMS tail. Engine-control events wait until every earlier pass, commit and
// guard pass is finished, and only then change a beam's state.
//
// In cascade roles every beam of a snapshot gets a contribution record in beam
// order: a pass, or a frozen, dropped or trip-request record. A pass uses the
// u buffer of its beam and keeps the beam busy until its update record is
// written back, released or given up. The other records need no update.
module ndb_adapt_seq
  import ndb_pkg::*;
  import ndb_adapt_pkg::*;
#(
    parameter  int unsigned NumElem   = 16,
    parameter  int unsigned NumBeam   = 4,
    parameter  int unsigned Slots     = 2,
    localparam int unsigned Entries   = NumElem * StTaps,
    localparam int unsigned SlotWidth = $clog2(Slots)
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic cascade,

    input adapt_cfg_t cfg,

    ndb_snap_if.engine snap,

    // Page store read port, data one clock after rd_en
    output logic                                rd_en,
    output logic [        1:0]                  rd_beam,
    output logic                                rd_page,
    output logic [        5:0]                  rd_word,
    input  logic [Entries-1:0][2*CoefWidth-1:0] rd_data,

    ndb_page_if.engine page,

    // Commit path, one report per pass
    input logic       commit_done,
    input logic [1:0] commit_done_beam,
    input logic       commit_done_guard,
    input logic       commit_idle,

    output logic   [NumBeam-1:0]       frozen,
    output logic   [NumBeam-1:0]       page_sel,
    output logic   [NumBeam-1:0]       tripped,
    output logic   [NumBeam-1:0]       acquiring,
    output logic   [NumBeam-1:0][ 1:0] page_held,
    output logic   [NumBeam-1:0]       trip_pulse,
    output index_t [NumBeam-1:0]       pass_index,
    output logic   [NumBeam-1:0][31:0] pass_count,

    // Page words and samples to the MAC array
    output logic                                     mac_in_valid,
    output logic                                     mac_in_first,
    output logic                                     mac_in_last,
    output logic    [SlotWidth-1:0]                  mac_in_slot,
    output logic    [          5:0]                  mac_in_word,
    output cplx24_t                                  mac_in_wa,
    output logic    [  Entries-1:0][2*CoefWidth-1:0] mac_in_word_data,
    output logic    [  Entries-1:0][ 2*CalWidth-1:0] mac_in_sample,

    // Pass context and wa reads to the tail, its reports back
    output logic                    tail_ctx_write,
    output logic    [SlotWidth-1:0] tail_ctx_slot,
    output logic    [          1:0] tail_ctx_beam,
    output logic    [          5:0] tail_ctx_num_aux,
    output logic    [          3:0] tail_ctx_mu,
    output logic    [          4:0] tail_ctx_leak,
    output logic    [          3:0] tail_ctx_smooth,
    output logic                    tail_ctx_reload,
    output logic    [         31:0] tail_ctx_delta,
    output logic    [         31:0] tail_ctx_guard,
    output logic    [          1:0] tail_rd_beam,
    output logic    [          5:0] tail_rd_entry,
    input  cplx24_t                 tail_rd_wa,
    output logic    [  NumBeam-1:0] tail_clear_wa,
    input  logic    [    Slots-1:0] tail_slot_release,
    input  logic                    tail_done_valid,
    input  logic    [          1:0] tail_done_beam,
    input  logic                    tail_done_trip,

    // Contribution records in key order
    output logic             rec_push,
    output rec_kind_e        rec_kind,
    output logic      [ 1:0] rec_beam,
    output logic      [27:0] rec_snap,
    output logic      [ 7:0] rec_applied,
    output logic             rec_frozen,
    input  logic             rec_ready,

    // Held passes released or applied at their apply index, and trips there
    input logic [NumBeam-1:0] hold_release,
    input logic [NumBeam-1:0] hold_applied,
    input logic [NumBeam-1:0] hold_trip,

    // Decision state of the last chip
    input  logic               dec_taken,
    input  logic [        1:0] dec_beam,
    input  logic               dec_step,
    output logic [NumBeam-1:0] dec_reload,
    output logic [NumBeam-1:0] dec_commit_due,
    output logic [NumBeam-1:0] dec_acquiring
);

  localparam int unsigned MaxAux = Entries - 1;
  localparam int unsigned BeamIndexWidth = (NumBeam > 1) ? $clog2(NumBeam) : 1;

  // Two events for one beam with nothing in between, applied as one. A thaw
  // followed by a freeze travels as RUN_RSVD, which the schedule never issues.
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

  function automatic logic [5:0] clamp_aux(input logic [5:0] num_aux);
    if (num_aux == '0) return 6'd1;
    if (32'(num_aux) > MaxAux) return 6'(MaxAux);
    return num_aux;
  endfunction

  // Descriptor queue
  typedef struct packed {
    logic dropped;
    logic buffer;
    index_t index;
    logic [NumBeam-1:0] ev_valid;
    ectl_t [NumBeam-1:0] ev_op;
    logic [NumBeam-1:0][1:0] ev_pages;
  } item_t;

  item_t [1:0] items;
  logic [1:0] item_count;
  logic [NumBeam-1:0] loose_valid;
  ectl_t [NumBeam-1:0] loose_op;
  logic [NumBeam-1:0][1:0] loose_pages;

  logic cur_active;
  logic cur_has_data;
  logic cur_dropped;
  logic cur_buffer;
  index_t cur_index;
  logic [NumBeam-1:0] cur_ev_valid;
  ectl_t [NumBeam-1:0] cur_ev_op;
  logic [NumBeam-1:0][1:0] cur_ev_pages;

  logic accept;
  assign snap.ready = rst_n && !soft_rst && ((!snap.has_data && !snap.dropped) || item_count < 2'd2);
  assign accept = snap.valid && snap.ready;

  // Sequencer
  typedef enum logic [2:0] {
    SeqIdle,
    SeqDrain,
    SeqPick,
    SeqRead,
    SeqGap
  } seq_state_e;

  seq_state_e state;
  seq_state_e gap_return;
  logic [2:0] beam_ptr;
  logic next_slot;
  logic [1:0] slot_busy;
  logic [NumBeam-1:0] busy;
  logic [NumBeam-1:0] guard_req;
  logic [NumBeam-1:0] marked;
  logic [NumBeam-1:0][7:0] applied;
  logic [NumBeam-1:0] commit_due;
  logic [NumBeam-1:0] reload_mark;
  logic [NumBeam-1:0] acquiring_now;
  logic [5:0] pass_last;

  // Issue registers, what the RAM reads this clock
  logic iss_valid;
  logic [1:0] iss_beam;
  logic iss_page;
  logic [5:0] iss_word;
  logic iss_first;
  logic iss_last;
  logic iss_commit;
  logic iss_guard;
  logic [SlotWidth-1:0] iss_slot;
  logic iss_buffer;

  // Guard pass choice, lowest beam first
  logic guard_any;
  logic [1:0] guard_beam;

  always_comb begin
    guard_any  = 1'b0;
    guard_beam = '0;
    for (int beam = NumBeam - 1; beam >= 0; beam--) begin
      if (guard_req[beam]) begin
        guard_any  = 1'b1;
        guard_beam = 2'(beam);
      end
    end
  end

  // Next unfrozen beam of the snapshot, next beam in cascade roles
  logic pick_any;
  logic [1:0] pick_beam;

  always_comb begin
    pick_any  = 1'b0;
    pick_beam = '0;
    for (int beam = NumBeam - 1; beam >= 0; beam--) begin
      if ((cascade || !frozen[beam]) && 3'(beam) >= beam_ptr) begin
        pick_any  = 1'b1;
        pick_beam = 2'(beam);
      end
    end
  end

  logic all_idle;
  assign all_idle = (busy == '0) && (guard_req == '0) && commit_idle;

  logic start_guard;
  logic start_pass;
  logic skip_beam;
  logic pick_skip;
  logic take_item;
  logic take_loose;
  logic apply_events;
  logic finish_snapshot;

  always_comb begin
    start_guard = 1'b0;
    start_pass = 1'b0;
    skip_beam = 1'b0;
    take_item = 1'b0;
    take_loose = 1'b0;
    apply_events = 1'b0;
    finish_snapshot = 1'b0;
    unique case (state)
      SeqIdle: begin
        if (guard_any) begin
          start_guard = 1'b1;
        end else if (item_count != '0) begin
          take_item = 1'b1;
        end else if (loose_valid != '0) begin
          take_loose = 1'b1;
        end
      end
      SeqDrain: begin
        if (guard_any) begin
          start_guard = 1'b1;
        end else if (all_idle) begin
          apply_events = 1'b1;
        end
      end
      SeqPick: begin
        if (guard_any) begin
          start_guard = 1'b1;
        end else if (!pick_any) begin
          finish_snapshot = 1'b1;
        end else if (cascade) begin
          // Only a pass waits for the beam's previous update, and the kind
          // is decided again once it ends, because a trip can freeze the beam.
          // A freeze is applied only to an idle beam, so a frozen record's
          // state is final without the wait.
          if (rec_ready && (!busy[BeamIndexWidth'(pick_beam)] || pick_skip)) begin
            skip_beam  = pick_skip;
            start_pass = !pick_skip;
          end
        end else if (!busy[BeamIndexWidth'(pick_beam)] && !slot_busy[next_slot]) begin
          start_pass = 1'b1;
        end
      end
      default: ;
    endcase
  end

  beam_adapt_cfg_t pick_cfg;
  logic pick_acquiring;
  assign pick_cfg = cfg.beam[pick_beam];
  assign pick_acquiring = acquiring_now[BeamIndexWidth'(pick_beam)];

  // A dropped snapshot, a frozen beam or a beam marked by a reset sends its
  // record without a pass
  assign pick_skip = cur_dropped || frozen[BeamIndexWidth'(pick_beam)]
      || marked[BeamIndexWidth'(pick_beam)];

  // Snapshot timing and swap mode belong to the former and the commit path
  logic unused_cfg;
  assign unused_cfg = ^{cfg.snap_en, cfg.traj_per_update, cfg.snap_interval, cfg.snap_next,
                        cfg.snap_next_write, pick_cfg.commit_period, pick_cfg.auto_swap,
                        pick_cfg.acq_len};

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      state          <= SeqIdle;
      gap_return     <= SeqIdle;
      beam_ptr       <= '0;
      next_slot      <= 1'b0;
      slot_busy      <= '0;
      item_count     <= '0;
      loose_valid    <= '0;
      cur_active     <= 1'b0;
      cur_dropped    <= 1'b0;
      cur_ev_valid   <= '0;
      iss_valid      <= 1'b0;
      tail_ctx_write <= 1'b0;
      rec_push       <= 1'b0;
    end else begin
      tail_ctx_write <= 1'b0;
      rec_push       <= 1'b0;

      // Queue, taking the head before this clock's descriptor joins
      begin
        logic [1:0] count;
        logic [NumBeam-1:0] loose_now;
        ectl_t [NumBeam-1:0] loose_now_op;
        logic [NumBeam-1:0][1:0] loose_now_pages;
        count = item_count;
        loose_now = loose_valid;
        loose_now_op = loose_op;
        loose_now_pages = loose_pages;
        if (take_item) begin
          items[0] <= items[1];
          count = count - 1'b1;
        end
        if (take_loose) begin
          loose_now = '0;
        end
        if (accept) begin
          if (snap.has_data || (cascade && snap.dropped)) begin
            item_t item;
            item.dropped = !snap.has_data;
            item.buffer  = snap.buffer;
            item.index   = snap.index;
            for (int beam = 0; beam < NumBeam; beam++) begin
              item.ev_valid[beam] = loose_now[beam] || snap.event_valid[beam];
              if (loose_now[beam] && snap.event_valid[beam]) begin
                item.ev_op[beam] = compose(loose_now_op[beam].clear_wa, loose_now_op[beam].run,
                                           snap.event_op[beam]);
                item.ev_pages[beam] = loose_now_pages[beam] | snap.event_pages[beam];
              end else if (loose_now[beam]) begin
                item.ev_op[beam]    = loose_now_op[beam];
                item.ev_pages[beam] = loose_now_pages[beam];
              end else begin
                item.ev_op[beam]    = snap.event_op[beam];
                item.ev_pages[beam] = snap.event_pages[beam];
              end
            end
            items[count[0]] <= item;
            count = count + 1'b1;
            loose_now = '0;
          end else begin
            for (int beam = 0; beam < NumBeam; beam++) begin
              if (snap.event_valid[beam]) begin
                loose_now_op[beam] = loose_now[beam] ?
                    compose(loose_now_op[beam].clear_wa, loose_now_op[beam].run,
                            snap.event_op[beam]) : snap.event_op[beam];
                loose_now_pages[beam] = loose_now[beam] ?
                    loose_now_pages[beam] | snap.event_pages[beam] : snap.event_pages[beam];
                loose_now[beam] = 1'b1;
              end
            end
          end
        end
        item_count  <= count;
        loose_valid <= loose_now;
        loose_op    <= loose_now_op;
        loose_pages <= loose_now_pages;
      end

      if (take_item) begin
        cur_active   <= 1'b1;
        cur_has_data <= !items[0].dropped;
        cur_dropped  <= items[0].dropped;
        cur_buffer   <= items[0].buffer;
        cur_index    <= items[0].index;
        cur_ev_valid <= items[0].ev_valid;
        cur_ev_op    <= items[0].ev_op;
        cur_ev_pages <= items[0].ev_pages;
        beam_ptr     <= '0;
        state        <= (items[0].ev_valid != '0) ? SeqDrain : SeqPick;
      end else if (take_loose) begin
        cur_active   <= 1'b1;
        cur_has_data <= 1'b0;
        cur_dropped  <= 1'b0;
        cur_ev_valid <= loose_valid;
        cur_ev_op    <= loose_op;
        cur_ev_pages <= loose_pages;
        state        <= SeqDrain;
      end

      if (apply_events) begin
        cur_ev_valid <= '0;
        beam_ptr     <= '0;
        if (cur_has_data || cur_dropped) begin
          state <= SeqPick;
        end else begin
          cur_active <= 1'b0;
          state      <= SeqIdle;
        end
      end

      if (finish_snapshot) begin
        cur_active  <= 1'b0;
        cur_dropped <= 1'b0;
        state       <= SeqIdle;
      end

      // Contribution records
      if (skip_beam || start_pass) begin
        rec_push    <= cascade;
        rec_beam    <= pick_beam;
        rec_snap    <= cur_index[27:0];
        rec_applied <= applied[BeamIndexWidth'(pick_beam)];
        rec_frozen  <= frozen[BeamIndexWidth'(pick_beam)];
        if (start_pass) begin
          rec_kind <= KindPass;
        end else if (marked[BeamIndexWidth'(pick_beam)]) begin
          rec_kind <= KindFault;
        end else if (cur_dropped) begin
          rec_kind    <= KindDropped;
          rec_applied <= '0;
          rec_frozen  <= 1'b0;
        end else begin
          rec_kind <= KindFrozen;
        end
      end
      if (skip_beam) begin
        beam_ptr <= 3'(pick_beam) + 3'd1;
      end

      // Slot credits
      for (int slot = 0; slot < 2; slot++) begin
        if (tail_slot_release[slot]) begin
          slot_busy[slot] <= 1'b0;
        end
      end

      // Pass issue
      iss_valid <= 1'b0;
      if (start_guard) begin
        iss_valid  <= 1'b1;
        iss_beam   <= guard_beam;
        iss_page   <= page_sel[BeamIndexWidth'(guard_beam)];
        iss_word   <= '0;
        iss_first  <= 1'b1;
        iss_last   <= 1'b1;
        iss_commit <= 1'b1;
        iss_guard  <= 1'b1;
        gap_return <= state;
        state      <= SeqGap;
      end else if (start_pass) begin
        iss_valid  <= 1'b1;
        iss_beam   <= pick_beam;
        iss_page   <= page_sel[BeamIndexWidth'(pick_beam)];
        iss_word   <= '0;
        iss_first  <= 1'b1;
        iss_last   <= 1'b0;
        iss_guard  <= 1'b0;
        iss_buffer <= cur_buffer;
        pass_last  <= clamp_aux(pick_cfg.num_aux);
        beam_ptr   <= 3'(pick_beam) + 3'd1;
        gap_return <= SeqPick;
        state      <= SeqRead;

        // In cascade roles the pass holds the u buffer of its beam, and its
        // commit waits for the update record
        if (cascade) begin
          iss_commit    <= 1'b0;
          iss_slot      <= SlotWidth'(pick_beam);
          tail_ctx_slot <= SlotWidth'(pick_beam);
        end else begin
          iss_commit           <= commit_due[BeamIndexWidth'(pick_beam)];
          iss_slot             <= SlotWidth'(next_slot);
          tail_ctx_slot        <= SlotWidth'(next_slot);
          next_slot            <= !next_slot;
          slot_busy[next_slot] <= 1'b1;
        end

        tail_ctx_write   <= 1'b1;
        tail_ctx_beam    <= pick_beam;
        tail_ctx_num_aux <= clamp_aux(pick_cfg.num_aux);
        tail_ctx_mu      <= pick_acquiring ? pick_cfg.acq_mu : pick_cfg.trk_mu;
        tail_ctx_leak    <= pick_acquiring ? pick_cfg.acq_leak : pick_cfg.trk_leak;
        tail_ctx_smooth  <= pick_cfg.smooth;
        tail_ctx_reload  <= reload_mark[BeamIndexWidth'(pick_beam)];
        tail_ctx_delta   <= pick_cfg.delta;
        tail_ctx_guard   <= pick_cfg.guard;
      end else if (state == SeqRead) begin
        iss_valid <= 1'b1;
        iss_word  <= iss_word + 1'b1;
        iss_first <= 1'b0;
        iss_last  <= (iss_word + 1'b1) == pass_last;
        if ((iss_word + 1'b1) == pass_last) begin
          state <= SeqGap;
        end
      end else if (state == SeqGap) begin
        state <= gap_return;
      end
    end
  end

  // Per-beam state

  ndb_adapt_beams #(
      .NumBeam(NumBeam)
  ) u_beams (
      .clk              (clk),
      .rst_n            (rst_n),
      .soft_rst         (soft_rst),
      .cascade          (cascade),
      .cfg              (cfg),
      .start_pass       (start_pass),
      .pick_beam        (pick_beam),
      .cur_index        (cur_index),
      .start_guard      (start_guard),
      .guard_beam       (guard_beam),
      .apply_events     (apply_events),
      .cur_ev_valid     (cur_ev_valid),
      .cur_ev_op        (cur_ev_op),
      .tail_done_valid  (tail_done_valid),
      .tail_done_beam   (tail_done_beam),
      .tail_done_trip   (tail_done_trip),
      .commit_done      (commit_done),
      .commit_done_beam (commit_done_beam),
      .commit_done_guard(commit_done_guard),
      .hold_release     (hold_release),
      .hold_applied     (hold_applied),
      .hold_trip        (hold_trip),
      .dec_taken        (dec_taken),
      .dec_beam         (dec_beam),
      .dec_step         (dec_step),
      .frozen           (frozen),
      .page_sel         (page_sel),
      .tripped          (tripped),
      .acquiring        (acquiring),
      .trip_pulse       (trip_pulse),
      .pass_index       (pass_index),
      .pass_count       (pass_count),
      .busy             (busy),
      .guard_req        (guard_req),
      .marked           (marked),
      .applied          (applied),
      .commit_due       (commit_due),
      .reload_mark      (reload_mark),
      .acquiring_now    (acquiring_now)
  );

  assign dec_reload     = reload_mark;
  assign dec_commit_due = commit_due;
  assign dec_acquiring  = acquiring_now;

  always_comb begin
    for (int beam = 0; beam < NumBeam; beam++) begin
      tail_clear_wa[beam] = apply_events && cur_ev_valid[beam] && cur_ev_op[beam].clear_wa;
    end
  end

  // Pages that events still to be applied select, merged ones included
  logic [NumBeam-1:0][1:0] waiting_pages;
  logic [NumBeam-1:0][1:0] cleared_pages;

  always_comb begin
    waiting_pages = '0;
    for (int beam = 0; beam < NumBeam; beam++) begin
      if (cur_active && cur_ev_valid[beam]) begin
        waiting_pages[beam] |= cur_ev_pages[beam];
      end
      if (loose_valid[beam]) begin
        waiting_pages[beam] |= loose_pages[beam];
      end
      for (int item = 0; item < 2; item++) begin
        if (2'(item) < item_count && items[item].ev_valid[beam]) begin
          waiting_pages[beam] |= items[item].ev_pages[beam];
        end
      end
    end
  end

  // A soft reset clears the events at the end of its first clock, but their
  // pages stay locked through the clock after it, as the former's do
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cleared_pages <= '0;
    end else begin
      cleared_pages <= soft_rst ? waiting_pages : '0;
    end
  end

  assign page_held = waiting_pages | cleared_pages;

  // Buffer release once the last word of the snapshot has been multiplied
  logic [1:0] release_valid;
  logic [1:0] release_buffer_q;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      release_valid <= '0;
      snap.release_buffer <= '0;
    end else begin
      release_valid <= {release_valid[0], finish_snapshot && cur_has_data};
      snap.release_buffer <= '0;
      if (release_valid[1]) begin
        snap.release_buffer[release_buffer_q[1]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    release_buffer_q <= {release_buffer_q[0], cur_buffer};
  end

  // RAM read
  assign rd_en   = iss_valid;
  assign rd_beam = iss_beam;
  assign rd_page = iss_page;
  assign rd_word = iss_word;

  // Word stage, RAM data registered once more
  typedef struct packed {
    logic [1:0] beam;
    logic [5:0] word;
    logic first;
    logic last;
    logic commit;
    logic guard;
    logic [SlotWidth-1:0] slot;
    logic buffer;
  } word_tag_t;

  word_tag_t iss_tag;
  word_tag_t read_tag;
  word_tag_t word_tag;
  logic read_valid;
  logic word_valid;
  logic [Entries-1:0][2*CoefWidth-1:0] word_data;

  assign iss_tag = '{
          beam: iss_beam,
          word: iss_word,
          first: iss_first,
          last: iss_last,
          commit: iss_commit,
          guard: iss_guard,
          slot: iss_slot,
          buffer: iss_buffer
      };

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      read_valid <= 1'b0;
      word_valid <= 1'b0;
    end else begin
      read_valid <= iss_valid;
      word_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    read_tag <= iss_tag;
    word_tag <= read_tag;
    if (read_valid) begin
      word_data <= rd_data;
    end
  end

  // wa entry for the word, from the tail two clocks after the issue
  cplx24_t word_wa;
  assign word_wa          = (word_tag.first || word_tag.guard) ? '0 : tail_rd_wa;

  assign page.valid       = word_valid;
  assign page.beam        = word_tag.beam;
  assign page.word_index  = word_tag.word;
  assign page.first       = word_tag.first;
  assign page.last        = word_tag.last;
  assign page.do_commit   = word_tag.commit;
  assign page.swap_now    = word_tag.guard;
  assign page.word        = word_data;
  assign page.wa          = word_wa;

  // MAC array and tail
  assign mac_in_valid     = word_valid && !word_tag.guard;
  assign mac_in_first     = word_tag.first;
  assign mac_in_last      = word_tag.last;
  assign mac_in_slot      = word_tag.slot;
  assign mac_in_word      = word_tag.word;
  assign mac_in_wa        = word_wa;
  assign mac_in_word_data = word_data;
  assign mac_in_sample    = snap.x[word_tag.buffer];

  assign tail_rd_beam     = iss_beam;
  assign tail_rd_entry    = iss_word - 1'b1;

endmodule
