// Record path of the distributed adaptation. Contribution records arrive on
// the partial-sum link, are merged with the chip's own records and sent on,
// or on a last chip handed to the engine for its decision. Update records
// come back on the return link to the engine and up the chain. After a reset
// the chip takes part again from the first frame-marked beat at its ingest
// output, and a first or middle chip takes return words 256 clocks later.
module ndb_cascade_records
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned NumBeam   = 4,
    parameter int unsigned FifoDepth = RecFifoDepth
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     soft_rst,
    input  logic                     soft_rst_early,
    input  cas_role_e                role,
    input  logic      [        15:0] apply_lead,
    input  logic      [        15:0] timeout_merge,
    input  logic                     aligned,         // in the clock of arrival
    input  index_t                   offset,
    input  index_t                   index,
    input  logic                     frame,
    input  logic                     in_valid,
    input  logic      [RecWidth-1:0] in_rec,
    output logic                     out_valid,
    output logic      [RecWidth-1:0] out_rec,
    input  logic                     ret_in_valid,
    input  logic      [RecWidth-1:0] ret_in_rec,
    output logic                     ret_out_valid,
    output logic      [RecWidth-1:0] ret_out_rec,
    input  logic                     contrib_valid,
    input  contrib_t                 contrib,
    input  logic                     snap_lost,
    output logic                     merged_valid,
    input  logic                     merged_ready,
    output contrib_t                 merged,
    input  logic                     decided_valid,
    input  update_t                  decided,
    output logic                     update_valid,
    output update_t                  update,
    output index_t                   update_apply,
    output logic                     update_late,
    output logic                     seq_err,
    output logic                     ret_seq_err,
    output logic                     rec_drop,
    output logic                     stale,
    output logic                     disagree,
    output logic                     merge_timeout,
    output logic                     fault
);

  localparam int unsigned ReturnQuiet = 256;
  localparam int unsigned QuietWidth = $clog2(ReturnQuiet + 1);
  localparam int unsigned DropWidth = 8;
  localparam int unsigned FillWidth = $clog2(FifoDepth) + 1;

  logic active;
  logic first;
  logic receives;
  logic sends;
  logic last;

  assign active   = role != RoleStandalone;
  assign first    = role == RoleFirst;
  assign receives = role == RoleMiddle || role == RoleLast;
  assign sends    = role == RoleFirst || role == RoleMiddle;
  assign last     = role == RoleLast;

  // Rejoin at the first frame-marked beat after a reset
  logic                  joined_q;
  logic                  joined;
  logic [QuietWidth-1:0] quiet_q;
  logic                  returns_open;

  assign joined       = joined_q || (frame && active);
  assign returns_open = joined_q && quiet_q == QuietWidth'(ReturnQuiet);

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst || !active) begin
      joined_q <= 1'b0;
      quiet_q  <= '0;
    end else begin
      if (joined) joined_q <= 1'b1;
      if (joined && !returns_open) quiet_q <= quiet_q + 1'b1;
    end
  end

  // Partial-sum link receive, indices made this chip's own
  logic                                                     down_done;
  logic     [        ContribWords-1:0][RecPayloadWidth-1:0] down_words;
  logic     [                     1:0]                      down_drops;
  logic                                                     down_taken;
  logic     [$clog2(ContribWords)-1:0]                      down_position;
  contrib_t                                                 upstream;

  ndb_cascade_rec_rx #(
      .Words(ContribWords)
  ) u_down_rx (
      .clk     (clk),
      .rst_n   (rst_n),
      .soft_rst(soft_rst),
      .check   (receives),
      .take    (receives && joined && aligned),
      .adjust  (offset[RecPayloadWidth-1:0]),
      .in_valid(in_valid),
      .in_rec  (in_rec),
      .seq_err (seq_err),
      .drops   (down_drops),
      .taken   (down_taken),
      .position(down_position),
      .done    (down_done),
      .words   (down_words)
  );

  always_comb begin
    upstream         = '0;
    upstream.beam    = down_words[0][1:0];
    upstream.is_void = down_words[0][2];
    upstream.frozen  = down_words[0][3];
    upstream.timeout = down_words[0][4];
    upstream.fault   = down_words[0][5];
    upstream.applied = down_words[0][15:8];
    upstream.snap    = down_words[1];
    upstream.e_re    = down_words[2];
    upstream.e_im    = down_words[3];
    upstream.q       = {down_words[5], down_words[4]};
    upstream.norm    = {down_words[7], down_words[6]};
  end

  // Merge, or on a first chip the queue of its own records
  logic                     merge_valid;
  logic                     merge_ready;
  contrib_t                 merge_out;
  logic                     own_drop;
  logic                     up_drop;
  logic     [FillWidth-1:0] own_fill;
  logic     [FillWidth-1:0] up_fill;

  ndb_cascade_merge #(
      .Depth(FifoDepth)
  ) u_merge (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (soft_rst || !active),
      .alone        (first),
      .timeout      (timeout_merge),
      .own_push     (contrib_valid && active && !soft_rst),
      .own_rec      (contrib),
      .up_push      (down_done && receives),
      .up_rec       (upstream),
      .out_valid    (merge_valid),
      .out_ready    (merge_ready),
      .out          (merge_out),
      .own_drop     (own_drop),
      .up_drop      (up_drop),
      .stale        (stale),
      .disagree     (disagree),
      .merge_timeout(merge_timeout),
      .own_fill     (own_fill),
      .up_fill      (up_fill)
  );

  // Partial-sum link transmit of a first or middle chip
  logic                                         tx_ready;
  logic                                         tx_take;
  logic [ContribWords-1:0][RecPayloadWidth-1:0] tx_words;

  assign tx_take = sends && merge_valid && tx_ready;
  assign merge_ready = last ? merged_ready : tx_take;

  always_comb begin
    tx_words = '0;
    tx_words[0] = RecPayloadWidth'({
      merge_out.applied,
      2'b00,
      merge_out.fault,
      merge_out.timeout,
      merge_out.frozen,
      merge_out.is_void,
      merge_out.beam
    });
    tx_words[1] = merge_out.snap;
    tx_words[2] = merge_out.e_re;
    tx_words[3] = merge_out.e_im;
    tx_words[4] = merge_out.q[RecPayloadWidth-1:0];
    tx_words[5] = merge_out.q[RecSumWidth-1:RecPayloadWidth];
    tx_words[6] = merge_out.norm[RecPayloadWidth-1:0];
    tx_words[7] = merge_out.norm[RecSumWidth-1:RecPayloadWidth];
  end

  ndb_cascade_rec_tx #(
      .Words(ContribWords)
  ) u_down_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .soft_rst      (soft_rst),
      .soft_rst_early(soft_rst_early),
      .enable        (sends),
      .load          (tx_take && joined),
      .words         (tx_words),
      .pass_valid    (1'b0),
      .pass_rec      ('0),
      .ready         (tx_ready),
      .out_valid     (out_valid),
      .out_rec       (out_rec)
  );

  // Decision hand-off of a last chip
  assign merged_valid = merge_valid && last;
  assign merged       = merged_valid ? merge_out : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) fault <= 1'b0;
    else fault <= merged_valid && merged_ready && merge_out.fault;
  end

  // Return link
  logic [2:0] ret_drops;

  ndb_cascade_ret #(
      .NumBeam(NumBeam)
  ) u_ret (
      .clk           (clk),
      .rst_n         (rst_n),
      .soft_rst      (soft_rst),
      .soft_rst_early(soft_rst_early),
      .role          (role),
      .take          (returns_open),
      .send          (joined && aligned),
      .apply_lead    (apply_lead),
      .offset        (offset[RecPayloadWidth-1:0]),
      .index         (index),
      .ret_in_valid  (ret_in_valid),
      .ret_in_rec    (ret_in_rec),
      .ret_out_valid (ret_out_valid),
      .ret_out_rec   (ret_out_rec),
      .decided_valid (decided_valid),
      .decided       (decided),
      .update_valid  (update_valid),
      .update        (update),
      .update_apply  (update_apply),
      .update_late   (update_late),
      .seq_err       (ret_seq_err),
      .drops         (ret_drops)
  );

  // Discarded records and words, one count per clock
  logic [DropWidth-1:0] drops_q;
  logic [  DropWidth:0] drops_next;
  logic [          3:0] drops_now;

  assign drops_now = 4'(down_drops) + 4'(ret_drops) + 4'(own_drop) + 4'(up_drop) +
      4'(tx_take && !joined) + 4'(snap_lost);
  assign drops_next = {1'b0, drops_q} + (DropWidth + 1)'(drops_now);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drops_q  <= '0;
      rec_drop <= 1'b0;
    end else begin
      rec_drop <= drops_next != '0;
      if (drops_next[DropWidth]) drops_q <= '1;
      else if (drops_next != '0) drops_q <= drops_next[DropWidth-1:0] - 1'b1;
    end
  end

  logic unused;

  assign unused = ^{offset[IndexWidth-1:RecPayloadWidth], own_fill, up_fill, down_taken, down_position};

endmodule
