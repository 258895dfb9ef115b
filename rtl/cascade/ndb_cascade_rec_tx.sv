// Record transmit on one link. A loaded record leaves as Words words in
// consecutive clocks, the first with START, each numbered with the next
// sequence number modulo 8 from the reset. A new record can be loaded in the
// clock that sends the last word of the one before, so records go back to
// back. A word on pass goes out unchanged in the next clock when no record
// is being sent, which is how a middle chip forwards the return link through
// the same output flops.
module ndb_cascade_rec_tx
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned Words = ContribWords,
    localparam int unsigned PosWidth = $clog2(Words)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     soft_rst,
    input  logic                                     soft_rst_early,
    input  logic                                     enable,
    input  logic                                     load,
    input  logic [   Words-1:0][RecPayloadWidth-1:0] words,
    input  logic                                     pass_valid,
    input  logic [RecWidth-1:0]                      pass_rec,
    output logic                                     ready,
    output logic                                     out_valid,
    output logic [RecWidth-1:0]                      out_rec
);

  logic [   PosWidth-1:0]                      left_q;
  logic [      Words-2:0][RecPayloadWidth-1:0] rest_q;
  logic [RecSeqWidth-1:0]                      seq_q;

  assign ready = left_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst || !enable) begin
      left_q <= '0;
      seq_q  <= '0;
    end else if (load && ready) begin
      left_q <= PosWidth'(Words - 1);
      seq_q  <= seq_q + 1'b1;
    end else if (!ready) begin
      left_q <= left_q - 1'b1;
      seq_q  <= seq_q + 1'b1;
    end
  end

  // Link port flops, zero from the first clock of a soft reset
  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst || soft_rst_early || !enable) begin
      out_valid <= 1'b0;
      out_rec   <= '0;
    end else if (load && ready) begin
      out_valid <= 1'b1;
      out_rec   <= {seq_q, 1'b1, words[0]};
    end else if (!ready) begin
      out_valid <= 1'b1;
      out_rec   <= {seq_q, 1'b0, rest_q[0]};
    end else if (pass_valid) begin
      out_valid <= 1'b1;
      out_rec   <= pass_rec;
    end else begin
      out_valid <= 1'b0;
      out_rec   <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (load && ready) rest_q <= words[Words-1:1];
    else if (!ready) rest_q <= {RecPayloadWidth'(0), rest_q[Words-2:1]};
  end

endmodule
