// Registered copy of the block reset and the soft reset for one group of flops
module ndb_reset_stage (
    input  logic clk,
    input  logic rst_sync_n,
    input  logic soft_rst_early,
    output logic rst_n,
    output logic soft_rst
);

  // No reset here, these flops carry it
  always_ff @(posedge clk) begin
    rst_n    <= rst_sync_n;
    soft_rst <= soft_rst_early;
  end

endmodule
