// Covariance estimator, upper triangle of x·xᴴ in block or exponential mode
//
// Each snapshot (tap 0 of every element) starts a pass of NumElem/2 + 1 rows
// over NumElem MAC lanes. The pass works on its own copy of the snapshot, held
// fixed and rotated by one element per row, and every lane reads, updates and
// writes back its accumulator for the row. A block end or latch request rounds
// the result into the back bank of the readout copy, and the banks swap at the
// end of the pass unless a window read holds the front bank. A soft reset
// aborts every pass in flight, so a result pass that has not swapped the banks
// by then leaves no trace. A restart keeps the last snapshot of a complete
// block that still waits for its pass, and the new setup takes no snapshot
// until that pass starts.
module ndb_covariance #(
    parameter int unsigned NumElem = 16
) (
    input  logic               clk,
    input  logic               rst_async_n,
    input  logic               rst_sync_n,
    input  logic               soft_rst_early,
           ndb_elem_if.sink    raw,
           ndb_elem_if.sink    cal,
    input  ndb_pkg::cov_cfg_t  cfg,
    output ndb_pkg::cov_stat_t stat,
           ndb_mem_if.unit     mem
);

  import ndb_pkg::*;
  import ndb_regmap_pkg::WinCovBase;

  localparam int unsigned Rows = NumElem / 2 + 1;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned LaneWidth = (NumElem > 1) ? $clog2(NumElem) : 1;
  localparam int unsigned MinInterval = 5;
  localparam int unsigned MaxBlock = 10;
  localparam int unsigned LatchRound = 16;

  // Pipeline stages of a row, counted from the issue clock
  localparam int unsigned ReadStage = 1;
  localparam int unsigned WriteStage = 10;
  localparam int unsigned CopyStage = 11;
  localparam int unsigned Stages = CopyStage + 1;

  // Window decode in the 16-element numbering of the entries
  localparam int unsigned EntryWidth = 8;
  localparam int unsigned WordWidth = EntryWidth + 1;

  if (Rows > WriteStage - ReadStage) begin : g_rows_check
    $error("ndb_covariance: %0d rows do not fit before the write-back slot", Rows);
  end

  typedef struct packed {
    logic                valid;
    logic [RowWidth-1:0] row;
    logic                last;
    logic                zero;
    logic                exp;
    logic                hold;
    logic                acc_write;
    logic                copy_write;
    logic [3:0]          exp_shift;
    logic [4:0]          round;
  } stage_t;

  // Reset stage. The pass sequencer and the readout hold the unit's few
  // hundred reset flops, and the lanes use reset only to gate their RAMs, so
  // one stage serves the whole unit.
  logic rst_n;
  logic soft_rst;

  ndb_reset_stage u_reset (
      .clk           (clk),
      .rst_n         (rst_async_n),
      .rst_sync_n    (rst_sync_n),
      .soft_rst_early(soft_rst_early),
      .stage_rst_n   (rst_n),
      .stage_soft_rst(soft_rst)
  );

  // Configuration, one clock behind the register file
  logic       enable_q;
  logic       mode_q;
  logic       source_q;
  logic [3:0] log2_block_q;
  logic [3:0] exp_shift_q;
  logic [3:0] log2_interval_q;
  logic       changed;
  logic       restart;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= cfg.enable;
    end
  end

  always_ff @(posedge clk) begin
    mode_q          <= cfg.mode;
    source_q        <= cfg.source;
    log2_block_q    <= cfg.log2_block;
    exp_shift_q     <= cfg.exp_shift;
    log2_interval_q <= cfg.log2_interval;
  end

  // A new setup while enabled starts the estimate over
  assign changed = (cfg.mode != mode_q) || (cfg.source != source_q)
      || (cfg.log2_block != log2_block_q) || (cfg.exp_shift != exp_shift_q)
      || (cfg.log2_interval != log2_interval_q);
  assign restart = soft_rst || (cfg.enable && (!enable_q || changed));

  // Snapshot and block masks on the low index bits
  logic [ 3:0] interval;
  logic [ 3:0] block;
  logic [15:0] interval_mask_q;
  logic [31:0] block_mask_q;

  assign interval = (cfg.log2_interval < 4'(MinInterval)) ? 4'(MinInterval) : cfg.log2_interval;
  assign block = (cfg.log2_block > 4'(MaxBlock)) ? 4'(MaxBlock) : cfg.log2_block;

  always_ff @(posedge clk) begin
    interval_mask_q <= (16'd2 << interval) - 16'd1;
    block_mask_q    <= ((32'd1 << block) - 32'd1) << (interval + 4'd1);
  end

  // Snapshot detection
  logic                       in_valid;
  index_t                     in_index;
  logic   [NumElem-1:0][31:0] in_data;
  logic                       snap_slot;
  logic                       block_first;
  logic                       block_last;
  logic                       take;
  logic                       broken;
  logic                       block_ok_q;
  logic                       kept_q;
  logic                       fresh_q;

  assign in_valid = source_q ? cal.valid : raw.valid;
  assign in_index = source_q ? cal.index : raw.index;

  for (genvar l = 0; l < NumElem; l++) begin : g_in
    logic [2*RawWidth-1:0] raw_word;

    assign raw_word = raw.data[0][l];
    assign in_data[l] = source_q ? cal.data[0][l] : {CalWidth'($signed(
        raw_word[2*RawWidth-1:RawWidth]
    )), CalWidth'($signed(
        raw_word[RawWidth-1:0]
    ))};
  end

  assign snap_slot = enable_q && !restart && ((in_index[15:0] & interval_mask_q) == '0);
  assign block_first = (in_index[31:0] & block_mask_q) == '0;
  assign block_last = (in_index[31:0] & block_mask_q) == block_mask_q;
  assign take = snap_slot && in_valid && !kept_q && (mode_q || block_first || block_ok_q);
  assign broken = snap_slot && (!in_valid || kept_q);

  logic                       snap_pending_q;
  logic                       snap_exp_q;
  logic                       snap_first_q;
  logic                       snap_result_q;
  logic   [        3:0]       snap_round_q;
  index_t                     snap_index_q;
  logic   [NumElem-1:0][31:0] snap_x_q;
  logic                       start_snap;
  logic                       start_latch;
  logic                       held_q;
  logic                       front_q;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      block_ok_q <= 1'b0;
    end else if (take) begin
      block_ok_q <= 1'b1;
    end else if (broken) begin
      block_ok_q <= 1'b0;
    end
  end

  // A restart drops a waiting snapshot unless it ends a complete block, which
  // must still give its result. Such a kept snapshot holds off the takes of
  // the new setup, because it still owns the snapshot register.
  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      snap_pending_q <= 1'b0;
      kept_q         <= 1'b0;
    end else begin
      if (take) begin
        snap_pending_q <= 1'b1;
      end else if (start_snap || (restart && !snap_result_q)) begin
        snap_pending_q <= 1'b0;
      end

      if (start_snap) begin
        kept_q <= 1'b0;
      end else if (restart && snap_pending_q && snap_result_q) begin
        kept_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      snap_x_q      <= in_data;
      snap_exp_q    <= mode_q;
      snap_first_q  <= block_first;
      snap_result_q <= !mode_q && block_last;
      snap_round_q  <= (log2_block_q > 4'(MaxBlock)) ? 4'(MaxBlock) : log2_block_q;
      snap_index_q  <= in_index;
    end
  end

  // Pass sequencer
  stage_t                      ctl_q           [Stages];
  stage_t                      issue;
  logic                        issuing_q;
  logic   [RowWidth-1:0]       issue_row_q;
  stage_t                      pass_q;
  logic                        acc_busy;
  logic                        copy_busy;
  logic                        latch_pending_q;
  index_t                      acc_index_q;
  index_t                      result_index_q;
  logic   [ NumElem-1:0][31:0] pass_x_q;
  logic   [ NumElem-1:0][31:0] rot_q;

  // A new pass reads its first row two clocks after the start, so every
  // write-back of an earlier pass must be at stage 9 or later by then
  always_comb begin
    acc_busy  = 1'b0;
    copy_busy = 1'b0;
    for (int unsigned k = 0; k < Stages; k++) begin
      if (k + 2 <= WriteStage && ctl_q[k].valid && ctl_q[k].acc_write) begin
        acc_busy = 1'b1;
      end
      if (ctl_q[k].valid && ctl_q[k].copy_write) begin
        copy_busy = 1'b1;
      end
    end
  end

  assign start_snap = !soft_rst && !issuing_q && snap_pending_q && !acc_busy
      && !(snap_result_q && copy_busy);
  assign start_latch = !soft_rst && !issuing_q && !snap_pending_q && latch_pending_q && !acc_busy
      && !copy_busy;

  always_comb begin
    issue = pass_q;
    if (start_snap) begin
      issue.zero       = snap_exp_q ? fresh_q : snap_first_q;
      issue.exp        = snap_exp_q;
      issue.hold       = 1'b0;
      issue.acc_write  = 1'b1;
      issue.copy_write = snap_result_q;
      issue.exp_shift  = snap_exp_q ? exp_shift_q : 4'd0;
      issue.round      = 5'(snap_round_q);
    end else if (start_latch) begin
      issue.zero       = fresh_q;
      issue.exp        = 1'b0;
      issue.hold       = 1'b1;
      issue.acc_write  = 1'b0;
      issue.copy_write = 1'b1;
      issue.exp_shift  = 4'd0;
      issue.round      = 5'(LatchRound);
    end
    issue.valid = start_snap || start_latch || issuing_q;
    issue.row   = (start_snap || start_latch) ? '0 : issue_row_q;
    issue.last  = (32'(issue.row) == Rows - 1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      issuing_q   <= 1'b0;
      issue_row_q <= '0;
    end else if (issue.valid) begin
      issuing_q   <= !issue.last;
      issue_row_q <= issue.row + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start_snap || start_latch) begin
      pass_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < Stages; k++) begin
        ctl_q[k] <= '0;
      end
    end else begin
      ctl_q[0] <= issue;
      for (int unsigned k = 1; k < Stages; k++) begin
        ctl_q[k] <= ctl_q[k-1];
      end

      // Soft reset, drop every row in flight
      if (soft_rst) begin
        for (int unsigned k = 0; k < Stages; k++) begin
          ctl_q[k].valid <= 1'b0;
        end
      end
    end
  end

  // Pass operands. A pass keeps its own copy of the snapshot because a restart
  // can take the next snapshot while its rows still issue, as a switch to the
  // calibrated source does when it offers the same sample six clocks later.
  // Both registers follow the pending snapshot whenever no rows issue, so the
  // wide loads hang on issuing_q alone and not on the start decision.
  always_ff @(posedge clk) begin
    if (!issuing_q) begin
      pass_x_q <= snap_x_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issuing_q) begin
      for (int unsigned l = 0; l < NumElem; l++) begin
        rot_q[l] <= rot_q[(l+1)%NumElem];
      end
    end else begin
      rot_q <= snap_x_q;
    end
  end

  // Exponential state and latch requests
  logic latch_missed;

  // A latch request during soft reset or in a restart clock has no estimate
  // to latch and is dropped
  assign latch_missed = cfg.latch && mode_q && held_q && !restart;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_q         <= 1'b1;
      latch_pending_q <= 1'b0;
    end else begin
      if (restart) begin
        fresh_q <= 1'b1;
      end else if (start_snap && snap_exp_q) begin
        fresh_q <= 1'b0;
      end

      // A restart also drops a latch request whose pass has not started
      if (restart) begin
        latch_pending_q <= 1'b0;
      end else if (cfg.latch && mode_q && !held_q) begin
        latch_pending_q <= 1'b1;
      end else if (start_latch) begin
        latch_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_snap && snap_exp_q) begin
      acc_index_q <= snap_index_q;
    end
    if (start_snap && snap_result_q) begin
      result_index_q <= snap_index_q;
    end else if (start_latch) begin
      result_index_q <= acc_index_q;
    end
  end

  // Window reads
  logic                        accept;
  logic                        read_issue;
  logic                        pending_q;
  logic                        done_q;
  logic                        error_q;
  logic [          31:0]       rdata_q;
  logic [ WordWidth-1:0]       word;
  logic [EntryWidth-1:0]       entry;
  logic [           3:0]       row_i;
  logic [EntryWidth-1:0]       offset;
  logic [EntryWidth-1:0]       col_j;
  logic                        mapped;
  logic [  RowWidth-1:0]       read_row;
  logic [ LaneWidth-1:0]       read_lane;
  logic [ LaneWidth-1:0]       read_lane_q;
  logic                        read_imag_q;
  logic [   NumElem-1:0][63:0] copy_rdata;

  function automatic logic [EntryWidth-1:0] row_start(input int unsigned i);
    return EntryWidth'(MaxElem * i - (i * (i - 1)) / 2);
  endfunction

  assign accept = mem.req && !pending_q && !done_q;
  assign word   = WordWidth'((mem.addr - WinCovBase) >> 2);
  assign entry  = word[WordWidth-1:1];

  always_comb begin
    row_i = '0;
    for (int unsigned i = 1; i < MaxElem; i++) begin
      if (entry >= row_start(i)) begin
        row_i = 4'(i);
      end
    end
    offset = entry - row_start(32'(row_i));
    col_j  = EntryWidth'(row_i) + offset;
    mapped = (32'(col_j) < NumElem) && (32'(entry) < MaxElem * (MaxElem + 1) / 2);
    if (2 * 32'(offset) <= NumElem) begin
      read_row  = RowWidth'(offset);
      read_lane = row_i[LaneWidth-1:0];
    end else begin
      read_row  = RowWidth'(NumElem - 32'(offset));
      read_lane = LaneWidth'(col_j);
    end
  end

  assign read_issue = accept && !mem.write && mapped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      done_q    <= 1'b0;
      error_q   <= 1'b0;
    end else begin
      pending_q <= accept;
      done_q    <= pending_q;
      if (accept) begin
        error_q <= mem.write || !mapped;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      read_lane_q <= read_lane;
      read_imag_q <= word[0];
    end
    if (pending_q) begin
      rdata_q <= error_q ? '0 : (read_imag_q ? copy_rdata[read_lane_q][63:32]
                                             : copy_rdata[read_lane_q][31:0]);
    end
  end

  assign mem.done  = done_q;
  assign mem.error = error_q && done_q;
  assign mem.rdata = rdata_q;

  // Hold, release and bank swap. A read in the clock of the swap counts as
  // holding, so the first word read always belongs to the held matrix.
  logic   flip;
  logic   flip_missed;
  logic   valid_q;
  logic   ready_q;
  logic   missed_q;
  logic   missed_extra_q;
  index_t index_q;

  assign flip = ctl_q[CopyStage].valid && ctl_q[CopyStage].copy_write && ctl_q[CopyStage].last
      && !soft_rst;
  assign flip_missed = flip && (held_q || read_issue);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q         <= 1'b0;
      front_q        <= 1'b0;
      valid_q        <= 1'b0;
      ready_q        <= 1'b0;
      missed_q       <= 1'b0;
      missed_extra_q <= 1'b0;
      index_q        <= '0;
    end else begin
      if (flip && !flip_missed) begin
        index_q <= result_index_q;
      end

      if (read_issue) begin
        held_q <= 1'b1;
      end else if (cfg.release_copy) begin
        held_q <= 1'b0;
      end

      if (flip && !flip_missed) begin
        front_q <= !front_q;
        valid_q <= 1'b1;
      end
      ready_q <= flip && !flip_missed;

      missed_q <= flip_missed || latch_missed || missed_extra_q;
      missed_extra_q <= (flip_missed && latch_missed)
          || (missed_extra_q && (flip_missed || latch_missed));
    end
  end

  assign stat.held   = held_q;
  assign stat.valid  = valid_q;
  assign stat.ready  = ready_q;
  assign stat.missed = missed_q;
  assign stat.index  = index_q;

  // MAC lanes
  for (genvar l = 0; l < NumElem; l++) begin : g_lane
    localparam logic [LaneWidth-1:0] LaneIndex = LaneWidth'(l);

    ndb_covariance_lane #(
        .NumElem(NumElem),
        .Lane   (l),
        .Rows   (Rows)
    ) u_lane (
        .clk          (clk),
        .rst_n        (rst_n),
        .a            (pass_x_q[l]),
        .b            (rot_q[l]),
        .read_acc     (ctl_q[ReadStage].valid && !ctl_q[ReadStage].zero),
        .read_row     (ctl_q[ReadStage].row),
        .zero_acc     (ctl_q[2].zero),
        .s2_exp       (ctl_q[2].exp),
        .s2_hold      (ctl_q[2].hold),
        .s3_exp       (ctl_q[3].exp),
        .s3_hold      (ctl_q[3].hold),
        .exp_shift    (ctl_q[4].exp_shift),
        .s7_round     (ctl_q[7].round),
        .s9_round     (ctl_q[9].round),
        .write_acc    (ctl_q[WriteStage].valid && ctl_q[WriteStage].acc_write),
        .write_row    (ctl_q[WriteStage].row),
        .write_copy   (ctl_q[CopyStage].valid && ctl_q[CopyStage].copy_write),
        .copy_row     (ctl_q[CopyStage].row),
        .copy_bank    (!front_q),
        .read_copy    (read_issue && (read_lane == LaneIndex)),
        .read_copy_row(read_row),
        .front_bank   (front_q),
        .copy_rdata   (copy_rdata[l])
    );
  end

  // Fields with no use in this unit
  logic unused;
  assign unused = ^{
    raw.frame,
    raw.overrange,
    raw.ev_bank,
    raw.ev_engine,
    raw.ev_eq,
    raw.ev_mask,
    raw.ev_capture,
    raw.engine_op,
    raw.data[1],
    cal.frame,
    cal.overrange,
    cal.ev_bank,
    cal.ev_engine,
    cal.ev_eq,
    cal.ev_mask,
    cal.ev_capture,
    cal.engine_op,
    cal.data[1],
    mem.wdata,
    mem.strb
  };

endmodule
