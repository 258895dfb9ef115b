// Partial-sum link receive. While unaligned, a marked upstream beat is paired
// with the latest local frame that passed the reference point in the 127
// clocks before. The distance is the lag, and a lag inside the elastic window
// aligns the link and fixes the hop offset. While aligned, every beat's lag
// follows from its index and the offset, and sorts it into on time (stored in
// the elastic buffer), late or an index error. A marker that disagrees with
// the local beat of the same instant, or an index error, unaligns the link,
// and a marked beat then pairs again in the same clock.
//
// The local marker of an instant is known here only for a lag of zero or
// more. A beat that arrives ahead of its reference point (CAS_LAG below 7)
// carries its marker to the adder, which checks it there.
module ndb_cascade_rx
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned NumBeam = 4,
    parameter int unsigned KeyWidth = 7
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        soft_rst,
    input  logic                                                        enable,
    input  logic   [LagWidth-1:0]                                       cas_lag,
    input  logic                                                        link_valid,
    input  logic                                                        link_marker,
    input  index_t                                                      link_index,
    input  logic   [NumBeam-1:0][SamplesPerClk-1:0][1:0][LinkWidth-1:0] link_data,
    input  index_t                                                      local_index,
    input  logic                                                        local_frame,
    input  logic                                                        late_marker_err,
    output logic                                                        write,
    output logic   [KeyWidth-1:0]                                       write_key,
    output logic                                                        write_marker,
    output logic                                                        write_check,
    output logic   [NumBeam-1:0][SamplesPerClk-1:0][1:0][LinkWidth-1:0] write_data,
    output logic                                                        aligned,
    output logic                                                        armed,
    output index_t                                                      offset,
    output logic   [LagMeasWidth-1:0]                                   lag,
    output logic                                                        lag_valid,
    output logic                                                        align_done,
    output logic                                                        late,
    output logic                                                        index_err,
    output logic                                                        marker_lost
);

  localparam int unsigned DataWidth = NumBeam * SamplesPerClk * 2 * LinkWidth;
  localparam int unsigned LamWidth = 10;
  localparam int unsigned Window = 8;
  localparam int unsigned LateSpan = 128;

  // Reference point, one clock after the combiner output
  index_t ref_index_q;
  index_t frame_index_q;
  logic   frame_seen_q;

  always_ff @(posedge clk) begin
    ref_index_q <= local_index;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_index_q <= '0;
      frame_seen_q  <= 1'b0;
    end else if (local_frame) begin
      frame_index_q <= local_index;
      frame_seen_q  <= 1'b1;
    end
  end

  // Input flops, with the local view in the clock of arrival
  logic                 in_valid_q;
  logic                 in_marker_q;
  index_t               in_index_q;
  logic [DataWidth-1:0] in_data_q;
  index_t               arrive_index_q;
  index_t               arrive_frame_q;
  logic                 arrive_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q    <= 1'b0;
      in_marker_q   <= 1'b0;
      arrive_seen_q <= 1'b0;
    end else begin
      in_valid_q    <= link_valid && enable && !soft_rst;
      in_marker_q   <= link_marker;
      arrive_seen_q <= frame_seen_q;
    end
  end

  always_ff @(posedge clk) begin
    in_index_q     <= link_index;
    in_data_q      <= link_data;
    arrive_index_q <= ref_index_q;
    arrive_frame_q <= frame_index_q;
  end

  // Distances, free of the offset so that a beat right behind an aligning
  // one sees the new offset in the next stage
  logic                 check_valid_q;
  logic                 check_marker_q;
  logic                 check_seen_q;
  index_t               distance_q;  // N - i
  index_t               pair_distance_q;  // N - last local frame
  index_t               pair_offset_q;  // i - last local frame
  logic [KeyWidth:0]    check_index_q;
  logic [DataWidth-1:0] check_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= in_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    check_marker_q  <= in_marker_q;
    check_seen_q    <= arrive_seen_q;
    distance_q      <= arrive_index_q - in_index_q;
    pair_distance_q <= arrive_index_q - arrive_frame_q;
    pair_offset_q   <= in_index_q - arrive_frame_q;
    check_index_q   <= in_index_q[KeyWidth:0];
    check_data_q    <= in_data_q;
  end

  // Lag of an aligned beat, 2λ = N - i + offset
  logic                         aligned_q;
  index_t                       offset_q;
  index_t                       twice_lag;
  logic                         lag_in_range;
  logic signed [  LamWidth-1:0] beat_lag;
  logic signed [  LamWidth-1:0] window_low;
  logic signed [  LamWidth-1:0] window_high;
  logic signed [  LamWidth-1:0] late_high;
  logic                         on_time;
  logic                         is_late;
  logic                         bad_index;
  logic                         local_marker;
  logic                         marker_known;
  logic                         marker_bad;

  assign twice_lag    = distance_q + offset_q;
  assign lag_in_range = twice_lag[IndexWidth-1:LamWidth] == {(IndexWidth - LamWidth){twice_lag[LamWidth]}};
  assign beat_lag     = $signed(twice_lag[LamWidth:1]);
  assign window_high  = $signed(LamWidth'(cas_lag));
  assign window_low   = window_high - LamWidth'(Window - 1);
  assign late_high    = window_high + LamWidth'(LateSpan);

  assign on_time      = lag_in_range && !twice_lag[0] && beat_lag >= window_low && beat_lag <= window_high;
  assign is_late      = lag_in_range && !twice_lag[0] && beat_lag > window_high && beat_lag <= late_high;
  assign bad_index    = !on_time && !is_late;

  // The last local frame is the instant's own frame when the lag is not
  // negative, because frames are at least 128 clocks apart
  assign marker_known = !beat_lag[LamWidth-1];
  assign local_marker = check_seen_q && pair_offset_q == offset_q;
  assign marker_bad   = marker_known && check_marker_q != local_marker;

  logic aligned_beat;
  logic store_aligned;
  logic lose;

  assign aligned_beat  = aligned_q && check_valid_q;
  assign store_aligned = aligned_beat && on_time && !marker_bad;
  assign lose          = aligned_beat && (bad_index || (on_time && marker_bad));

  // Pairing with the latest local frame
  logic                    pairs;
  logic [LagMeasWidth-1:0] pair_lag;
  logic                    pair_fits;
  logic                    learn;

  assign pairs = check_valid_q && check_marker_q && (!aligned_q || lose) && check_seen_q &&
      pair_distance_q[IndexWidth-1:LagWidth+1] == '0;
  assign pair_lag = LagMeasWidth'(pair_distance_q[LagWidth:1]);
  assign pair_fits = pair_lag <= LagMeasWidth'(cas_lag) &&
      LagMeasWidth'(pair_lag) + LagMeasWidth'(Window - 1) >= LagMeasWidth'(cas_lag);
  assign learn = pairs && pair_fits;

  // Link state
  logic [3:0] arm_wait_q;
  logic       lag_valid_q;
  logic [LagMeasWidth-1:0] lag_q;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst || !enable) begin
      aligned_q <= 1'b0;
    end else if (learn) begin
      aligned_q <= 1'b1;
    end else if (lose || late_marker_err) begin
      aligned_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_q    <= '0;
      lag_q       <= '0;
      lag_valid_q <= 1'b0;
    end else begin
      if (learn) begin
        offset_q <= pair_offset_q;
      end
      if (pairs) begin
        lag_q       <= pair_lag;
        lag_valid_q <= 1'b1;
      end
    end
  end

  // The aligning beat reaches the adder CAS_LAG + 1 - λ clocks after it is
  // stored, and beats from there on count as missing when absent
  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      arm_wait_q <= '0;
    end else if (learn) begin
      arm_wait_q <= 4'(32'(cas_lag) + 1 - 32'(pair_lag));
    end else if (arm_wait_q != '0) begin
      arm_wait_q <= arm_wait_q - 1'b1;
    end
  end

  assign armed = aligned_q && arm_wait_q <= 4'd1;

  // Status pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      align_done  <= 1'b0;
      late        <= 1'b0;
      index_err   <= 1'b0;
      marker_lost <= 1'b0;
    end else begin
      align_done  <= learn && !soft_rst;
      late        <= aligned_beat && is_late && !soft_rst;
      index_err   <= aligned_beat && bad_index && !soft_rst;
      marker_lost <= ((aligned_beat && on_time && marker_bad) || late_marker_err) && !soft_rst;
    end
  end

  // Beats to the elastic buffer, keyed by their local index
  index_t key_offset;

  assign key_offset   = learn ? pair_offset_q : offset_q;
  assign write        = (learn || store_aligned) && !soft_rst;
  assign write_key    = check_index_q[KeyWidth:1] - key_offset[KeyWidth:1];
  assign write_marker = check_marker_q;
  assign write_check  = !learn && !marker_known;
  assign write_data   = check_data_q;

  assign aligned   = aligned_q;
  assign offset    = offset_q;
  assign lag       = lag_q;
  assign lag_valid = lag_valid_q;

  logic unused;
  assign unused = ^{check_index_q[0], key_offset[IndexWidth-1:KeyWidth+1], key_offset[0],
                    pair_distance_q[0], twice_lag[LamWidth-1:LamWidth-1]};

endmodule
