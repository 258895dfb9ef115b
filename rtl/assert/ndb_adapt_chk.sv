// Checks on the adaptation cluster: buffers, commits, freeze, pages and held passes
module ndb_adapt_chk
  import ndb_pkg::*;
#(
    parameter int unsigned NumBeam = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    soft_rst,
    // Snapshot channel
    input logic                    snap_valid,
    input logic                    snap_ready,
    input logic                    snap_has_data,
    input logic                    snap_dropped,
    input logic                    snap_buffer,
    input logic [NumBeam-1:0]      snap_event_valid,
    input logic [NumBeam-1:0][1:0] snap_event_pages,
    // Sequencer steps that take and apply engine-control events
    input logic                    take_item,
    input logic                    take_loose,
    input logic                    apply_events,
    input logic [        1:0]      release_buffer,
    // Page words of the passes
    input logic                    page_valid,
    input logic                    page_last,
    input logic                    page_do_commit,
    input logic [        1:0]      page_beam,
    // Commits formed by the commit path, and the writes to the shadow banks,
    // which in cascade roles also carry the held commits
    input logic                    commit_valid,
    input logic [        1:0]      commit_beam,
    input logic                    write_valid,
    input logic [        1:0]      write_beam,
    input logic [NumBeam-1:0]      commit_owned,
    // Beam state
    input logic [NumBeam-1:0]      frozen,
    input logic [NumBeam-1:0]      page_sel,
    input logic [NumBeam-1:0][1:0] page_held,
    // Page store writes and PAGE_CMD
    input logic                    ram_write,
    input logic [        1:0]      ram_write_beam,
    input logic                    ram_write_page,
    input logic                    mem_req,
    input logic                    mem_write,
    input logic [       17:0]      mem_addr,
    input logic                    mem_done,
    // Cascade roles: pass records, held passes and their update records, and
    // the update reports behind AD_UPDATE_CNT
    input logic                    cascade,
    input logic                    contrib_valid,
    input logic [        1:0]      contrib_beam,
    input logic                    contrib_void,
    input logic [NumBeam-1:0]      held,
    input logic [NumBeam-1:0]      held_commit,
    input logic [NumBeam-1:0]      hold_applied,
    input logic [NumBeam-1:0]      hold_release,
    input logic [NumBeam-1:0]      hold_trip,
    input logic                    update_valid,
    input logic [        1:0]      update_beam
);

  localparam int unsigned CommitLatency = 6;
  localparam int unsigned PageCmdBound = 80;
  localparam int unsigned BeamIndexWidth = (NumBeam > 1) ? $clog2(NumBeam) : 1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || soft_rst);

  // Buffers the engine holds, from the accepted descriptor to its release
  logic [1:0] owned;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      owned <= '0;
    end else begin
      owned <= owned & ~release_buffer;
      if (snap_valid && snap_ready && snap_has_data) begin
        owned[snap_buffer] <= 1'b1;
      end
    end
  end

  a_release_owned :
  assert property (release_buffer != '0 |-> (release_buffer & ~owned) == '0)
  else $error("ndb_adapt_chk: release of buffer %b not owned", release_buffer);

  a_accept_free :
  assert property (snap_valid && snap_ready && snap_has_data |-> !owned[snap_buffer])
  else $error("ndb_adapt_chk: descriptor for buffer %0d already owned", snap_buffer);

  // Exactly one commit write per committing pass
  a_commit_follows_pass :
  assert property (page_valid && page_last && page_do_commit |-> ##CommitLatency commit_valid)
  else $error("ndb_adapt_chk: committing pass without its commit write");

  a_commit_has_pass :
  assert property (commit_valid |-> $past(page_valid && page_last && page_do_commit, CommitLatency))
  else $error("ndb_adapt_chk: commit write without a committing pass");

  a_commit_beam :
  assert property (commit_valid |-> commit_beam == $past(page_beam, CommitLatency))
  else $error("ndb_adapt_chk: commit for beam %0d, not the beam of the pass", commit_beam);

  // No commit into a frozen beam's shadow
  a_commit_unfrozen :
  assert property (write_valid |-> !frozen[BeamIndexWidth'(write_beam)])
  else $error("ndb_adapt_chk: commit for frozen beam %0d", write_beam);

  a_owned :
  assert property (commit_owned == ~frozen)
  else $error("ndb_adapt_chk: shadow ownership differs from the freeze state");

  // Pages in use or selected by a waiting event are never written
  a_page_protect :
  assert property (ram_write |-> !(!frozen[BeamIndexWidth'(ram_write_beam)]
      && page_sel[BeamIndexWidth'(ram_write_beam)] == ram_write_page)
      && !page_held[BeamIndexWidth'(ram_write_beam)][ram_write_page])
  else
    $error("ndb_adapt_chk: write to locked page %0d of beam %0d", ram_write_page, ram_write_beam);

  // Pages held for engine-control events. Every accepted descriptor gets a
  // number, and an apply covers every descriptor numbered below the limit of
  // the events it applies: the queued snapshot's own number plus one, or for
  // lone events every descriptor taken before. The engine must hold exactly
  // the pages of the events taken and not yet applied, through the clock of
  // the apply and the clock after the first clock of a soft reset.
  localparam int unsigned SeqWidth = 16;

  typedef logic [SeqWidth-1:0] seq_t;

  function automatic logic seq_below(input seq_t number, input seq_t limit);
    return seq_t'(limit - number - 1'b1) < seq_t'(1 << (SeqWidth - 1));
  endfunction

  logic accept;
  logic accept_item;
  seq_t desc_count;
  seq_t [3:0] item_limit;
  logic [1:0] item_in;
  logic [1:0] item_out;
  seq_t cur_limit;
  logic [NumBeam-1:0][1:0] pend_valid;
  logic [NumBeam-1:0][1:0] pend_cleared;
  seq_t [NumBeam-1:0][1:0] pend_seq;

  assign accept = snap_valid && snap_ready;
  assign accept_item = accept && (snap_has_data || (cascade && snap_dropped));

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      desc_count <= '0;
      item_in    <= '0;
      item_out   <= '0;
      pend_valid <= '0;
    end else begin
      desc_count <= desc_count + seq_t'(accept);
      if (accept_item) begin
        item_limit[item_in] <= desc_count + 1'b1;
        item_in <= item_in + 1'b1;
      end
      if (take_item) begin
        cur_limit <= item_limit[item_out];
        item_out  <= item_out + 1'b1;
      end else if (take_loose) begin
        cur_limit <= desc_count;
      end
      for (int beam = 0; beam < NumBeam; beam++) begin
        for (int page = 0; page < 2; page++) begin
          if (apply_events && seq_below(pend_seq[beam][page], cur_limit)) begin
            pend_valid[beam][page] <= 1'b0;
          end
          if (accept && snap_event_valid[beam] && snap_event_pages[beam][page]) begin
            pend_valid[beam][page] <= 1'b1;
            pend_seq[beam][page]   <= desc_count;
          end
        end
      end
    end
  end

  // Pages of the events that a soft reset clears stay held one clock longer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_cleared <= '0;
    end else begin
      pend_cleared <= soft_rst ? pend_valid : '0;
    end
  end

  for (genvar beam = 0; beam < NumBeam; beam++) begin : g_held
    a_page_held_pending :
    assert property (disable iff (!rst_n) (pend_valid[beam] & ~page_held[beam]) == '0)
    else $error("ndb_adapt_chk: pages %b of a pending event of beam %0d not held",
                pend_valid[beam] & ~page_held[beam], beam);

    a_page_held_only_pending :
    assert property (disable iff (!rst_n)
        (page_held[beam] & ~(pend_valid[beam] | pend_cleared[beam])) == '0)
    else $error("ndb_adapt_chk: beam %0d holds pages %b without a pending event", beam,
                page_held[beam] & ~(pend_valid[beam] | pend_cleared[beam]));
  end

  // PAGE_CMD answered within its bound
  logic page_cmd;
  assign page_cmd = mem_req && mem_write && mem_addr == ndb_regmap_pkg::AddrPageCmd;

  a_page_cmd_bound :
  assert property ($rose(page_cmd) |-> ##[1:PageCmdBound] mem_done)
  else $error("ndb_adapt_chk: PAGE_CMD not done within %0d clocks", PageCmdBound);

  // Held commits are written in the clock of their A, one per clock
  a_held_commit_one :
  assert property ($onehot0(held_commit))
  else $error("ndb_adapt_chk: held commits of beams %b in one clock", held_commit);

  a_held_commit_at_apply :
  assert property (held_commit != '0 |-> write_valid
      && held_commit[BeamIndexWidth'(write_beam)])
  else $error("ndb_adapt_chk: held commit of beams %b not written in the clock of its A",
              held_commit);

  // A frozen beam holds no pass and sends no pass record
  a_held_unfrozen :
  assert property ((held & frozen) == '0)
  else $error("ndb_adapt_chk: frozen beams %b hold a pass", held & frozen);

  a_pass_record_unfrozen :
  assert property (contrib_valid && !contrib_void |-> !frozen[BeamIndexWidth'(contrib_beam)])
  else $error("ndb_adapt_chk: pass record of frozen beam %0d", contrib_beam);

  // From the clock after a trip's A until the next thaw the beam sends no
  // pass record, as its running passes are abandoned and no new one starts
  logic [NumBeam-1:0] pass_barred;
  logic [NumBeam-1:0] frozen_q;

  always_ff @(posedge clk) begin
    frozen_q <= frozen;
    if (!rst_n || soft_rst) begin
      pass_barred <= '0;
    end else begin
      for (int beam = 0; beam < NumBeam; beam++) begin
        if (hold_trip[beam]) begin
          pass_barred[beam] <= 1'b1;
        end else if (frozen_q[beam] && !frozen[beam]) begin
          pass_barred[beam] <= 1'b0;
        end
      end
    end
  end

  a_trip_abandons :
  assert property (contrib_valid && !contrib_void |-> !pass_barred[BeamIndexWidth'(contrib_beam)])
  else $error("ndb_adapt_chk: pass record of beam %0d after its trip", contrib_beam);

  // Update reports in cascade roles: one per applied update and one per trip
  // that discards a held pass, which is one whose pass record has left
  logic [NumBeam-1:0] pass_left;
  logic [NumBeam-1:0][1:0] reports_owed;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      pass_left    <= '0;
      reports_owed <= '0;
    end else begin
      for (int beam = 0; beam < NumBeam; beam++) begin
        logic record_left;
        logic discarded;
        logic reported;
        record_left = contrib_valid && !contrib_void && 32'(contrib_beam) == beam;
        discarded = hold_trip[beam] && (pass_left[beam] || record_left);
        reported = update_valid && 32'(update_beam) == beam;
        if (hold_applied[beam] || hold_release[beam] || hold_trip[beam]) begin
          pass_left[beam] <= 1'b0;
        end else if (record_left) begin
          pass_left[beam] <= 1'b1;
        end
        reports_owed[beam] <= reports_owed[beam] + 2'(hold_applied[beam]) + 2'(discarded)
            - 2'(reported);
      end
    end
  end

  a_update_owed :
  assert property (cascade && update_valid |-> reports_owed[BeamIndexWidth'(update_beam)] != '0)
  else $error("ndb_adapt_chk: update report of beam %0d with no update applied or pass discarded",
              update_beam);

  for (genvar beam = 0; beam < NumBeam; beam++) begin : g_owed
    a_update_owed_bound :
    assert property (cascade |-> reports_owed[beam] <= 2'd1)
    else $error("ndb_adapt_chk: beam %0d owes %0d update reports", beam, reports_owed[beam]);
  end

  c_commit :
  cover property (write_valid);

  c_held_commit :
  cover property (held_commit != '0);

  c_trip_discards :
  cover property (cascade && hold_trip != '0 && (hold_trip & pass_left) != '0);

  c_page_cmd :
  cover property (page_cmd && mem_done);

  c_page_write :
  cover property (ram_write);

  c_page_held_both :
  cover property (page_held[0] == 2'b11);

endmodule
