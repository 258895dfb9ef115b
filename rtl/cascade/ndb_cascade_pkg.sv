// Cascade link formats, roles and the register-file views of ndb_cascade
package ndb_cascade_pkg;
  import ndb_pkg::*;

  // Link sample: the exact sum floored to GuardBits below the output LSB and
  // saturated to LinkWidth bits
  localparam int unsigned LinkWidth = 24;
  localparam int unsigned GuardBits = 4;
  localparam int unsigned LinkSumWidth = LinkWidth + 1;

  localparam int unsigned RecWidth = 32;
  localparam int unsigned RecSeqLsb = 29;
  localparam int unsigned RecSeqWidth = 3;

  localparam int unsigned LagWidth = 7;
  localparam int unsigned EarlyLead = 8;  // combiner latency, early frame to partial
  localparam int unsigned LagMeasWidth = 8;

  // tuser bit of a beam beat that lacks an upstream partial
  localparam int unsigned TuserIncomplete = 6;

  typedef enum logic [1:0] {
    RoleStandalone = 2'd0,
    RoleFirst      = 2'd1,
    RoleMiddle     = 2'd2,
    RoleLast       = 2'd3
  } cas_role_e;

  typedef struct packed {
    cas_role_e role;
    logic [LagWidth-1:0] lag;
  } cas_cfg_t;

  typedef struct packed {
    logic aligned;
    logic lag_valid;
    logic [LagMeasWidth-1:0] lag;  // measured at the last pairing
    index_t offset;  // upstream index minus local index
    logic align_done;  // pulses
    logic missing;
    logic late;
    logic index_err;
    logic marker_lost;
    logic incomplete;
    logic rec_err;
    logic ret_err;
  } cas_stat_t;

endpackage
