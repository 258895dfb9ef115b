// Snapshots and engine events from the snapshot former to the engine
interface ndb_snap_if #(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4
);
  import ndb_pkg::*;

  localparam int unsigned Entries = NumElem * StTaps;

  // Descriptor, one per accepted snapshot or lone event group, in sample order
  logic valid;
  logic ready;
  logic has_data;
  logic dropped;  // cascade roles: a dropped snapshot, has_data low
  logic buffer;  // ping-pong buffer holding the snapshot
  index_t index;
  logic [NumBeam-1:0] event_valid;  // engine events applied before this snapshot
  ectl_t [NumBeam-1:0] event_op;
  logic [NumBeam-1:0][1:0] event_pages;  // pages of every event merged into event_op

  // Buffer contents, entry 4e + t, and release by the engine
  logic [1:0][Entries-1:0][2*CalWidth-1:0] x;
  logic [1:0] release_buffer;  // one clock

  modport former(
      output valid, has_data, dropped, buffer, index, event_valid, event_op, event_pages, x,
      input ready, release_buffer
  );
  modport engine(
      input valid, has_data, dropped, buffer, index, event_valid, event_op, event_pages, x,
      output ready, release_buffer
  );
endinterface
