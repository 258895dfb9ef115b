// Constraint-store page locks of the adaptation engine
//
// A page is locked while an unfrozen beam uses it, while the sequencer holds
// it for a pass, or while any engine-control event on its way will select it.
// A PAGE_CMD write to a locked page completes with an error in the constraint
// store.
module ndb_page_lock #(
    parameter int unsigned NumBeam = 4
) (
    input logic clk,

    input logic [NumBeam-1:0]      frozen,
    input logic [NumBeam-1:0]      page_sel,
    input logic [NumBeam-1:0][1:0] page_held,

    input logic [NumBeam-1:0][1:0] pending_pages,

    output logic [NumBeam-1:0][1:0] page_lock
);

  logic [NumBeam-1:0][1:0] pending_pages_q;

  // The former's report is held for one clock. A soft reset clears its
  // events at the end of the first soft-reset clock, and their pages must
  // stay locked through the clock after it. At a hand-over to the engine the
  // sequencer already holds the event in the next clock.
  always_ff @(posedge clk) begin
    pending_pages_q <= pending_pages;
  end

  always_comb begin
    for (int beam = 0; beam < NumBeam; beam++) begin
      for (int page = 0; page < 2; page++) begin
        page_lock[beam][page] = (!frozen[beam] && page_sel[beam] == 1'(page))
            || page_held[beam][page]
            || pending_pages[beam][page]
            || pending_pages_q[beam][page];
      end
    end
  end

endmodule
