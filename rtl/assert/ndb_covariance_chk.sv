// Checks on ndb_covariance: snapshots and pass operands, accumulator port, hold and window
module ndb_covariance_chk #(
    parameter int unsigned NumElem = 16,
    parameter int unsigned Rows    = 9
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     soft_rst,
    input logic                     restart,
    input logic                     take,
    input logic                     snap_pending,
    input logic                     snap_result,
    input logic                     kept,
    input logic                     pass_start,
    input logic                     issuing,       // rows of a snapshot pass
    input logic                     operand_next,  // a snapshot pass row with more to come
    input logic [NumElem-1:0][31:0] operand,
    input logic                     acc_read,
    input logic                     acc_write,
    input logic                     read_issue,
    input logic                     flip,
    input logic                     release_copy,
    input logic                     mem_req,
    input logic                     mem_done,
    input logic                     held,
    input logic                     valid,
    input logic                     ready,
    input logic                     missed,
    input logic [       63:0]       index
);

  localparam int unsigned WindowBound = 3;

  // A pass started after a soft reset swaps the banks at least Rows + 12
  // clocks after the last soft-reset clock
  localparam int unsigned PassClocks = Rows + 12;

  // A take may replace the pending snapshot only in the clock its pass starts
  // and copies it. A take while a pass is under way is fine, because the pass
  // reads its own copy.
  a_snapshot_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) take && snap_pending |-> pass_start)
  else $error("ndb_covariance_chk: snapshot taken before the previous pass started");

  // A snapshot kept over a restart ends a complete block, and it owns the
  // snapshot register until its pass starts
  a_kept_result :
  assert property (@(posedge clk) disable iff (!rst_n) kept |-> snap_pending && snap_result)
  else $error("ndb_covariance_chk: kept snapshot that ends no block");

  a_kept_no_take :
  assert property (@(posedge clk) disable iff (!rst_n) kept |-> !take)
  else $error("ndb_covariance_chk: snapshot taken while a kept block waits");

  // A block's result pass waits only for a pass begun before its last
  // snapshot, so it starts by t + Rows + 11 and ends by t + 2 * Rows + 22.
  // Such a wait ends within 3 * Rows + 27 clocks of a restart: a kept block
  // starts by R + Rows + 10, the first snapshot after it by R + 2 * Rows + 19,
  // and the next one waits for that pass's write-back at most. A soft reset
  // also keeps the pass from starting, in the clock in which it drops it.
  localparam int unsigned ResultWaitMax = Rows + 10;
  localparam int unsigned RestartReach = 3 * Rows + 28;
  localparam int unsigned ResultPassEnd = Rows + 11;

  int unsigned result_wait;
  int unsigned since_restart;

  always_ff @(posedge clk) begin
    if (!rst_n || !snap_pending || !snap_result || pass_start) begin
      result_wait <= 0;
    end else begin
      result_wait <= result_wait + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_restart <= RestartReach;
    end else if (restart) begin
      since_restart <= 0;
    end else if (since_restart < RestartReach) begin
      since_restart <= since_restart + 1;
    end
  end

  a_result_wait :
  assert property (@(posedge clk) disable iff (!rst_n) snap_pending && snap_result |-> result_wait <= ResultWaitMax)
  else $error("ndb_covariance_chk: block result waited %0d clocks for its pass", result_wait);

  a_result_wait_restart :
  assert property (@(posedge clk) disable iff (!rst_n) snap_pending && snap_result && !pass_start && !soft_rst |-> since_restart < RestartReach)
  else $error("ndb_covariance_chk: block result waits for its pass with no restart before");

  a_result_end :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start && snap_result ##1 !soft_rst [* ResultPassEnd] |-> flip)
  else $error("ndb_covariance_chk: block result pass did not end Rows + 11 clocks after its start");

  // Every row of a snapshot pass multiplies the same fixed operand
  a_operand_stable :
  assert property (@(posedge clk) disable iff (!rst_n) operand_next |=> $stable(operand))
  else $error("ndb_covariance_chk: snapshot operand changed within a pass");

  // One access per clock on the accumulator RAMs
  a_acc_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(acc_read && acc_write))
  else $error("ndb_covariance_chk: accumulator read and write in one clock");

  // Hold from the first read, swap only when not held
  a_hold_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_issue |=> held)
  else $error("ndb_covariance_chk: read did not hold the copy");

  a_hold_kept :
  assert property (@(posedge clk) disable iff (!rst_n) held && !release_copy |=> held)
  else $error("ndb_covariance_chk: hold dropped without a release");

  a_ready_unheld :
  assert property (@(posedge clk) disable iff (!rst_n) flip |=> ready == !($past(
      held
  ) || $past(
      read_issue
  )))
  else $error("ndb_covariance_chk: result swap against the hold");

  a_valid_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) valid |=> valid)
  else $error("ndb_covariance_chk: VALID dropped");

  a_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> valid)
  else $error("ndb_covariance_chk: ready without VALID");

  // Soft reset aborts every pass in flight, result passes included
  int unsigned since_soft_rst;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_soft_rst <= PassClocks;
    end else if (soft_rst) begin
      since_soft_rst <= 0;
    end else if (since_soft_rst < PassClocks) begin
      since_soft_rst <= since_soft_rst + 1;
    end
  end

  a_soft_reset_abort :
  assert property (@(posedge clk) disable iff (!rst_n) flip |-> !soft_rst && since_soft_rst >= PassClocks)
  else $error("ndb_covariance_chk: result of a pass in flight at a soft reset");

  // The readout changes only through a swap
  a_result_by_swap :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      valid
  ) || $changed(
      index
  ) || ready |-> $past(
      flip
  ))
  else $error("ndb_covariance_chk: readout changed without a result swap");

  // Window answers within the bound
  int unsigned window_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !mem_req || mem_done) begin
      window_wait <= 0;
    end else begin
      window_wait <= window_wait + 1;
    end
  end

  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n) window_wait <= WindowBound)
  else $error("ndb_covariance_chk: window read open for %0d clocks", window_wait);

  a_window_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) mem_done |=> !mem_done)
  else $error("ndb_covariance_chk: window done longer than one clock");

  c_ready :
  cover property (@(posedge clk) disable iff (!rst_n) ready);

  c_missed :
  cover property (@(posedge clk) disable iff (!rst_n) missed);

  c_soft_reset_in_pass :
  cover property (@(posedge clk) disable iff (!rst_n) soft_rst && issuing);

  c_result_wait :
  cover property (@(posedge clk) disable iff (!rst_n) snap_pending && snap_result && !pass_start);

  c_kept :
  cover property (@(posedge clk) disable iff (!rst_n) kept);

  c_take_in_pass :
  cover property (@(posedge clk) disable iff (!rst_n) take && issuing);

  c_swap_against_read :
  cover property (@(posedge clk) disable iff (!rst_n) flip && read_issue);

endmodule
