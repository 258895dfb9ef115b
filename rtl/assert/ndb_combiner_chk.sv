// Checks on ndb_combiner: sideband, link shift and saturation stage
module ndb_combiner_chk
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned NumElem  = 16,
    parameter int unsigned NumBeam  = 4,
    parameter int unsigned Latency  = 9,
    parameter int unsigned SumWidth = 40
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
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
    input logic [NumBeam-1:0][SamplesPerClk-1:0][1:0][SumWidth-1:0] tree_sum,
    input logic [NumBeam-1:0][BeamShiftWidth-1:0] link_shift,
    input logic out_frame,
    input logic [NumBeam-1:0][SamplesPerClk-1:0][1:0][LinkWidth-1:0] out_data
);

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

  // Expected link samples, sat24(floor(Y * 2^4 / 2^shift)) on the exact sum
  localparam int unsigned ExactWidth = SumWidth + GuardBits + 32;
  localparam logic signed [ExactWidth-1:0] LinkMax = ExactWidth'(2 ** (LinkWidth - 1) - 1);
  localparam logic signed [ExactWidth-1:0] LinkMin = -ExactWidth'(2 ** (LinkWidth - 1));

  logic [NumBeam-1:0][SamplesPerClk-1:0][1:0][LinkWidth-1:0] expect_data;

  always_comb begin
    for (int b = 0; b < NumBeam; b++) begin
      for (int s = 0; s < SamplesPerClk; s++) begin
        for (int part = 0; part < 2; part++) begin
          logic signed [ExactWidth-1:0] exact;
          logic signed [ExactWidth-1:0] floored;

          exact   = ExactWidth'($signed(tree_sum[b][s][part])) * 16;
          floored = exact >>> link_shift[b];
          if (floored > LinkMax) begin
            expect_data[b][s][part] = LinkMax[LinkWidth-1:0];
          end else if (floored < LinkMin) begin
            expect_data[b][s][part] = LinkMin[LinkWidth-1:0];
          end else begin
            expect_data[b][s][part] = floored[LinkWidth-1:0];
          end
        end
      end
    end
  end

  // Sideband, with the capture events low. The new-bank flags are checked
  // below, because a soft reset moves them.
  localparam int unsigned FlagWidth = SamplesPerClk * 2;

  ndb_sideband_chk #(
      .Unit       ("ndb_combiner_chk"),
      .Latency    (Latency),
      .FlagWidth  (FlagWidth),
      .EventBits  (FlagWidth'({SamplesPerClk{1'b1}})),
      .StepOnValid(1'b1)
  ) u_sideband_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .soft_rst (soft_rst),
      .in_valid (in_valid),
      .in_index (in_index),
      .in_flags ({in_overrange_any, in_ev_capture}),
      .out_valid(out_valid),
      .out_index(out_index),
      .out_flags({out_overrange, out_ev_capture})
  );

  // New-bank flags. A flag on a beat that met a soft reset is owed to sample 0
  // of the next valid beat, so we keep one owed flag per beam.
  logic [Latency-1:0] soft_past;
  logic cancel;
  logic [Latency-1:0] valid_past;
  logic [Latency-1:0][NumBeam-1:0][SamplesPerClk-1:0] new_bank_past;
  logic [NumBeam-1:0] owed_q;
  logic [NumBeam-1:0][SamplesPerClk-1:0] expect_new_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_past     <= '0;
      valid_past    <= '0;
      new_bank_past <= '0;
    end else begin
      soft_past     <= {soft_past[Latency-2:0], soft_rst};
      valid_past    <= {valid_past[Latency-2:0], in_valid};
      new_bank_past <= {new_bank_past[Latency-2:0], in_new_bank_by_beam};
    end
  end

  assign cancel = soft_rst || |soft_past;

  always_comb begin
    expect_new_bank = new_bank_past[Latency-1];
    for (int b = 0; b < NumBeam; b++) begin
      expect_new_bank[b][0] = expect_new_bank[b][0] || owed_q[b];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else if (cancel) begin
      for (int b = 0; b < NumBeam; b++) begin
        owed_q[b] <= owed_q[b] || (valid_past[Latency-1] && |new_bank_past[Latency-1][b]);
      end
    end else if (out_valid) begin
      owed_q <= '0;
    end
  end

  a_new_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_new_bank == expect_new_bank)
  else $error("ndb_combiner_chk: new-bank flags %0h, expected %0h", out_new_bank, expect_new_bank);

  a_new_bank_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid |-> out_new_bank == '0)
  else $error("ndb_combiner_chk: new-bank flag on an invalid beat");

  c_new_bank_owed :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && owed_q != '0);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_index, out_frame, out_overrange, out_ev_capture, out_new_bank, out_data}
  ))
  else $error("ndb_combiner_chk: unknown value on a valid beat");

  a_frame_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid |-> !out_frame)
  else $error("ndb_combiner_chk: frame flag on an invalid beat");

  // Link format
  a_link_data :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == $past(expect_data))
  else $error("ndb_combiner_chk: link sample is not the floored and clamped sum");

  c_link_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && $past(
      expect_data[0][0][0]
  ) == LinkMax[LinkWidth-1:0]);

  c_new_bank_on_sample_1 :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && out_new_bank[0] == 2'b10);

endmodule
