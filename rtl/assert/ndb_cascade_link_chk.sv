// Checks on the link ports of ndb_cascade: quiet outputs outside the roles
// that drive them, beats that follow the role, record words forwarded
// unchanged, record words taken and sent by the alignment in their clock of
// arrival, and link errors counted only in the roles that receive
module ndb_cascade_link_chk
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned NumBeam = 4,
    localparam int unsigned LinkDataWidth = NumBeam * SamplesPerClk * 2 * LinkWidth
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          block_rst_n,
    input logic                          soft_rst,
    input cas_role_e                     role,
    input logic                          part_valid,
    input logic                          part_frame,
    input index_t                        part_index,
    input logic                          cas_in_rec_valid,
    input logic      [     RecWidth-1:0] cas_in_rec,
    input logic                          cas_out_valid,
    input logic                          cas_out_marker,
    input index_t                        cas_out_index,
    input logic      [LinkDataWidth-1:0] cas_out_data,
    input logic                          cas_out_rec_valid,
    input logic      [     RecWidth-1:0] cas_out_rec,
    input logic                          ret_in_valid,
    input logic      [     RecWidth-1:0] ret_in_rec,
    input logic                          ret_out_valid,
    input logic      [     RecWidth-1:0] ret_out_rec,
    input logic                          out_valid,
    input logic                          out_incomplete,
    input cas_stat_t                     stat,
    input logic                          joined,
    input logic                          returns_open,
    input logic                          down_taken
);

  // Cascade rst_n known from the fourth clock
  logic powered;

  ndb_cascade_power_up u_power_up (
      .clk,
      .powered
  );

  logic link_quiet;
  logic all_zero;
  logic rst_n_q;
  logic standalone_q;

  always_ff @(posedge clk) begin
    rst_n_q      <= rst_n;
    standalone_q <= role == RoleStandalone;
  end

  // The role before the block reset. rst_n returns the role to standalone on
  // the first edge and clears the cascade on the third, and the link outputs
  // may change until then. So a role that the block reset changed asks
  // nothing of the outputs before the cascade's own reset does, while a chip
  // that was standalone before stays quiet throughout.
  cas_role_e block_role_q;
  logic      role_known;

  always_ff @(posedge clk) begin
    if (block_rst_n) block_role_q <= role;
  end

  assign role_known = block_rst_n || role == block_role_q;

  // The output flops clear on the clock edge after the reset or the
  // standalone role reaches the unit, and from the first clock of a soft
  // reset
  assign link_quiet = (!rst_n && !rst_n_q) || soft_rst ||
      (role == RoleStandalone && standalone_q && role_known);
  assign all_zero = !cas_out_valid && !cas_out_marker && cas_out_index == '0 &&
      cas_out_data == '0 && !cas_out_rec_valid && cas_out_rec == '0 && !ret_out_valid &&
      ret_out_rec == '0;

  // Role history. The output flops hold what the role of the clock before
  // loaded, and rst_n reaches the register file, and so the role, two clocks
  // before the cascade's own reset, so the role checks on the outputs wait
  // for a role held for a clock.
  cas_role_e [2:0] role_q;
  logic            role_held;

  always_ff @(posedge clk) begin
    role_q <= {role_q[1:0], role};
  end

  assign role_held = role == role_q[0];

  // Quiet link outputs
  a_quiet :
  assert property (@(posedge clk) powered && link_quiet |-> all_zero)
  else $error("ndb_cascade_link_chk: link output driven in reset, soft reset or standalone");

  a_last_sends_no_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !powered) role == RoleLast && role_held |-> !cas_out_valid)
  else $error("ndb_cascade_link_chk: last chip sent a beat");

  a_marker_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !powered) cas_out_marker |-> cas_out_valid)
  else $error("ndb_cascade_link_chk: marker without a beat");

  a_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n || !powered) cas_out_valid |-> !$isunknown(
      {cas_out_marker, cas_out_index, cas_out_data}
  ))
  else $error("ndb_cascade_link_chk: unknown value on a sent beat");

  // A first chip sends every local beat one clock after the combiner, which
  // rst_n clears two edges before the cascade
  a_first_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !block_rst_n || !powered) role == RoleFirst && !soft_rst && $past(
      role == RoleFirst && !soft_rst && rst_n
  ) |-> cas_out_valid == $past(
      part_valid
  ) && cas_out_marker == $past(
      part_valid && part_frame
  ) && cas_out_index == $past(
      part_index
  ))
  else $error("ndb_cascade_link_chk: first chip beat does not follow its combiner");

  // Sent indices run with the clock
  a_index_step :
  assert property (@(posedge clk) disable iff (!rst_n || !powered) cas_out_valid && $past(
      cas_out_valid && !soft_rst
  ) |-> cas_out_index == $past(
      cas_out_index
  ) + IndexWidth'(SamplesPerClk))
  else $error("ndb_cascade_link_chk: sent index does not step by one beat per clock");

  // Record words. A middle chip forwards return-link words one clock later
  // with their sequence number and START unchanged.
  a_rec_senders :
  assert property (@(posedge clk) disable iff (!rst_n || !powered)
      (role == RoleStandalone || role == RoleLast) && role_held |-> !cas_out_rec_valid)
  else $error("ndb_cascade_link_chk: record word sent by a chip that is not first or middle");

  a_ret_forward :
  assert property (@(posedge clk) disable iff (!rst_n || !powered) role == RoleMiddle && role_held && ret_out_valid |->
      $past(
      ret_in_valid
  ) && ret_out_rec[RecWidth-1:RecStartBit] == $past(
      ret_in_rec[RecWidth-1:RecStartBit]
  ))
  else $error("ndb_cascade_link_chk: return-link word sent by a middle chip without its input");

  a_ret_dropped :
  assert property (@(posedge clk) disable iff (!rst_n || !powered)
      (role == RoleFirst || role == RoleStandalone) && role_held |-> !ret_out_valid)
  else $error("ndb_cascade_link_chk: return-link word sent by a first or standalone chip");

  // The incomplete flag belongs to receiving roles. rst_n resets the role in
  // the register file two edges before the cascade clears the flag.
  a_incomplete_role :
  assert property (@(posedge clk) disable iff (!rst_n || !block_rst_n || !powered)
      out_incomplete |-> out_valid && (role == RoleMiddle || role == RoleLast))
  else $error("ndb_cascade_link_chk: incomplete beat outside a receiving role");

  // A first chip counts only the return hop, a standalone chip nothing. The
  // pulses trail the role by up to three clocks.
  logic            role_steady;
  logic            receive_counts;

  assign role_steady = role == role_q[0] && role == role_q[1] && role == role_q[2];
  assign receive_counts = stat.missing || stat.late || stat.index_err || stat.marker_lost ||
      stat.incomplete || stat.rec_err || stat.align_done;

  a_first_counts_returns :
  assert property (@(posedge clk) disable iff (!rst_n || !powered)
      role == RoleFirst && role_steady |-> !receive_counts)
  else $error("ndb_cascade_link_chk: first chip counted a partial-sum link event");

  a_standalone_counts_nothing :
  assert property (@(posedge clk) disable iff (!rst_n || !powered)
      role == RoleStandalone && role_steady |-> !receive_counts && !stat.ret_err)
  else $error("ndb_cascade_link_chk: standalone chip counted a link event");

  // Alignment in the clock of arrival. The link state of a beat that arrives
  // in clock t shows in stat.aligned from t + 3, so the link is aligned for a
  // record word of clock t when stat.aligned is high in t + 2, or rises in
  // t + 3 at the marker beat of clock t.
  logic [3:0] steady_q;
  logic       aligned_q;
  logic       window;
  logic       aligned_then;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      steady_q <= '0;
    end else begin
      steady_q <= {steady_q[2:0], 1'b1};
    end
    aligned_q <= stat.aligned;
  end

  assign window = steady_q == '1 && role_steady && !soft_rst;
  assign aligned_then = stat.aligned || aligned_q;

  a_ret_forward_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !powered) window && role == RoleMiddle |-> $past(
      ret_out_valid, 2
  ) == ($past(
      ret_in_valid && returns_open, 3
  ) && aligned_then))
  else
    $error("ndb_cascade_link_chk: return-link word forwarded against the alignment of its clock");

  a_rec_take_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !powered)
      window && (role == RoleMiddle || role == RoleLast) |-> $past(
      down_taken, 3
  ) == ($past(
      cas_in_rec_valid && joined, 3
  ) && aligned_then))
  else $error("ndb_cascade_link_chk: contribution word taken against the alignment of its clock");

  a_ret_send_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !powered) window && role == RoleLast && $past(
      ret_out_valid && ret_out_rec[RecStartBit], 2
  ) |-> aligned_then && $past(
      joined, 3
  ))
  else $error("ndb_cascade_link_chk: update record started while the link was unaligned");

  c_forward_at_alignment :
  cover property (@(posedge clk) disable iff (!rst_n || !powered)
      window && role == RoleMiddle && stat.aligned && !$past(
      stat.aligned
  ) && $past(
      ret_out_valid, 2
  ));

  c_forward_at_loss :
  cover property (@(posedge clk) disable iff (!rst_n || !powered)
      window && role == RoleMiddle && !stat.aligned && $past(
      stat.aligned
  ) && $past(
      ret_out_valid, 2
  ));

  c_first_ret_err :
  cover property (@(posedge clk) disable iff (!rst_n || !powered) role == RoleFirst && stat.ret_err);

  // Record words are checked by ndb_cascade_records_chk
  logic unused_stat;
  assign unused_stat = ^{
    cas_in_rec,
    ret_in_rec[RecPayloadWidth-1:0],
    stat.lag_valid,
    stat.lag,
    stat.offset,
    stat.rec_drop,
    stat.stale,
    stat.disagree,
    stat.merge_timeout,
    stat.fault
  };

  c_first_beat :
  cover property (@(posedge clk) disable iff (!rst_n || !powered) role == RoleFirst && cas_out_marker);

  c_middle_beat :
  cover property (@(posedge clk) disable iff (!rst_n || !powered) role == RoleMiddle && cas_out_valid);

  c_incomplete :
  cover property (@(posedge clk) disable iff (!rst_n || !powered) out_incomplete);

endmodule
