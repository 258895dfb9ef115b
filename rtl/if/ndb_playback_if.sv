// Playback samples from the capture buffer into the ingest
interface ndb_playback_if #(
    parameter int unsigned NumElem = 16
);
  import ndb_pkg::*;

  logic active;  // playback replaces the lane FIFO outputs
  logic [SamplesPerClk-1:0][NumElem-1:0][2*RawWidth-1:0] data;  // {im, re}
  logic take;  // ingest consumed one beat

  modport capture(output active, data, input take);
  modport ingest(input active, data, output take);
endinterface
