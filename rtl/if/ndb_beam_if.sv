// Beam samples from the combiner to the beam outputs
interface ndb_beam_if #(
    parameter int unsigned NumBeam = 4
);
  import ndb_pkg::*;

  logic valid;
  index_t index;
  logic [NumBeam-1:0][SamplesPerClk-1:0][2*BeamWidth-1:0] data;  // {im, re}
  logic [NumBeam-1:0][SamplesPerClk-1:0] saturated;
  logic [NumBeam-1:0][SamplesPerClk-1:0] new_bank;
  logic [SamplesPerClk-1:0] overrange;  // any unmasked element at tap 0
  logic [SamplesPerClk-1:0] ev_capture;
  logic incomplete;  // an upstream partial of the cascade is missing

  modport source(output valid, index, data, saturated, new_bank, overrange, ev_capture, incomplete);
  modport sink(input valid, index, data, saturated, new_bank, overrange, ev_capture, incomplete);
endinterface
