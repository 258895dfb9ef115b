// Armed slots from the schedule to the ingest insertion point
interface ndb_event_if #(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4
);
  import ndb_pkg::*;

  logic [NumBeam-1:0] bank_armed;
  index_t [NumBeam-1:0] bank_index;
  logic [NumBeam-1:0] engine_armed;
  index_t [NumBeam-1:0] engine_index;
  ectl_t [NumBeam-1:0] engine_op;
  logic eq_armed;
  index_t eq_index;
  logic mask_armed;
  index_t mask_index;
  logic [NumElem-1:0] mask_value;
  logic capture_armed;
  index_t capture_index;

  // Slot consumed, one clock
  logic [NumBeam-1:0] bank_fired;
  logic [NumBeam-1:0] engine_fired;
  logic eq_fired;
  logic mask_fired;
  logic capture_fired;

  index_t index;  // index of the beat now at the ingest output

  modport schedule(
      output bank_armed, bank_index, engine_armed, engine_index, engine_op,
      output eq_armed, eq_index, mask_armed, mask_index, mask_value, capture_armed, capture_index,
      input bank_fired, engine_fired, eq_fired, mask_fired, capture_fired, index
  );
  modport ingest(
      input bank_armed, bank_index, engine_armed, engine_index, engine_op,
      input eq_armed, eq_index, mask_armed, mask_index, mask_value, capture_armed, capture_index,
      output bank_fired, engine_fired, eq_fired, mask_fired, capture_fired, index
  );
endinterface
