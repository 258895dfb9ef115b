// Committed weights from the commit path to the weight banks
interface ndb_commit_if #(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4
);
  import ndb_pkg::*;

  localparam int unsigned Entries = NumElem * StTaps;

  logic valid;  // one clock, writes the whole shadow bank of beam
  logic [1:0] beam;
  logic swap;  // swap active from shadow on the next clock
  logic [Entries-1:0][2*WeightWidth-1:0] weight;
  logic [NumBeam-1:0] owned;  // shadow belongs to the engine, firmware writes rejected

  modport commit(output valid, beam, swap, weight, owned);
  modport bank(input valid, beam, swap, weight, owned);
endinterface
