// Commit path: w = sat16(c_0 - rnd(sum_l c_l * wa_l, 20)) during a pass
//
// Each lane multiplies the page word by the wa entry that streams with it and
// sums over the pass. Word 0 enters with wa = -1.0, so the sum starts at
// c_0 * 2^20 and no copy of wd has to wait for the end of the pass. Rounding
// the negated sum half down gives exactly c_0 - rnd(sum, 20). The weights of
// every pass are formed, and a pass that commits writes them to the beam's
// shadow bank in one clock.
//
// Lanes is a layout-only parameter. A layout run builds fewer lanes than the
// page has entries, and the weights of the missing lanes are zero.
module ndb_commit
  import ndb_pkg::*;
#(
    parameter  int unsigned NumElem = 16,
    parameter  int unsigned NumBeam = 4,
    parameter  int unsigned Lanes   = NumElem * StTaps,
    localparam int unsigned Entries = NumElem * StTaps
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,

    ndb_page_if.commit page,

    input logic [NumBeam-1:0] auto_swap,
    input logic [NumBeam-1:0] owned,

    ndb_commit_if.commit commit,

    // One report per pass, with the formed weights on commit.weight
    output logic       done_valid,
    output logic [1:0] done_beam,
    output logic       done_commit,
    output logic       done_guard,
    output logic       idle
);

  localparam int unsigned BeamIndexWidth = (NumBeam > 1) ? $clog2(NumBeam) : 1;
  localparam int unsigned Half = 12;
  localparam int unsigned ProdWidth = CoefWidth + WaWidth;
  localparam int unsigned AccWidth = 48;
  localparam int unsigned RoundedWidth = AccWidth - WaFrac + 1;
  localparam int unsigned Stages = 6;

  // wa = -1.0 with 20 fraction bits
  localparam logic signed [WaWidth-1:0] MinusOne = -(WaWidth'(1) <<< WaFrac);

  typedef struct packed {
    logic first;
    logic last;
    logic [1:0] beam;
    logic commit;
    logic guard;
  } commit_tag_t;

  logic [Stages:0] stage_valid;
  commit_tag_t [Stages:0] stage_tag;

  assign stage_valid[0] = page.valid;
  assign stage_tag[0] = '{
          first: page.first,
          last: page.last,
          beam: page.beam,
          commit: page.do_commit,
          guard: page.swap_now
      };

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      stage_valid[Stages:1] <= '0;
    end else begin
      stage_valid[Stages:1] <= stage_valid[Stages-1:0];
    end
  end

  always_ff @(posedge clk) begin
    stage_tag[Stages:1] <= stage_tag[Stages-1:0];
  end

  cplx24_t wa_in;
  assign wa_in = page.first ? '{im: '0, re: MinusOne} : page.wa;

  logic [Entries-1:0][2*WeightWidth-1:0] weight_q;

  function automatic logic signed [WeightWidth-1:0] sat16(
      input logic signed [RoundedWidth-1:0] value);
    if (value > RoundedWidth'(32767)) return 16'sh7FFF;
    if (value < -RoundedWidth'(32768)) return 16'sh8000;
    return value[WeightWidth-1:0];
  endfunction

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    cplx16_t coef;
    assign coef = page.word[lane];

    // Products in order: re*re, im*im, re*im, im*re of c and wa
    logic signed [CoefWidth+Half-1:0] part_high[4];
    logic signed [CoefWidth+Half:0] part_low[4];
    logic signed [ProdWidth-1:0] prod[4];
    logic signed [ProdWidth:0] term_re;
    logic signed [ProdWidth:0] term_im;
    logic signed [AccWidth-1:0] acc_re;
    logic signed [AccWidth-1:0] acc_im;
    logic signed [RoundedWidth-1:0] half_re;
    logic signed [RoundedWidth-1:0] half_im;
    logic signed [1:0] round_re;
    logic signed [1:0] round_im;
    logic [2*WeightWidth-1:0] lane_weight;

    // c times the signed high and the unsigned low half of wa
    // The low half is widened by a size cast, not by {1'b0, b_low}, because the
    // concatenation is sign-extended inside a signed product by Verilator 5.052.
    function automatic logic signed [CoefWidth+Half-1:0] mul_high(
        input logic signed [CoefWidth-1:0] a, input logic signed [Half-1:0] b_high);
      return (CoefWidth + Half)'(a) * (CoefWidth + Half)'(b_high);
    endfunction

    function automatic logic signed [CoefWidth+Half:0] mul_low(input logic signed [CoefWidth-1:0] a,
                                                               input logic [Half-1:0] b_low);
      return (CoefWidth + Half + 1)'(a) * $signed((CoefWidth + Half + 1)'(b_low));
    endfunction

    always_ff @(posedge clk) begin
      // M1, partial products
      part_high[0] <= mul_high(coef.re, wa_in.re[WaWidth-1:Half]);
      part_low[0]  <= mul_low(coef.re, wa_in.re[Half-1:0]);
      part_high[1] <= mul_high(coef.im, wa_in.im[WaWidth-1:Half]);
      part_low[1]  <= mul_low(coef.im, wa_in.im[Half-1:0]);
      part_high[2] <= mul_high(coef.re, wa_in.im[WaWidth-1:Half]);
      part_low[2]  <= mul_low(coef.re, wa_in.im[Half-1:0]);
      part_high[3] <= mul_high(coef.im, wa_in.re[WaWidth-1:Half]);
      part_low[3]  <= mul_low(coef.im, wa_in.re[Half-1:0]);

      // M2, products
      for (int index = 0; index < 4; index++) begin
        logic signed [CoefWidth+Half-1:0] upper;
        upper = part_high[index] + (CoefWidth + Half)'(part_low[index] >>> Half);
        prod[index] <= {upper, part_low[index][Half-1:0]};
      end

      // M3, the negated complex product -(c * wa)
      term_re <= (ProdWidth + 1)'(prod[1]) - (ProdWidth + 1)'(prod[0]);
      term_im <= -(ProdWidth + 1)'(prod[2]) - (ProdWidth + 1)'(prod[3]);

      // Sum over the pass
      if (stage_valid[3]) begin
        acc_re <= (stage_tag[3].first ? '0 : acc_re) + AccWidth'(term_re);
        acc_im <= (stage_tag[3].first ? '0 : acc_im) + AccWidth'(term_im);
      end

      // F1 and F2, floor((acc + 2^19 - 1) / 2^20) and saturation
      half_re  <= RoundedWidth'(acc_re >>> (WaFrac - 1));
      half_im  <= RoundedWidth'(acc_im >>> (WaFrac - 1));
      round_re <= (acc_re[WaFrac-2:0] != '0) ? 2'sd1 : 2'sd0;
      round_im <= (acc_im[WaFrac-2:0] != '0) ? 2'sd1 : 2'sd0;
      if (stage_valid[5] && stage_tag[5].last) begin
        lane_weight <= {
          sat16((half_im + RoundedWidth'(round_im)) >>> 1),
          sat16((half_re + RoundedWidth'(round_re)) >>> 1)
        };
      end
    end

    assign weight_q[lane] = lane_weight;
  end

  if (Lanes < Entries) begin : g_missing
    assign weight_q[Entries-1:Lanes] = '0;
  end

  // Report and shadow write
  logic formed;
  assign formed = stage_valid[Stages] && stage_tag[Stages].last;

  assign done_valid = formed;
  assign done_beam = stage_tag[Stages].beam;
  assign done_commit = stage_tag[Stages].commit;
  assign done_guard = stage_tag[Stages].guard;
  assign idle = stage_valid == '0;

  assign commit.valid = formed && stage_tag[Stages].commit;
  assign commit.beam = stage_tag[Stages].beam;
  assign commit.swap = stage_tag[Stages].guard
      || auto_swap[BeamIndexWidth'(stage_tag[Stages].beam)];
  assign commit.weight = weight_q;
  assign commit.owned = owned;

  logic unused_word_index;
  assign unused_word_index = ^page.word_index;

endmodule
