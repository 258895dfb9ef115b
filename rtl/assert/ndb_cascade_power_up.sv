// Power-up guard of the cascade checkers
module ndb_cascade_power_up (
    input  logic clk,
    output logic powered
);

  // The cascade's reset stage takes rst_n on clock edges and has no
  // asynchronous clear, so it holds random state for its first two edges.
  // The checkers look at nothing before the fourth clock of simulation.
  /* verilator lint_off PROCASSINIT */
  logic [3:0] power_up = 4'b0000;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    power_up <= {power_up[2:0], 1'b1};
  end

  assign powered = power_up[3];

endmodule
