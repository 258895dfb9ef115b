// Address decode of the register file
package ndb_regs_pkg;

  import ndb_pkg::MaxBeam;
  import ndb_regmap_pkg::*;

  localparam int unsigned BeamBits = $clog2(BeamStride);
  localparam int unsigned BeamFieldWidth = $clog2(MaxBeam);

  // Access targets
  typedef logic [5:0] target_t;

  localparam target_t RegNone = 6'd0;
  localparam target_t RegId = 6'd1;
  localparam target_t RegConfig = 6'd2;
  localparam target_t RegCtrl = 6'd3;
  localparam target_t RegCmd = 6'd4;
  localparam target_t RegStatus = 6'd5;
  localparam target_t RegIrqStatus = 6'd6;
  localparam target_t RegIrqEnable = 6'd7;
  localparam target_t RegIndexLo = 6'd8;
  localparam target_t RegIndexHi = 6'd9;
  localparam target_t RegFrameIndexLo = 6'd10;
  localparam target_t RegFrameIndexHi = 6'd11;
  localparam target_t RegImmIndexLo = 6'd12;
  localparam target_t RegImmIndexHi = 6'd13;
  localparam target_t RegImmEvent = 6'd14;
  localparam target_t RegIngCfg = 6'd15;
  localparam target_t RegFramePeriod = 6'd16;
  localparam target_t RegElemMask = 6'd17;
  localparam target_t RegLaneMarkerErr = 6'd18;
  localparam target_t RegLaneValidErr = 6'd19;
  localparam target_t RegLaneOvr = 6'd20;
  localparam target_t RegBeamCfg = 6'd21;
  localparam target_t RegCounter = 6'd22;
  localparam target_t RegSchedLookahead = 6'd23;
  localparam target_t RegCmdIndexLo = 6'd24;
  localparam target_t RegCmdIndexHi = 6'd25;
  localparam target_t RegCmdOp = 6'd26;
  localparam target_t RegSchedStatus = 6'd27;
  localparam target_t RegSchedNextLo = 6'd28;
  localparam target_t RegSchedNextHi = 6'd29;
  localparam target_t RegEngCtrl = 6'd30;
  localparam target_t RegSnapInterval = 6'd31;
  localparam target_t RegSnapNextLo = 6'd32;
  localparam target_t RegSnapNextHi = 6'd33;
  localparam target_t RegPageCmd = 6'd34;
  localparam target_t RegAdCfg = 6'd35;
  localparam target_t RegAdStep = 6'd36;
  localparam target_t RegAdAcqLen = 6'd37;
  localparam target_t RegAdDelta = 6'd38;
  localparam target_t RegAdGuard = 6'd39;
  localparam target_t RegAdStatus = 6'd40;
  localparam target_t RegCovStatus = 6'd41;
  localparam target_t RegCovIndexLo = 6'd42;
  localparam target_t RegCovIndexHi = 6'd43;
  localparam target_t RegCapStatus = 6'd44;
  localparam target_t RegCapErrAddrLo = 6'd45;
  localparam target_t RegCapErrAddrHi = 6'd46;
  localparam target_t RegCovCfg = 6'd47;
  localparam target_t WinEq = 6'd48;
  localparam target_t WinWeight = 6'd49;
  localparam target_t WinStaging = 6'd50;
  localparam target_t WinCov = 6'd51;
  localparam target_t WinCapture = 6'd52;
  localparam target_t RegCovInterval = 6'd53;
  localparam target_t RegCapCtrl = 6'd54;
  localparam target_t RegCapLanes = 6'd55;
  localparam target_t RegCapLength = 6'd56;
  localparam target_t RegCapAddrLo = 6'd57;
  localparam target_t RegCapAddrHi = 6'd58;
  localparam target_t RegCapStart = 6'd59;
  localparam target_t RegAdSwapIndexLo = 6'd60;
  localparam target_t RegAdSwapIndexHi = 6'd61;
  localparam target_t RegCas = 6'd62;
  localparam target_t RegCasCnt = 6'd63;

  typedef enum logic [2:0] {
    PortEq,
    PortWeight,
    PortEngine,
    PortCov,
    PortCapture
  } port_e;

  localparam int unsigned NumPorts = 5;

  // Interrupt sources in IRQ_STATUS and IRQ_ENABLE
  localparam int unsigned IrqWidth = 18;

  typedef struct packed {
    target_t target;
    logic [BeamFieldWidth-1:0] beam;
    logic mapped;  // exists in this build
    logic read_only;
    logic write_only;  // reads as zero
  } decode_t;


  // Window geometry
  function automatic logic in_window(input logic [AddrWidth-1:0] addr,
                                     input logic [AddrWidth-1:0] base, input int unsigned words);
    return (32'(addr) >= 32'(base)) && (32'(addr) < 32'(base) + 4 * words);
  endfunction

  function automatic logic [AddrWidth-1:0] window_word(input logic [AddrWidth-1:0] addr,
                                                       input logic [AddrWidth-1:0] base);
    return (addr - base) >> 2;
  endfunction

  // Decode of everything but the counters, which ndb_regs_counters decodes.
  // Lanes and beams beyond the build size are unmapped.
  function automatic decode_t decode(input logic [AddrWidth-1:0] addr, input int unsigned num_elem,
                                     input int unsigned num_beam);
    decode_t result;
    logic [AddrWidth-1:0] word;
    logic [AddrWidth-1:0] beam;
    logic [AddrWidth-1:0] beam_base;
    result = '{target: RegNone, beam: '0, mapped: 1'b1, read_only: 1'b0, write_only: 1'b0};
    beam = (addr - AddrAdCfg) >> BeamBits;
    beam_base = addr - (beam << BeamBits);

    if (in_window(addr, WinWeightShadowBase, WinWeightShadowWords)) begin
      word = window_word(addr, WinWeightShadowBase);
      result.target = WinWeight;
      result.mapped = (32'(word[7:6]) < num_beam) && (32'(word[5:2]) < num_elem);
    end else if (in_window(addr, WinWeightActiveBase, WinWeightActiveWords)) begin
      word = window_word(addr, WinWeightActiveBase);
      result.target = WinWeight;
      result.read_only = 1'b1;
      result.mapped = (32'(word[7:6]) < num_beam) && (32'(word[5:2]) < num_elem);
    end else if (in_window(addr, WinEqShadowBase, WinEqShadowWords)) begin
      word = window_word(addr, WinEqShadowBase);
      result.target = WinEq;
      result.mapped = 32'(word[6:3]) < num_elem;
    end else if (in_window(addr, WinEqActiveBase, WinEqActiveWords)) begin
      word = window_word(addr, WinEqActiveBase);
      result.target = WinEq;
      result.read_only = 1'b1;
      result.mapped = 32'(word[6:3]) < num_elem;
    end else if (in_window(addr, WinStagingBase, WinStagingWords)) begin
      word = window_word(addr, WinStagingBase);
      result.target = WinStaging;
      result.mapped = 32'(word[5:2]) < num_elem;
    end else if (in_window(addr, WinCovBase, WinCovWords)) begin
      result.target = WinCov;
      result.read_only = 1'b1;
    end else if (in_window(addr, WinCaptureBase, WinCaptureWords)) begin
      result.target = WinCapture;
    end else if (in_window(addr, AddrBeamCfg, MaxBeam)) begin
      word = window_word(addr, AddrBeamCfg);
      result.target = RegBeamCfg;
      result.beam = BeamFieldWidth'(word);
      result.mapped = 32'(word) < num_beam;
    end else if (addr >= AddrCasIncompleteCnt && addr <= AddrCasFaultCnt) begin
      word = window_word(addr, AddrCasIncompleteCnt);
      result.target = RegCasCnt;
      if (32'(word) < MaxBeam) begin
        result.mapped = 32'(word) < num_beam;
      end
    end else if (addr >= AddrAdCfg && 32'(beam) < MaxBeam) begin
      result.beam   = BeamFieldWidth'(beam);
      result.mapped = 32'(beam) < num_beam;
      case (beam_base)
        AddrAdCfg: result.target = RegAdCfg;
        AddrAdStep: result.target = RegAdStep;
        AddrAdAcqLen: result.target = RegAdAcqLen;
        AddrAdDelta: result.target = RegAdDelta;
        AddrAdGuard: result.target = RegAdGuard;
        AddrAdStatus: result.target = RegAdStatus;
        AddrAdSwapIndexLo: result.target = RegAdSwapIndexLo;
        AddrAdSwapIndexHi: result.target = RegAdSwapIndexHi;
        default: result.target = RegNone;
      endcase
    end else begin
      case (addr)
        AddrId: result.target = RegId;
        AddrConfig: result.target = RegConfig;
        AddrCtrl: result.target = RegCtrl;
        AddrCmd: result.target = RegCmd;
        AddrStatus: result.target = RegStatus;
        AddrIrqStatus: result.target = RegIrqStatus;
        AddrIrqEnable: result.target = RegIrqEnable;
        AddrIndexLo: result.target = RegIndexLo;
        AddrIndexHi: result.target = RegIndexHi;
        AddrFrameIndexLo: result.target = RegFrameIndexLo;
        AddrFrameIndexHi: result.target = RegFrameIndexHi;
        AddrImmIndexLo: result.target = RegImmIndexLo;
        AddrImmIndexHi: result.target = RegImmIndexHi;
        AddrImmEvent: result.target = RegImmEvent;
        AddrIngCfg: result.target = RegIngCfg;
        AddrFramePeriod: result.target = RegFramePeriod;
        AddrElemMask: result.target = RegElemMask;
        AddrLaneMarkerErr: result.target = RegLaneMarkerErr;
        AddrLaneValidErr: result.target = RegLaneValidErr;
        AddrLaneOvr: result.target = RegLaneOvr;
        AddrSchedLookahead: result.target = RegSchedLookahead;
        AddrCmdIndexLo: result.target = RegCmdIndexLo;
        AddrCmdIndexHi: result.target = RegCmdIndexHi;
        AddrCmdOp: result.target = RegCmdOp;
        AddrSchedStatus: result.target = RegSchedStatus;
        AddrSchedNextLo: result.target = RegSchedNextLo;
        AddrSchedNextHi: result.target = RegSchedNextHi;
        AddrEngCtrl: result.target = RegEngCtrl;
        AddrSnapInterval: result.target = RegSnapInterval;
        AddrSnapNextLo: result.target = RegSnapNextLo;
        AddrSnapNextHi: result.target = RegSnapNextHi;
        AddrPageCmd: result.target = RegPageCmd;
        AddrCovStatus: result.target = RegCovStatus;
        AddrCovIndexLo: result.target = RegCovIndexLo;
        AddrCovIndexHi: result.target = RegCovIndexHi;
        AddrCapStatus: result.target = RegCapStatus;
        AddrCapErrAddrLo: result.target = RegCapErrAddrLo;
        AddrCapErrAddrHi: result.target = RegCapErrAddrHi;
        AddrCovCfg: result.target = RegCovCfg;
        AddrCovInterval: result.target = RegCovInterval;
        AddrCapCtrl: result.target = RegCapCtrl;
        AddrCapLanes: result.target = RegCapLanes;
        AddrCapLength: result.target = RegCapLength;
        AddrCapAddrLo: result.target = RegCapAddrLo;
        AddrCapAddrHi: result.target = RegCapAddrHi;
        AddrCapStart: result.target = RegCapStart;
        AddrCasCtrl, AddrCasLag, AddrCasOffsetLo, AddrCasOffsetHi, AddrCasStatus, AddrCasApplyLead,
            AddrCasTimeout:
        result.target = RegCas;
        default: result.target = RegNone;
      endcase
    end

    case (result.target)
      RegId, RegConfig, RegStatus, RegIndexLo, RegIndexHi, RegFrameIndexLo, RegFrameIndexHi,
      RegImmIndexLo, RegImmIndexHi, RegSchedStatus, RegSchedNextLo, RegSchedNextHi, RegAdStatus,
      RegCovStatus, RegCovIndexLo, RegCovIndexHi, RegCapStatus, RegCapErrAddrLo, RegCapErrAddrHi,
      RegAdSwapIndexLo, RegAdSwapIndexHi:
      result.read_only = 1'b1;
      RegCmd, RegImmEvent, RegCmdOp, RegPageCmd, RegCapStart: result.write_only = 1'b1;
      RegCas: result.read_only = addr inside {AddrCasOffsetLo, AddrCasOffsetHi, AddrCasStatus};
      default: ;
    endcase

    if (addr[1:0] != 2'b00 || result.target == RegNone) begin
      result.mapped = 1'b0;
    end
    return result;
  endfunction

  function automatic port_e port_of(input target_t target);
    case (target)
      WinEq: return PortEq;
      WinWeight: return PortWeight;
      WinCov: return PortCov;
      WinCapture: return PortCapture;
      default: return PortEngine;
    endcase
  endfunction

endpackage
