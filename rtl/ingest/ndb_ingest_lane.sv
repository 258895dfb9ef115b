// One ingest lane: deskew FIFO, valid check and frame marker check
module ndb_ingest_lane #(
    parameter int unsigned Depth = ndb_pkg::DeskewDepth,
    parameter int unsigned WordWidth = ndb_pkg::SamplesPerClk * 2 * ndb_pkg::RawWidth,
    localparam int unsigned PtrWidth = $clog2(Depth),
    localparam int unsigned PeriodWidth = ndb_pkg::FramePeriodWidth
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   flush,
    input  logic                   search,
    input  logic                   active,
    input  logic [PeriodWidth-1:0] frame_period,
    input  logic [  WordWidth-1:0] word,
    input  logic                   valid,
    input  logic                   marker,
    output logic                   started,
    output logic [  WordWidth-1:0] head_word,
    output logic                   head_marker,
    output logic                   marker_err,
    output logic                   valid_err
);

  logic                   started_q;
  logic                   start_now;
  logic                   write;
  logic                   read;
  logic [   PtrWidth-1:0] write_ptr;
  logic [   PtrWidth-1:0] read_ptr;
  logic [    WordWidth:0] fifo_q     [Depth];
  logic [PeriodWidth-1:0] phase_q;
  logic [PeriodWidth-1:0] phase_now;
  logic [PeriodWidth-1:0] phase_step;
  logic                   marker_due;

  if ((1 << PtrWidth) != Depth) begin : g_depth_check
    $error("ndb_ingest_lane: Depth %0d is not a power of two", Depth);
  end

  // Write from the marked word on, read while released
  assign start_now = search && !started_q && valid && marker;
  assign started   = started_q || start_now;
  assign write     = started && !flush;
  assign read      = active;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      started_q <= 1'b0;
      write_ptr <= '0;
      read_ptr  <= '0;
    end else begin
      started_q <= started;
      if (write) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (read) begin
        read_ptr <= read_ptr + 1'b1;
      end
    end
  end

  // Storage, a word with valid low is kept as zero without a marker. The
  // write is not gated by flush, which keeps the alignment decision off the
  // enable of every storage flop. A flush resets the pointers anyway.
  always_ff @(posedge clk) begin
    if (started) begin
      fifo_q[write_ptr] <= {valid && marker, valid ? word : '0};
    end
  end

  assign {head_marker, head_word} = fifo_q[read_ptr];

  // Frame phase, zero in the marked clock
  assign phase_now = start_now ? '0 : phase_q;
  assign phase_step = phase_now + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      phase_q <= '0;
    end else if (started) begin
      phase_q <= (phase_step >= frame_period) ? '0 : phase_step;
    end
  end

  // Checks while released
  assign marker_due = phase_q == '0;
  assign valid_err  = active && !valid;
  assign marker_err = active && valid && (frame_period != '0) && (marker != marker_due);

endmodule
