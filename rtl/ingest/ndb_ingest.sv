// Element ingest: lane alignment, masking, sample index and timed events
//
// Each lane writes its own deskew FIFO from its frame marker on, and the lanes
// that take part are read together from the frame pulse plus the release
// delay. We register the lane ports first, so a marked word is at the output
// four clocks after the release clock. Armed event slots are compared with the
// index two beats ahead in registered halves, and the event is placed on its
// sample as the beat leaves, together with any mask change it makes.
module ndb_ingest #(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   soft_rst,
    input  logic                  [NumElem*48-1:0] lane_data,
    input  logic                  [   NumElem-1:0] lane_valid,
    input  logic                  [   NumElem-1:0] lane_marker,
    input  logic                                   frame_pulse,
    input  ndb_pkg::ingest_cfg_t                   cfg,
    output ndb_pkg::ingest_stat_t                  stat,
           ndb_event_if.ingest                     events,
           ndb_playback_if.ingest                  playback,
           ndb_elem_if.source                      out
);

  import ndb_pkg::*;

  localparam int unsigned SampleWidth = 2 * RawWidth;
  localparam int unsigned LaneWidth = SamplesPerClk * SampleWidth;
  localparam int unsigned HalfWidth = IndexWidth / 2;

  // Event targets, in the order of the schedule slots
  localparam int unsigned NumTarget = 2 * NumBeam + 3;
  localparam int unsigned TargetEngine = NumBeam;
  localparam int unsigned TargetEq = 2 * NumBeam;
  localparam int unsigned TargetMask = TargetEq + 1;
  localparam int unsigned TargetCapture = TargetEq + 2;

  // The quiet window counts one clock more for the port register
  localparam int unsigned QuietClocks = 16;
  localparam int unsigned QuietWidth = $clog2(QuietClocks + 2);
  localparam logic [QuietWidth-1:0] QuietDone = QuietWidth'(QuietClocks + 1);

  // Index counter runs two beats ahead of the output
  localparam int unsigned LeadBeats = 2;
  localparam logic [HalfWidth-1:0] IndexStep = SamplesPerClk;
  localparam logic [HalfWidth-1:0] LeadReset = LeadBeats * SamplesPerClk;
  localparam index_t MidReset = IndexWidth'(SamplesPerClk);
  localparam logic [HalfWidth-1:0] CarryArm = '1 - 2 * IndexStep + 1'b1;

  typedef enum logic [1:0] {
    ALIGN_WAIT,
    ALIGN_ARM,
    ALIGN_RUN
  } align_state_e;

  // I or Q of a sample at either end of the range
  function automatic logic full_scale(input logic [2*RawWidth-1:0] sample);
    logic [RawWidth-1:0] low;
    logic [RawWidth-1:0] high;
    low  = {1'b1, {(RawWidth - 1) {1'b0}}};
    high = {1'b0, {(RawWidth - 1) {1'b1}}};
    return sample[RawWidth-1:0] == low || sample[RawWidth-1:0] == high ||
        sample[2*RawWidth-1:RawWidth] == low || sample[2*RawWidth-1:RawWidth] == high;
  endfunction

  typedef logic [LaneWidth-1:0] lane_word_t;
  typedef logic [NumElem-1:0] lane_bits_t;
  typedef logic [SamplesPerClk-1:0][NumElem-1:0][SampleWidth-1:0] beat_data_t;
  typedef logic [SamplesPerClk-1:0][NumElem-1:0] beat_flags_t;
  typedef logic [SamplesPerClk-1:0][NumTarget-1:0] beat_events_t;

  // Lane ports
  lane_word_t [NumElem-1:0] lane_word_q;
  lane_bits_t lane_valid_q;
  lane_bits_t lane_marker_q;
  logic frame_q;

  // Alignment
  logic [QuietWidth-1:0] quiet_count;
  logic quiet_done;
  align_state_e state_q;
  align_state_e state_next;
  lane_bits_t part_q;
  lane_bits_t part_now;
  logic [ReleaseDelayWidth-1:0] delay_q;
  logic [FramePeriodWidth-1:0] period_q;
  logic [FramePeriodWidth-1:0] period_now;
  logic hold;
  logic running;
  logic pulse_seen;
  logic start;
  logic check_now;
  logic all_started;
  logic release_now;
  logic fail_now;
  logic loss_now;
  lane_bits_t mask_q;

  // Lanes
  lane_bits_t lane_search;
  lane_bits_t lane_active;
  logic lane_flush;
  lane_bits_t lane_started;
  lane_word_t [NumElem-1:0] lane_head_word;
  lane_bits_t lane_head_marker;
  lane_bits_t lane_marker_err;
  lane_bits_t lane_valid_err;

  // Status pulses
  lane_bits_t marker_err_q;
  lane_bits_t valid_err_q;
  logic align_done_q;
  logic align_lost_q;

  // Index
  logic [HalfWidth-1:0] lead_lo;
  logic [HalfWidth-1:0] lead_hi;
  logic lead_carry;
  index_t index_lead;
  index_t index_mid;
  index_t index_out;
  index_t frame_index_q;

  // Event slots
  logic [NumTarget-1:0] slot_armed;
  index_t [NumTarget-1:0] slot_index;
  logic [NumTarget-1:0] armed_q;
  logic [NumTarget-1:0] match_lo_q;
  logic [NumTarget-1:0] match_hi_q;
  logic [NumTarget-1:0] odd_q;
  logic [NumTarget-1:0] fire;
  beat_events_t fire_sample;

  // Read stage
  logic playback_now;
  logic read_valid_q;
  logic read_playback_q;
  logic read_frame_q;
  beat_data_t read_data_q;

  // Output stage
  logic beat_valid;
  beat_flags_t sample_mask;
  beat_flags_t lane_zero;
  beat_flags_t overrange;
  logic out_valid_q;
  logic out_frame_q;
  beat_data_t out_data_q;
  beat_flags_t out_overrange_q;
  beat_events_t out_event_q;
  ectl_t [NumBeam-1:0] out_engine_op_q;
  logic [NumElem-1:0][1:0] overrange_count_q;

  // Port register
  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < NumElem; l++) begin
      lane_word_q[l] <= lane_data[l*LaneWidth+:LaneWidth];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_valid_q  <= '0;
      lane_marker_q <= '0;
      frame_q       <= 1'b0;
    end else begin
      lane_valid_q  <= lane_valid;
      lane_marker_q <= lane_marker;
      frame_q       <= frame_pulse;
    end
  end

  // Quiet window after a reset
  assign quiet_done = quiet_count == QuietDone;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      quiet_count <= '0;
    end else if (!quiet_done) begin
      quiet_count <= quiet_count + 1'b1;
    end
  end

  // Alignment control
  assign hold = soft_rst || cfg.realign;
  assign running = state_q == ALIGN_RUN;
  assign part_now = (state_q == ALIGN_WAIT) ? ~mask_q : part_q;
  assign period_now = start ? cfg.frame_period : period_q;
  assign pulse_seen = (state_q == ALIGN_WAIT) && frame_q && quiet_done;
  assign start = pulse_seen && !hold;
  assign check_now   = !hold && ((start && cfg.release_delay == '0) ||
                                 (state_q == ALIGN_ARM && delay_q == '0));
  assign all_started = &(lane_started | ~part_now);
  assign release_now = check_now && all_started;
  assign fail_now = check_now && !all_started;
  assign loss_now = running && !hold && cfg.auto_realign && (|(lane_marker_err & ~mask_q));

  always_comb begin
    state_next = state_q;
    case (state_q)
      ALIGN_WAIT: begin
        if (check_now) begin
          state_next = release_now ? ALIGN_RUN : ALIGN_WAIT;
        end else if (start) begin
          state_next = ALIGN_ARM;
        end
      end
      ALIGN_ARM: begin
        if (check_now) begin
          state_next = release_now ? ALIGN_RUN : ALIGN_WAIT;
        end
      end
      ALIGN_RUN: begin
        if (loss_now) begin
          state_next = ALIGN_WAIT;
        end
      end
      default: state_next = ALIGN_WAIT;
    endcase
    if (hold) begin
      state_next = ALIGN_WAIT;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q  <= ALIGN_WAIT;
      part_q   <= '0;
      delay_q  <= '0;
      period_q <= '0;
    end else begin
      state_q <= state_next;
      if (start) begin
        part_q   <= ~mask_q;
        delay_q  <= cfg.release_delay - 1'b1;
        period_q <= cfg.frame_period;
      end else if (state_q == ALIGN_ARM) begin
        delay_q <= delay_q - 1'b1;
      end
    end
  end

  // Lanes. A lane may start in a clock of soft reset or realign, and the flush
  // in that clock undoes it, so the search is not gated by them.
  assign lane_search = part_now & {NumElem{pulse_seen || state_q == ALIGN_ARM}};
  assign lane_active = part_q & {NumElem{running && !soft_rst}};
  assign lane_flush  = state_next == ALIGN_WAIT;

  for (genvar l = 0; l < NumElem; l++) begin : g_lane
    ndb_ingest_lane #(
        .Depth    (DeskewDepth),
        .WordWidth(LaneWidth)
    ) u_lane (
        .clk         (clk),
        .rst_n       (rst_n),
        .flush       (lane_flush),
        .search      (lane_search[l]),
        .active      (lane_active[l]),
        .frame_period(period_now),
        .word        (lane_word_q[l]),
        .valid       (lane_valid_q[l]),
        .marker      (lane_marker_q[l]),
        .started     (lane_started[l]),
        .head_word   (lane_head_word[l]),
        .head_marker (lane_head_marker[l]),
        .marker_err  (lane_marker_err[l]),
        .valid_err   (lane_valid_err[l])
    );
  end

  // Status pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marker_err_q <= '0;
      valid_err_q  <= '0;
      align_done_q <= 1'b0;
      align_lost_q <= 1'b0;
    end else begin
      marker_err_q <= (lane_marker_err & ~mask_q) | (part_now & ~lane_started & {NumElem{fail_now}});
      valid_err_q  <= lane_valid_err & ~mask_q;
      align_done_q <= release_now;
      align_lost_q <= loss_now;
    end
  end

  // Sample index, the high half steps one clock after the carry is seen
  assign index_lead = {lead_hi, lead_lo};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead_lo    <= LeadReset;
      lead_hi    <= '0;
      lead_carry <= 1'b0;
      index_mid  <= MidReset;
      index_out  <= '0;
    end else begin
      lead_lo    <= lead_lo + IndexStep;
      lead_carry <= lead_lo == CarryArm;
      if (lead_carry) begin
        lead_hi <= lead_hi + 1'b1;
      end
      index_mid <= index_lead;
      index_out <= index_mid;
    end
  end

  // Slot view
  for (genvar b = 0; b < NumBeam; b++) begin : g_beam_slot
    assign slot_armed[b]              = events.bank_armed[b];
    assign slot_index[b]              = events.bank_index[b];
    assign slot_armed[TargetEngine+b] = events.engine_armed[b];
    assign slot_index[TargetEngine+b] = events.engine_index[b];
  end

  assign slot_armed[TargetEq]      = events.eq_armed;
  assign slot_index[TargetEq]      = events.eq_index;
  assign slot_armed[TargetMask]    = events.mask_armed;
  assign slot_index[TargetMask]    = events.mask_index;
  assign slot_armed[TargetCapture] = events.capture_armed;
  assign slot_index[TargetCapture] = events.capture_index;

  // Event match, two beats ahead
  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < NumTarget; t++) begin
      match_lo_q[t] <= slot_index[t][HalfWidth-1:1] == index_lead[HalfWidth-1:1];
      match_hi_q[t] <= slot_index[t][IndexWidth-1:HalfWidth] == index_lead[IndexWidth-1:HalfWidth];
      odd_q[t]      <= slot_index[t][0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q <= '0;
    end else begin
      armed_q <= slot_armed;
    end
  end

  // A slot must stay armed through both stages, so a flushed slot never fires
  assign fire = armed_q & slot_armed & match_lo_q & match_hi_q & {NumTarget{!soft_rst}};

  for (genvar s = 0; s < SamplesPerClk; s++) begin : g_fire_sample
    assign fire_sample[s] = fire & ((s == 0) ? ~odd_q : odd_q);
  end

  assign events.bank_fired    = fire[NumBeam-1:0];
  assign events.engine_fired  = fire[TargetEngine+:NumBeam];
  assign events.eq_fired      = fire[TargetEq];
  assign events.mask_fired    = fire[TargetMask];
  assign events.capture_fired = fire[TargetCapture];
  assign events.index         = index_out;

  // Read stage, playback replaces the lane FIFOs
  assign playback_now         = playback.active && !soft_rst;
  assign playback.take        = playback_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q    <= 1'b0;
      read_playback_q <= 1'b0;
      read_frame_q    <= 1'b0;
    end else begin
      read_valid_q    <= !soft_rst && (playback_now || running);
      read_playback_q <= playback_now;
      read_frame_q    <= !playback_now && running && (|(lane_head_marker & part_q));
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < SamplesPerClk; s++) begin
      for (int unsigned l = 0; l < NumElem; l++) begin
        read_data_q[s][l] <= playback_now ? playback.data[s][l]
                                          : lane_head_word[l][s*SampleWidth+:SampleWidth];
      end
    end
  end

  // Masks per sample, a timed change on sample 1 leaves sample 0 on the old mask
  assign beat_valid = read_valid_q && !soft_rst;

  for (genvar s = 0; s < SamplesPerClk; s++) begin : g_sample_mask
    assign sample_mask[s] = (fire[TargetMask] && (s > 0 || !odd_q[TargetMask])) ?
        events.mask_value : mask_q;
    assign lane_zero[s] = sample_mask[s] | ~(part_q | {NumElem{read_playback_q}}) |
        {NumElem{!beat_valid}};
    for (genvar l = 0; l < NumElem; l++) begin : g_overrange
      assign overrange[s][l] = !lane_zero[s][l] && full_scale(read_data_q[s][l]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_q <= '0;
    end else if (fire[TargetMask]) begin
      mask_q <= events.mask_value;
    end else if (cfg.elem_mask_write) begin
      mask_q <= cfg.elem_mask[NumElem-1:0];
    end
  end

  // Output stage
  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < SamplesPerClk; s++) begin
      for (int unsigned l = 0; l < NumElem; l++) begin
        out_data_q[s][l] <= lane_zero[s][l] ? '0 : read_data_q[s][l];
      end
    end
    out_overrange_q <= overrange;
    for (int unsigned l = 0; l < NumElem; l++) begin
      overrange_count_q[l] <= 2'(overrange[0][l]) + 2'(overrange[1][l]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q     <= 1'b0;
      out_frame_q     <= 1'b0;
      out_event_q     <= '0;
      out_engine_op_q <= '0;
      frame_index_q   <= '0;
    end else begin
      out_valid_q <= beat_valid;
      out_frame_q <= beat_valid && read_frame_q;
      out_event_q <= fire_sample;
      for (int unsigned b = 0; b < NumBeam; b++) begin
        out_engine_op_q[b] <= fire[TargetEngine+b] ? events.engine_op[b] : '0;
      end
      if (beat_valid && read_frame_q) begin
        frame_index_q <= index_mid;
      end
    end
  end

  assign out.valid     = out_valid_q;
  assign out.index     = index_out;
  assign out.frame     = out_frame_q;
  assign out.data      = out_data_q;
  assign out.overrange = out_overrange_q;
  assign out.engine_op = out_engine_op_q;

  // Events of the first soft-reset clock are already on the output, and they
  // are dropped here so that no unit acts on an event once the soft reset
  // has started
  for (genvar s = 0; s < SamplesPerClk; s++) begin : g_out_event
    logic [NumTarget-1:0] out_event;

    assign out_event         = soft_rst ? '0 : out_event_q[s];
    assign out.ev_bank[s]    = out_event[NumBeam-1:0];
    assign out.ev_engine[s]  = out_event[TargetEngine+:NumBeam];
    assign out.ev_eq[s]      = out_event[TargetEq];
    assign out.ev_mask[s]    = out_event[TargetMask];
    assign out.ev_capture[s] = out_event[TargetCapture];
  end

  // Status
  always_comb begin
    stat                         = '0;
    stat.aligned                 = running;
    stat.align_done              = align_done_q;
    stat.align_lost              = align_lost_q;
    stat.marker_err[NumElem-1:0] = marker_err_q;
    stat.valid_err[NumElem-1:0]  = valid_err_q;
    for (int unsigned l = 0; l < NumElem; l++) begin
      stat.overrange[l] = overrange_count_q[l];
    end
    stat.elem_mask[NumElem-1:0] = mask_q;
    stat.index                  = index_out;
    stat.frame_index            = frame_index_q;
  end

endmodule
