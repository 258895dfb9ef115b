// Checks on a sideband pipeline that travels with the samples of a unit
module ndb_sideband_chk
  import ndb_pkg::*;
#(
    parameter string                       Unit        = "ndb_sideband_chk",
    parameter int unsigned                 Latency     = 6,
    parameter int unsigned                 FlagWidth   = 1,
    // Flags that are events, for the cover of a cancelled event
    parameter logic        [FlagWidth-1:0] EventBits   = '0,
    // The index steps on every beat, or only on valid beats where the input
    // comes from a unit that settles later
    parameter bit                          StepOnValid = 1'b0
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   soft_rst,
    input logic                   in_valid,
    input index_t                 in_index,
    input logic   [FlagWidth-1:0] in_flags,
    input logic                   out_valid,
    input index_t                 out_index,
    input logic   [FlagWidth-1:0] out_flags
);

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

  // Soft reset in the clocks the output beat spent in the pipeline, from the
  // clock it entered to the clock it leaves
  logic [Latency-1:0] soft_past;
  logic               cancel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_past <= '0;
    end else begin
      soft_past <= {soft_past[Latency-2:0], soft_rst};
    end
  end

  assign cancel = soft_rst || |soft_past;

  a_reset_invalid :
  assert property (@(posedge clk) !rst_n |=> !out_valid)
  else $error("%s: valid beat right after reset", Unit);

  a_valid_delay :
  assert property (@(posedge clk) disable iff (!rst_n) settled && !cancel |-> out_valid == $past(
      in_valid, Latency
  ))
  else $error("%s: valid not delayed by %0d clocks", Unit, Latency);

  // A beat that met a soft reset anywhere on its way never leaves valid, also
  // when the soft reset was shorter than the latency
  a_soft_reset_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) cancel |-> !out_valid)
  else $error("%s: beat from before a soft reset left valid after it started", Unit);

  a_index_delay :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> out_index == $past(
      in_index, Latency
  ))
  else $error("%s: index %0h not delayed by %0d clocks", Unit, out_index, Latency);

  a_index_step :
  assert property (@(posedge clk) disable iff (!rst_n) settled && $past(
      settled
  ) && (out_valid || !StepOnValid) |-> out_index == $past(
      out_index
  ) + 64'd2)
  else $error("%s: index %0h does not follow %0h", Unit, out_index, $past(out_index));

  a_flags_delay :
  assert property (@(posedge clk) disable iff (!rst_n) settled && !cancel |-> out_flags == $past(
      in_flags, Latency
  ))
  else $error("%s: sideband not delayed with the data", Unit);

  // A cleared beat keeps its index and nothing else
  a_flags_cancelled :
  assert property (@(posedge clk) disable iff (!rst_n) cancel |-> out_flags == '0)
  else $error("%s: flag or event left the pipeline after a soft reset started", Unit);

  c_cancelled :
  cover property (@(posedge clk) disable iff (!rst_n) settled && soft_rst && |($past(
      in_flags, Latency
  ) & EventBits));

  // A soft reset shorter than the latency, with valid beats in flight
  int unsigned soft_clocks;
  logic        short_end;

  always_ff @(posedge clk) begin
    if (!rst_n || !soft_rst) begin
      soft_clocks <= 0;
    end else if (soft_clocks < Latency) begin
      soft_clocks <= soft_clocks + 1;
    end
  end

  assign short_end = !soft_rst && soft_past[0] && soft_clocks < Latency;

  c_short_soft_reset :
  cover property (@(posedge clk) disable iff (!rst_n) short_end && $past(in_valid, Latency));

endmodule
