// Product and rounding datapath of the wa update stage
//
// The update stage issues one entry per clock. We read its u from the u
// buffers and take its old wa from the stage, and seven clocks later its new
// wa, sat24(wa - rnd(wa, leak) + rnd(u * g, h)), goes back for the write-back
// and the norm. The pass values g, leak and h come from the update stage's
// pipeline tags, each in the clock that uses it.
module ndb_adapt_update_mul
  import ndb_pkg::*;
  import ndb_adapt_pkg::*;
#(
    parameter int unsigned NumElem = 16,
    parameter int unsigned Slots = 2,
    localparam int unsigned SlotWidth = $clog2(Slots),
    localparam int unsigned Entries = NumElem * StTaps,
    localparam int unsigned MaxAux = Entries - 1
) (
    input logic clk,

    // u buffers and the entry to read
    input cplx24_t [    Slots-1:0][MaxAux-1:0] ubuf,
    input logic    [SlotWidth-1:0]             slot,
    input logic    [          5:0]             entry,

    // Old wa of the entry, in U1
    input cplx24_t u1_wa,

    // Pass values, each with the stage that uses it
    input cplx24_t       u1_gain,
    input logic    [4:0] u1_leak,
    input logic    [4:0] u2_leak,
    input logic    [5:0] u4_exp,
    input logic    [5:0] u5_exp,
    input logic    [5:0] u6_exp,

    // New wa of U8, not registered here
    output cplx24_t new_wa
);

  cplx24_t u1_u;

  logic signed [Half+WaWidth-1:0] u2_high[4];
  logic signed [Half+WaWidth:0] u2_low[4];
  logic signed [WaWidth-1:0] u2_leak_re;
  logic signed [WaWidth-1:0] u2_leak_im;
  cplx24_t u2_wa;

  prod_t [3:0] u3_prod;
  logic signed [WaWidth-1:0] u3_leak_re;
  logic signed [WaWidth-1:0] u3_leak_im;
  cplx24_t u3_wa;

  logic signed [ProdWidth:0] u4_ug_re;
  logic signed [ProdWidth:0] u4_ug_im;
  logic signed [WaWidth:0] u4_wl_re;
  logic signed [WaWidth:0] u4_wl_im;

  logic signed [ProdWidth:0] u5_ug_re;
  logic signed [ProdWidth:0] u5_ug_im;
  logic signed [WaWidth:0] u5_wl_re;
  logic signed [WaWidth:0] u5_wl_im;

  logic signed [ProdWidth:0] u6_ug_re;
  logic signed [ProdWidth:0] u6_ug_im;
  logic signed [WaWidth:0] u6_wl_re;
  logic signed [WaWidth:0] u6_wl_im;

  logic signed [ProdWidth:0] u7_step_re;
  logic signed [ProdWidth:0] u7_step_im;
  logic signed [WaWidth:0] u7_wl_re;
  logic signed [WaWidth:0] u7_wl_im;

  logic signed [ProdWidth+1:0] u8_sum_re;
  logic signed [ProdWidth+1:0] u8_sum_im;

  always_ff @(posedge clk) begin
    logic [5:0] shift;

    // U1, read u
    u1_u <= ubuf[slot][entry];

    // U2, u * g partial products, leakage shift
    u2_high[0] <= mul_high(u1_u.re, u1_gain.re[WaWidth-1:Half]);
    u2_low[0] <= mul_low(u1_u.re, u1_gain.re[Half-1:0]);
    u2_high[1] <= mul_high(u1_u.im, u1_gain.im[WaWidth-1:Half]);
    u2_low[1] <= mul_low(u1_u.im, u1_gain.im[Half-1:0]);
    u2_high[2] <= mul_high(u1_u.re, u1_gain.im[WaWidth-1:Half]);
    u2_low[2] <= mul_low(u1_u.re, u1_gain.im[Half-1:0]);
    u2_high[3] <= mul_high(u1_u.im, u1_gain.re[WaWidth-1:Half]);
    u2_low[3] <= mul_low(u1_u.im, u1_gain.re[Half-1:0]);
    u2_leak_re <= u1_wa.re >>> (u1_leak - 1'b1);
    u2_leak_im <= u1_wa.im >>> (u1_leak - 1'b1);
    u2_wa <= u1_wa;

    // U3, products, rnd(wa, leak)
    for (int prod = 0; prod < 4; prod++) begin
      u3_prod[prod] <= combine(u2_high[prod], u2_low[prod]);
    end
    u3_leak_re <= (u2_leak == '0) ? '0 : WaWidth'(((WaWidth + 1)'(u2_leak_re) + (WaWidth + 1)'(1)) >>> 1);
    u3_leak_im <= (u2_leak == '0) ? '0 : WaWidth'(((WaWidth + 1)'(u2_leak_im) + (WaWidth + 1)'(1)) >>> 1);
    u3_wa <= u2_wa;

    // U4, u * g, wa - rnd(wa, leak)
    u4_ug_re <= (ProdWidth + 1)'(u3_prod[0]) - (ProdWidth + 1)'(u3_prod[1]);
    u4_ug_im <= (ProdWidth + 1)'(u3_prod[2]) + (ProdWidth + 1)'(u3_prod[3]);
    u4_wl_re <= (WaWidth + 1)'(u3_wa.re) - (WaWidth + 1)'(u3_leak_re);
    u4_wl_im <= (WaWidth + 1)'(u3_wa.im) - (WaWidth + 1)'(u3_leak_im);

    // U5 and U6, shift by h - 1 in two steps
    shift = u4_exp - 1'b1;
    if (u4_exp == '0) begin
      u5_ug_re <= u4_ug_re;
      u5_ug_im <= u4_ug_im;
    end else begin
      u5_ug_re <= u4_ug_re >>> {shift[5:3], 3'b000};
      u5_ug_im <= u4_ug_im >>> {shift[5:3], 3'b000};
    end
    u5_wl_re <= u4_wl_re;
    u5_wl_im <= u4_wl_im;

    shift = u5_exp - 1'b1;
    if (u5_exp == '0) begin
      u6_ug_re <= u5_ug_re;
      u6_ug_im <= u5_ug_im;
    end else begin
      u6_ug_re <= u5_ug_re >>> shift[2:0];
      u6_ug_im <= u5_ug_im >>> shift[2:0];
    end
    u6_wl_re <= u5_wl_re;
    u6_wl_im <= u5_wl_im;

    // U7, finish rnd(u * g, h)
    if (u6_exp == '0) begin
      u7_step_re <= u6_ug_re;
      u7_step_im <= u6_ug_im;
    end else begin
      u7_step_re <= (u6_ug_re + (ProdWidth + 1)'(1)) >>> 1;
      u7_step_im <= (u6_ug_im + (ProdWidth + 1)'(1)) >>> 1;
    end
    u7_wl_re  <= u6_wl_re;
    u7_wl_im  <= u6_wl_im;

    // U8, sum
    u8_sum_re <= (ProdWidth + 2)'(u7_wl_re) + (ProdWidth + 2)'(u7_step_re);
    u8_sum_im <= (ProdWidth + 2)'(u7_wl_im) + (ProdWidth + 2)'(u7_step_im);
  end

  // Saturate
  assign new_wa.re = sat24(64'(u8_sum_re));
  assign new_wa.im = sat24(64'(u8_sum_im));

endmodule
