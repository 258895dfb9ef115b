// AD_SWAP_INDEX of every beam, read coherently through the low word
module ndb_regs_swap_index
  import ndb_pkg::*;
#(
    parameter int unsigned NumBeam = 4
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic   [             MaxBeam-1:0] swap,
    input  index_t                            swap_index,
    input  logic   [$clog2(MaxBeam)-1:0]      read_beam,
    input  logic                              read_low,
    output logic   [                    31:0] low_value,
    output logic   [                    31:0] high_value
);

  index_t [MaxBeam-1:0] index_q;
  logic [31:0] high_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index_q <= '1;
      high_q  <= '1;
    end else begin
      for (int unsigned b = 0; b < NumBeam; b++) begin
        if (swap[b]) begin
          index_q[b] <= swap_index;
        end
      end
      if (read_low) begin
        high_q <= index_q[read_beam][IndexWidth-1:32];
      end
    end
  end

  assign low_value  = index_q[read_beam][31:0];
  assign high_value = high_q;

endmodule
