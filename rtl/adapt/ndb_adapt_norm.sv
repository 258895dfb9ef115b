// Start norm of a pass, |wa|^2 summed over the entries the pass streams
//
// A cascade role sends this norm in its contribution record. The products and
// the split sum keep the clocks of the sums stage beside it, so the norm is
// final in the clock in which that stage launches the pass's sums.
module ndb_adapt_norm
  import ndb_pkg::*;
  import ndb_adapt_pkg::*;
#(
    localparam int unsigned AccWidth = 56
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // wa of each word from the MAC array, zero on word 0
    input logic    st_valid,
    input logic    st_first,
    input cplx24_t st_wa,

    output logic [AccWidth-1:0] sum_n
);

  localparam int unsigned AccLow = 28;

  logic [3:0] s_valid;
  logic [3:0] s_first;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s_valid <= '0;
    end else begin
      s_valid <= {s_valid[2:0], st_valid};
    end
  end

  always_ff @(posedge clk) begin
    s_first <= {s_first[2:0], st_first};
  end

  // Products |wa|^2, re*re and im*im
  logic signed [Half+WaWidth-1:0] s1_norm_high[2];
  logic signed [Half+WaWidth:0] s1_norm_low[2];
  prod_t [1:0] s2_norm;
  logic [ProdWidth:0] s3_norm;

  always_ff @(posedge clk) begin
    s1_norm_high[0] <= mul_high(st_wa.re, st_wa.re[WaWidth-1:Half]);
    s1_norm_low[0]  <= mul_low(st_wa.re, st_wa.re[Half-1:0]);
    s1_norm_high[1] <= mul_high(st_wa.im, st_wa.im[WaWidth-1:Half]);
    s1_norm_low[1]  <= mul_low(st_wa.im, st_wa.im[Half-1:0]);

    for (int prod = 0; prod < 2; prod++) begin
      s2_norm[prod] <= combine(s1_norm_high[prod], s1_norm_low[prod]);
    end

    s3_norm <= (ProdWidth + 1)'(s2_norm[0]) + (ProdWidth + 1)'(s2_norm[1]);
  end

  // Norm sum, split the same way. Word 0 streams with wa = 0.
  logic [AccLow-1:0] norm_low;
  logic norm_carry;
  logic [AccWidth-AccLow-1:0] norm_term_high;
  logic [AccWidth-AccLow-1:0] norm_high;

  always_ff @(posedge clk) begin
    logic [AccLow:0] low_sum;
    low_sum = (AccLow + 1)'(s_first[2] ? '0 : norm_low) + (AccLow + 1)'(s3_norm[AccLow-1:0]);
    if (s_valid[2]) begin
      norm_low <= low_sum[AccLow-1:0];
    end
    norm_carry <= low_sum[AccLow];
    norm_term_high <= (AccWidth - AccLow)'(s3_norm[ProdWidth:AccLow]);
    if (s_valid[3]) begin
      norm_high <= (s_first[3] ? '0 : norm_high) + norm_term_high
          + (AccWidth - AccLow)'(norm_carry);
    end
  end

  assign sum_n = {norm_high, norm_low};

endmodule
