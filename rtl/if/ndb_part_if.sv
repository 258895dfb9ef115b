// Link-format partial beam samples from the combiner to the cascade
interface ndb_part_if #(
    parameter int unsigned NumBeam = 4
);
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;

  logic valid;
  index_t index;
  logic frame;  // sample 0 starts a frame
  logic [NumBeam-1:0][SamplesPerClk-1:0][1:0][LinkWidth-1:0] data;  // [im, re]
  logic [NumBeam-1:0][SamplesPerClk-1:0] new_bank;
  logic [SamplesPerClk-1:0] overrange;
  logic [SamplesPerClk-1:0] ev_capture;

  modport source(output valid, index, frame, data, new_bank, overrange, ev_capture);
  modport sink(input valid, index, frame, data, new_bank, overrange, ev_capture);
endinterface
