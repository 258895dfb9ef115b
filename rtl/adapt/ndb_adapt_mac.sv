// MAC array of the adaptation engine: d or u_l of one page word per clock
//
// Each lane forms conj(c[k]) * x[k] with four registered 16x16 products, and a
// pipelined binary tree sums the lanes, one add per level. The sum is rounded
// by 2^15 and saturated to 24 bits. The word's tag and wa entry ride along, so
// the tail sees d and every u_l with its wa_l.
//
// Lanes is a layout-only parameter. A layout run builds fewer lanes than the
// page has entries, and the entries of the missing lanes go unused.
module ndb_adapt_mac
  import ndb_pkg::*;
#(
    parameter  int unsigned NumElem   = 16,
    parameter  int unsigned Lanes     = NumElem * StTaps,
    parameter  int unsigned Slots     = 2,
    localparam int unsigned Entries   = NumElem * StTaps,
    localparam int unsigned SlotWidth = $clog2(Slots)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic                                     in_valid,
    input logic                                     in_first,
    input logic                                     in_last,
    input logic    [SlotWidth-1:0]                  in_slot,
    input logic    [          5:0]                  in_word,
    input cplx24_t                                  in_wa,
    input logic    [  Entries-1:0][2*CoefWidth-1:0] in_word_data,
    input logic    [  Entries-1:0][ 2*CalWidth-1:0] in_sample,

    output logic                    out_valid,
    output logic                    out_first,
    output logic                    out_last,
    output logic    [SlotWidth-1:0] out_slot,
    output logic    [          5:0] out_word,
    output cplx24_t                 out_value,
    output cplx24_t                 out_wa
);

  localparam int unsigned Padded = 1 << $clog2(Lanes);
  localparam int unsigned TreeLevels = $clog2(Lanes);
  localparam int unsigned TreeWidth = 40;
  localparam int unsigned MacStages = TreeLevels + 4;
  localparam int unsigned AuxShift15 = AuxShift;

  typedef struct packed {
    logic first;
    logic last;
    logic [SlotWidth-1:0] slot;
    logic [5:0] word;
    cplx24_t wa;
  } mac_tag_t;

  logic [MacStages:0] mac_valid;
  mac_tag_t [MacStages:0] mac_tag;

  assign mac_valid[0] = in_valid;
  assign mac_tag[0]   = '{first: in_first, last: in_last, slot: in_slot, word: in_word, wa: in_wa};

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      mac_valid[MacStages:1] <= '0;
    end else begin
      mac_valid[MacStages:1] <= mac_valid[MacStages-1:0];
    end
  end

  always_ff @(posedge clk) begin
    mac_tag[MacStages:1] <= mac_tag[MacStages-1:0];
  end

  logic signed [TreeWidth-1:0] heap_re[1:2*Padded-1];
  logic signed [TreeWidth-1:0] heap_im[1:2*Padded-1];

  for (genvar lane = 0; lane < Padded; lane++) begin : g_lane
    if (lane < Lanes) begin : g_used
      cplx16_t coef;
      cplx16_t sample;
      logic signed [2*CoefWidth-1:0] prod_rr;
      logic signed [2*CoefWidth-1:0] prod_ii;
      logic signed [2*CoefWidth-1:0] prod_ri;
      logic signed [2*CoefWidth-1:0] prod_ir;

      assign coef   = in_word_data[lane];
      assign sample = in_sample[lane];

      always_ff @(posedge clk) begin
        prod_rr <= coef.re * sample.re;
        prod_ii <= coef.im * sample.im;
        prod_ri <= coef.re * sample.im;
        prod_ir <= coef.im * sample.re;
        heap_re[Padded+lane] <= TreeWidth'(prod_rr) + TreeWidth'(prod_ii);
        heap_im[Padded+lane] <= TreeWidth'(prod_ri) - TreeWidth'(prod_ir);
      end
    end else begin : g_pad
      always_ff @(posedge clk) begin
        heap_re[Padded+lane] <= '0;
        heap_im[Padded+lane] <= '0;
      end
    end
  end

  if (Lanes < Entries) begin : g_missing
    logic unused_lanes;
    assign unused_lanes = ^{in_word_data[Entries-1:Lanes], in_sample[Entries-1:Lanes]};
  end

  for (genvar node = 1; node < Padded; node++) begin : g_node
    always_ff @(posedge clk) begin
      heap_re[node] <= heap_re[2*node] + heap_re[2*node+1];
      heap_im[node] <= heap_im[2*node] + heap_im[2*node+1];
    end
  end

  // rnd(sum, 15) in two steps, then sat24
  localparam int unsigned RoundWidth = TreeWidth - AuxShift15 + 2;

  logic signed [RoundWidth-1:0] round_re;
  logic signed [RoundWidth-1:0] round_im;
  cplx24_t mac_out;

  function automatic logic signed [AuxWidth-1:0] sat24(input logic signed [RoundWidth-1:0] value);
    if (value > RoundWidth'(8388607)) return 24'sh7FFFFF;
    if (value < -RoundWidth'(8388608)) return 24'sh800000;
    return value[AuxWidth-1:0];
  endfunction

  always_ff @(posedge clk) begin
    round_re   <= RoundWidth'(heap_re[1] >>> (AuxShift15 - 1)) + RoundWidth'(1);
    round_im   <= RoundWidth'(heap_im[1] >>> (AuxShift15 - 1)) + RoundWidth'(1);
    mac_out.re <= sat24(round_re >>> 1);
    mac_out.im <= sat24(round_im >>> 1);
  end

  assign out_valid = mac_valid[MacStages];
  assign out_first = mac_tag[MacStages].first;
  assign out_last  = mac_tag[MacStages].last;
  assign out_slot  = mac_tag[MacStages].slot;
  assign out_word  = mac_tag[MacStages].word;
  assign out_value = mac_out;
  assign out_wa    = mac_tag[MacStages].wa;

endmodule
