// Capture packer for element, beam and trajectory sources
//
// Element beats are compacted to the lanes of the mask and beam beats are
// taken whole, and the words are appended at the fill level of a window of
// ChunkCols buffer columns (256 bits, 8 words each). Every column that a beat
// completes is handed out in the clock after, at its place in the window, so
// the capture unit writes column c to the macros whose index is c modulo
// ChunkCols. A trajectory record is handed out whole in the clock it arrives.
module ndb_capture_pack #(
    parameter  int unsigned NumElem     = 16,
    parameter  int unsigned NumBeam     = 4,
    parameter  int unsigned ChunkCols   = 4,
    localparam int unsigned ColWidth    = 256,
    localparam int unsigned CountWidth  = $clog2(ChunkCols + 1),
    localparam int unsigned RecordWidth = 128 + NumElem * ndb_pkg::StTaps * 32
) (
    input logic clk,
    input logic rst_n,

    input logic                        run,       // low clears the packer
    input logic                        arm,       // one clock, capture started
    input logic [                 1:0] source,
    input logic                        on_event,
    input logic [ndb_pkg::MaxElem-1:0] lanes,

    ndb_elem_if.sink    raw,
    ndb_elem_if.sink    cal,
    ndb_beam_if.sink    beams,
    ndb_traj_if.capture traj,

    output logic                                 out_valid,
    output logic                                 out_record_valid,
    output logic [  ChunkCols-1:0]               out_cols,          // window places completed
    output logic [ CountWidth-1:0]               out_count,
    output logic [  ChunkCols-1:0][ColWidth-1:0] out_data,
    output logic [RecordWidth-1:0]               out_record
);

  import ndb_pkg::*;

  localparam int unsigned WordBits = 32;
  localparam int unsigned ColWords = ColWidth / WordBits;
  localparam int unsigned ColBits = $clog2(ColWords);
  localparam int unsigned ElemWords = SamplesPerClk * NumElem;
  localparam int unsigned BeamWords = SamplesPerClk * NumBeam;
  localparam int unsigned Words = (ElemWords > BeamWords) ? ElemWords : BeamWords;
  localparam int unsigned ChunkWords = ChunkCols * ColWords;
  localparam int unsigned SpanCols = 2 * ChunkCols;
  localparam int unsigned SpanWords = 2 * ChunkWords;
  localparam int unsigned FillWidth = $clog2(ChunkWords);
  localparam int unsigned TotalWidth = FillWidth + 1;
  localparam int unsigned WordCountWidth = $clog2(ChunkWords + 1);
  localparam int unsigned LaneCountWidth = $clog2(NumElem + 1);
  localparam int unsigned Entries = NumElem * StTaps;

  localparam logic [1:0] SourceRaw = 2'd0;
  localparam logic [1:0] SourceCal = 2'd1;
  localparam logic [1:0] SourceTraj = 2'd3;

  // Trajectory row fields
  localparam int unsigned TrajCountLsb = 32;
  localparam int unsigned TrajIndexLsb = 64;
  localparam int unsigned TrajWeightLsb = 128;

  // A beat completes at most ChunkCols columns
  if (ChunkWords < Words || (ChunkCols & (ChunkCols - 1)) != 0) begin : g_chunk_check
    $error(
        "ndb_capture_pack: %0d window columns are too few for a beat of %0d words", ChunkCols, Words
    );
  end

  typedef logic [WordBits-1:0] word_t;
  typedef word_t [ColWords-1:0] column_t;

  // Lane selection, frozen while a capture runs
  logic [       NumElem-1:0]                lane_mask;
  logic [     ElemWords-1:0][ElemWords-1:0] select;
  logic [     ElemWords-1:0][ElemWords-1:0] select_q;
  logic [LaneCountWidth-1:0]                lane_count;
  logic [LaneCountWidth-1:0]                lane_count_q;

  assign lane_mask = lanes[NumElem-1:0];

  if (NumElem < MaxElem) begin : g_lanes_unused
    logic unused_lanes;
    assign unused_lanes = ^lanes[MaxElem-1:NumElem];
  end

  always_comb begin
    logic [LaneCountWidth-1:0] rank;
    lane_count = '0;
    for (int unsigned l = 0; l < NumElem; l++) begin
      lane_count = lane_count + LaneCountWidth'(lane_mask[l]);
    end
    select = '0;
    rank   = '0;
    for (int unsigned l = 0; l < NumElem; l++) begin
      if (lane_mask[l]) begin
        select[rank][l] = 1'b1;
        select[32'(rank)+32'(lane_count)][NumElem+l] = 1'b1;
        rank = rank + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!run) begin
      select_q     <= select;
      lane_count_q <= lane_count;
    end
  end

  // Source beat, sample 0 words then sample 1 words
  logic                      stream_valid;
  logic  [SamplesPerClk-1:0] stream_event;
  word_t [    ElemWords-1:0] elem_words;
  word_t [    BeamWords-1:0] beam_words;
  logic                      is_elem;

  assign is_elem = (source == SourceRaw) || (source == SourceCal);

  always_comb begin
    case (source)
      SourceRaw: begin
        stream_valid = raw.valid;
        stream_event = raw.ev_capture;
      end
      SourceCal: begin
        stream_valid = cal.valid;
        stream_event = cal.ev_capture;
      end
      default: begin
        stream_valid = beams.valid;
        stream_event = beams.ev_capture;
      end
    endcase
  end

  for (genvar s = 0; s < SamplesPerClk; s++) begin : g_sample
    for (genvar l = 0; l < NumElem; l++) begin : g_lane
      logic [2*RawWidth-1:0] raw_word;

      assign raw_word = raw.data[s][l];
      assign elem_words[s*NumElem+l] = (source == SourceCal) ? cal.data[s][l] : {CalWidth'($signed(
          raw_word[2*RawWidth-1:RawWidth]
      )), CalWidth'($signed(
          raw_word[RawWidth-1:0]
      ))};
    end
    for (genvar b = 0; b < NumBeam; b++) begin : g_beam
      assign beam_words[SamplesPerClk*b+s] = beams.data[b][s];
    end
  end

  // Start of the capture
  logic armed_q;
  logic running_q;
  logic start_now;
  logic half;
  logic take;

  assign start_now = armed_q && (on_event ? |stream_event : stream_valid);
  assign half = armed_q && on_event && is_elem && !stream_event[0] && stream_event[1];
  assign take = (source != SourceTraj) && stream_valid && (running_q || start_now);

  // Trajectory records from the capture event index on. A record at or after
  // the event index is formed long after the event passed the ingest.
  logic   event_seen_q;
  index_t event_index_q;
  logic   traj_after;
  logic   traj_take;

  assign traj_after = (traj.index[63:32] > event_index_q[63:32])
      || ((traj.index[63:32] == event_index_q[63:32]) && (traj.index[31:0] >= event_index_q[31:0]));
  assign traj_take = (source == SourceTraj) && traj.valid
      && (running_q || (armed_q && (!on_event || (event_seen_q && traj_after))));

  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      armed_q      <= 1'b0;
      running_q    <= 1'b0;
      event_seen_q <= 1'b0;
    end else if (arm) begin
      armed_q <= 1'b1;
    end else if (source == SourceTraj) begin
      if (armed_q && on_event && !event_seen_q && |raw.ev_capture) begin
        event_seen_q <= 1'b1;
      end
      if (traj_take) begin
        armed_q   <= 1'b0;
        running_q <= 1'b1;
      end
    end else if (start_now) begin
      armed_q   <= 1'b0;
      running_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (armed_q && !event_seen_q && |raw.ev_capture) begin
      event_index_q <= raw.index + IndexWidth'(!raw.ev_capture[0]);
    end
  end

  // Stage 1, compacted words
  word_t [         Words-1:0] words_q;
  logic  [WordCountWidth-1:0] count_q;
  logic                       valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= take;
    end
  end

  // A start on sample 1 takes only that sample, in the sample 0 places
  word_t [ElemWords-1:0] elem_in;
  word_t [    Words-1:0] picked;

  always_comb begin
    for (int unsigned l = 0; l < NumElem; l++) begin
      elem_in[l] = half ? elem_words[NumElem+l] : elem_words[l];
      elem_in[NumElem+l] = half ? '0 : elem_words[NumElem+l];
    end
    picked = '0;
    for (int unsigned w = 0; w < Words; w++) begin
      if (!is_elem) begin
        picked[w] = (w < BeamWords) ? beam_words[w] : '0;
      end else if (w < ElemWords) begin
        for (int unsigned k = 0; k < ElemWords; k++) begin
          picked[w] = picked[w] | (elem_in[k] & {WordBits{select_q[w][k]}});
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    words_q <= picked;
    if (!is_elem) begin
      count_q <= WordCountWidth'(BeamWords);
    end else if (half) begin
      count_q <= WordCountWidth'(lane_count_q);
    end else begin
      count_q <= WordCountWidth'(2 * 32'(lane_count_q));
    end
  end

  // Stage 2, append at the fill level and hand out completed columns. The
  // window and the one after it are formed, because a beat can run on past
  // the end of the window.
  word_t       [ SpanWords-1:0] shifted;
  column_t     [  SpanCols-1:0] merged;
  column_t                      open_q;
  logic        [ FillWidth-1:0] fill_q;
  logic        [TotalWidth-1:0] total;
  logic        [ ChunkCols-1:0] done_cols;
  logic        [CountWidth-1:0] done_count;
  column_t     [ ChunkCols-1:0] chunk_q;
  logic        [ ChunkCols-1:0] chunk_cols_q;
  logic        [CountWidth-1:0] chunk_count_q;
  logic                         chunk_valid_q;
  int unsigned                  open_col;
  int unsigned                  open_words;
  int unsigned                  end_col;

  assign total = TotalWidth'(fill_q) + TotalWidth'(count_q);
  assign open_col = 32'(fill_q) >> ColBits;
  assign open_words = 32'(fill_q) & (ColWords - 1);
  assign end_col = 32'(total) >> ColBits;

  always_comb begin
    word_t [SpanWords-1:0] stage;
    stage = '0;
    for (int unsigned w = 0; w < Words; w++) begin
      stage[w] = words_q[w];
    end
    for (int unsigned bit_index = 0; bit_index < FillWidth; bit_index++) begin
      if (fill_q[bit_index]) begin
        for (int p = SpanWords - 1; p >= 0; p--) begin
          stage[p] = (p >= (1 << bit_index)) ? stage[p-(1<<bit_index)] : '0;
        end
      end
    end
    shifted = stage;
    for (int unsigned c = 0; c < SpanCols; c++) begin
      for (int unsigned p = 0; p < ColWords; p++) begin
        merged[c][p] = shifted[c*ColWords+p];
        if (c == open_col && p < open_words) begin
          merged[c][p] = merged[c][p] | open_q[p];
        end
      end
    end
  end

  // Window place r holds column r of this window or, below the open column,
  // column r of the next
  always_comb begin
    for (int unsigned r = 0; r < ChunkCols; r++) begin
      done_cols[r] = (r >= open_col) ? ((r + 1) * ColWords <= 32'(total))
                                     : ((ChunkCols + r + 1) * ColWords <= 32'(total));
    end
    done_count = CountWidth'(end_col - open_col);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      fill_q        <= '0;
      chunk_valid_q <= 1'b0;
      chunk_cols_q  <= '0;
      chunk_count_q <= '0;
    end else begin
      chunk_valid_q <= valid_q && (done_count != '0);
      chunk_cols_q  <= valid_q ? done_cols : '0;
      chunk_count_q <= valid_q ? done_count : '0;
      if (valid_q) begin
        fill_q <= total[FillWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q) begin
      open_q <= merged[end_col];
      for (int unsigned r = 0; r < ChunkCols; r++) begin
        if (done_cols[r]) begin
          chunk_q[r] <= (r >= open_col) ? merged[r] : merged[ChunkCols+r];
        end
      end
    end
  end

  // Trajectory record
  logic [RecordWidth-1:0] record;

  always_comb begin
    record = '0;
    record[1:0] = traj.beam;
    record[TrajCountLsb+:32] = traj.update_count;
    record[TrajIndexLsb+:IndexWidth] = traj.index;
    for (int unsigned k = 0; k < Entries; k++) begin
      record[TrajWeightLsb+k*WordBits+:WordBits] = traj.weight[k];
    end
  end

  assign out_valid = traj_take || chunk_valid_q;
  assign out_record_valid = traj_take;
  assign out_cols = chunk_cols_q;
  assign out_count = chunk_count_q;
  assign out_data = chunk_q;
  assign out_record = record;

  // Fields with no use in the packer
  logic unused;
  assign unused = ^{
    raw.frame,
    raw.overrange,
    raw.ev_bank,
    raw.ev_engine,
    raw.ev_eq,
    raw.ev_mask,
    raw.engine_op,
    cal.index,
    cal.frame,
    cal.overrange,
    cal.ev_bank,
    cal.ev_engine,
    cal.ev_eq,
    cal.ev_mask,
    cal.engine_op,
    beams.index,
    beams.saturated,
    beams.new_bank,
    beams.overrange
  };

endmodule
