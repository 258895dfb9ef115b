// Complex multiplier with registered partial products
module ndb_cmac #(
    parameter int unsigned AWidth = 16,
    parameter int unsigned BWidth = 16,
    parameter bit ConjA = 1'b0,
    localparam int unsigned ProductWidth = AWidth + BWidth
) (
    input  logic                                       clk,
    input  logic signed [AWidth-1:0]                   a_re,
    input  logic signed [AWidth-1:0]                   a_im,
    input  logic signed [BWidth-1:0]                   b_re,
    input  logic signed [BWidth-1:0]                   b_im,
    output logic        [       1:0][ProductWidth-1:0] re_terms,
    output logic        [       1:0][ProductWidth-1:0] im_terms
);

  logic signed [ProductWidth-1:0] re_re;
  logic signed [ProductWidth-1:0] im_im;
  logic signed [ProductWidth-1:0] re_im;
  logic signed [ProductWidth-1:0] im_re;

  assign re_re = a_re * b_re;
  assign im_im = a_im * b_im;
  assign re_im = a_re * b_im;
  assign im_re = a_im * b_re;

  // The subtracted product is registered as its ones' complement (−p − 1),
  // which keeps a negation out of the multiplier stage. Whoever sums the
  // terms adds the missing one back, once per complex product.
  if (ConjA) begin : g_conj
    always_ff @(posedge clk) begin
      re_terms[0] <= re_re;
      re_terms[1] <= im_im;
      im_terms[0] <= re_im;
      im_terms[1] <= ~im_re;
    end
  end else begin : g_plain
    always_ff @(posedge clk) begin
      re_terms[0] <= re_re;
      re_terms[1] <= ~im_im;
      im_terms[0] <= re_im;
      im_terms[1] <= im_re;
    end
  end

endmodule
