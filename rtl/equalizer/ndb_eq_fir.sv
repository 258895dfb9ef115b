// One element's equalizer FIR, two samples per clock
module ndb_eq_fir
  import ndb_pkg::*;
#(
    parameter int unsigned Taps = EqTaps,
    parameter int unsigned TreeLevels = 3,
    localparam int unsigned ProductWidth = CoefWidth + RawWidth,
    localparam int unsigned NumTerms = 2 * Taps + 1,
    localparam int unsigned SumWidth = ProductWidth + $clog2(NumTerms),
    localparam int unsigned RoundedWidth = SumWidth - EqShift
) (
    input  logic                                                    clk,
    input  raw_t    [SamplesPerClk-1:0]                             x,
    input  cplx16_t [SamplesPerClk-1:0][Taps-1:0]                   coef,
    output logic    [SamplesPerClk-1:0][     1:0][RoundedWidth-1:0] rounded
);

  localparam int unsigned WindowLen = Taps + SamplesPerClk - 1;
  localparam int unsigned PartRe = 0;
  localparam int unsigned PartIm = 1;

  // The rounding half rides in the tree as a constant term, together with
  // one for each complemented product (see ndb_cmac)
  localparam logic [ProductWidth-1:0] RoundHalf = ProductWidth'(1) << (EqShift - 1);
  localparam logic [ProductWidth-1:0] ConstRe = RoundHalf + ProductWidth'(Taps);
  localparam logic [ProductWidth-1:0] ConstIm = RoundHalf;

  // Sample history, newest first
  raw_t window[WindowLen];

  always_ff @(posedge clk) begin
    window[0] <= x[1];
    window[1] <= x[0];
    for (int m = 2; m < WindowLen; m++) begin
      window[m] <= window[m-2];
    end
  end

  // Products
  logic [SamplesPerClk-1:0][1:0][NumTerms-1:0][ProductWidth-1:0] terms;

  for (genvar s = 0; s < SamplesPerClk; s++) begin : g_sample
    for (genvar t = 0; t < Taps; t++) begin : g_tap
      logic [1:0][ProductWidth-1:0] re_terms;
      logic [1:0][ProductWidth-1:0] im_terms;

      ndb_cmac #(
          .AWidth(CoefWidth),
          .BWidth(RawWidth),
          .ConjA (1'b0)
      ) u_cmac (
          .clk     (clk),
          .a_re    (coef[s][t].re),
          .a_im    (coef[s][t].im),
          .b_re    (window[t+SamplesPerClk-1-s].re),
          .b_im    (window[t+SamplesPerClk-1-s].im),
          .re_terms(re_terms),
          .im_terms(im_terms)
      );

      assign terms[s][PartRe][2*t]   = re_terms[0];
      assign terms[s][PartRe][2*t+1] = re_terms[1];
      assign terms[s][PartIm][2*t]   = im_terms[0];
      assign terms[s][PartIm][2*t+1] = im_terms[1];
    end

    assign terms[s][PartRe][2*Taps] = ConstRe;
    assign terms[s][PartIm][2*Taps] = ConstIm;

    // Sums and rounding
    for (genvar part = 0; part < 2; part++) begin : g_part
      // Bits below the rounding point are dropped
      /* verilator lint_off UNUSEDSIGNAL */
      logic signed [SumWidth-1:0] sum;
      /* verilator lint_on UNUSEDSIGNAL */

      ndb_adder_tree #(
          .NumTerms(NumTerms),
          .InWidth (ProductWidth),
          .Levels  (TreeLevels)
      ) u_tree (
          .clk  (clk),
          .terms(terms[s][part]),
          .sum  (sum)
      );

      assign rounded[s][part] = sum[SumWidth-1:EqShift];
    end
  end

endmodule
