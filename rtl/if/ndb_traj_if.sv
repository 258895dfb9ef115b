// Weight-trajectory records offered to the capture unit, never stalled
interface ndb_traj_if #(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4
);
  import ndb_pkg::*;

  localparam int unsigned Entries = NumElem * StTaps;

  if (NumBeam > MaxBeam) begin : g_beam_check
    $error("ndb_traj_if: the beam field holds at most %0d beams, got %0d", MaxBeam, NumBeam);
  end

  logic valid;
  logic [1:0] beam;
  logic [31:0] update_count;
  index_t index;  // snapshot index of the update
  logic [Entries-1:0][2*WeightWidth-1:0] weight;

  modport engine(output valid, beam, update_count, index, weight);
  modport capture(input valid, beam, update_count, index, weight);
endinterface
