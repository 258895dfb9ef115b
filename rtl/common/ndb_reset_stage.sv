// Registered copy of the block reset and the soft reset for one group of flops
module ndb_reset_stage #(
    parameter bit SyncAssert = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic rst_sync_n,
    input  logic soft_rst_early,
    output logic stage_rst_n,
    output logic stage_soft_rst
);

  if (SyncAssert) begin : g_sync
    // The assertion goes through two flops as well, so every flop of the
    // group, outputs included, sees the reset from one clock edge. The
    // release follows the synchronizer one clock later than an ordinary
    // stage.
    logic sync_q;

    always_ff @(posedge clk) begin
      sync_q         <= rst_sync_n;
      stage_rst_n    <= sync_q;
      stage_soft_rst <= soft_rst_early;
    end

    logic unused_rst;
    assign unused_rst = rst_n;

  end else begin : g_async
    // rst_n clears the stage at once, as it clears the synchronizer, and the
    // release follows the synchronizer one clock later. The synchronizer
    // output is still low when rst_n is released, so a release close to a
    // clock edge leaves the stage at zero either way.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_rst_n    <= 1'b0;
        stage_soft_rst <= 1'b0;
      end else begin
        stage_rst_n    <= rst_sync_n;
        stage_soft_rst <= soft_rst_early;
      end
    end
  end

endmodule
