// Checks on ndb_equalizer: sideband, saturation, window access, banks
module ndb_equalizer_chk
  import ndb_pkg::*;
#(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4,
    parameter int unsigned Taps = EqTaps,
    parameter int unsigned Latency = 6,
    parameter int unsigned RoundedWidth = 22,
    localparam int unsigned FlagWidth = 1 + SamplesPerClk * (NumElem + 2 * NumBeam + 3) +
        NumBeam * $bits(
        ectl_t
    )
) (
    input logic                                                                       clk,
    input logic                                                                       rst_n,
    input logic                                                                       soft_rst,
    input logic                                                                       in_valid,
    input index_t                                                                     in_index,
    input logic    [    FlagWidth-1:0]                                                in_flags,
    input logic    [SamplesPerClk-1:0]                                                in_ev_eq,
    input logic                                                                       out_valid,
    input index_t                                                                     out_index,
    input logic    [    FlagWidth-1:0]                                                out_flags,
    input logic    [SamplesPerClk-1:0][NumElem-1:0][           1:0][RoundedWidth-1:0] rounded,
    input logic    [SamplesPerClk-1:0][NumElem-1:0][2*CalWidth-1:0]                   out_data,
    input logic    [SamplesPerClk-1:0][NumElem-1:0][           1:0]                   sat_flags,
    input logic                                                                       saturated,
    input logic                                                                       mem_req,
    input logic                                                                       mem_done,
    input logic                                                                       mem_error,
    input logic                                                                       swap,
    input cplx16_t [      NumElem-1:0][   Taps-1:0]                                   active
);

  localparam int unsigned WaitLimit = 4;
  localparam logic signed [RoundedWidth-1:0] CalMax = RoundedWidth'(2 ** (CalWidth - 1) - 1);
  localparam logic signed [RoundedWidth-1:0] CalMin = -RoundedWidth'(2 ** (CalWidth - 1));

  // Expected saturation of the stage before the output
  logic [SamplesPerClk-1:0][NumElem-1:0][2*CalWidth-1:0] expect_data;
  logic [SamplesPerClk-1:0][NumElem-1:0][           1:0] expect_flags;

  always_comb begin
    for (int s = 0; s < SamplesPerClk; s++) begin
      for (int e = 0; e < NumElem; e++) begin
        for (int part = 0; part < 2; part++) begin
          expect_flags[s][e][part] = $signed(rounded[s][e][part]) > CalMax ||
              $signed(rounded[s][e][part]) < CalMin;
          if ($signed(rounded[s][e][part]) > CalMax) begin
            expect_data[s][e][CalWidth*part+:CalWidth] = CalMax[CalWidth-1:0];
          end else if ($signed(rounded[s][e][part]) < CalMin) begin
            expect_data[s][e][CalWidth*part+:CalWidth] = CalMin[CalWidth-1:0];
          end else begin
            expect_data[s][e][CalWidth*part+:CalWidth] = rounded[s][e][part][CalWidth-1:0];
          end
        end
      end
    end
  end

  // Sideband. Everything after the overrange flags is an event.
  localparam int unsigned EventWidth = SamplesPerClk * (2 * NumBeam + 3) + NumBeam * $bits(ectl_t);

  ndb_sideband_chk #(
      .Unit     ("ndb_equalizer_chk"),
      .Latency  (Latency),
      .FlagWidth(FlagWidth),
      .EventBits(FlagWidth'((FlagWidth + 1)'(1) << EventWidth) - FlagWidth'(1))
  ) u_sideband_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .soft_rst (soft_rst),
      .in_valid (in_valid),
      .in_index (in_index),
      .in_flags (in_flags),
      .out_valid(out_valid),
      .out_index(out_index),
      .out_flags(out_flags)
  );

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_index, out_flags, out_data, saturated}
  ))
  else $error("ndb_equalizer_chk: unknown value on a valid beat");

  // Saturation
  a_sat_flags :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> sat_flags == $past(
      expect_flags
  ))
  else $error("ndb_equalizer_chk: saturation flag disagrees with the rounded value");

  a_sat_data :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == $past(expect_data))
  else $error("ndb_equalizer_chk: calibrated sample is not the clamped rounded value");

  a_saturated :
  assert property (@(posedge clk) disable iff (!rst_n) saturated == (out_valid && |sat_flags))
  else $error("ndb_equalizer_chk: saturated output disagrees with the flags");

  // Window access
  int unsigned wait_clocks;

  always_ff @(posedge clk) begin
    if (!rst_n || !mem_req || mem_done) begin
      wait_clocks <= 0;
    end else begin
      wait_clocks <= wait_clocks + 1;
    end
  end

  a_access_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) wait_clocks < WaitLimit)
  else $error("ndb_equalizer_chk: window access waits past %0d clocks", WaitLimit);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) mem_done |=> !mem_done)
  else $error("ndb_equalizer_chk: done held for two clocks");

  a_done_after_req :
  assert property (@(posedge clk) disable iff (!rst_n) mem_done |-> $past(mem_req))
  else $error("ndb_equalizer_chk: done without a request");

  a_error_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) mem_error |-> mem_done)
  else $error("ndb_equalizer_chk: error without done");

  // Active bank changes only on a swap
  a_active_on_swap :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && active != $past(
      active
  ) |-> $past(
      swap
  ))
  else $error("ndb_equalizer_chk: active bank changed without a swap");

  // No swap acts once a soft reset has started
  a_no_swap_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n) soft_rst |-> !swap)
  else $error("ndb_equalizer_chk: swap in a soft-reset clock");

  c_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) saturated);

  c_swap_on_sample_1 :
  cover property (@(posedge clk) disable iff (!rst_n) in_ev_eq == 2'b10);

  c_swap_with_write :
  cover property (@(posedge clk) disable iff (!rst_n) in_ev_eq != '0 && mem_req && !mem_done);

endmodule
