// Reset synchronizer, asynchronous assertion and synchronous release
module ndb_reset_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  if (Stages < 2 || Stages > 3) begin : g_stages_check
    $error("ndb_reset_sync: Stages must be 2 or 3");
  end

  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_sync_n = sync_q[Stages-1];

endmodule
