// Saturating event counter with clear
module ndb_sat_counter #(
    parameter int unsigned Width = 32,
    parameter int unsigned MaxInc = 1,
    localparam int unsigned IncWidth = $clog2(MaxInc + 1)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic [IncWidth-1:0] inc,
    output logic [   Width-1:0] count
);

  logic [Width:0] sum;

  assign sum = {1'b0, count} + (Width + 1)'(inc);

  // A clear in the same clock as an increment drops the increment
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count <= '0;
    end else if (sum[Width]) begin
      count <= '1;
    end else begin
      count <= sum[Width-1:0];
    end
  end

endmodule
