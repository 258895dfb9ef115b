// Checks on the reset of ndb_cascade in ndb_top: its reset stage and the
// timing of the link outputs at an assertion of rst_n
module ndb_cascade_reset_chk #(
    parameter int unsigned NumBeam = 4,
    localparam int unsigned LinkDataWidth = NumBeam * 96,
    localparam int unsigned LinkBits = 2 * 1 + 64 + LinkDataWidth + 2 * (1 + 32)
) (
    input logic                     clk,
    input logic                     rst_sync_n,
    input logic                     cascade_rst_n,
    input logic                     cas_out_valid,
    input logic                     cas_out_marker,
    input logic [             63:0] cas_out_index,
    input logic [LinkDataWidth-1:0] cas_out_data,
    input logic                     cas_out_rec_valid,
    input logic [             31:0] cas_out_rec,
    input logic                     ret_out_valid,
    input logic [             31:0] ret_out_rec
);

  logic [LinkBits-1:0] link;

  assign link = {
    cas_out_valid,
    cas_out_marker,
    cas_out_index,
    cas_out_data,
    cas_out_rec_valid,
    cas_out_rec,
    ret_out_valid,
    ret_out_rec
  };

  // Three clocks of history before the first check
  /* verilator lint_off PROCASSINIT */
  logic [2:0] started = 3'b000;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started <= {started[1:0], 1'b1};
  end

  // The cascade's stage takes the synchronizer output through two flops, so
  // it asserts and releases on clock edges
  a_stage_latency :
  assert property (@(posedge clk) disable iff (started != 3'b111) cascade_rst_n == $past(
      rst_sync_n, 2
  ))
  else $error("ndb_cascade_reset_chk: cascade reset stage does not follow the synchronizer");

  // Link outputs are zero from the third rising edge after rst_n falls. The
  // synchronizer output falls with rst_n and is the one that may be sampled.
  a_link_zero :
  assert property (@(posedge clk) disable iff (started != 3'b111) !$past(
      rst_sync_n, 1
  ) && !$past(
      rst_sync_n, 2
  ) && !$past(
      rst_sync_n, 3
  ) |-> link == '0)
  else $error("ndb_cascade_reset_chk: link output not zero three edges into rst_n");

  // Link outputs change only at rising edges of clk, so the next chip, which
  // may not be in reset, never takes a mixture of old and new bits. The time
  // of the edge is set in the active region, ahead of the flops' updates,
  // hence the blocking assignment.
  realtime edge_time;

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) edge_time = $realtime;
  /* verilator lint_on BLKSEQ */

  always @(link) begin
    if ($realtime != edge_time && $realtime != 0.0) begin
      $error("ndb_cascade_reset_chk: link output changed at %0t, away from a rising edge of clk",
             $realtime);
    end
  end

  c_reset_while_sending :
  cover property (@(posedge clk) !rst_sync_n && $past(rst_sync_n) && $past(link != '0));

endmodule
