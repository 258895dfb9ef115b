// Stream store and pass sums of the NLMS tail
//
// The d and u stream of a pass is stored in one of two u buffers while the
// products conj(wa)*u are summed. The sum and the pass's d are handed to the
// step stage when the last product is in. The step stage sums |u|^2 beside
// it, clock for clock.
module ndb_adapt_sums
  import ndb_pkg::*;
  import ndb_adapt_pkg::*;
#(
    parameter  int unsigned NumElem  = 16,
    parameter  int unsigned Slots    = 2,
    localparam int unsigned SlotWidth = $clog2(Slots),
    localparam int unsigned Entries  = NumElem * StTaps,
    localparam int unsigned MaxAux   = Entries - 1,
    localparam int unsigned AccWidth = 56
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // d and u from the MAC array
    input logic                    st_valid,
    input logic                    st_first,
    input logic                    st_last,
    input logic    [SlotWidth-1:0] st_slot,
    input logic    [          5:0] st_word,
    input cplx24_t                 st_value,
    input cplx24_t                 st_wa,

    output cplx24_t [Slots-1:0][MaxAux-1:0] ubuf,
    output cplx24_t [Slots-1:0]             d_hold,

    // Sums of the pass that has just ended
    output logic                        launch,
    output logic        [SlotWidth-1:0] launch_slot,
    output logic signed [ AccWidth-1:0] sum_a_re,
    output logic signed [ AccWidth-1:0] sum_a_im
);

  localparam int unsigned AccLow = 28;

  // Stream store
  always_ff @(posedge clk) begin
    if (st_valid && st_first) begin
      d_hold[st_slot] <= st_value;
    end
    if (st_valid && !st_first) begin
      ubuf[st_slot][st_word-1'b1] <= st_value;
    end
  end

  // Stream products: conj(wa) * u
  logic [4:0] s_valid;
  logic [3:0] s_first;
  logic [4:0] s_last;
  logic [4:0][SlotWidth-1:0] s_slot;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s_valid <= '0;
    end else begin
      s_valid <= {s_valid[3:0], st_valid};
    end
  end

  always_ff @(posedge clk) begin
    s_first <= {s_first[2:0], st_first};
    s_last  <= {s_last[3:0], st_last};
    s_slot  <= {s_slot[3:0], st_slot};
  end

  cplx24_t st_u;
  assign st_u = st_first ? '0 : st_value;

  logic signed [Half+WaWidth-1:0] s1_high[4];
  logic signed [Half+WaWidth:0] s1_low[4];
  prod_t [3:0] s2_prod;
  logic signed [ProdWidth:0] s3_a_re;
  logic signed [ProdWidth:0] s3_a_im;

  // Products in order: re*re, im*im, re*im, im*re of wa and u
  always_ff @(posedge clk) begin
    s1_high[0] <= mul_high(st_wa.re, st_u.re[WaWidth-1:Half]);
    s1_low[0]  <= mul_low(st_wa.re, st_u.re[Half-1:0]);
    s1_high[1] <= mul_high(st_wa.im, st_u.im[WaWidth-1:Half]);
    s1_low[1]  <= mul_low(st_wa.im, st_u.im[Half-1:0]);
    s1_high[2] <= mul_high(st_wa.re, st_u.im[WaWidth-1:Half]);
    s1_low[2]  <= mul_low(st_wa.re, st_u.im[Half-1:0]);
    s1_high[3] <= mul_high(st_wa.im, st_u.re[WaWidth-1:Half]);
    s1_low[3]  <= mul_low(st_wa.im, st_u.re[Half-1:0]);

    for (int prod = 0; prod < 4; prod++) begin
      s2_prod[prod] <= combine(s1_high[prod], s1_low[prod]);
    end

    s3_a_re <= (ProdWidth + 1)'(s2_prod[0]) + (ProdWidth + 1)'(s2_prod[1]);
    s3_a_im <= (ProdWidth + 1)'(s2_prod[2]) - (ProdWidth + 1)'(s2_prod[3]);
  end

  // Sums over the pass, low half first with the carry taken into the high
  // half one clock later
  logic [1:0][AccLow-1:0] acc_low;
  logic [1:0] acc_carry;
  logic signed [1:0][AccWidth-AccLow-1:0] acc_term_high;
  logic signed [1:0][AccWidth-AccLow-1:0] acc_high;
  logic signed [1:0][AccWidth-1:0] acc_term;

  assign acc_term[0] = AccWidth'(s3_a_re);
  assign acc_term[1] = AccWidth'(s3_a_im);

  always_ff @(posedge clk) begin
    for (int acc = 0; acc < 2; acc++) begin
      logic [AccLow:0] low_sum;
      low_sum = (AccLow + 1)'(s_first[2] ? '0 : acc_low[acc]) + (AccLow + 1)'(acc_term[acc][AccLow-1:0]);
      if (s_valid[2]) begin
        acc_low[acc] <= low_sum[AccLow-1:0];
      end
      acc_carry[acc] <= low_sum[AccLow];
      acc_term_high[acc] <= acc_term[acc][AccWidth-1:AccLow];
      if (s_valid[3]) begin
        acc_high[acc] <= (s_first[3] ? '0 : acc_high[acc]) + acc_term_high[acc]
            + (AccWidth - AccLow)'(acc_carry[acc]);
      end
    end
  end

  // The low halves are final one clock before the high halves, and the next
  // pass may overwrite them one clock later, so the sums are taken here
  assign launch = s_valid[4] && s_last[4];
  assign launch_slot = s_slot[4];

  assign sum_a_re = {acc_high[0], acc_low[0]};
  assign sum_a_im = {acc_high[1], acc_low[1]};

endmodule
