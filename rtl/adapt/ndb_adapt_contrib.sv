// Contribution records of a cascade role, in key order
//
// The sequencer queues one record per snapshot and beam, already in key
// order. A pass record waits at the head for its e, q and start norm, which
// the step stage hands over in pass order. Every other kind leaves as soon as
// it reaches the head, and records leave at most once every 8 clocks, the
// time a record takes on the link. A trip that acts on a beam abandons the
// beam's passes whose records have not left before the clock of A, also one
// whose record the sequencer pushes in that clock or the next, and their
// snapshots get frozen records.
module ndb_adapt_contrib
  import ndb_pkg::*;
  import ndb_adapt_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter  int unsigned NumBeam  = 4,
    localparam int unsigned SumWidth = 28,
    localparam int unsigned AccWidth = 56
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Records from the sequencer
    input  logic             rec_push,
    input  rec_kind_e        rec_kind,
    input  logic      [ 1:0] rec_beam,
    input  logic      [27:0] rec_snap,
    input  logic      [ 7:0] rec_applied,
    input  logic             rec_frozen,
    output logic             rec_ready,

    // e and q of each pass
    input logic                       con_valid,
    input logic signed [SumWidth-1:0] con_e_re,
    input logic signed [SumWidth-1:0] con_e_im,
    input logic        [AccWidth-1:0] con_q,
    input logic        [AccWidth-1:0] con_norm,

    // Trips acting on a beam in this clock
    input logic [NumBeam-1:0] abandon,

    output logic     contrib_valid,
    output contrib_t contrib,

    // A pass record has left, its hold time starts
    output logic       pass_end,
    output logic [1:0] pass_end_beam
);

  // The largest burst comes when a pass waits for its beam's update. The
  // records of its snapshot, of the two descriptors that the sequencer queues
  // and of the dropped snapshot that the former holds then arrive together,
  // 4 * NumBeam records, rounded up to a power of two here. A full queue
  // only holds the sequencer back.
  localparam int unsigned Depth = 4 * (1 << $clog2(NumBeam));
  localparam int unsigned PaceClocks = 8;
  localparam int unsigned PaceWidth = $clog2(PaceClocks);
  localparam int unsigned BeamIndexWidth = (NumBeam > 1) ? $clog2(NumBeam) : 1;
  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned SumDepth = 4;
  localparam int unsigned SumPtrWidth = $clog2(SumDepth);

  typedef struct packed {
    rec_kind_e kind;
    logic [1:0] beam;
    logic [27:0] snap;
    logic [7:0] applied;
    logic frozen;
  } entry_t;

  typedef struct packed {
    logic signed [SumWidth-1:0] e_re;
    logic signed [SumWidth-1:0] e_im;
    logic [AccWidth-1:0] q;
    logic [AccWidth-1:0] norm;
  } sums_t;

  entry_t [Depth-1:0] queue;
  logic [PtrWidth-1:0] rd_ptr;
  logic [PtrWidth-1:0] wr_ptr;
  logic [PtrWidth:0] count;

  sums_t [SumDepth-1:0] sums;
  logic [SumPtrWidth-1:0] sums_rd_ptr;
  logic [SumPtrWidth-1:0] sums_wr_ptr;
  logic [SumPtrWidth:0] sums_count;

  entry_t head;
  sums_t head_sums;
  logic emit;
  logic [PaceWidth-1:0] pace;

  assign head = queue[rd_ptr];
  assign head_sums = sums[sums_rd_ptr];
  assign emit = count != '0 && pace == '0 && (head.kind != KindPass || sums_count != '0);

  // Link pace
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pace <= '0;
    end else if (emit) begin
      pace <= PaceWidth'(PaceClocks - 1);
    end else if (pace != '0) begin
      pace <= pace - 1'b1;
    end
  end

  // The push decided in this clock lands one clock later
  assign rec_ready = (32'(count) + 32'(rec_push)) < Depth;

  // Record queue
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= '0;
    end else begin
      if (rec_push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (emit) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      count <= count + (PtrWidth + 1)'(rec_push) - (PtrWidth + 1)'(emit);
    end
  end

  // Passes abandoned by a trip, which wait for their sums and leave as frozen
  // records. A pass that starts in the clock of A is pushed a clock later, so
  // we keep each trip for one more clock.
  logic [Depth-1:0] abandoned;
  logic [NumBeam-1:0] abandon_last;
  logic [NumBeam-1:0] abandon_now;
  logic head_abandoned;

  assign abandon_now = abandon | abandon_last;
  assign head_abandoned = abandoned[rd_ptr]
      || (head.kind == KindPass && abandon_now[BeamIndexWidth'(head.beam)]);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      abandoned    <= '0;
      abandon_last <= '0;
    end else begin
      abandon_last <= abandon;
      for (int slot = 0; slot < Depth; slot++) begin
        if (queue[slot].kind == KindPass && abandon_now[BeamIndexWidth'(queue[slot].beam)]) begin
          abandoned[slot] <= 1'b1;
        end
      end
      if (rec_push) begin
        abandoned[wr_ptr] <= rec_kind == KindPass && abandon_now[BeamIndexWidth'(rec_beam)];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rec_push) begin
      queue[wr_ptr] <= '{
          kind: rec_kind,
          beam: rec_beam,
          snap: rec_snap,
          applied: rec_applied,
          frozen: rec_frozen
      };
    end
  end

  // Sums of the passes, in pass order
  logic sums_pop;
  assign sums_pop = emit && head.kind == KindPass;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sums_rd_ptr <= '0;
      sums_wr_ptr <= '0;
      sums_count  <= '0;
    end else begin
      if (con_valid) begin
        sums_wr_ptr <= sums_wr_ptr + 1'b1;
      end
      if (sums_pop) begin
        sums_rd_ptr <= sums_rd_ptr + 1'b1;
      end
      sums_count <= sums_count + (SumPtrWidth + 1)'(con_valid) - (SumPtrWidth + 1)'(sums_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (con_valid) begin
      sums[sums_wr_ptr] <= '{e_re: con_e_re, e_im: con_e_im, q: con_q, norm: con_norm};
    end
  end

  // Record out
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      contrib_valid <= 1'b0;
      pass_end      <= 1'b0;
    end else begin
      contrib_valid <= emit;
      pass_end      <= emit && head.kind == KindPass && !head_abandoned;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      contrib.beam    <= head.beam;
      contrib.is_void <= head.kind != KindPass || head_abandoned;
      contrib.frozen  <= head.frozen || head_abandoned;
      contrib.timeout <= 1'b0;
      contrib.fault   <= head.kind == KindFault;
      contrib.applied <= head_abandoned ? '0 : head.applied;
      contrib.snap    <= head.snap;
      if (head.kind == KindPass && !head_abandoned) begin
        contrib.e_re <= head_sums.e_re;
        contrib.e_im <= head_sums.e_im;
        contrib.q    <= head_sums.q;
        contrib.norm <= head_sums.norm;
      end else begin
        contrib.e_re <= '0;
        contrib.e_im <= '0;
        contrib.q    <= '0;
        contrib.norm <= '0;
      end
      pass_end_beam <= head.beam;
    end
  end

endmodule
