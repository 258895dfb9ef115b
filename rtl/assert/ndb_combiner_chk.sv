// Checks on ndb_combiner: sideband delay, shift and saturation stages
module ndb_combiner_chk
  import ndb_pkg::*;
#(
    parameter int unsigned NumElem  = 16,
    parameter int unsigned NumBeam  = 4,
    parameter int unsigned Latency  = 9,
    parameter int unsigned SumWidth = 40
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input index_t in_index,
    input logic [SamplesPerClk-1:0][NumElem-1:0] in_overrange,
    input logic [SamplesPerClk-1:0] in_ev_capture,
    input logic [SamplesPerClk-1:0][NumBeam-1:0] in_new_bank,
    input logic out_valid,
    input index_t out_index,
    input logic [SamplesPerClk-1:0] out_overrange,
    input logic [SamplesPerClk-1:0] out_ev_capture,
    input logic [NumBeam-1:0][SamplesPerClk-1:0] out_new_bank,
    input logic [NumBeam-1:0][SamplesPerClk-1:0][1:0][SumWidth-1:0] shifted,
    input logic [NumBeam-1:0][SamplesPerClk-1:0][2*BeamWidth-1:0] out_data,
    input logic [NumBeam-1:0][SamplesPerClk-1:0] out_saturated
);

  localparam logic signed [SumWidth-1:0] BeamMax = SumWidth'(2 ** (BeamWidth - 1) - 1);
  localparam logic signed [SumWidth-1:0] BeamMin = -SumWidth'(2 ** (BeamWidth - 1));

  // Clocks since reset, up to the latency
  int unsigned settle;
  logic        settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle <= 0;
    end else if (settle < Latency) begin
      settle <= settle + 1;
    end
  end

  assign settled = settle == Latency;

  // Input flags in output order
  logic [SamplesPerClk-1:0]                    in_overrange_any;
  logic [      NumBeam-1:0][SamplesPerClk-1:0] in_new_bank_by_beam;

  always_comb begin
    for (int s = 0; s < SamplesPerClk; s++) begin
      in_overrange_any[s] = |in_overrange[s];
      for (int b = 0; b < NumBeam; b++) begin
        in_new_bank_by_beam[b][s] = in_new_bank[s][b];
      end
    end
  end

  // Expected saturation of the shifted sums
  logic [NumBeam-1:0][SamplesPerClk-1:0][2*BeamWidth-1:0] expect_data;
  logic [NumBeam-1:0][SamplesPerClk-1:0]                  expect_saturated;

  always_comb begin
    for (int b = 0; b < NumBeam; b++) begin
      for (int s = 0; s < SamplesPerClk; s++) begin
        expect_saturated[b][s] = 1'b0;
        for (int part = 0; part < 2; part++) begin
          if ($signed(shifted[b][s][part]) > BeamMax) begin
            expect_data[b][s][BeamWidth*part+:BeamWidth] = BeamMax[BeamWidth-1:0];
            expect_saturated[b][s] = 1'b1;
          end else if ($signed(shifted[b][s][part]) < BeamMin) begin
            expect_data[b][s][BeamWidth*part+:BeamWidth] = BeamMin[BeamWidth-1:0];
            expect_saturated[b][s] = 1'b1;
          end else begin
            expect_data[b][s][BeamWidth*part+:BeamWidth] = shifted[b][s][part][BeamWidth-1:0];
          end
        end
      end
    end
  end

  // Sideband
  a_reset_invalid :
  assert property (@(posedge clk) !rst_n |=> !out_valid)
  else $error("ndb_combiner_chk: valid beat right after reset");

  a_valid_delay :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> out_valid == $past(
      in_valid, Latency
  ))
  else $error("ndb_combiner_chk: valid not delayed by %0d clocks", Latency);

  a_index_delay :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> out_index == $past(
      in_index, Latency
  ))
  else $error("ndb_combiner_chk: index %0h not delayed by %0d clocks", out_index, Latency);

  a_index_step :
  assert property (@(posedge clk) disable iff (!rst_n) settled && $past(
      settled
  ) && out_valid |-> out_index == $past(
      out_index
  ) + 64'd2)
  else $error("ndb_combiner_chk: index %0h does not follow %0h", out_index, $past(out_index));

  a_overrange_delay :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> out_overrange == $past(
      in_overrange_any, Latency
  ))
  else $error("ndb_combiner_chk: overrange not delayed with the data");

  a_capture_delay :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> out_ev_capture == $past(
      in_ev_capture, Latency
  ))
  else $error("ndb_combiner_chk: capture event not delayed with the data");

  a_new_bank_delay :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> out_new_bank == $past(
      in_new_bank_by_beam, Latency
  ))
  else $error("ndb_combiner_chk: new-bank flag not delayed with the data");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_index, out_overrange, out_ev_capture, out_new_bank, out_data, out_saturated}
  ))
  else $error("ndb_combiner_chk: unknown value on a valid beat");

  // Saturation
  a_saturated :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_saturated == $past(
      expect_saturated
  ))
  else $error("ndb_combiner_chk: saturation flag disagrees with the shifted sum");

  a_sat_data :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == $past(expect_data))
  else $error("ndb_combiner_chk: beam sample is not the clamped shifted sum");

  c_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && out_saturated != '0);

  c_new_bank_on_sample_1 :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && out_new_bank[0] == 2'b10);

endmodule
