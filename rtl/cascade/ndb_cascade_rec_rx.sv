// Record receive on one link. Every word that arrives is checked against the
// sequence of the word before, as a plain forwarder did. Words are taken into
// a record only while take is high: a START word opens it and the following
// words must come in consecutive clocks and in sequence until the record has
// Words words. A record that breaks a rule, a word outside any record and a
// START word that cannot be taken are discarded and counted in drops.
module ndb_cascade_rec_rx
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned Words = ContribWords,
    localparam int unsigned PosWidth = $clog2(Words)
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic check,
    input logic take,
    input logic [RecPayloadWidth-1:0] adjust,  // subtracted from word 1
    input logic in_valid,
    input logic [RecWidth-1:0] in_rec,
    output logic seq_err,
    output logic [1:0] drops,
    output logic taken,
    output logic [PosWidth-1:0] position,  // of a taken word in its record
    output logic done,
    output logic [Words-1:0][RecPayloadWidth-1:0] words
);

  // Sequence check
  logic                   seen_q;
  logic [RecSeqWidth-1:0] expect_q;
  logic [RecSeqWidth-1:0] seq;
  logic                   arrive;
  logic                   in_sequence;

  assign arrive      = in_valid && check && !soft_rst;
  assign seq         = in_rec[RecSeqLsb+:RecSeqWidth];
  assign in_sequence = !seen_q || seq == expect_q;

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
    if (!rst_n) seq_err <= 1'b0;
    else seq_err <= arrive && seen_q && seq != expect_q;
  end

  // Assembly
  logic                                            open_q;
  logic [       PosWidth-1:0]                      next_q;
  logic [          Words-2:0][RecPayloadWidth-1:0] stored_q;
  logic                                            start;
  logic [RecPayloadWidth-1:0]                      payload;
  logic                                            follows;
  logic                                            cut;
  logic                                            stray;
  logic                                            broken;
  logic                                            gap;
  logic                                            refused;

  assign start    = in_rec[RecStartBit];
  assign payload  = in_rec[RecPayloadWidth-1:0];
  assign taken    = arrive && take;
  assign follows  = taken && !start && open_q && in_sequence;
  assign done     = follows && next_q == PosWidth'(Words - 1);
  assign position = start ? '0 : next_q;

  assign cut      = taken && start && open_q;
  assign stray    = taken && !start && !open_q;
  assign broken   = taken && !start && open_q && !in_sequence;
  assign gap      = open_q && !taken;
  assign refused  = arrive && !take && start;
  assign drops    = 2'(cut || stray || broken || gap) + 2'(refused);

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst || !check) begin
      open_q <= 1'b0;
      next_q <= '0;
    end else if (taken && start) begin
      open_q <= 1'b1;
      next_q <= PosWidth'(1);
    end else if (follows && !done) begin
      next_q <= next_q + 1'b1;
    end else begin
      open_q <= 1'b0;
      next_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (taken && start) stored_q[0] <= payload;
    for (int unsigned w = 1; w < Words - 1; w++) begin
      if (follows && next_q == PosWidth'(w)) stored_q[w] <= w == 1 ? payload - adjust : payload;
    end
  end

  assign words = {payload, stored_q};

endmodule
