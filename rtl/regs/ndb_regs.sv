// APB4 register file: configuration, status, counters, interrupts and the
// routing of memory windows to their units.
//
// An access is decoded in its first APB clock (normally the setup phase) and
// answered from a flop, so PREADY is low in at least the first access clock.
// Window accesses and PAGE_CMD become a request on the unit's memory bus, and
// CMD_OP and IMM_EVENT writes wait for the schedule's answer one clock after
// the push pulse.
module ndb_regs
  import ndb_pkg::*;
  import ndb_regmap_pkg::*;
  import ndb_regs_pkg::*;
#(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic           [AddrWidth-1:0] paddr,
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic           [         31:0] pwdata,
    input  logic           [          3:0] pstrb,
    input  logic           [          2:0] pprot,
    output logic           [         31:0] prdata,
    output logic                           pready,
    output logic                           pslverr,
    output logic                           soft_rst,
    output ingest_cfg_t                    ingest_cfg,
    input  ingest_stat_t                   ingest_stat,
    output beam_cfg_t                      beam_cfg,
    input  beam_stat_t                     beam_stat,
    output sched_cfg_t                     sched_cfg,
    input  sched_stat_t                    sched_stat,
    output adapt_cfg_t                     adapt_cfg,
    input  adapt_stat_t                    adapt_stat,
    output cov_cfg_t                       cov_cfg,
    input  cov_stat_t                      cov_stat,
    output cap_cfg_t                       cap_cfg,
    input  cap_stat_t                      cap_stat,
           ndb_mem_if.host                 mem_eq,
           ndb_mem_if.host                 mem_weight,
           ndb_mem_if.host                 mem_engine,
           ndb_mem_if.host                 mem_cov,
           ndb_mem_if.host                 mem_capture,
    output logic                           irq
);

  localparam logic [3:0] FullStrobe = 4'hF;
  localparam int unsigned IrqWidth = 16;
  localparam logic [MaxElem-1:0] ElemPresent = MaxElem'((33'd1 << NumElem) - 1);
  localparam logic [MaxBeam-1:0] BeamPresent = MaxBeam'((33'd1 << NumBeam) - 1);
  localparam logic [31:0] CapStartRun = 32'd1;
  localparam logic [31:0] CapStartStop = 32'd2;

  typedef enum logic [2:0] {
    ApbIdle,
    ApbAccess,
    ApbMemWait,
    ApbSchedIssue,
    ApbSchedAnswer,
    ApbResp
  } apb_state_e;

  // First-clock decode
  decode_t decode_now;
  logic counter_now;
  logic counter_present;
  logic fail_now;
  logic mem_now;
  logic page_cmd_beam_bad;

  always_comb begin
    decode_now = decode(paddr, NumElem, NumBeam);
    if (counter_now) begin
      decode_now.target = RegCounter;
      decode_now.mapped = counter_present;
      decode_now.read_only = 1'b0;
      decode_now.write_only = 1'b0;
    end
  end
  assign page_cmd_beam_bad = (decode_now.target == RegPageCmd) && pwrite
      && (32'(pwdata[PageCmdBeamLsb+:PageCmdBeamWidth]) >= NumBeam);
  assign fail_now = !decode_now.mapped || page_cmd_beam_bad
      || (pwrite && ((pstrb != FullStrobe) || decode_now.read_only));
  assign mem_now = !fail_now && (decode_now.target inside {WinEq, WinWeight, WinStaging, WinCov,
                                                           WinCapture}
      || (decode_now.target == RegPageCmd && pwrite));

  // APB sequencing
  apb_state_e                 state_q;
  decode_t                    decode_q;
  logic                       fail_q;
  logic       [AddrWidth-1:0] addr_q;
  logic                       write_q;
  logic       [         31:0] wdata_q;
  logic       [          3:0] strb_q;
  port_e                      port_q;
  logic       [ NumPorts-1:0] req_q;
  logic                       pready_q;
  logic                       pslverr_q;
  logic       [         31:0] prdata_q;
  logic                       mem_done;
  logic                       mem_error;
  logic       [         31:0] mem_rdata;
  logic                       reg_write;
  logic                       reg_read;
  logic       [         31:0] read_value;
  logic                       sched_push;
  logic                       sched_accept;
  logic                       sched_reject;
  logic                       is_imm_q;

  assign reg_write = (state_q == ApbAccess) && !fail_q && write_q;
  assign reg_read = (state_q == ApbAccess) && !fail_q && !write_q;
  assign sched_push = reg_write && (decode_q.target inside {RegCmdOp, RegImmEvent});
  assign sched_accept = is_imm_q ? sched_stat.imm_accept : sched_stat.push_accept;
  assign sched_reject = is_imm_q ? sched_stat.imm_reject : sched_stat.push_reject;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= ApbIdle;
      req_q     <= '0;
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
      fail_q    <= 1'b0;
      port_q    <= PortEq;
      is_imm_q  <= 1'b0;
    end else begin
      case (state_q)
        ApbIdle: begin
          if (psel) begin
            fail_q <= fail_now;
            port_q <= port_of(decode_now.target);
            if (mem_now) begin
              req_q[port_of(decode_now.target)] <= 1'b1;
              state_q <= ApbMemWait;
            end else begin
              state_q <= ApbAccess;
            end
          end
        end
        ApbAccess: begin
          if (sched_push) begin
            is_imm_q <= decode_q.target == RegImmEvent;
            state_q  <= ApbSchedIssue;
          end else begin
            pready_q  <= 1'b1;
            pslverr_q <= fail_q;
            prdata_q  <= (fail_q || write_q || decode_q.write_only) ? '0 : read_value;
            state_q   <= ApbResp;
          end
        end
        ApbMemWait: begin
          if (mem_done) begin
            req_q     <= '0;
            pready_q  <= 1'b1;
            pslverr_q <= mem_error;
            prdata_q  <= (write_q || mem_error) ? '0 : mem_rdata;
            state_q   <= ApbResp;
          end
        end
        ApbSchedIssue: begin
          state_q <= ApbSchedAnswer;
        end
        ApbSchedAnswer: begin
          // A missing answer is an error rather than a hung bus
          pready_q  <= 1'b1;
          pslverr_q <= sched_reject || !sched_accept;
          prdata_q  <= '0;
          state_q   <= ApbResp;
        end
        ApbResp: begin
          pready_q  <= 1'b0;
          pslverr_q <= 1'b0;
          state_q   <= ApbIdle;
        end
        default: state_q <= ApbIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ApbIdle && psel) begin
      decode_q <= decode_now;
      addr_q   <= paddr;
      write_q  <= pwrite;
      wdata_q  <= pwdata;
      strb_q   <= pstrb;
    end
  end

  // PREADY drops with the synchronized reset before the first reset edge
  assign pready  = pready_q && rst_n;
  assign pslverr = pslverr_q;
  assign prdata  = prdata_q;

  // Memory windows
  always_comb begin
    mem_done  = 1'b0;
    mem_error = 1'b0;
    mem_rdata = '0;
    case (port_q)
      PortEq: begin
        mem_done  = mem_eq.done;
        mem_error = mem_eq.error;
        mem_rdata = mem_eq.rdata;
      end
      PortWeight: begin
        mem_done  = mem_weight.done;
        mem_error = mem_weight.error;
        mem_rdata = mem_weight.rdata;
      end
      PortEngine: begin
        mem_done  = mem_engine.done;
        mem_error = mem_engine.error;
        mem_rdata = mem_engine.rdata;
      end
      PortCov: begin
        mem_done  = mem_cov.done;
        mem_error = mem_cov.error;
        mem_rdata = mem_cov.rdata;
      end
      PortCapture: begin
        mem_done  = mem_capture.done;
        mem_error = mem_capture.error;
        mem_rdata = mem_capture.rdata;
      end
      default: ;
    endcase
  end

  assign mem_eq.req        = req_q[PortEq];
  assign mem_weight.req    = req_q[PortWeight];
  assign mem_engine.req    = req_q[PortEngine];
  assign mem_cov.req       = req_q[PortCov];
  assign mem_capture.req   = req_q[PortCapture];

  assign mem_eq.write      = write_q;
  assign mem_weight.write  = write_q;
  assign mem_engine.write  = write_q;
  assign mem_cov.write     = write_q;
  assign mem_capture.write = write_q;

  assign mem_eq.addr       = addr_q;
  assign mem_weight.addr   = addr_q;
  assign mem_engine.addr   = addr_q;
  assign mem_cov.addr      = addr_q;
  assign mem_capture.addr  = addr_q;

  assign mem_eq.wdata      = wdata_q;
  assign mem_weight.wdata  = wdata_q;
  assign mem_engine.wdata  = wdata_q;
  assign mem_cov.wdata     = wdata_q;
  assign mem_capture.wdata = wdata_q;

  assign mem_eq.strb       = strb_q;
  assign mem_weight.strb   = strb_q;
  assign mem_engine.strb   = strb_q;
  assign mem_cov.strb      = strb_q;
  assign mem_capture.strb  = strb_q;

  // Counters
  logic [31:0] counter_value;

  ndb_regs_counters #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) u_counters (
      .clk           (clk),
      .rst_n         (rst_n),
      .ingest_stat   (ingest_stat),
      .beam_stat     (beam_stat),
      .sched_stat    (sched_stat),
      .adapt_stat    (adapt_stat),
      .cov_missed    (cov_stat.missed),
      .decode_addr   (paddr),
      .decode_counter(counter_now),
      .decode_present(counter_present),
      .access_addr   (addr_q),
      .clear         (reg_write && decode_q.target == RegCounter),
      .read_data     (counter_value)
  );

  logic [31:0] swap_index_low;
  logic [31:0] swap_index_high;

  ndb_regs_swap_index #(
      .NumBeam(NumBeam)
  ) u_swap_index (
      .clk       (clk),
      .rst_n     (rst_n),
      .swap      (adapt_stat.swap),
      .swap_index(adapt_stat.swap_index),
      .read_beam (decode_q.beam),
      .read_low  (reg_read && decode_q.target == RegAdSwapIndexLo),
      .low_value (swap_index_low),
      .high_value(swap_index_high)
  );

  // Stored registers
  logic            [         1:0]                     ctrl_q;
  logic            [IrqWidth-1:0]                     irq_status_q;
  logic            [IrqWidth-1:0]                     irq_enable_q;
  logic            [        31:0]                     index_hi_q;
  logic            [        31:0]                     frame_index_hi_q;
  logic            [        31:0]                     imm_index_hi_q;
  logic            [        31:0]                     sched_next_hi_q;
  logic            [        31:0]                     cov_index_hi_q;
  logic            [         3:0]                     release_delay_q;
  logic            [        15:0]                     frame_period_q;
  logic            [ MaxElem-1:0]                     elem_mask_q;
  logic            [ MaxElem-1:0]                     lane_marker_err_q;
  logic            [ MaxElem-1:0]                     lane_valid_err_q;
  logic            [ MaxElem-1:0]                     lane_ovr_q;
  logic            [ MaxBeam-1:0][BeamShiftWidth-1:0] shift_q;
  logic            [        15:0]                     lookahead_q;
  index_t                                             cmd_index_q;
  logic            [        31:0]                     cmd_op_q;
  logic            [        31:0]                     imm_op_q;
  logic                                               snap_en_q;
  logic                                               traj_per_update_q;
  logic            [        15:0]                     snap_interval_q;
  logic            [        31:0]                     snap_next_lo_q;
  logic            [        31:0]                     snap_next_hi_q;
  beam_adapt_cfg_t [ MaxBeam-1:0]                     beam_adapt_q;
  logic            [        31:0]                     cov_cfg_q;
  logic            [        31:0]                     cov_interval_q;
  logic            [        31:0]                     cap_ctrl_q;
  logic            [        31:0]                     cap_lanes_q;
  logic            [        31:0]                     cap_length_q;
  logic            [        31:0]                     cap_addr_lo_q;
  logic            [        31:0]                     cap_addr_hi_q;

  // Pulses
  logic                                               realign_q;
  logic                                               flush_q;
  logic                                               elem_mask_write_q;
  logic                                               snap_next_write_q;
  logic                                               push_q;
  logic                                               imm_q;
  logic                                               cov_latch_q;
  logic                                               cov_release_q;
  logic                                               cap_start_q;
  logic                                               cap_stop_q;

  logic            [IrqWidth-1:0]                     irq_set;
  logic            [IrqWidth-1:0]                     irq_clear;
  logic            [ MaxElem-1:0]                     lane_overrange;
  logic            [ MaxElem-1:0]                     lane_w1c;
  logic                                               irq_q;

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
  end

  assign irq_clear = (reg_write && decode_q.target == RegIrqStatus) ? wdata_q[IrqWidth-1:0] : '0;
  assign lane_w1c  = wdata_q[MaxElem-1:0];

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
          & ~((reg_write && decode_q.target == RegLaneMarkerErr) ? lane_w1c : '0))
          | (ingest_stat.marker_err & ElemPresent);
      lane_valid_err_q <= (lane_valid_err_q
          & ~((reg_write && decode_q.target == RegLaneValidErr) ? lane_w1c : '0))
          | (ingest_stat.valid_err & ElemPresent);
      lane_ovr_q <= (lane_ovr_q & ~((reg_write && decode_q.target == RegLaneOvr) ? lane_w1c : '0))
          | (lane_overrange & ElemPresent);
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  // Register writes and one-clock command pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_q <= ResetCtrl[1:0];
      irq_enable_q <= ResetIrqEnable[IrqWidth-1:0];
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

      if (reg_write) begin
        case (decode_q.target)
          RegCtrl: ctrl_q <= wdata_q[1:0];
          RegCmd: begin
            realign_q <= wdata_q[CmdRealignLsb];
            flush_q <= wdata_q[CmdSchedFlushLsb];
            cov_latch_q <= wdata_q[CmdCovLatchLsb];
            cov_release_q <= wdata_q[CmdCovReleaseLsb];
          end
          RegIrqEnable: irq_enable_q <= wdata_q[IrqWidth-1:0];
          RegImmEvent: begin
            imm_op_q <= wdata_q;
            imm_q    <= 1'b1;
          end
          RegIngCfg: release_delay_q <= wdata_q[IngCfgReleaseDelayLsb+:IngCfgReleaseDelayWidth];
          RegFramePeriod: frame_period_q <= wdata_q[FramePeriodPeriodLsb+:FramePeriodPeriodWidth];
          RegElemMask: begin
            elem_mask_q       <= wdata_q[ElemMaskMaskLsb+:ElemMaskMaskWidth] & ElemPresent;
            elem_mask_write_q <= 1'b1;
          end
          RegBeamCfg: shift_q[decode_q.beam] <= wdata_q[BeamCfgShiftLsb+:BeamCfgShiftWidth];
          RegSchedLookahead:
          lookahead_q <= wdata_q[SchedLookaheadSamplesLsb+:SchedLookaheadSamplesWidth];
          RegCmdIndexLo: cmd_index_q[31:0] <= wdata_q;
          RegCmdIndexHi: cmd_index_q[63:32] <= wdata_q;
          RegCmdOp: begin
            cmd_op_q <= wdata_q;
            push_q   <= 1'b1;
          end
          RegEngCtrl: begin
            snap_en_q         <= wdata_q[EngCtrlSnapEnLsb];
            traj_per_update_q <= wdata_q[EngCtrlTrajPerUpdateLsb];
          end
          RegSnapInterval:
          snap_interval_q <= wdata_q[SnapIntervalClocksLsb+:SnapIntervalClocksWidth];
          RegSnapNextLo: snap_next_lo_q <= wdata_q;
          RegSnapNextHi: begin
            snap_next_hi_q    <= wdata_q;
            snap_next_write_q <= 1'b1;
          end
          RegAdCfg: begin
            beam_adapt_q[decode_q.beam].num_aux <= wdata_q[AdCfgNumAuxLsb+:AdCfgNumAuxWidth];
            beam_adapt_q[decode_q.beam].commit_period <=
                wdata_q[AdCfgCommitPeriodLsb+:AdCfgCommitPeriodWidth];
            beam_adapt_q[decode_q.beam].auto_swap <= wdata_q[AdCfgAutoSwapLsb];
          end
          RegAdStep: begin
            beam_adapt_q[decode_q.beam].acq_mu   <= wdata_q[AdStepAcqMuLsb+:AdStepAcqMuWidth];
            beam_adapt_q[decode_q.beam].acq_leak <= wdata_q[AdStepAcqLeakLsb+:AdStepAcqLeakWidth];
            beam_adapt_q[decode_q.beam].trk_mu   <= wdata_q[AdStepTrkMuLsb+:AdStepTrkMuWidth];
            beam_adapt_q[decode_q.beam].trk_leak <= wdata_q[AdStepTrkLeakLsb+:AdStepTrkLeakWidth];
            beam_adapt_q[decode_q.beam].smooth   <= wdata_q[AdStepSmoothLsb+:AdStepSmoothWidth];
          end
          RegAdAcqLen:
          beam_adapt_q[decode_q.beam].acq_len <= wdata_q[AdAcqLenUpdatesLsb+:AdAcqLenUpdatesWidth];
          RegAdDelta: beam_adapt_q[decode_q.beam].delta <= wdata_q;
          RegAdGuard: beam_adapt_q[decode_q.beam].guard <= wdata_q;
          RegCovCfg: begin
            cov_cfg_q <= '0;
            cov_cfg_q[CovCfgEnableLsb] <= wdata_q[CovCfgEnableLsb];
            cov_cfg_q[CovCfgModeLsb] <= wdata_q[CovCfgModeLsb];
            cov_cfg_q[CovCfgSourceLsb] <= wdata_q[CovCfgSourceLsb];
            cov_cfg_q[CovCfgLog2BlockLsb+:CovCfgLog2BlockWidth] <=
                wdata_q[CovCfgLog2BlockLsb+:CovCfgLog2BlockWidth];
            cov_cfg_q[CovCfgExpShiftLsb+:CovCfgExpShiftWidth] <=
                wdata_q[CovCfgExpShiftLsb+:CovCfgExpShiftWidth];
          end
          RegCovInterval: begin
            cov_interval_q <= '0;
            cov_interval_q[CovIntervalLog2ClocksLsb+:CovIntervalLog2ClocksWidth] <=
                wdata_q[CovIntervalLog2ClocksLsb+:CovIntervalLog2ClocksWidth];
          end
          RegCapCtrl: begin
            cap_ctrl_q <= '0;
            cap_ctrl_q[CapCtrlModeLsb+:CapCtrlModeWidth] <= wdata_q[CapCtrlModeLsb+:CapCtrlModeWidth];
            cap_ctrl_q[CapCtrlSourceLsb+:CapCtrlSourceWidth] <=
                wdata_q[CapCtrlSourceLsb+:CapCtrlSourceWidth];
            cap_ctrl_q[CapCtrlOnEventLsb] <= wdata_q[CapCtrlOnEventLsb];
          end
          RegCapLanes: begin
            cap_lanes_q <= '0;
            cap_lanes_q[CapLanesMaskLsb+:CapLanesMaskWidth] <=
                wdata_q[CapLanesMaskLsb+:CapLanesMaskWidth];
          end
          RegCapLength: begin
            cap_length_q <= '0;
            cap_length_q[CapLengthRowsLsb+:CapLengthRowsWidth] <=
                wdata_q[CapLengthRowsLsb+:CapLengthRowsWidth];
          end
          RegCapAddrLo: cap_addr_lo_q <= wdata_q;
          RegCapAddrHi: cap_addr_hi_q <= wdata_q;
          RegCapStart: begin
            cap_start_q <= wdata_q == CapStartRun;
            cap_stop_q  <= wdata_q == CapStartStop;
          end
          default: ;
        endcase
      end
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
    end else if (reg_read) begin
      case (decode_q.target)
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
  beam_adapt_cfg_t read_beam;
  assign read_beam = beam_adapt_q[decode_q.beam];

  always_comb begin
    read_value = '0;
    case (decode_q.target)
      RegId: read_value = ResetId;
      RegConfig: begin
        read_value[ConfigNumElemLsb+:ConfigNumElemWidth] = ConfigNumElemWidth'(NumElem);
        read_value[ConfigNumBeamLsb+:ConfigNumBeamWidth] = ConfigNumBeamWidth'(NumBeam);
      end
      RegCtrl: read_value[1:0] = ctrl_q;
      RegStatus: begin
        read_value[StatusAlignedLsb]   = ingest_stat.aligned;
        read_value[StatusSoftResetLsb] = ctrl_q[CtrlSoftResetLsb];
        read_value[StatusCapBusyLsb]   = cap_stat.busy;
      end
      RegIrqStatus: read_value[IrqWidth-1:0] = irq_status_q;
      RegIrqEnable: read_value[IrqWidth-1:0] = irq_enable_q;
      RegIndexLo: read_value = ingest_stat.index[31:0];
      RegIndexHi: read_value = index_hi_q;
      RegFrameIndexLo: read_value = ingest_stat.frame_index[31:0];
      RegFrameIndexHi: read_value = frame_index_hi_q;
      RegImmIndexLo: read_value = sched_stat.imm_index[31:0];
      RegImmIndexHi: read_value = imm_index_hi_q;
      RegIngCfg: read_value[IngCfgReleaseDelayLsb+:IngCfgReleaseDelayWidth] = release_delay_q;
      RegFramePeriod: read_value[FramePeriodPeriodLsb+:FramePeriodPeriodWidth] = frame_period_q;
      RegElemMask:
      read_value[ElemMaskMaskLsb+:ElemMaskMaskWidth] = ingest_stat.elem_mask & ElemPresent;
      RegLaneMarkerErr: read_value[MaxElem-1:0] = lane_marker_err_q;
      RegLaneValidErr: read_value[MaxElem-1:0] = lane_valid_err_q;
      RegLaneOvr: read_value[MaxElem-1:0] = lane_ovr_q;
      RegBeamCfg: read_value[BeamCfgShiftLsb+:BeamCfgShiftWidth] = shift_q[decode_q.beam];
      RegCounter: read_value = counter_value;
      RegSchedLookahead:
      read_value[SchedLookaheadSamplesLsb+:SchedLookaheadSamplesWidth] = lookahead_q;
      RegCmdIndexLo: read_value = cmd_index_q[31:0];
      RegCmdIndexHi: read_value = cmd_index_q[63:32];
      RegSchedStatus: begin
        read_value[SchedStatusLevelLsb+:SchedStatusLevelWidth] = sched_stat.level;
        read_value[SchedStatusArmedLsb+:SchedStatusArmedWidth] = sched_stat.armed;
      end
      RegSchedNextLo: read_value = sched_stat.next_index[31:0];
      RegSchedNextHi: read_value = sched_next_hi_q;
      RegEngCtrl: begin
        read_value[EngCtrlSnapEnLsb] = snap_en_q;
        read_value[EngCtrlTrajPerUpdateLsb] = traj_per_update_q;
      end
      RegSnapInterval: read_value[SnapIntervalClocksLsb+:SnapIntervalClocksWidth] = snap_interval_q;
      RegSnapNextLo: read_value = snap_next_lo_q;
      RegSnapNextHi: read_value = snap_next_hi_q;
      RegAdCfg: begin
        read_value[AdCfgNumAuxLsb+:AdCfgNumAuxWidth] = read_beam.num_aux;
        read_value[AdCfgCommitPeriodLsb+:AdCfgCommitPeriodWidth] = read_beam.commit_period;
        read_value[AdCfgAutoSwapLsb] = read_beam.auto_swap;
      end
      RegAdStep: begin
        read_value[AdStepAcqMuLsb+:AdStepAcqMuWidth] = read_beam.acq_mu;
        read_value[AdStepAcqLeakLsb+:AdStepAcqLeakWidth] = read_beam.acq_leak;
        read_value[AdStepTrkMuLsb+:AdStepTrkMuWidth] = read_beam.trk_mu;
        read_value[AdStepTrkLeakLsb+:AdStepTrkLeakWidth] = read_beam.trk_leak;
        read_value[AdStepSmoothLsb+:AdStepSmoothWidth] = read_beam.smooth;
      end
      RegAdAcqLen: read_value[AdAcqLenUpdatesLsb+:AdAcqLenUpdatesWidth] = read_beam.acq_len;
      RegAdDelta: read_value = read_beam.delta;
      RegAdGuard: read_value = read_beam.guard;
      RegAdStatus: begin
        read_value[AdStatusFrozenLsb]    = adapt_stat.frozen[decode_q.beam];
        read_value[AdStatusPageLsb]      = adapt_stat.page[decode_q.beam];
        read_value[AdStatusTrippedLsb]   = adapt_stat.tripped[decode_q.beam];
        read_value[AdStatusAcquiringLsb] = adapt_stat.acquiring[decode_q.beam];
      end
      RegCovStatus: begin
        read_value[CovStatusHeldLsb]  = cov_stat.held;
        read_value[CovStatusValidLsb] = cov_stat.valid;
      end
      RegCovCfg: read_value = cov_cfg_q;
      RegCovInterval: read_value = cov_interval_q;
      RegCapCtrl: read_value = cap_ctrl_q;
      RegCapLanes: read_value = cap_lanes_q;
      RegCapLength: read_value = cap_length_q;
      RegCapAddrLo: read_value = cap_addr_lo_q;
      RegCapAddrHi: read_value = cap_addr_hi_q;
      RegCovIndexLo: read_value = cov_stat.valid ? cov_stat.index[31:0] : '0;
      RegCovIndexHi: read_value = cov_index_hi_q;
      RegCapStatus: begin
        read_value[CapStatusBusyLsb] = cap_stat.busy;
        read_value[CapStatusDoneLsb] = cap_stat.done;
        read_value[CapStatusErrorLsb] = cap_stat.error;
        read_value[CapStatusRespLsb+:CapStatusRespWidth] = cap_stat.resp;
      end
      RegCapErrAddrLo: read_value = cap_stat.err_addr[31:0];
      RegCapErrAddrHi: read_value = cap_stat.err_addr[63:32];
      RegAdSwapIndexLo: read_value = swap_index_low;
      RegAdSwapIndexHi: read_value = swap_index_high;
      default: ;
    endcase
  end

  // Unit configuration
  assign soft_rst = ctrl_q[CtrlSoftResetLsb];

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
  assign adapt_cfg.clear_tripped = '0;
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

  assign irq = irq_q;

  // Inputs the register file does not use
  logic unused;
  assign unused = ^{pprot, penable, decode_q.mapped, decode_q.read_only};

endmodule
