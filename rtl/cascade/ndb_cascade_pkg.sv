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

  // Records of the distributed adaptation
  localparam int unsigned RecStartBit = 28;
  localparam int unsigned RecPayloadWidth = 28;
  localparam int unsigned ContribWords = 8;
  localparam int unsigned UpdateWords = 5;
  localparam int unsigned RecFifoDepth = 16;
  localparam int unsigned AppliedWidth = 8;
  localparam int unsigned RecSumWidth = 56;
  localparam int unsigned GainWidth = 24;

  // Low bits of a sample index, in the holder's own index
  typedef logic [RecPayloadWidth-1:0] rec_index_t;

  // Contribution record, own or merged. The sums are zero unless it is a pass.
  typedef struct packed {
    logic [1:0] beam;
    logic is_void;
    logic frozen;
    logic timeout;
    logic fault;
    logic [AppliedWidth-1:0] applied;
    rec_index_t snap;
    logic signed [RecPayloadWidth-1:0] e_re;
    logic signed [RecPayloadWidth-1:0] e_im;
    logic [RecSumWidth-1:0] q;
    logic [RecSumWidth-1:0] norm;
  } contrib_t;

  // Update record without its apply index, which travels beside it
  typedef struct packed {
    logic [1:0] beam;
    logic is_void;
    logic trip;
    logic commit;
    logic [4:0] leak;
    logic [5:0] shift;
    rec_index_t snap;
    logic signed [GainWidth-1:0] g_re;
    logic signed [GainWidth-1:0] g_im;
  } update_t;

  typedef struct packed {
    cas_role_e role;
    logic [LagWidth-1:0] lag;
    logic [15:0] apply_lead;
    logic [15:0] timeout_merge;
    logic [15:0] timeout_hold;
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
    logic rec_drop;  // pulses, one per record or word discarded
    logic stale;
    logic disagree;
    logic merge_timeout;
    logic fault;  // last chip decided a trip on a trip request
  } cas_stat_t;

endpackage
