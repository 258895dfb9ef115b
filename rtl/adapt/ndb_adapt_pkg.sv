// Split-product arithmetic shared by the adaptation tail and its update stage
package ndb_adapt_pkg;
  import ndb_pkg::WaWidth;

  localparam int unsigned Half = 12;
  localparam int unsigned ProdWidth = 48;

  typedef logic signed [ProdWidth-1:0] prod_t;

  // Contribution record kinds, in the order the sequencer decides them
  typedef enum logic [1:0] {
    KindPass    = 2'd0,
    KindFrozen  = 2'd1,
    KindDropped = 2'd2,
    KindFault   = 2'd3
  } rec_kind_e;

  function automatic logic signed [WaWidth-1:0] sat24(input logic signed [63:0] value);
    if (value > 64'sd8388607) return 24'sh7FFFFF;
    if (value < -64'sd8388608) return 24'sh800000;
    return value[WaWidth-1:0];
  endfunction

  // Split signed 24x24 product, a times the signed high and the unsigned
  // low half of b
  // The low half is widened by a size cast, not by {1'b0, b_low}, because the
  // concatenation is sign-extended inside a signed product by Verilator 5.052.
  function automatic logic signed [Half+WaWidth-1:0] mul_high(input logic signed [WaWidth-1:0] a,
                                                              input logic signed [Half-1:0] b_high);
    return (Half + WaWidth)'(a) * (Half + WaWidth)'(b_high);
  endfunction

  function automatic logic signed [Half+WaWidth:0] mul_low(input logic signed [WaWidth-1:0] a,
                                                           input logic [Half-1:0] b_low);
    return (Half + WaWidth + 1)'(a) * $signed((Half + WaWidth + 1)'(b_low));
  endfunction

  function automatic prod_t combine(input logic signed [Half+WaWidth-1:0] high,
                                    input logic signed [Half+WaWidth:0] low);
    prod_t value;
    logic signed [Half+WaWidth-1:0] upper;
    upper = high + (Half + WaWidth)'(low >>> Half);
    value = {upper, low[Half-1:0]};
    return value;
  endfunction

endpackage
