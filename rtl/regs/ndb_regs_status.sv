// Interrupt status, sticky lane errors and the read-back of status registers
module ndb_regs_status
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
  import ndb_regmap_pkg::*;
  import ndb_regs_pkg::*;
#(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4,
    parameter int unsigned CapRows = 256
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              write,
    input  logic                              read,
    input  target_t                           target,
    input  logic         [BeamFieldWidth-1:0] beam,
    input  logic         [              31:0] wdata,
    input  logic                              soft_rst,
    input  logic         [              31:0] counter_value,
    input  ingest_stat_t                      ingest_stat,
    input  beam_stat_t                        beam_stat,
    input  sched_stat_t                       sched_stat,
    input  adapt_stat_t                       adapt_stat,
    input  cov_stat_t                         cov_stat,
    input  cap_stat_t                         cap_stat,
    input  cas_stat_t                         cas_stat,
    output logic         [              31:0] read_data,
    output logic         [      IrqWidth-1:0] irq_status,
    output logic         [      IrqWidth-1:0] irq_enable,
    output logic                              irq
);

  localparam logic [MaxElem-1:0] ElemPresent = MaxElem'((33'd1 << NumElem) - 1);
  localparam logic [MaxBeam-1:0] BeamPresent = MaxBeam'((33'd1 << NumBeam) - 1);

  logic [IrqWidth-1:0] irq_status_q;
  logic [IrqWidth-1:0] irq_enable_q;
  logic [IrqWidth-1:0] irq_set;
  logic [IrqWidth-1:0] irq_clear;
  logic                irq_q;
  logic [ MaxElem-1:0] lane_marker_err_q;
  logic [ MaxElem-1:0] lane_valid_err_q;
  logic [ MaxElem-1:0] lane_ovr_q;
  logic [ MaxElem-1:0] lane_overrange;
  logic [ MaxElem-1:0] lane_w1c;
  logic [        31:0] index_hi_q;
  logic [        31:0] frame_index_hi_q;
  logic [        31:0] imm_index_hi_q;
  logic [        31:0] sched_next_hi_q;
  logic [        31:0] cov_index_hi_q;

  // Index of the last engine swap per beam
  logic [31:0] swap_index_low;
  logic [31:0] swap_index_high;

  ndb_regs_swap_index #(
      .NumBeam(NumBeam)
  ) u_swap_index (
      .clk       (clk),
      .rst_n     (rst_n),
      .swap      (adapt_stat.swap),
      .swap_index(adapt_stat.swap_index),
      .read_beam (beam),
      .read_low  (read && target == RegAdSwapIndexLo),
      .low_value (swap_index_low),
      .high_value(swap_index_high)
  );

  // Interrupt and sticky lane sources
  for (genvar l = 0; l < MaxElem; l++) begin : g_lane_ovr
    assign lane_overrange[l] = ingest_stat.overrange[l] != 2'b00;
  end

  always_comb begin
    irq_set = '0;
    irq_set[IrqStatusBeamDropLsb+:IrqStatusBeamDropWidth] = beam_stat.drop & BeamPresent;
    irq_set[IrqStatusLateCmdLsb] = sched_stat.late;
    irq_set[IrqStatusLaneErrorLsb] = |((ingest_stat.marker_err | ingest_stat.valid_err)
                                       & ElemPresent);
    irq_set[IrqStatusAlignLostLsb] = ingest_stat.align_lost;
    irq_set[IrqStatusAlignedLsb] = ingest_stat.align_done;
    irq_set[IrqStatusGuardTripLsb+:IrqStatusGuardTripWidth] = adapt_stat.trip & BeamPresent;
    irq_set[IrqStatusCapDoneLsb] = cap_stat.done_pulse;
    irq_set[IrqStatusCapAxiErrLsb] = cap_stat.error_pulse;
    irq_set[IrqStatusCovReadyLsb] = cov_stat.ready;
    irq_set[IrqStatusSnapDropLsb] = adapt_stat.snap_drop;
    irq_set[IrqStatusCasLinkErrLsb] = cas_stat.incomplete || cas_stat.missing || cas_stat.late ||
        cas_stat.index_err || cas_stat.marker_lost || cas_stat.rec_err || cas_stat.ret_err ||
        cas_stat.rec_drop || cas_stat.stale || cas_stat.disagree || cas_stat.merge_timeout ||
        adapt_stat.late_update || adapt_stat.hold_timeout;
    irq_set[IrqStatusCasFaultLsb] = cas_stat.fault;
  end

  assign irq_clear = (write && target == RegIrqStatus) ? wdata[IrqWidth-1:0] : '0;
  assign lane_w1c  = wdata[MaxElem-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q      <= '0;
      lane_marker_err_q <= '0;
      lane_valid_err_q  <= '0;
      lane_ovr_q        <= '0;
      irq_q             <= 1'b0;
    end else begin
      // A new event on a bit being cleared leaves it set
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      lane_marker_err_q <= (lane_marker_err_q
          & ~((write && target == RegLaneMarkerErr) ? lane_w1c : '0))
          | (ingest_stat.marker_err & ElemPresent);
      lane_valid_err_q <= (lane_valid_err_q
          & ~((write && target == RegLaneValidErr) ? lane_w1c : '0))
          | (ingest_stat.valid_err & ElemPresent);
      lane_ovr_q <= (lane_ovr_q & ~((write && target == RegLaneOvr) ? lane_w1c : '0))
          | (lane_overrange & ElemPresent);
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_q <= ResetIrqEnable[IrqWidth-1:0];
    end else if (write && target == RegIrqEnable) begin
      irq_enable_q <= wdata[IrqWidth-1:0];
    end
  end

  // High words captured by the low-word reads. The covariance unit keeps no
  // reset on its result index, so COV_INDEX reads zero until a result is valid.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index_hi_q       <= '0;
      frame_index_hi_q <= '0;
      imm_index_hi_q   <= '0;
      sched_next_hi_q  <= '0;
      cov_index_hi_q   <= '0;
    end else if (read) begin
      case (target)
        RegIndexLo: index_hi_q <= ingest_stat.index[63:32];
        RegFrameIndexLo: frame_index_hi_q <= ingest_stat.frame_index[63:32];
        RegImmIndexLo: imm_index_hi_q <= sched_stat.imm_index[63:32];
        RegSchedNextLo: sched_next_hi_q <= sched_stat.next_index[63:32];
        RegCovIndexLo: cov_index_hi_q <= cov_stat.valid ? cov_stat.index[63:32] : '0;
        default: ;
      endcase
    end
  end

  // Read data
  always_comb begin
    read_data = '0;
    case (target)
      RegId: read_data = ResetId;
      RegConfig: begin
        read_data[ConfigNumElemLsb+:ConfigNumElemWidth] = ConfigNumElemWidth'(NumElem);
        read_data[ConfigNumBeamLsb+:ConfigNumBeamWidth] = ConfigNumBeamWidth'(NumBeam);
        read_data[ConfigCapRowsLsb+:ConfigCapRowsWidth] = ConfigCapRowsWidth'(CapRows);
      end
      RegStatus: begin
        read_data[StatusAlignedLsb]   = ingest_stat.aligned;
        read_data[StatusSoftResetLsb] = soft_rst;
        read_data[StatusCapBusyLsb]   = cap_stat.busy;
      end
      RegIrqStatus: read_data[IrqWidth-1:0] = irq_status_q;
      RegIrqEnable: read_data[IrqWidth-1:0] = irq_enable_q;
      RegIndexLo: read_data = ingest_stat.index[31:0];
      RegIndexHi: read_data = index_hi_q;
      RegFrameIndexLo: read_data = ingest_stat.frame_index[31:0];
      RegFrameIndexHi: read_data = frame_index_hi_q;
      RegImmIndexLo: read_data = sched_stat.imm_index[31:0];
      RegImmIndexHi: read_data = imm_index_hi_q;
      RegElemMask:
      read_data[ElemMaskMaskLsb+:ElemMaskMaskWidth] = ingest_stat.elem_mask & ElemPresent;
      RegLaneMarkerErr: read_data[MaxElem-1:0] = lane_marker_err_q;
      RegLaneValidErr: read_data[MaxElem-1:0] = lane_valid_err_q;
      RegLaneOvr: read_data[MaxElem-1:0] = lane_ovr_q;
      RegCounter: read_data = counter_value;
      RegSchedStatus: begin
        read_data[SchedStatusLevelLsb+:SchedStatusLevelWidth] = sched_stat.level;
        read_data[SchedStatusArmedLsb+:SchedStatusArmedWidth] = sched_stat.armed;
      end
      RegSchedNextLo: read_data = sched_stat.next_index[31:0];
      RegSchedNextHi: read_data = sched_next_hi_q;
      RegAdStatus: begin
        read_data[AdStatusFrozenLsb]    = adapt_stat.frozen[beam];
        read_data[AdStatusPageLsb]      = adapt_stat.page[beam];
        read_data[AdStatusTrippedLsb]   = adapt_stat.tripped[beam];
        read_data[AdStatusAcquiringLsb] = adapt_stat.acquiring[beam];
      end
      RegCovStatus: begin
        read_data[CovStatusHeldLsb]  = cov_stat.held;
        read_data[CovStatusValidLsb] = cov_stat.valid;
      end
      RegCovIndexLo: read_data = cov_stat.valid ? cov_stat.index[31:0] : '0;
      RegCovIndexHi: read_data = cov_index_hi_q;
      RegCapStatus: begin
        read_data[CapStatusBusyLsb] = cap_stat.busy;
        read_data[CapStatusDoneLsb] = cap_stat.done;
        read_data[CapStatusErrorLsb] = cap_stat.error;
        read_data[CapStatusRespLsb+:CapStatusRespWidth] = cap_stat.resp;
      end
      RegCapErrAddrLo: read_data = cap_stat.err_addr[31:0];
      RegCapErrAddrHi: read_data = cap_stat.err_addr[63:32];
      RegAdSwapIndexLo: read_data = swap_index_low;
      RegAdSwapIndexHi: read_data = swap_index_high;
      default: ;
    endcase
  end

  assign irq_status = irq_status_q;
  assign irq_enable = irq_enable_q;
  assign irq = irq_q;

  // Status the counters use instead
  logic unused;
  assign unused = ^{
    wdata[31:IrqWidth],
    beam_stat.saturated,
    beam_stat.eq_saturated,
    sched_stat.push_accept,
    sched_stat.push_reject,
    sched_stat.imm_accept,
    sched_stat.imm_reject,
    sched_stat.fired,
    adapt_stat.update,
    adapt_stat.commit,
    cov_stat.missed,
    cas_stat.aligned,
    cas_stat.lag_valid,
    cas_stat.lag,
    cas_stat.offset,
    cas_stat.align_done
  };

endmodule
