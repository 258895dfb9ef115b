// Active weights from the weight banks to the combiner
interface ndb_weight_if #(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4
);
  import ndb_pkg::*;

  // Weights that apply to each sample of the beat now on the calibrated stream
  logic [SamplesPerClk-1:0][NumBeam-1:0][NumElem*StTaps-1:0][2*WeightWidth-1:0] weight;
  logic [SamplesPerClk-1:0][NumBeam-1:0] new_bank;

  modport bank(output weight, new_bank);
  modport combiner(input weight, new_bank);
endinterface
