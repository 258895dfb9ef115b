// Engine testbench: clock, reset and the engine's flat ports
interface ndb_engine_tb_if;
  import ndb_pkg::*;

  localparam int unsigned NumElem = 16;
  localparam int unsigned NumBeam = 4;

  logic clk;
  logic rst_n;
  logic soft_rst;
  logic outputs_live;
  adapt_cfg_t cfg;
  adapt_stat_t stat;
  logic [NumBeam-1:0][1:0] pending_pages;
  logic update_valid;
  logic [1:0] update_beam;
  logic [NumElem*StTaps-1:0][47:0] update_wa;

  // Cascade role, and the delay of the loopback from records to merged records
  ndb_cascade_pkg::cas_role_e role;
  int merge_delay;

  // Contribution records, and update records from the test in the first and
  // middle roles
  index_t index;
  logic contrib_valid;
  ndb_cascade_pkg::contrib_t contrib;
  logic ext_update_valid;
  ndb_cascade_pkg::update_t ext_update;
  index_t ext_update_apply;
endinterface
