// Space-time combiner: every beam sample is the exact sum of 64 complex
// products conj(w[4e+t])·z_e[n−t] over a four-deep history per element. The
// weights for each sample arrive with the beat, so a bank swap on sample 1
// changes only that sample. Products are registered and summed in three-term
// adder trees, and one stage shifts the sum to the cascade link format and
// saturates it to 24 bits. The final rounding to 16 bits follows in the cascade
// unit, after any upstream partial is added. A soft reset clears every beat in
// flight, like the equalizer does, and a new-bank flag it clears goes with the
// next valid beat instead.
module ndb_combiner
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4,
    parameter int unsigned Taps = StTaps
) (
    input logic                                                    clk,
    input logic                                                    rst_async_n,
    input logic                                                    rst_sync_n,
    input logic                                                    soft_rst_early,
          ndb_elem_if.sink                                         in,
          ndb_weight_if.combiner                                   weights,
    input logic                  [NumBeam-1:0][BeamShiftWidth-1:0] shift,
          ndb_part_if.source                                       out
);

  // Pipeline. A build with fewer taps than StTaps keeps the weight layout and
  // leaves the weights of the missing taps unused.
  localparam int unsigned NumProducts = NumElem * Taps;
  localparam int unsigned WindowLen = Taps + SamplesPerClk - 1;
  localparam int unsigned ProductWidth = WeightWidth + CalWidth;
  localparam int unsigned NumTerms = 2 * NumProducts + 1;
  localparam int unsigned SumWidth = ProductWidth + $clog2(NumTerms);
  localparam int unsigned TreeLevels = 5;  // 129 terms at full size, three per node
  localparam int unsigned Latency = TreeLevels + 3;
  localparam int unsigned PartRe = 0;
  localparam int unsigned PartIm = 1;

  typedef struct packed {
    logic valid;
    index_t index;
    logic frame;
    logic [SamplesPerClk-1:0] overrange;
    logic [SamplesPerClk-1:0] ev_capture;
    logic [NumBeam-1:0][SamplesPerClk-1:0] new_bank;
    logic [NumBeam-1:0][BeamShiftWidth-1:0] shift;
  } sideband_t;

  // Only the index and the shift run on through a soft reset
  function automatic sideband_t cleared(input index_t index,
                                        input logic [NumBeam-1:0][BeamShiftWidth-1:0] beam_shift);
    sideband_t result;
    result       = '0;
    result.index = index;
    result.shift = beam_shift;
    return result;
  endfunction

  // Reset stage. Only the sideband and the new-bank flags are reset, under a
  // thousand flops at full size, so one stage serves the whole unit.
  logic rst_n;
  logic soft_rst;

  ndb_reset_stage u_reset (
      .clk           (clk),
      .rst_n         (rst_async_n),
      .rst_sync_n    (rst_sync_n),
      .soft_rst_early(soft_rst_early),
      .stage_rst_n   (rst_n),
      .stage_soft_rst(soft_rst)
  );

  // Sideband pipeline
  sideband_t sideband_in;
  sideband_t sideband_q  [Latency];

  always_comb begin
    sideband_in.valid = in.valid;
    sideband_in.index = in.index;
    sideband_in.frame = in.frame;
    sideband_in.ev_capture = in.ev_capture;
    sideband_in.shift = shift;
    for (int s = 0; s < SamplesPerClk; s++) begin
      sideband_in.overrange[s] = |in.overrange[s];
      for (int b = 0; b < NumBeam; b++) begin
        sideband_in.new_bank[b][s] = weights.new_bank[s][b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < Latency; k++) begin
        sideband_q[k] <= '0;
      end
    end else begin
      sideband_q[0] <= soft_rst ? cleared(sideband_in.index, sideband_in.shift) : sideband_in;
      for (int k = 1; k < Latency; k++) begin
        sideband_q[k] <= soft_rst ? cleared(sideband_q[k-1].index, sideband_q[k-1].shift) :
            sideband_q[k-1];
      end
    end
  end

  // New-bank flags cleared by a soft reset. The swaps behind them have acted,
  // so the first valid beat after the soft reset is the first one formed with
  // the new bank and carries the flag on sample 0.
  logic [NumBeam-1:0] flag_in_flight;
  logic [NumBeam-1:0] flag_carry_q;

  always_comb begin
    for (int b = 0; b < NumBeam; b++) begin
      flag_in_flight[b] = |sideband_in.new_bank[b];
      for (int k = 0; k < Latency; k++) begin
        flag_in_flight[b] = flag_in_flight[b] || |sideband_q[k].new_bank[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flag_carry_q <= '0;
    end else if (soft_rst) begin
      flag_carry_q <= flag_carry_q | flag_in_flight;
    end else if (out.valid) begin
      flag_carry_q <= '0;
    end
  end

  // Sample history, newest first, and the weights of the beat
  cplx16_t [NumElem-1:0][WindowLen-1:0] window;
  cplx16_t [SamplesPerClk-1:0][NumBeam-1:0][NumElem*StTaps-1:0] weight_q;

  always_ff @(posedge clk) begin
    weight_q <= weights.weight;
    for (int e = 0; e < NumElem; e++) begin
      window[e][0] <= in.data[1][e];
      window[e][1] <= in.data[0][e];
      for (int m = 2; m < WindowLen; m++) begin
        window[e][m] <= window[e][m-2];
      end
    end
  end

  // Constant terms, one on the imaginary part for each complemented product
  // (see ndb_cmac). The sum carries no rounding offset, because the link
  // format floors it and the cascade rounds after the upstream partial is
  // added.
  localparam logic [ProductWidth-1:0] ConstRe = '0;
  localparam logic [ProductWidth-1:0] ConstIm = ProductWidth'(NumProducts);

  // Products
  logic [NumBeam-1:0][SamplesPerClk-1:0][1:0][NumTerms-1:0][ProductWidth-1:0] terms;

  for (genvar b = 0; b < NumBeam; b++) begin : g_beam
    for (genvar s = 0; s < SamplesPerClk; s++) begin : g_sample
      for (genvar e = 0; e < NumElem; e++) begin : g_elem
        for (genvar t = 0; t < Taps; t++) begin : g_tap
          localparam int unsigned K = StTaps * e + t;
          localparam int unsigned P = Taps * e + t;

          logic [1:0][ProductWidth-1:0] re_terms;
          logic [1:0][ProductWidth-1:0] im_terms;

          ndb_cmac #(
              .AWidth(WeightWidth),
              .BWidth(CalWidth),
              .ConjA (1'b1)
          ) u_cmac (
              .clk     (clk),
              .a_re    (weight_q[s][b][K].re),
              .a_im    (weight_q[s][b][K].im),
              .b_re    (window[e][t+SamplesPerClk-1-s].re),
              .b_im    (window[e][t+SamplesPerClk-1-s].im),
              .re_terms(re_terms),
              .im_terms(im_terms)
          );

          assign terms[b][s][PartRe][2*P]   = re_terms[0];
          assign terms[b][s][PartRe][2*P+1] = re_terms[1];
          assign terms[b][s][PartIm][2*P]   = im_terms[0];
          assign terms[b][s][PartIm][2*P+1] = im_terms[1];
        end
      end

      assign terms[b][s][PartRe][2*NumProducts] = ConstRe;
      assign terms[b][s][PartIm][2*NumProducts] = ConstIm;
    end
  end

  // Sums, then shift to the link format and saturation. The sum is widened by
  // the guard bits first, so that one right shift by the beam's shift gives
  // floor(Y / 2^(shift-4)) for every shift, including those below four.
  localparam int unsigned WideWidth = SumWidth + GuardBits;
  localparam logic signed [WideWidth-1:0] LinkMax = WideWidth'(2 ** (LinkWidth - 1) - 1);
  localparam logic signed [WideWidth-1:0] LinkMin = -WideWidth'(2 ** (LinkWidth - 1));

  logic [NumBeam-1:0][ SamplesPerClk-1:0][1:0][ SumWidth-1:0] tree_sum;
  logic [NumBeam-1:0][ SamplesPerClk-1:0][1:0][WideWidth-1:0] shifted;
  logic [NumBeam-1:0][ SamplesPerClk-1:0][1:0][LinkWidth-1:0] link_data;
  logic [NumBeam-1:0][BeamShiftWidth-1:0]                     link_shift;

  assign link_shift = sideband_q[TreeLevels+1].shift;

  for (genvar b = 0; b < NumBeam; b++) begin : g_sum_beam
    for (genvar s = 0; s < SamplesPerClk; s++) begin : g_sum_sample
      for (genvar part = 0; part < 2; part++) begin : g_part
        logic signed [SumWidth-1:0] sum;

        ndb_adder_tree #(
            .NumTerms(NumTerms),
            .InWidth (ProductWidth),
            .Levels  (TreeLevels)
        ) u_tree (
            .clk  (clk),
            .terms(terms[b][s][part]),
            .sum  (sum)
        );

        assign tree_sum[b][s][part] = sum;
        assign shifted[b][s][part]  = $signed({sum, GuardBits'(0)}) >>> link_shift[b];

        always_ff @(posedge clk) begin
          if ($signed(shifted[b][s][part]) > LinkMax) begin
            link_data[b][s][part] <= LinkMax[LinkWidth-1:0];
          end else if ($signed(shifted[b][s][part]) < LinkMin) begin
            link_data[b][s][part] <= LinkMin[LinkWidth-1:0];
          end else begin
            link_data[b][s][part] <= shifted[b][s][part][LinkWidth-1:0];
          end
        end
      end
    end
  end

  assign out.data = link_data;

  // Output, nothing leaves in a soft-reset clock
  assign out.valid = sideband_q[Latency-1].valid && !soft_rst;
  assign out.index = sideband_q[Latency-1].index;
  assign out.frame = sideband_q[Latency-1].frame && out.valid;
  assign out.overrange = soft_rst ? '0 : sideband_q[Latency-1].overrange;
  assign out.ev_capture = soft_rst ? '0 : sideband_q[Latency-1].ev_capture;

  for (genvar b = 0; b < NumBeam; b++) begin : g_new_bank
    assign out.new_bank[b][0] = out.valid &&
        (sideband_q[Latency-1].new_bank[b][0] || flag_carry_q[b]);
    assign out.new_bank[b][1] = out.valid && sideband_q[Latency-1].new_bank[b][1];
  end

endmodule
