// Page words streamed during a pass, with the wa entry each word multiplies
interface ndb_page_if #(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4
);
  import ndb_pkg::*;

  localparam int unsigned Entries = NumElem * StTaps;

  if (NumBeam > MaxBeam) begin : g_beam_check
    $error("ndb_page_if: the beam field holds at most %0d beams, got %0d", MaxBeam, NumBeam);
  end

  logic valid;
  logic [1:0] beam;
  logic [$clog2(PageWords)-1:0] word_index;  // 0 is wd, 1 to L are columns of B
  logic first;
  logic last;
  logic do_commit;  // this pass forms w = wd - B wa
  logic swap_now;  // commit-only pass of a guard trip, swap whatever the mode
  logic [Entries-1:0][2*CoefWidth-1:0] word;
  cplx24_t wa;  // entry word_index - 1 of the wa the pass started with

  modport engine(output valid, beam, word_index, first, last, do_commit, swap_now, word, wa);
  modport commit(input valid, beam, word_index, first, last, do_commit, swap_now, word, wa);
endinterface
