// Partial-sum adder, link transmit and final rounding. The adder takes the
// delayed local beat and the upstream partial of the same index from the
// elastic buffer, or zero and the incomplete flag when there is none. A middle
// chip sends complete sums saturated to 24 bits, a first chip sends its own
// partial as it leaves the combiner. The final stage rounds half up and
// saturates to 16 bits: the registered sum on a middle or last chip, the own
// partial otherwise, so a standalone beat spends one clock here.
module ndb_cascade_sum
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned NumBeam  = 4,
    parameter int unsigned KeyWidth = 7
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic soft_rst_early,
    input cas_role_e role,
    ndb_part_if.sink own,
    input logic local_valid,
    input index_t local_index,
    input logic local_frame,
    input logic [NumBeam-1:0][SamplesPerClk-1:0][1:0][LinkWidth-1:0] local_data,
    input logic [NumBeam-1:0][SamplesPerClk-1:0] local_new_bank,
    input logic [SamplesPerClk-1:0] local_overrange,
    input logic [SamplesPerClk-1:0] local_ev_capture,
    input logic [NumBeam-1:0] flushed_new_bank,
    output logic [KeyWidth-1:0] read_key,
    input logic read_hit,
    input logic armed,
    input logic [NumBeam-1:0][SamplesPerClk-1:0][1:0][LinkWidth-1:0] read_data,
    output logic tx_valid,
    output logic tx_marker,
    output index_t tx_index,
    output logic [NumBeam-1:0][SamplesPerClk-1:0][1:0][LinkWidth-1:0] tx_data,
    ndb_beam_if.source out,
    output logic missing,
    output logic incomplete
);

  localparam logic signed [LinkSumWidth-1:0] LinkMax = LinkSumWidth'(2 ** (LinkWidth - 1) - 1);
  localparam logic signed [LinkSumWidth-1:0] LinkMin = -LinkSumWidth'(2 ** (LinkWidth - 1));
  localparam int unsigned BiasWidth = LinkSumWidth + 1;
  localparam int unsigned RoundWidth = BiasWidth - GuardBits;
  localparam logic signed [RoundWidth-1:0] BeamMax = RoundWidth'(2 ** (BeamWidth - 1) - 1);
  localparam logic signed [RoundWidth-1:0] BeamMin = -RoundWidth'(2 ** (BeamWidth - 1));
  localparam logic signed [BiasWidth-1:0] RoundHalf = BiasWidth'(2 ** (GuardBits - 1));

  typedef logic [NumBeam-1:0][SamplesPerClk-1:0][1:0][LinkWidth-1:0] link_beat_t;
  typedef logic [NumBeam-1:0][SamplesPerClk-1:0][1:0][LinkSumWidth-1:0] sum_beat_t;

  typedef struct packed {
    logic valid;
    index_t index;
    logic [NumBeam-1:0][SamplesPerClk-1:0] new_bank;
    logic [SamplesPerClk-1:0] overrange;
    logic [SamplesPerClk-1:0] ev_capture;
    logic incomplete;
  } side_t;

  // Upstream partial of the delayed local beat
  logic match;

  assign read_key = local_index[KeyWidth:1];
  assign match    = local_valid && read_hit;

  // Adder
  link_beat_t upstream;
  sum_beat_t  sum;
  link_beat_t sum_sat;

  always_comb begin
    upstream = match ? read_data : '0;
    for (int b = 0; b < NumBeam; b++) begin
      for (int s = 0; s < SamplesPerClk; s++) begin
        for (int part = 0; part < 2; part++) begin
          sum[b][s][part] = LinkSumWidth'($signed(local_data[b][s][part])) +
              LinkSumWidth'($signed(upstream[b][s][part]));
          if ($signed(sum[b][s][part]) > LinkMax) begin
            sum_sat[b][s][part] = LinkMax[LinkWidth-1:0];
          end else if ($signed(sum[b][s][part]) < LinkMin) begin
            sum_sat[b][s][part] = LinkMin[LinkWidth-1:0];
          end else begin
            sum_sat[b][s][part] = sum[b][s][part][LinkWidth-1:0];
          end
        end
      end
    end
  end

  // Sum stage
  sum_beat_t sum_q;
  side_t     sum_side_q;
  logic      to_sum;

  assign to_sum = role == RoleMiddle || role == RoleLast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_side_q <= '0;
    end else if (soft_rst || !to_sum) begin
      sum_side_q <= '0;
    end else begin
      sum_side_q.valid      <= local_valid;
      sum_side_q.index      <= local_index;
      sum_side_q.new_bank   <= local_new_bank;
      sum_side_q.overrange  <= local_overrange;
      sum_side_q.ev_capture <= local_ev_capture;
      sum_side_q.incomplete <= local_valid && !match;
    end
  end

  always_ff @(posedge clk) begin
    sum_q <= sum;
  end

  // Link transmit. These flops drive the link ports, and soft_rst_early
  // clears them so that the ports are zero from the first clock of a soft
  // reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_valid  <= 1'b0;
      tx_marker <= 1'b0;
      tx_index  <= '0;
      tx_data   <= '0;
    end else if (soft_rst || soft_rst_early) begin
      tx_valid  <= 1'b0;
      tx_marker <= 1'b0;
      tx_index  <= '0;
      tx_data   <= '0;
    end else begin
      unique case (role)
        RoleFirst: begin
          tx_valid  <= own.valid;
          tx_marker <= own.frame;
          tx_index  <= own.index;
          tx_data   <= own.data;
        end
        RoleMiddle: begin
          tx_valid  <= match;
          tx_marker <= match && local_frame;
          tx_index  <= local_index;
          tx_data   <= sum_sat;
        end
        default: begin
          tx_valid  <= 1'b0;
          tx_marker <= 1'b0;
          tx_index  <= '0;
          tx_data   <= '0;
        end
      endcase
    end
  end

  // Link status pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      missing    <= 1'b0;
      incomplete <= 1'b0;
    end else begin
      missing    <= local_valid && !read_hit && armed && !soft_rst;
      incomplete <= local_valid && !match && !soft_rst;
    end
  end

  // Final stage input, the sum on a last chip and the own partial otherwise
  sum_beat_t final_in;
  side_t     final_side;

  always_comb begin
    if (to_sum) begin
      final_in   = sum_q;
      final_side = sum_side_q;
    end else begin
      for (int b = 0; b < NumBeam; b++) begin
        for (int s = 0; s < SamplesPerClk; s++) begin
          for (int part = 0; part < 2; part++) begin
            final_in[b][s][part] = LinkSumWidth'($signed(own.data[b][s][part]));
          end
        end
      end
      final_side.valid      = own.valid;
      final_side.index      = own.index;
      final_side.new_bank   = own.new_bank;
      final_side.overrange  = own.overrange;
      final_side.ev_capture = own.ev_capture;
      final_side.incomplete = 1'b0;
    end
  end

  // Round half up and saturate
  logic  [NumBeam-1:0][SamplesPerClk-1:0][1:0][BeamWidth-1:0] beam_q;
  logic  [NumBeam-1:0][SamplesPerClk-1:0][1:0]                sat_q;
  side_t                                                      side_q;

  for (genvar b = 0; b < NumBeam; b++) begin : g_beam
    for (genvar s = 0; s < SamplesPerClk; s++) begin : g_sample
      for (genvar part = 0; part < 2; part++) begin : g_part
        logic signed [ BiasWidth-1:0] biased;
        logic signed [RoundWidth-1:0] rounded;

        // One bit wider than the sum, because two full-scale partials plus
        // the half would wrap
        assign biased  = BiasWidth'($signed(final_in[b][s][part])) + RoundHalf;
        assign rounded = biased[BiasWidth-1:GuardBits];

        always_ff @(posedge clk) begin
          if (rounded > BeamMax) begin
            beam_q[b][s][part] <= BeamMax[BeamWidth-1:0];
            sat_q[b][s][part]  <= 1'b1;
          end else if (rounded < BeamMin) begin
            beam_q[b][s][part] <= BeamMin[BeamWidth-1:0];
            sat_q[b][s][part]  <= 1'b1;
          end else begin
            beam_q[b][s][part] <= rounded[BeamWidth-1:0];
            sat_q[b][s][part]  <= 1'b0;
          end
        end

        logic unused_biased;
        assign unused_biased = ^biased[GuardBits-1:0];
      end

      assign out.data[b][s] = {beam_q[b][s][1], beam_q[b][s][0]};
      assign out.saturated[b][s] = |sat_q[b][s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_q <= '0;
    end else begin
      side_q <= final_side;
    end
  end

  // New-bank flags of beats that a soft reset clears here or in the delay go
  // with the next valid beat, as in the combiner
  logic [NumBeam-1:0] flag_in_flight;
  logic [NumBeam-1:0] flag_carry_q;

  always_comb begin
    for (int b = 0; b < NumBeam; b++) begin
      flag_in_flight[b] = |side_q.new_bank[b] || |sum_side_q.new_bank[b] || flushed_new_bank[b];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flag_carry_q <= '0;
    end else if (soft_rst) begin
      flag_carry_q <= flag_carry_q | flag_in_flight;
    end else if (out.valid) begin
      flag_carry_q <= '0;
    end
  end

  // Output, nothing leaves in a soft-reset clock
  assign out.valid      = side_q.valid && !soft_rst;
  assign out.index      = side_q.index;
  assign out.overrange  = soft_rst ? '0 : side_q.overrange;
  assign out.ev_capture = soft_rst ? '0 : side_q.ev_capture;
  assign out.incomplete = out.valid && side_q.incomplete;

  for (genvar b = 0; b < NumBeam; b++) begin : g_new_bank
    assign out.new_bank[b][0] = out.valid && (side_q.new_bank[b][0] || flag_carry_q[b]);
    assign out.new_bank[b][1] = out.valid && side_q.new_bank[b][1];
  end

endmodule
