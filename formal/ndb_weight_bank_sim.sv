// Random stimulus for the weight bank harness, so its SVA copies run in Verilator
module ndb_weight_bank_sim
  import ndb_pkg::*;
  import ndb_regmap_pkg::*;
#(
    parameter int unsigned NumElem = 1,
    parameter int unsigned NumBeam = 2,
    parameter int unsigned Clocks  = 1000000
) (
    output logic done
);

  initial done = 1'b0;

  localparam int unsigned Entries = NumElem * StTaps;
  localparam int unsigned WordWidth = 2 * WeightWidth;

  logic                                    clk = 1'b0;
  logic                                    rst_sync_n;
  logic                                    in_valid;
  logic [SamplesPerClk-1:0][  NumBeam-1:0] ev_bank;
  logic                                    commit_valid;
  logic [              1:0]                commit_beam;
  logic                                    commit_swap;
  logic [      Entries-1:0][WordWidth-1:0] commit_weight;
  logic [      NumBeam-1:0]                commit_owned;
  logic                                    mem_req;
  logic                                    mem_write;
  logic [    AddrWidth-1:0]                mem_addr;
  logic [             31:0]                mem_wdata;
  logic [              3:0]                mem_strb;

  ndb_weight_bank_prop #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) u_prop (
      .clk          (clk),
      .rst_sync_n   (rst_sync_n),
      .in_valid     (in_valid),
      .ev_bank      (ev_bank),
      .commit_valid (commit_valid),
      .commit_beam  (commit_beam),
      .commit_swap  (commit_swap),
      .commit_weight(commit_weight),
      .commit_owned (commit_owned),
      .mem_req      (mem_req),
      .mem_write    (mem_write),
      .mem_addr     (mem_addr),
      .mem_wdata    (mem_wdata),
      .mem_strb     (mem_strb)
  );

  always #1 clk = !clk;

  // Antecedents reached, so that a quiet run cannot pass
  int unsigned swaps_with_commit;
  int unsigned window_writes;
  int unsigned commit_swaps;

  // Stimulus
  int unsigned clock_count = 0;

  always @(negedge clk) begin
    clock_count <= clock_count + 1;
    rst_sync_n <= clock_count >= 2 && ($urandom_range(999) != 0);
    in_valid <= $urandom_range(3) != 0;
    for (int s = 0; s < SamplesPerClk; s++) begin
      for (int b = 0; b < NumBeam; b++) begin
        ev_bank[s][b] <= $urandom_range(5) == 0;
      end
    end
    commit_valid <= $urandom_range(2) == 0;
    commit_beam  <= 2'($urandom_range(NumBeam));
    commit_swap  <= $urandom_range(1) == 0;
    for (int e = 0; e < Entries; e++) begin
      commit_weight[e] <= WordWidth'($urandom);
    end
    commit_owned <= NumBeam'($urandom);
    mem_req <= $urandom_range(1) == 0;
    mem_write <= $urandom_range(3) != 0;
    mem_addr <= ($urandom_range(
        1
    ) == 0 ? WinWeightShadowBase : WinWeightActiveBase) + AddrWidth'(256 * $urandom_range(
        NumBeam
    ) + 4 * $urandom_range(
        Entries
    ));
    mem_wdata <= $urandom;
    mem_strb <= ($urandom_range(7) == 0) ? 4'($urandom) : 4'hF;
  end

  always @(posedge clk) begin
    if (u_prop.rst_n) begin
      for (int b = 0; b < NumBeam; b++) begin
        if (u_prop.swap[b] && u_prop.commit_hit[b]) swaps_with_commit++;
        if (u_prop.commit_hit[b] && commit_swap) commit_swaps++;
      end
      if (u_prop.dut.shadow_write) window_writes++;
    end
    if (clock_count == Clocks) begin
      $display(
          "ndb_weight_bank_sim: %0d clocks, %0d swaps with a commit, %0d commits with swap, %0d window writes",
          Clocks, swaps_with_commit, commit_swaps, window_writes);
      if (swaps_with_commit == 0 || commit_swaps == 0 || window_writes == 0) begin
        $fatal(1, "ndb_weight_bank_sim: stimulus did not reach every antecedent");
      end
      $display("ndb_weight_bank_sim: PASS");
      done <= 1'b1;
    end
  end

endmodule
