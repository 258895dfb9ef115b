// Record-word forward with a sequence check. Each word carries a sequence
// number that steps by one, and a word that does not follow the last one seen
// is counted as an error and becomes the new reference.
module ndb_cascade_rec
  import ndb_cascade_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                soft_rst,
    input  logic                check,
    input  logic                forward,
    input  logic                in_valid,
    input  logic [RecWidth-1:0] in_rec,
    output logic                out_valid,
    output logic [RecWidth-1:0] out_rec,
    output logic                seq_err
);

  logic                   seen_q;
  logic [RecSeqWidth-1:0] expect_q;
  logic [RecSeqWidth-1:0] seq;
  logic                   arrive;

  assign arrive = in_valid && check && !soft_rst;
  assign seq    = in_rec[RecSeqLsb+:RecSeqWidth];

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst || !check) begin
      seen_q   <= 1'b0;
      expect_q <= '0;
    end else if (arrive) begin
      seen_q   <= 1'b1;
      expect_q <= seq + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_err   <= 1'b0;
      out_valid <= 1'b0;
      out_rec   <= '0;
    end else begin
      seq_err   <= arrive && seen_q && seq != expect_q;
      out_valid <= arrive && forward;
      out_rec   <= (arrive && forward) ? in_rec : '0;
    end
  end

endmodule
