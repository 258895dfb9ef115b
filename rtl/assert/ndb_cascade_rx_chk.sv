// Checks on the link receive of ndb_cascade: one outcome for every aligned
// beat in its clock of arrival, the markers of stored beats, and the early
// frame flag that the receiver takes from the combiner input
module ndb_cascade_rx_chk
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned KeyWidth = 7,
    parameter int unsigned Depth = 8,
    localparam int unsigned SlotWidth = $clog2(Depth)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    block_rst_n,
    input logic                    soft_rst,
    input logic [    LagWidth-1:0] cas_lag,
    input logic                    early_frame,
    input logic                    part_frame,
    input logic                    aligned,
    input logic                    check_valid,
    input logic                    check_marker,
    input logic                    check_recent,
    input logic [LagMeasWidth-1:0] check_since,
    input logic                    ahead,
    input logic                    learn,
    input logic                    write,
    input logic [    KeyWidth-1:0] write_key,
    input logic [    KeyWidth-1:0] read_key,
    input logic                    read_hit,
    input logic                    local_valid,
    input logic                    local_frame,
    input logic                    late,
    input logic                    index_err,
    input logic                    marker_lost,
    input logic                    align_done
);

  // Cascade rst_n known from the fourth clock
  logic powered;

  ndb_cascade_power_up u_power_up (
      .clk,
      .powered
  );

  localparam int unsigned Window = 8;

  logic sorted;
  logic stored;
  logic fits;

  assign sorted = aligned && check_valid && !soft_rst;
  assign stored = write && !learn;
  assign fits = check_valid && check_marker && check_recent && !soft_rst &&
      check_since <= LagMeasWidth'(cas_lag) &&
      check_since + LagMeasWidth'(Window - 1) >= LagMeasWidth'(cas_lag);

  // Every aligned beat has exactly one outcome, and nothing else counts, so
  // no two link errors of the sort fall in one clock
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n || !powered) sorted |-> ##1 $onehot(
      {$past(stored), late, index_err, marker_lost}
  ))
  else $error("ndb_cascade_rx_chk: aligned beat without exactly one outcome");

  a_no_outcome :
  assert property (@(posedge clk) disable iff (!rst_n || !powered)
      !sorted |-> ##1 !late && !index_err && !marker_lost && !$past(
      stored
  ))
  else $error("ndb_cascade_rx_chk: outcome without an aligned beat");

  // A beat that costs the alignment leaves the link unaligned, unless it
  // carried a marker that pairs in the same clock
  a_unaligned_after_loss :
  assert property (@(posedge clk) disable iff (!rst_n || !powered)
      index_err || marker_lost |-> !aligned || align_done)
  else $error("ndb_cascade_rx_chk: link still aligned after a loss");

  // The beat in the sort paired on the CAS_LAG of the clock before, and rst_n
  // clears CAS_LAG two edges before the cascade
  a_pairs_again :
  assert property (@(posedge clk) disable iff (!rst_n || !block_rst_n || !powered)
      sorted && fits |-> ##1 !(index_err || marker_lost) || align_done)
  else $error("ndb_cascade_rx_chk: lost marker beat not paired in its clock");

  // Shadow of the link markers in the elastic buffer. A beat is added only to
  // the local beat whose marker it carries, also when it arrived ahead of it.
  logic [Depth-1:0] shadow_marker_q;

  always_ff @(posedge clk) begin
    if (write) begin
      shadow_marker_q[write_key[SlotWidth-1:0]] <= check_marker;
    end
  end

  logic unused_tag;
  assign unused_tag = ^{write_key[KeyWidth-1:SlotWidth], read_key[KeyWidth-1:SlotWidth]};

  a_stored_marker :
  assert property (@(posedge clk) disable iff (!rst_n || !powered)
      local_valid && read_hit |-> shadow_marker_q[read_key[SlotWidth-1:0]] == local_frame)
  else $error("ndb_cascade_rx_chk: beat added to a local beat with another marker");

  // The early frame leads the combiner output by its latency, except where a
  // reset or soft reset cleared the beats in flight. rst_n clears the
  // equalizer and the combiner at once and the cascade two edges later, so
  // the check and its count of clean clocks also stop on the block reset.
  logic [3:0] clean_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !block_rst_n || soft_rst) begin
      clean_q <= '0;
    end else if (clean_q != '1) begin
      clean_q <= clean_q + 1'b1;
    end
  end

  a_early_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !block_rst_n || !powered)
      !soft_rst && clean_q >= 4'(EarlyLead) |-> part_frame == $past(
      early_frame, EarlyLead
  ))
  else $error("ndb_cascade_rx_chk: early frame flag does not lead the combiner output");

  c_ahead_stored :
  cover property (@(posedge clk) disable iff (!rst_n || !powered) sorted && ahead && stored);

  c_ahead_lost :
  cover property (@(posedge clk) disable iff (!rst_n || !powered) sorted && ahead ##1 marker_lost);

  c_paired_again :
  cover property (@(posedge clk) disable iff (!rst_n || !powered) (index_err || marker_lost) && align_done);

endmodule
