// Decisions of the last chip on its merged records
//
// Every merged record taken gets one update record, in the order taken. A
// trip request trips and a void record stays void at once. A pass record
// enters the step stage's chain with its e and q and the last chip's own
// setting, reload mark and p, and its decision waits at the head of the queue
// for g and h. The guard tests the summed start norm, and the commit countdown
// moves only on pass decisions that do not trip.
module ndb_adapt_decide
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
    input logic last,

    input adapt_cfg_t cfg,

    input  logic     merged_valid,
    output logic     merged_ready,
    input  contrib_t merged,

    // Decision state kept by the sequencer
    input  logic [NumBeam-1:0] dec_reload,
    input  logic [NumBeam-1:0] dec_commit_due,
    input  logic [NumBeam-1:0] dec_acquiring,
    output logic               dec_taken,
    output logic [        1:0] dec_beam,
    output logic               dec_step,

    // Step stage chain, which a pass of this chip may hold in a clock
    input  logic                       launch,
    output logic                       step_valid,
    output logic signed [SumWidth-1:0] step_e_re,
    output logic signed [SumWidth-1:0] step_e_im,
    output logic        [AccWidth-1:0] step_q,
    output logic        [         3:0] step_mu,
    output logic        [         3:0] step_smooth,
    output logic                       step_reload,
    output logic        [        31:0] step_delta,
    input  logic                       result_valid,
    input  cplx24_t                    result_gain,
    input  logic        [         5:0] result_exp,

    output logic    decided_valid,
    output update_t decided
);

  localparam int unsigned Depth = 8;
  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned NormShift = 24;
  // Clocks from a decision's p read to its p write-back in the chain
  localparam int unsigned Spacing = 5;
  localparam int unsigned BeamIndexWidth = (NumBeam > 1) ? $clog2(NumBeam) : 1;

  typedef enum logic [1:0] {
    DecPass,
    DecVoid,
    DecTrip
  } dec_kind_e;

  typedef struct packed {
    dec_kind_e kind;
    logic [1:0] beam;
    logic [27:0] snap;
    logic guard;
    logic commit;
    logic [4:0] leak;
  } tag_t;

  tag_t [Depth-1:0] queue;
  logic [PtrWidth-1:0] rd_ptr;
  logic [PtrWidth-1:0] wr_ptr;
  logic [PtrWidth:0] count;
  logic [Spacing-1:0] recent;

  // Setting of the merged record's beam
  beam_adapt_cfg_t beam_cfg;
  logic is_pass;
  logic guard_trip;
  logic take;

  assign beam_cfg = cfg.beam[merged.beam];
  assign is_pass = !merged.fault && !merged.is_void;
  assign guard_trip = 64'(merged.norm[AccWidth-1:NormShift]) > 64'(beam_cfg.guard);

  assign merged_ready = last && count < (PtrWidth + 1)'(Depth)
      && (!is_pass || (!launch && recent == '0));
  assign take = merged_valid && merged_ready;

  // Into the chain
  assign step_valid = take && is_pass;
  assign step_e_re = merged.e_re;
  assign step_e_im = merged.e_im;
  assign step_q = merged.q;
  assign step_mu = dec_acquiring[BeamIndexWidth'(merged.beam)] ? beam_cfg.acq_mu : beam_cfg.trk_mu;
  assign step_smooth = beam_cfg.smooth;
  assign step_reload = dec_reload[BeamIndexWidth'(merged.beam)];
  assign step_delta = beam_cfg.delta;

  assign dec_taken = step_valid;
  assign dec_beam = merged.beam;
  assign dec_step = !guard_trip;

  // Decision queue
  tag_t head;
  logic res_held;
  cplx24_t res_gain;
  logic [5:0] res_exp;
  logic emit;

  assign head = queue[rd_ptr];
  assign emit = count != '0 && (head.kind != DecPass || res_held);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rd_ptr   <= '0;
      wr_ptr   <= '0;
      count    <= '0;
      recent   <= '0;
      res_held <= 1'b0;
    end else begin
      recent <= {recent[Spacing-2:0], step_valid};
      if (take) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (emit) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      count <= count + (PtrWidth + 1)'(take) - (PtrWidth + 1)'(emit);
      if (result_valid) begin
        res_held <= 1'b1;
      end else if (emit && head.kind == DecPass) begin
        res_held <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      tag_t tag;
      tag.beam   = merged.beam;
      tag.snap   = merged.snap;
      tag.guard  = guard_trip;
      tag.commit = 1'b0;
      tag.leak   = '0;
      if (merged.fault) begin
        tag.kind = DecTrip;
      end else if (merged.is_void) begin
        tag.kind = DecVoid;
      end else begin
        // A guard trip waits for its result too, which moved p
        tag.kind = DecPass;
        tag.commit = !guard_trip && dec_commit_due[BeamIndexWidth'(merged.beam)];
        tag.leak   = dec_acquiring[BeamIndexWidth'(merged.beam)] ? beam_cfg.acq_leak
                                                                 : beam_cfg.trk_leak;
      end
      queue[wr_ptr] <= tag;
    end
    if (result_valid) begin
      res_gain <= result_gain;
      res_exp  <= result_exp;
    end
  end

  // Update records out
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      decided_valid <= 1'b0;
    end else begin
      decided_valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      decided         <= '0;
      decided.beam    <= head.beam;
      decided.snap    <= head.snap;
      decided.is_void <= head.kind == DecVoid;
      decided.trip    <= head.kind == DecTrip || (head.kind == DecPass && head.guard);
      if (head.kind == DecPass && !head.guard) begin
        decided.commit <= head.commit;
        decided.leak   <= head.leak;
        decided.shift  <= res_exp;
        decided.g_re   <= res_gain.re;
        decided.g_im   <= res_gain.im;
      end
    end
  end

  // Snapshot timing, swap mode and the sender's own fields play no part here
  logic unused_fields;
  assign unused_fields = ^{
    cfg.snap_en,
    cfg.traj_per_update,
    cfg.snap_interval,
    cfg.snap_next,
    cfg.snap_next_write,
    merged.frozen,
    merged.timeout,
    merged.applied,
    beam_cfg.num_aux,
    beam_cfg.commit_period,
    beam_cfg.auto_swap,
    beam_cfg.acq_len
  };

endmodule
