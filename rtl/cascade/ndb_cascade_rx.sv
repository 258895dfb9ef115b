// Partial-sum link receive. While unaligned, a marked upstream beat is paired
// with the latest local frame that passed the reference point in the 127
// clocks before, and the clocks between them are the lag. A lag inside the
// elastic window aligns the link, and from then on a counter runs with the
// upstream index that a beat of the same lag would carry, so the lag of every
// later beat is the marker's lag plus half the distance to that counter. The
// lag sorts a beat into on time (stored in the elastic buffer), late or an
// index error. A marker that disagrees with the local beat of the same
// instant, or an index error, unaligns the link, and a marked beat then pairs
// again in the same clock.
//
// A beat is sorted in the clock after its arrival, and the outcome reaches
// the elastic buffer and the status one clock later. The record path needs
// the alignment in the clock of arrival, so we give it the state that the
// beat in the sort leaves, or the pairing of a marker beat that arrives now,
// which depends on no index arithmetic. So the clock of the marker beat that
// aligns the link counts as aligned, and a beat that costs the alignment
// leaves the link unaligned from the next clock.
//
// A beat with a negative lag (CAS_LAG below 7) arrives before its local beat
// passes the reference point, so we take the local markers of the next eight
// reference points from the combiner input, eight clocks ahead.
module ndb_cascade_rx
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned NumBeam  = 4,
    parameter int unsigned KeyWidth = 7
) (
    input  logic                                                             clk,
    input  logic                                                             rst_n,
    input  logic                                                             soft_rst,
    input  logic                                                             enable,
    input  logic   [    LagWidth-1:0]                                        cas_lag,
    input  logic                                                             link_valid,
    input  logic                                                             link_marker,
    input  index_t                                                           link_index,
    input  logic   [     NumBeam-1:0][SamplesPerClk-1:0][1:0][LinkWidth-1:0] link_data,
    input  index_t                                                           local_index,
    input  logic                                                             local_frame,
    input  logic                                                             early_frame,
    output logic                                                             write,
    output logic   [    KeyWidth-1:0]                                        write_key,
    output logic   [     NumBeam-1:0][SamplesPerClk-1:0][1:0][LinkWidth-1:0] write_data,
    output logic                                                             aligned,
    output logic                                                             aligned_now,
    output logic                                                             armed,
    output index_t                                                           offset,
    output logic   [LagMeasWidth-1:0]                                        lag,
    output logic                                                             lag_valid,
    output logic                                                             align_done,
    output logic                                                             late,
    output logic                                                             index_err,
    output logic                                                             marker_lost
);

  localparam int unsigned DataWidth = NumBeam * SamplesPerClk * 2 * LinkWidth;
  localparam int unsigned Half = IndexWidth / 2;
  localparam int unsigned StepWidth = 11;  // distance bits kept, sign included
  localparam int unsigned LagStepWidth = 13;
  localparam int unsigned Window = 8;
  localparam int unsigned LateSpan = 128;
  localparam logic [Half-1:0] CarryArm = '1 - 2 * Half'(SamplesPerClk) + 1'b1;
  localparam logic [Half-1:0] CarryNow = '1 - Half'(SamplesPerClk) + 1'b1;

  typedef logic signed [LagStepWidth-1:0] step_t;

  // Clocks since the last local frame passed the reference point, one clock
  // after the combiner output
  logic   [LagMeasWidth-1:0] since_frame_q;
  logic                      frame_seen_q;
  index_t                    frame_index_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_frame_q <= '1;
      frame_seen_q  <= 1'b0;
      frame_index_q <= '0;
    end else if (local_frame) begin
      since_frame_q <= '0;
      frame_seen_q  <= 1'b1;
      frame_index_q <= local_index;
    end else if (since_frame_q != '1) begin
      since_frame_q <= since_frame_q + 1'b1;
    end
  end

  // Local markers of the next reference points, bit k - 1 for the one k
  // clocks on. The combiner clears its beats in flight in a soft reset, so we
  // clear these alike.
  logic [EarlyLead-1:0] next_frames_q;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      next_frames_q <= '0;
    end else begin
      next_frames_q <= {early_frame, next_frames_q[EarlyLead-1:1]};
    end
  end

  // Input flops, with the local view in the clock of arrival
  logic                      in_valid_q;
  logic                      in_marker_q;
  index_t                    in_index_q;
  logic   [   DataWidth-1:0] in_data_q;
  logic   [LagMeasWidth-1:0] in_since_q;
  logic                      in_recent_q;
  index_t                    in_frame_index_q;
  logic   [   EarlyLead-1:0] in_next_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q  <= 1'b0;
      in_recent_q <= 1'b0;
    end else begin
      in_valid_q  <= link_valid && enable && !soft_rst;
      in_recent_q <= frame_seen_q && !since_frame_q[LagMeasWidth-1];
    end
  end

  always_ff @(posedge clk) begin
    in_marker_q      <= link_marker;
    in_index_q       <= link_index;
    in_data_q        <= link_data;
    in_since_q       <= since_frame_q;
    in_frame_index_q <= frame_index_q;
    in_next_q        <= next_frames_q;
  end

  // Pairing window of the lag
  function automatic logic fits(input logic [LagMeasWidth-1:0] since,
                                input logic [LagWidth-1:0] window_lag);
    return since <= LagMeasWidth'(window_lag) &&
        since + LagMeasWidth'(Window - 1) >= LagMeasWidth'(window_lag);
  endfunction

  // Expected upstream index of a beat arriving with the aligning lag, a
  // counter split at the half like the ingest's index
  logic            sort_learn;
  logic [Half-1:0] expect_lo_q;
  logic [Half-1:0] expect_hi_q;
  logic            expect_carry_q;
  logic [  Half:0] load_lo;
  logic [Half-1:0] load_hi;

  // The aligning beat's index plus one step, for the beat of the next clock
  assign load_lo = {1'b0, in_index_q[Half-1:0]} + (Half + 1)'(SamplesPerClk);
  assign load_hi = in_index_q[IndexWidth-1:Half] + Half'(load_lo[Half]);

  always_ff @(posedge clk) begin
    if (sort_learn) begin
      expect_lo_q    <= load_lo[Half-1:0];
      expect_hi_q    <= load_hi;
      expect_carry_q <= load_lo[Half-1:0] == CarryNow;
    end else begin
      expect_lo_q    <= expect_lo_q + Half'(SamplesPerClk);
      expect_carry_q <= expect_lo_q == CarryArm;
      if (expect_carry_q) begin
        expect_hi_q <= expect_hi_q + 1'b1;
      end
    end
  end

  // Distance of the arriving index to the counter
  typedef struct packed {
    logic [Half:0] low;  // with the borrow on top
    logic hi_same;
    logic hi_above;  // minuend high half one above
    logic hi_below;
  } distance_t;

  function automatic distance_t distance(input logic [Half-1:0] minuend_lo,
                                         input logic [Half-1:0] minuend_hi,
                                         input index_t subtrahend);
    distance_t result;
    result.low      = {1'b0, minuend_lo} - {1'b0, subtrahend[Half-1:0]};
    result.hi_same  = minuend_hi == subtrahend[IndexWidth-1:Half];
    result.hi_above = minuend_hi == subtrahend[IndexWidth-1:Half] + 1'b1;
    result.hi_below = minuend_hi + 1'b1 == subtrahend[IndexWidth-1:Half];
    return result;
  endfunction

  // Sort, λ = aligning lag + distance / 2
  logic                         sort_aligned_q;
  logic      [LagMeasWidth-1:0] align_lag_q;
  distance_t                    gap;
  logic                         gap_small;
  step_t                        beat_lag;
  step_t                        window_high;
  step_t                        window_low;
  step_t                        late_high;
  logic                         on_time;
  logic                         is_late;
  logic                         bad_index;
  logic                         ahead;
  logic                         local_marker;
  logic                         marker_bad;

  assign gap = distance(expect_lo_q, expect_hi_q, in_index_q);

  // The distance is small when its high half is the sign extension of the
  // low one. With a borrow out of the low half, a high half one above means
  // zero and an equal one means all ones.
  logic hi_zero;
  logic hi_ones;

  assign hi_zero = gap.low[Half] ? gap.hi_above : gap.hi_same;
  assign hi_ones = gap.low[Half] ? gap.hi_same : gap.hi_below;
  assign gap_small = (hi_zero && gap.low[Half-1:StepWidth-1] == '0) ||
      (hi_ones && gap.low[Half-1:StepWidth-1] == '1);

  assign beat_lag = step_t'(align_lag_q) + step_t'($signed(gap.low[StepWidth-1:1]));
  assign window_high = step_t'(cas_lag);
  assign window_low = window_high - step_t'(Window - 1);
  assign late_high = window_high + step_t'(LateSpan);

  assign on_time = gap_small && !gap.low[0] && beat_lag >= window_low && beat_lag <= window_high;
  assign is_late = gap_small && !gap.low[0] && beat_lag > window_high && beat_lag <= late_high;
  assign bad_index = !on_time && !is_late;

  // With a lag of zero or more the last local frame is the instant's own
  // frame, because frames are at least 128 clocks apart. A lag of -k takes
  // the marker of the reference point k clocks on.
  assign ahead = beat_lag[LagStepWidth-1];
  assign local_marker = ahead ? in_next_q[~beat_lag[2:0]] :
      in_recent_q && step_t'(in_since_q) == beat_lag;
  assign marker_bad = in_marker_q != local_marker;

  logic aligned_beat;
  logic store_aligned;
  logic lose;
  logic pairs;

  assign aligned_beat  = sort_aligned_q && in_valid_q;
  assign store_aligned = aligned_beat && on_time && !marker_bad;
  assign lose          = aligned_beat && (bad_index || (on_time && marker_bad));

  // Pairing with the latest local frame
  assign pairs         = in_valid_q && in_marker_q && (!sort_aligned_q || lose) && in_recent_q;
  assign sort_learn    = pairs && fits(in_since_q, cas_lag) && !soft_rst;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst || !enable) begin
      sort_aligned_q <= 1'b0;
    end else if (sort_learn) begin
      sort_aligned_q <= 1'b1;
    end else if (lose) begin
      sort_aligned_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      align_lag_q <= '0;
    end else if (sort_learn) begin
      align_lag_q <= in_since_q;
    end
  end

  // Alignment in the clock of arrival: the state that the beat in the sort
  // leaves, or a marker beat that arrives now and pairs
  logic arrive_pairs;

  assign arrive_pairs = link_valid && link_marker && frame_seen_q &&
      !since_frame_q[LagMeasWidth-1] && fits(
      since_frame_q, cas_lag
  );
  assign aligned_now = enable && !soft_rst &&
      (sort_learn || (sort_aligned_q && !lose) || arrive_pairs);

  // Outcome and beat, one clock on
  logic                      check_valid_q;
  logic                      check_marker_q;
  logic                      check_recent_q;
  logic                      check_ahead_q;
  logic                      check_learn_q;
  logic                      check_pairs_q;
  logic                      check_store_q;
  logic                      check_late_q;
  logic                      check_index_err_q;
  logic                      check_marker_lost_q;
  logic   [        Half-1:0] check_index_lo_q;
  logic   [        Half-1:0] check_index_hi_q;
  logic   [   DataWidth-1:0] check_data_q;
  logic   [LagMeasWidth-1:0] check_since_q;
  index_t                    check_frame_index_q;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      check_valid_q       <= 1'b0;
      check_learn_q       <= 1'b0;
      check_pairs_q       <= 1'b0;
      check_store_q       <= 1'b0;
      check_late_q        <= 1'b0;
      check_index_err_q   <= 1'b0;
      check_marker_lost_q <= 1'b0;
    end else begin
      check_valid_q       <= in_valid_q;
      check_learn_q       <= sort_learn;
      check_pairs_q       <= pairs;
      check_store_q       <= store_aligned;
      check_late_q        <= aligned_beat && is_late;
      check_index_err_q   <= aligned_beat && bad_index;
      check_marker_lost_q <= aligned_beat && on_time && marker_bad;
    end
  end

  always_ff @(posedge clk) begin
    check_marker_q      <= in_marker_q;
    check_recent_q      <= in_recent_q;
    check_ahead_q       <= ahead;
    check_index_lo_q    <= in_index_q[Half-1:0];
    check_index_hi_q    <= in_index_q[IndexWidth-1:Half];
    check_data_q        <= in_data_q;
    check_since_q       <= in_since_q;
    check_frame_index_q <= in_frame_index_q;
  end

  // Link state
  logic                    aligned_q;
  logic                    learn;
  logic [             3:0] arm_wait_q;
  logic                    lag_valid_q;
  logic [LagMeasWidth-1:0] lag_q;
  logic [      KeyWidth:0] offset_key_q;

  assign learn = check_learn_q && !soft_rst;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst || !enable) begin
      aligned_q <= 1'b0;
    end else begin
      aligned_q <= sort_aligned_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lag_q        <= '0;
      lag_valid_q  <= 1'b0;
      offset_key_q <= '0;
    end else begin
      if (learn) begin
        offset_key_q <= check_index_lo_q[KeyWidth:0] - check_frame_index_q[KeyWidth:0];
      end
      if (check_pairs_q && !soft_rst) begin
        lag_q       <= check_since_q;
        lag_valid_q <= 1'b1;
      end
    end
  end

  // Hop offset for the register file, upstream index less the local frame
  // index of the pair, formed in halves over the two clocks after alignment
  logic              offset_step_q;
  logic   [  Half:0] offset_lo_q;
  logic   [Half-1:0] offset_hi_a_q;
  logic   [Half-1:0] offset_hi_b_q;
  index_t            offset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_step_q <= 1'b0;
      offset_q      <= '0;
    end else begin
      offset_step_q <= learn;
      if (offset_step_q) begin
        offset_q <= {
          offset_hi_a_q - offset_hi_b_q - Half'(offset_lo_q[Half]), offset_lo_q[Half-1:0]
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (learn) begin
      offset_lo_q   <= {1'b0, check_index_lo_q} - {1'b0, check_frame_index_q[Half-1:0]};
      offset_hi_a_q <= check_index_hi_q;
      offset_hi_b_q <= check_frame_index_q[IndexWidth-1:Half];
    end
  end

  // The aligning beat reaches the adder CAS_LAG + 1 - λ clocks after it is
  // stored, and beats from there on count as missing when absent
  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      arm_wait_q <= '0;
    end else if (learn) begin
      arm_wait_q <= 4'(32'(cas_lag) + 1 - 32'(check_since_q));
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
      align_done  <= learn;
      late        <= check_late_q && !soft_rst;
      index_err   <= check_index_err_q && !soft_rst;
      marker_lost <= check_marker_lost_q && !soft_rst;
    end
  end

  // Beats to the elastic buffer, keyed by their local index
  logic [KeyWidth:0] key_offset;

  assign key_offset   = learn ? check_index_lo_q[KeyWidth:0] - check_frame_index_q[KeyWidth:0] :
      offset_key_q;
  assign write = (learn || check_store_q) && !soft_rst;
  assign write_key = check_index_lo_q[KeyWidth:1] - key_offset[KeyWidth:1];
  assign write_data = check_data_q;

  assign aligned = aligned_q;
  assign offset = offset_q;
  assign lag = lag_q;
  assign lag_valid = lag_valid_q;

  logic unused;
  assign unused = ^{check_index_lo_q[0], key_offset[0], check_marker_q, check_recent_q, check_ahead_q,
                    check_valid_q};

endmodule
