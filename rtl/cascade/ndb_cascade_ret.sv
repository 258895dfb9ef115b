// Update records of the return link. A first or middle chip assembles the
// records that arrive on ret_in, gives each to its own engine with the apply
// index made a full index of this chip, and a middle chip forwards every word
// it takes up the chain one clock later while its link is aligned, with the
// low bits of CAS_OFFSET added to SNAP_INDEX and APPLY. A last chip stamps each decision of its
// engine with the apply index, gives it back to the engine and queues it for
// ret_out, where it leaves translated while the partial-sum link is aligned.
module ndb_cascade_ret
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned NumBeam = 4
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      soft_rst,
    input  logic                      soft_rst_early,
    input  cas_role_e                 role,
    input  logic                      take,            // joined and past the return discard
    input  logic                      send,            // joined and aligned in this clock
    input  logic       [        15:0] apply_lead,
    input  rec_index_t                offset,
    input  index_t                    index,
    input  logic                      ret_in_valid,
    input  logic       [RecWidth-1:0] ret_in_rec,
    output logic                      ret_out_valid,
    output logic       [RecWidth-1:0] ret_out_rec,
    input  logic                      decided_valid,
    input  update_t                   decided,
    output logic                      update_valid,
    output update_t                   update,
    output index_t                    update_apply,
    output logic                      update_late,
    output logic                      seq_err,
    output logic       [         2:0] drops
);

  localparam int unsigned PosWidth = $clog2(UpdateWords);
  localparam int unsigned HighWidth = IndexWidth - RecPayloadWidth;
  localparam int unsigned LowWidth = IndexWidth / 2;
  localparam int unsigned ReturnDepth = NumBeam < 2 ? 2 : 2 ** $clog2(NumBeam);
  // Words from the APPLY word to the last word, at two indices per clock
  localparam int unsigned ApplyToLast = 2 * (UpdateWords - 1 - 2);

  typedef struct packed {
    update_t    record;
    rec_index_t apply;
  } queued_t;

  logic first_or_middle;
  logic middle;
  logic last;

  assign first_or_middle = role == RoleFirst || role == RoleMiddle;
  assign middle          = role == RoleMiddle;
  assign last            = role == RoleLast;

  // Receive
  logic                                        rx_taken;
  logic [   PosWidth-1:0]                      rx_position;
  logic                                        rx_done;
  logic [UpdateWords-1:0][RecPayloadWidth-1:0] rx_words;
  logic [            1:0]                      rx_drops;

  ndb_cascade_rec_rx #(
      .Words(UpdateWords)
  ) u_rx (
      .clk     (clk),
      .rst_n   (rst_n),
      .soft_rst(soft_rst),
      .check   (role != RoleStandalone),
      .take    (take && first_or_middle),
      .adjust  ('0),
      .in_valid(ret_in_valid),
      .in_rec  (ret_in_rec),
      .seq_err (seq_err),
      .drops   (rx_drops),
      .taken   (rx_taken),
      .position(rx_position),
      .done    (rx_done),
      .words   (rx_words)
  );

  // Apply index nearest the index of the APPLY word's clock. The high part
  // is that index's, stepped by one where the low bits wrapped.
  logic       [RecPayloadWidth:0] apply_distance;
  rec_index_t                     apply_low_q;
  logic       [RecPayloadWidth:0] apply_distance_q;
  logic       [    HighWidth-1:0] apply_base_q;
  logic       [    HighWidth-1:0] apply_high_q;
  logic                           apply_late_q;
  logic                           wrapped_up;
  logic                           wrapped_down;

  assign apply_distance = {1'b0, ret_in_rec[RecPayloadWidth-1:0]} -
      {1'b0, index[RecPayloadWidth-1:0]};
  assign wrapped_up = !apply_distance_q[RecPayloadWidth-1] && apply_distance_q[RecPayloadWidth];
  assign wrapped_down = apply_distance_q[RecPayloadWidth-1] && !apply_distance_q[RecPayloadWidth];

  always_ff @(posedge clk) begin
    if (rx_taken && rx_position == PosWidth'(2)) begin
      apply_low_q      <= ret_in_rec[RecPayloadWidth-1:0];
      apply_distance_q <= apply_distance;
      apply_base_q     <= index[IndexWidth-1:RecPayloadWidth];
    end
    if (wrapped_up) apply_high_q <= apply_base_q + 1'b1;
    else if (wrapped_down) apply_high_q <= apply_base_q - 1'b1;
    else apply_high_q <= apply_base_q;
    apply_late_q <= $signed(
        apply_distance_q[RecPayloadWidth-1:0]
    ) <= $signed(
        RecPayloadWidth'(ApplyToLast)
    );
  end

  // Forward of a middle chip
  logic forward;
  logic translate;

  assign forward = rx_taken && middle && send;
  assign translate = !ret_in_rec[RecStartBit] &&
      (rx_position == PosWidth'(1) || rx_position == PosWidth'(2));

  logic [RecWidth-1:0] forward_rec;
  logic                forwarded_all_q;
  logic                unsent;

  always_comb begin
    forward_rec = ret_in_rec;
    if (translate) forward_rec[RecPayloadWidth-1:0] = ret_in_rec[RecPayloadWidth-1:0] + offset;
  end

  // A record that reaches the own engine with a word held back by an
  // unaligned link has not crossed the hop. It counts once at its last word,
  // and a broken record only by the receiver.
  always_ff @(posedge clk) begin
    if (rx_taken && ret_in_rec[RecStartBit]) forwarded_all_q <= forward;
    else if (rx_taken) forwarded_all_q <= forwarded_all_q && forward;
  end

  assign unsent = rx_done && middle && !(forwarded_all_q && forward);

  // Decision of a last chip, A = index + 2 * CAS_APPLY_LEAD
  logic                      stamp;
  logic       [  LowWidth:0] stamp_low_q;
  logic       [LowWidth-1:0] stamp_high_q;
  rec_index_t                stamp_apply;

  assign stamp       = decided_valid && last;
  assign stamp_apply = index[RecPayloadWidth-1:0] + RecPayloadWidth'({apply_lead, 1'b0});

  always_ff @(posedge clk) begin
    if (stamp) begin
      stamp_low_q  <= {1'b0, index[LowWidth-1:0]} + (LowWidth + 1)'({apply_lead, 1'b0});
      stamp_high_q <= index[IndexWidth-1:LowWidth];
    end
  end

  // Queue and transmit of a last chip
  logic                                                 queue_valid;
  queued_t                                              queue_head;
  logic                                                 queue_full;
  logic                                                 queue_pop;
  logic                                                 tx_ready;
  logic    [                 15:0]                      queue_age;
  logic    [$clog2(ReturnDepth):0]                      queue_fill;
  logic    [      UpdateWords-1:0][RecPayloadWidth-1:0] tx_words;

  ndb_cascade_rec_fifo #(
      .Width($bits(queued_t)),
      .Depth(ReturnDepth)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (soft_rst || !last),
      .push      (stamp),
      .push_data ({decided, stamp_apply}),
      .pop       (queue_pop),
      .head_valid(queue_valid),
      .head_data (queue_head),
      .head_age  (queue_age),
      .full      (queue_full),
      .fill      (queue_fill)
  );

  assign queue_pop = queue_valid && tx_ready;


  always_comb begin
    tx_words = '0;
    tx_words[0] = RecPayloadWidth'({
      queue_head.record.shift,
      queue_head.record.leak,
      queue_head.record.commit,
      queue_head.record.trip,
      queue_head.record.is_void,
      queue_head.record.beam
    });
    tx_words[1] = queue_head.record.snap + offset;
    tx_words[2] = queue_head.apply + offset;
    tx_words[3] = RecPayloadWidth'(queue_head.record.g_re);
    tx_words[4] = RecPayloadWidth'(queue_head.record.g_im);
  end

  // Return-link output, the own records of a last chip or the words that a
  // middle chip forwards
  ndb_cascade_rec_tx #(
      .Words(UpdateWords)
  ) u_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .soft_rst      (soft_rst),
      .soft_rst_early(soft_rst_early),
      .enable        (last || middle),
      .load          (queue_pop && send),
      .words         (tx_words),
      .pass_valid    (forward),
      .pass_rec      (forward_rec),
      .ready         (tx_ready),
      .out_valid     (ret_out_valid),
      .out_rec       (ret_out_rec)
  );

  // Update records for the own engine
  logic    received_q;
  update_t update_q;
  index_t  received_apply_q;
  logic    received_late_q;
  index_t  stamped_apply;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      update_valid <= 1'b0;
      received_q   <= 1'b0;
    end else begin
      update_valid <= stamp || (rx_done && first_or_middle);
      received_q   <= rx_done && first_or_middle;
    end
  end

  always_ff @(posedge clk) begin
    if (stamp) begin
      update_q <= decided;
    end else if (rx_done) begin
      update_q.beam    <= rx_words[0][1:0];
      update_q.is_void <= rx_words[0][2];
      update_q.trip    <= rx_words[0][3];
      update_q.commit  <= rx_words[0][4];
      update_q.leak    <= rx_words[0][9:5];
      update_q.shift   <= rx_words[0][15:10];
      update_q.snap    <= rx_words[1];
      update_q.g_re    <= rx_words[3][GainWidth-1:0];
      update_q.g_im    <= rx_words[4][GainWidth-1:0];
    end
    if (rx_done) begin
      received_apply_q <= {apply_high_q, apply_low_q};
      received_late_q  <= apply_late_q;
    end
  end

  assign stamped_apply = {
    stamp_high_q + LowWidth'(stamp_low_q[LowWidth]), stamp_low_q[LowWidth-1:0]
  };

  assign update = update_valid ? update_q : '0;
  assign update_apply = !update_valid ? '0 : received_q ? received_apply_q : stamped_apply;
  assign update_late = update_valid && received_q && received_late_q;

  logic unused_words;

  assign unused_words = ^{
    rx_words[0][RecPayloadWidth-1:16],
    rx_words[2],
    rx_words[3][RecPayloadWidth-1:GainWidth],
    rx_words[4][RecPayloadWidth-1:GainWidth],
    queue_age,
    queue_fill
  };

  // Drops: a broken record, a decision that finds the queue full, and an
  // own or forwarded record that cannot cross the hop
  assign drops = 3'(rx_drops) + 3'(stamp && queue_full) + 3'(queue_pop && !send) + 3'(unsent);

endmodule
