// Record path of the distributed adaptation. Until the record units are in,
// the words are checked and forwarded on both links as before and every
// record output is idle.
module ndb_cascade_records
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned NumBeam = 4
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     soft_rst,
    input  cas_role_e                role,
    input  logic      [        15:0] apply_lead,
    input  logic      [        15:0] timeout_merge,
    input  logic                     aligned,
    input  index_t                   offset,
    input  index_t                   index,
    input  logic                     frame,
    input  logic                     in_valid,
    input  logic      [RecWidth-1:0] in_rec,
    output logic                     out_valid,
    output logic      [RecWidth-1:0] out_rec,
    input  logic                     ret_in_valid,
    input  logic      [RecWidth-1:0] ret_in_rec,
    output logic                     ret_out_valid,
    output logic      [RecWidth-1:0] ret_out_rec,
    input  logic                     contrib_valid,
    input  contrib_t                 contrib,
    output logic                     merged_valid,
    input  logic                     merged_ready,
    output contrib_t                 merged,
    input  logic                     decided_valid,
    input  update_t                  decided,
    output logic                     update_valid,
    output update_t                  update,
    output index_t                   update_apply,
    output logic                     update_late,
    output logic                     seq_err,
    output logic                     ret_seq_err,
    output logic                     rec_drop,
    output logic                     stale,
    output logic                     disagree,
    output logic                     merge_timeout,
    output logic                     fault
);

  logic receives;
  logic sends_records;
  logic checks_returns;

  assign receives       = role == RoleMiddle || role == RoleLast;
  assign sends_records  = role == RoleMiddle;
  assign checks_returns = role != RoleStandalone;

  ndb_cascade_rec u_rec_down (
      .clk      (clk),
      .rst_n    (rst_n),
      .soft_rst (soft_rst),
      .check    (receives),
      .forward  (sends_records),
      .in_valid (in_valid),
      .in_rec   (in_rec),
      .out_valid(out_valid),
      .out_rec  (out_rec),
      .seq_err  (seq_err)
  );

  ndb_cascade_rec u_rec_up (
      .clk      (clk),
      .rst_n    (rst_n),
      .soft_rst (soft_rst),
      .check    (checks_returns),
      .forward  (receives),
      .in_valid (ret_in_valid),
      .in_rec   (ret_in_rec),
      .out_valid(ret_out_valid),
      .out_rec  (ret_out_rec),
      .seq_err  (ret_seq_err)
  );

  assign merged_valid  = 1'b0;
  assign merged        = '0;
  assign update_valid  = 1'b0;
  assign update        = '0;
  assign update_apply  = '0;
  assign update_late   = 1'b0;
  assign rec_drop      = 1'b0;
  assign stale         = 1'b0;
  assign disagree      = 1'b0;
  assign merge_timeout = 1'b0;
  assign fault         = 1'b0;

  logic unused;

  assign unused = ^{
    apply_lead,
    timeout_merge,
    aligned,
    offset,
    index,
    frame,
    contrib_valid,
    contrib,
    merged_ready,
    decided_valid,
    decided
  };

endmodule
