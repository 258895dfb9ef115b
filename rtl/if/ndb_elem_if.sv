// Element stream with its sideband, one beat per clock
interface ndb_elem_if #(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4,
    parameter int unsigned Width = 16
);
  import ndb_pkg::*;

  logic valid;
  index_t index;  // index of sample 0; sample 1 is index + 1
  logic frame;  // sample 0 starts a frame
  logic [SamplesPerClk-1:0][NumElem-1:0][2*Width-1:0] data;  // {im, re}
  logic [SamplesPerClk-1:0][NumElem-1:0] overrange;

  // Timed events, per sample
  logic [SamplesPerClk-1:0][NumBeam-1:0] ev_bank;
  logic [SamplesPerClk-1:0][NumBeam-1:0] ev_engine;
  logic [SamplesPerClk-1:0] ev_eq;
  logic [SamplesPerClk-1:0] ev_mask;
  logic [SamplesPerClk-1:0] ev_capture;
  ectl_t [NumBeam-1:0] engine_op;  // operand of ev_engine

  modport source(
      output valid, index, frame, data, overrange,
      output ev_bank, ev_engine, ev_eq, ev_mask, ev_capture, engine_op
  );
  modport sink(
      input valid, index, frame, data, overrange,
      input ev_bank, ev_engine, ev_eq, ev_mask, ev_capture, engine_op
  );
endinterface
