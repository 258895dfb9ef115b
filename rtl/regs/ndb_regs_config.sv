// Configuration registers and one-clock command pulses, with their read-back
module ndb_regs_config
  import ndb_pkg::*;
  import ndb_regmap_pkg::*;
  import ndb_regs_pkg::*;
#(
    parameter int unsigned NumElem = 16
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             write,
    input  target_t                          target,
    input  logic        [BeamFieldWidth-1:0] beam,
    input  logic        [              31:0] wdata,
    output logic        [              31:0] read_data,
    output logic        [               1:0] ctrl,
    output ingest_cfg_t                      ingest_cfg,
    output beam_cfg_t                        beam_cfg,
    output sched_cfg_t                       sched_cfg,
    output adapt_cfg_t                       adapt_cfg,
    output cov_cfg_t                         cov_cfg,
    output cap_cfg_t                         cap_cfg
);

  localparam logic [MaxElem-1:0] ElemPresent = MaxElem'((33'd1 << NumElem) - 1);
  localparam logic [31:0] CapStartRun = 32'd1;
  localparam logic [31:0] CapStartStop = 32'd2;

  // Stored registers
  logic            [        1:0]                     ctrl_q;
  logic            [        3:0]                     release_delay_q;
  logic            [       15:0]                     frame_period_q;
  logic            [MaxElem-1:0]                     elem_mask_q;
  logic            [MaxBeam-1:0][BeamShiftWidth-1:0] shift_q;
  logic            [       15:0]                     lookahead_q;
  index_t                                            cmd_index_q;
  logic            [       31:0]                     cmd_op_q;
  logic            [       31:0]                     imm_op_q;
  logic                                              snap_en_q;
  logic                                              traj_per_update_q;
  logic            [       15:0]                     snap_interval_q;
  logic            [       31:0]                     snap_next_lo_q;
  logic            [       31:0]                     snap_next_hi_q;
  beam_adapt_cfg_t [MaxBeam-1:0]                     beam_adapt_q;
  logic            [       31:0]                     cov_cfg_q;
  logic            [       31:0]                     cov_interval_q;
  logic            [       31:0]                     cap_ctrl_q;
  logic            [       31:0]                     cap_lanes_q;
  logic            [       31:0]                     cap_length_q;
  logic            [       31:0]                     cap_addr_lo_q;
  logic            [       31:0]                     cap_addr_hi_q;

  // Pulses
  logic                                              realign_q;
  logic                                              flush_q;
  logic                                              elem_mask_write_q;
  logic                                              snap_next_write_q;
  logic                                              push_q;
  logic                                              imm_q;
  logic                                              cov_latch_q;
  logic                                              cov_release_q;
  logic                                              cap_start_q;
  logic                                              cap_stop_q;

  function automatic beam_adapt_cfg_t beam_adapt_reset();
    beam_adapt_cfg_t value;
    value.num_aux = ResetAdCfg[AdCfgNumAuxLsb+:AdCfgNumAuxWidth];
    value.commit_period = ResetAdCfg[AdCfgCommitPeriodLsb+:AdCfgCommitPeriodWidth];
    value.auto_swap = ResetAdCfg[AdCfgAutoSwapLsb];
    value.acq_mu = ResetAdStep[AdStepAcqMuLsb+:AdStepAcqMuWidth];
    value.acq_leak = ResetAdStep[AdStepAcqLeakLsb+:AdStepAcqLeakWidth];
    value.trk_mu = ResetAdStep[AdStepTrkMuLsb+:AdStepTrkMuWidth];
    value.trk_leak = ResetAdStep[AdStepTrkLeakLsb+:AdStepTrkLeakWidth];
    value.smooth = ResetAdStep[AdStepSmoothLsb+:AdStepSmoothWidth];
    value.acq_len = ResetAdAcqLen[AdAcqLenUpdatesLsb+:AdAcqLenUpdatesWidth];
    value.delta = ResetAdDelta;
    value.guard = ResetAdGuard;
    return value;
  endfunction

  // Register writes and one-clock command pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_q <= ResetCtrl[1:0];
      release_delay_q <= ResetIngCfg[IngCfgReleaseDelayLsb+:IngCfgReleaseDelayWidth];
      frame_period_q <= ResetFramePeriod[FramePeriodPeriodLsb+:FramePeriodPeriodWidth];
      elem_mask_q <= ResetElemMask[ElemMaskMaskLsb+:ElemMaskMaskWidth];
      lookahead_q <= ResetSchedLookahead[SchedLookaheadSamplesLsb+:SchedLookaheadSamplesWidth];
      cmd_index_q <= {ResetCmdIndexHi, ResetCmdIndexLo};
      cmd_op_q <= '0;
      imm_op_q <= '0;
      snap_en_q <= ResetEngCtrl[EngCtrlSnapEnLsb];
      traj_per_update_q <= ResetEngCtrl[EngCtrlTrajPerUpdateLsb];
      snap_interval_q <= ResetSnapInterval[SnapIntervalClocksLsb+:SnapIntervalClocksWidth];
      snap_next_lo_q <= ResetSnapNextLo;
      snap_next_hi_q <= ResetSnapNextHi;
      cov_cfg_q <= ResetCovCfg;
      cov_interval_q <= ResetCovInterval;
      cap_ctrl_q <= ResetCapCtrl;
      cap_lanes_q <= ResetCapLanes;
      cap_length_q <= ResetCapLength;
      cap_addr_lo_q <= ResetCapAddrLo;
      cap_addr_hi_q <= ResetCapAddrHi;
      for (int unsigned b = 0; b < MaxBeam; b++) begin
        shift_q[b]      <= ResetBeamCfg[BeamCfgShiftLsb+:BeamCfgShiftWidth];
        beam_adapt_q[b] <= beam_adapt_reset();
      end
      realign_q         <= 1'b0;
      flush_q           <= 1'b0;
      elem_mask_write_q <= 1'b0;
      snap_next_write_q <= 1'b0;
      push_q            <= 1'b0;
      imm_q             <= 1'b0;
      cov_latch_q       <= 1'b0;
      cov_release_q     <= 1'b0;
      cap_start_q       <= 1'b0;
      cap_stop_q        <= 1'b0;
    end else begin
      realign_q         <= 1'b0;
      flush_q           <= 1'b0;
      elem_mask_write_q <= 1'b0;
      snap_next_write_q <= 1'b0;
      push_q            <= 1'b0;
      imm_q             <= 1'b0;
      cov_latch_q       <= 1'b0;
      cov_release_q     <= 1'b0;
      cap_start_q       <= 1'b0;
      cap_stop_q        <= 1'b0;

      if (write) begin
        case (target)
          RegCtrl: ctrl_q <= wdata[1:0];
          RegCmd: begin
            realign_q <= wdata[CmdRealignLsb];
            flush_q <= wdata[CmdSchedFlushLsb];
            cov_latch_q <= wdata[CmdCovLatchLsb];
            cov_release_q <= wdata[CmdCovReleaseLsb];
          end
          RegImmEvent: begin
            imm_op_q <= wdata;
            imm_q    <= 1'b1;
          end
          RegIngCfg: release_delay_q <= wdata[IngCfgReleaseDelayLsb+:IngCfgReleaseDelayWidth];
          RegFramePeriod: frame_period_q <= wdata[FramePeriodPeriodLsb+:FramePeriodPeriodWidth];
          RegElemMask: begin
            elem_mask_q       <= wdata[ElemMaskMaskLsb+:ElemMaskMaskWidth] & ElemPresent;
            elem_mask_write_q <= 1'b1;
          end
          RegBeamCfg: shift_q[beam] <= wdata[BeamCfgShiftLsb+:BeamCfgShiftWidth];
          RegSchedLookahead:
          lookahead_q <= wdata[SchedLookaheadSamplesLsb+:SchedLookaheadSamplesWidth];
          RegCmdIndexLo: cmd_index_q[31:0] <= wdata;
          RegCmdIndexHi: cmd_index_q[63:32] <= wdata;
          RegCmdOp: begin
            cmd_op_q <= wdata;
            push_q   <= 1'b1;
          end
          RegEngCtrl: begin
            snap_en_q         <= wdata[EngCtrlSnapEnLsb];
            traj_per_update_q <= wdata[EngCtrlTrajPerUpdateLsb];
          end
          RegSnapInterval: snap_interval_q <= wdata[SnapIntervalClocksLsb+:SnapIntervalClocksWidth];
          RegSnapNextLo: snap_next_lo_q <= wdata;
          RegSnapNextHi: begin
            snap_next_hi_q    <= wdata;
            snap_next_write_q <= 1'b1;
          end
          RegAdCfg: begin
            beam_adapt_q[beam].num_aux <= wdata[AdCfgNumAuxLsb+:AdCfgNumAuxWidth];
            beam_adapt_q[beam].commit_period <= wdata[AdCfgCommitPeriodLsb+:AdCfgCommitPeriodWidth];
            beam_adapt_q[beam].auto_swap <= wdata[AdCfgAutoSwapLsb];
          end
          RegAdStep: begin
            beam_adapt_q[beam].acq_mu   <= wdata[AdStepAcqMuLsb+:AdStepAcqMuWidth];
            beam_adapt_q[beam].acq_leak <= wdata[AdStepAcqLeakLsb+:AdStepAcqLeakWidth];
            beam_adapt_q[beam].trk_mu   <= wdata[AdStepTrkMuLsb+:AdStepTrkMuWidth];
            beam_adapt_q[beam].trk_leak <= wdata[AdStepTrkLeakLsb+:AdStepTrkLeakWidth];
            beam_adapt_q[beam].smooth   <= wdata[AdStepSmoothLsb+:AdStepSmoothWidth];
          end
          RegAdAcqLen:
          beam_adapt_q[beam].acq_len <= wdata[AdAcqLenUpdatesLsb+:AdAcqLenUpdatesWidth];
          RegAdDelta: beam_adapt_q[beam].delta <= wdata;
          RegAdGuard: beam_adapt_q[beam].guard <= wdata;
          RegCovCfg: begin
            cov_cfg_q <= '0;
            cov_cfg_q[CovCfgEnableLsb] <= wdata[CovCfgEnableLsb];
            cov_cfg_q[CovCfgModeLsb] <= wdata[CovCfgModeLsb];
            cov_cfg_q[CovCfgSourceLsb] <= wdata[CovCfgSourceLsb];
            cov_cfg_q[CovCfgLog2BlockLsb+:CovCfgLog2BlockWidth] <=
                wdata[CovCfgLog2BlockLsb+:CovCfgLog2BlockWidth];
            cov_cfg_q[CovCfgExpShiftLsb+:CovCfgExpShiftWidth] <=
                wdata[CovCfgExpShiftLsb+:CovCfgExpShiftWidth];
          end
          RegCovInterval: begin
            cov_interval_q <= '0;
            cov_interval_q[CovIntervalLog2ClocksLsb+:CovIntervalLog2ClocksWidth] <=
                wdata[CovIntervalLog2ClocksLsb+:CovIntervalLog2ClocksWidth];
          end
          RegCapCtrl: begin
            cap_ctrl_q <= '0;
            cap_ctrl_q[CapCtrlModeLsb+:CapCtrlModeWidth] <= wdata[CapCtrlModeLsb+:CapCtrlModeWidth];
            cap_ctrl_q[CapCtrlSourceLsb+:CapCtrlSourceWidth] <=
                wdata[CapCtrlSourceLsb+:CapCtrlSourceWidth];
            cap_ctrl_q[CapCtrlOnEventLsb] <= wdata[CapCtrlOnEventLsb];
          end
          RegCapLanes: begin
            cap_lanes_q <= '0;
            cap_lanes_q[CapLanesMaskLsb+:CapLanesMaskWidth] <=
                wdata[CapLanesMaskLsb+:CapLanesMaskWidth];
          end
          RegCapLength: begin
            cap_length_q <= '0;
            cap_length_q[CapLengthRowsLsb+:CapLengthRowsWidth] <=
                wdata[CapLengthRowsLsb+:CapLengthRowsWidth];
          end
          RegCapAddrLo: cap_addr_lo_q <= wdata;
          RegCapAddrHi: cap_addr_hi_q <= wdata;
          RegCapStart: begin
            cap_start_q <= wdata == CapStartRun;
            cap_stop_q  <= wdata == CapStartStop;
          end
          default: ;
        endcase
      end
    end
  end

  // Read data
  beam_adapt_cfg_t read_beam;
  assign read_beam = beam_adapt_q[beam];

  always_comb begin
    read_data = '0;
    case (target)
      RegCtrl: read_data[1:0] = ctrl_q;
      RegIngCfg: read_data[IngCfgReleaseDelayLsb+:IngCfgReleaseDelayWidth] = release_delay_q;
      RegFramePeriod: read_data[FramePeriodPeriodLsb+:FramePeriodPeriodWidth] = frame_period_q;
      RegBeamCfg: read_data[BeamCfgShiftLsb+:BeamCfgShiftWidth] = shift_q[beam];
      RegSchedLookahead:
      read_data[SchedLookaheadSamplesLsb+:SchedLookaheadSamplesWidth] = lookahead_q;
      RegCmdIndexLo: read_data = cmd_index_q[31:0];
      RegCmdIndexHi: read_data = cmd_index_q[63:32];
      RegEngCtrl: begin
        read_data[EngCtrlSnapEnLsb] = snap_en_q;
        read_data[EngCtrlTrajPerUpdateLsb] = traj_per_update_q;
      end
      RegSnapInterval: read_data[SnapIntervalClocksLsb+:SnapIntervalClocksWidth] = snap_interval_q;
      RegSnapNextLo: read_data = snap_next_lo_q;
      RegSnapNextHi: read_data = snap_next_hi_q;
      RegAdCfg: begin
        read_data[AdCfgNumAuxLsb+:AdCfgNumAuxWidth] = read_beam.num_aux;
        read_data[AdCfgCommitPeriodLsb+:AdCfgCommitPeriodWidth] = read_beam.commit_period;
        read_data[AdCfgAutoSwapLsb] = read_beam.auto_swap;
      end
      RegAdStep: begin
        read_data[AdStepAcqMuLsb+:AdStepAcqMuWidth] = read_beam.acq_mu;
        read_data[AdStepAcqLeakLsb+:AdStepAcqLeakWidth] = read_beam.acq_leak;
        read_data[AdStepTrkMuLsb+:AdStepTrkMuWidth] = read_beam.trk_mu;
        read_data[AdStepTrkLeakLsb+:AdStepTrkLeakWidth] = read_beam.trk_leak;
        read_data[AdStepSmoothLsb+:AdStepSmoothWidth] = read_beam.smooth;
      end
      RegAdAcqLen: read_data[AdAcqLenUpdatesLsb+:AdAcqLenUpdatesWidth] = read_beam.acq_len;
      RegAdDelta: read_data = read_beam.delta;
      RegAdGuard: read_data = read_beam.guard;
      RegCovCfg: read_data = cov_cfg_q;
      RegCovInterval: read_data = cov_interval_q;
      RegCapCtrl: read_data = cap_ctrl_q;
      RegCapLanes: read_data = cap_lanes_q;
      RegCapLength: read_data = cap_length_q;
      RegCapAddrLo: read_data = cap_addr_lo_q;
      RegCapAddrHi: read_data = cap_addr_hi_q;
      default: ;
    endcase
  end

  // Unit configuration
  assign ingest_cfg.release_delay = release_delay_q;
  assign ingest_cfg.frame_period = frame_period_q;
  assign ingest_cfg.elem_mask = elem_mask_q;
  assign ingest_cfg.elem_mask_write = elem_mask_write_q;
  assign ingest_cfg.auto_realign = ctrl_q[CtrlAutoRealignLsb];
  assign ingest_cfg.realign = realign_q;

  assign beam_cfg.shift = shift_q;

  assign sched_cfg.lookahead = lookahead_q;
  assign sched_cfg.cmd_index = cmd_index_q;
  assign sched_cfg.cmd_op = cmd_op_q;
  assign sched_cfg.push = push_q;
  assign sched_cfg.imm_op = imm_op_q;
  assign sched_cfg.imm = imm_q;
  assign sched_cfg.flush = flush_q;

  assign adapt_cfg.snap_en = snap_en_q;
  assign adapt_cfg.traj_per_update = traj_per_update_q;
  assign adapt_cfg.snap_interval = snap_interval_q;
  assign adapt_cfg.snap_next = {snap_next_hi_q, snap_next_lo_q};
  assign adapt_cfg.snap_next_write = snap_next_write_q;
  assign adapt_cfg.beam = beam_adapt_q;

  assign cov_cfg.enable = cov_cfg_q[CovCfgEnableLsb];
  assign cov_cfg.mode = cov_cfg_q[CovCfgModeLsb];
  assign cov_cfg.source = cov_cfg_q[CovCfgSourceLsb];
  assign cov_cfg.log2_block = cov_cfg_q[CovCfgLog2BlockLsb+:CovCfgLog2BlockWidth];
  assign cov_cfg.exp_shift = cov_cfg_q[CovCfgExpShiftLsb+:CovCfgExpShiftWidth];
  assign cov_cfg.log2_interval = cov_interval_q[CovIntervalLog2ClocksLsb+:CovIntervalLog2ClocksWidth];
  assign cov_cfg.latch = cov_latch_q;
  assign cov_cfg.release_copy = cov_release_q;

  assign cap_cfg.mode = cap_ctrl_q[CapCtrlModeLsb+:CapCtrlModeWidth];
  assign cap_cfg.source = cap_ctrl_q[CapCtrlSourceLsb+:CapCtrlSourceWidth];
  assign cap_cfg.on_event = cap_ctrl_q[CapCtrlOnEventLsb];
  assign cap_cfg.lanes = cap_lanes_q[CapLanesMaskLsb+:CapLanesMaskWidth];
  assign cap_cfg.length = cap_length_q[CapLengthRowsLsb+:CapLengthRowsWidth];
  assign cap_cfg.addr = {cap_addr_hi_q, cap_addr_lo_q};
  assign cap_cfg.start = cap_start_q;
  assign cap_cfg.stop = cap_stop_q;

  assign ctrl = ctrl_q;

endmodule
