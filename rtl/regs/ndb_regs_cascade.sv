// Cascade registers: role, lag and record timing, the hop offset with its
// coherent high word, link status and the link and record counters
module ndb_regs_cascade
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
  import ndb_regmap_pkg::*;
  import ndb_regs_pkg::*;
#(
    parameter int unsigned NumBeam = 4
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      soft_rst,
    input  logic      [AddrWidth-1:0] decode_addr,
    input  logic                      decode_write,
    input  logic      [         31:0] decode_wdata,
    output logic                      refuse,
    input  logic                      write,
    input  logic                      read,
    input  target_t                   target,
    input  logic      [AddrWidth-1:0] addr,
    input  logic      [         31:0] wdata,
    output logic      [         31:0] read_data,
    output cas_cfg_t                  cas_cfg,
    input  cas_stat_t                 cas_stat,
    input  logic                      late_update,
    input  logic                      hold_timeout
);

  localparam int unsigned NumWords = (32'(AddrCasFaultCnt) - 32'(AddrCasIncompleteCnt)) / 4 + 1;
  localparam int unsigned WordMissing = (32'(AddrCasMissingCnt) - 32'(AddrCasIncompleteCnt)) / 4;
  localparam int unsigned WordLate = (32'(AddrCasLateCnt) - 32'(AddrCasIncompleteCnt)) / 4;
  localparam int unsigned WordIndexErr = (32'(AddrCasIndexErrCnt) - 32'(AddrCasIncompleteCnt)) / 4;
  localparam int unsigned WordMarkerLost =
      (32'(AddrCasMarkerLostCnt) - 32'(AddrCasIncompleteCnt)) / 4;
  localparam int unsigned WordAlign = (32'(AddrCasAlignCnt) - 32'(AddrCasIncompleteCnt)) / 4;
  localparam int unsigned WordSeqErr = (32'(AddrCasSeqErrCnt) - 32'(AddrCasIncompleteCnt)) / 4;
  localparam int unsigned WordRetSeqErr =
      (32'(AddrCasRetSeqErrCnt) - 32'(AddrCasIncompleteCnt)) / 4;
  localparam int unsigned WordRecDrop = (32'(AddrCasRecDropCnt) - 32'(AddrCasIncompleteCnt)) / 4;
  localparam int unsigned WordStale = (32'(AddrCasStaleCnt) - 32'(AddrCasIncompleteCnt)) / 4;
  localparam int unsigned WordDisagree = (32'(AddrCasDisagreeCnt) - 32'(AddrCasIncompleteCnt)) / 4;
  localparam int unsigned WordMergeTimeout =
      (32'(AddrCasMergeTimeoutCnt) - 32'(AddrCasIncompleteCnt)) / 4;
  localparam int unsigned WordLateUpdate =
      (32'(AddrCasLateUpdateCnt) - 32'(AddrCasIncompleteCnt)) / 4;
  localparam int unsigned WordHoldTimeout =
      (32'(AddrCasHoldTimeoutCnt) - 32'(AddrCasIncompleteCnt)) / 4;
  localparam int unsigned WordFault = (32'(AddrCasFaultCnt) - 32'(AddrCasIncompleteCnt)) / 4;
  localparam int unsigned WordWidth = $clog2(NumWords);

  localparam int unsigned LeadWidth = CasApplyLeadLeadWidth;
  localparam int unsigned MergeWidth = CasTimeoutMergeWidth;
  localparam int unsigned HoldWidth = CasTimeoutHoldWidth;

  // Role, lag and record timing. The register file rejects a changing write
  // outside soft reset before it gets here.
  cas_role_e                  role_q;
  logic      [  LagWidth-1:0] lag_q;
  logic      [ LeadWidth-1:0] lead_q;
  logic      [MergeWidth-1:0] merge_q;
  logic      [ HoldWidth-1:0] hold_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      role_q  <= cas_role_e'(ResetCasCtrl[CasCtrlRoleLsb+:CasCtrlRoleWidth]);
      lag_q   <= ResetCasLag[CasLagBeatsLsb+:CasLagBeatsWidth];
      lead_q  <= ResetCasApplyLead[CasApplyLeadLeadLsb+:LeadWidth];
      merge_q <= ResetCasTimeout[CasTimeoutMergeLsb+:MergeWidth];
      hold_q  <= ResetCasTimeout[CasTimeoutHoldLsb+:HoldWidth];
    end else if (write && target == RegCas) begin
      case (addr)
        AddrCasCtrl: role_q <= cas_role_e'(wdata[CasCtrlRoleLsb+:CasCtrlRoleWidth]);
        AddrCasLag: lag_q <= wdata[CasLagBeatsLsb+:CasLagBeatsWidth];
        AddrCasApplyLead: lead_q <= wdata[CasApplyLeadLeadLsb+:LeadWidth];
        AddrCasTimeout: begin
          merge_q <= wdata[CasTimeoutMergeLsb+:MergeWidth];
          hold_q  <= wdata[CasTimeoutHoldLsb+:HoldWidth];
        end
        default: ;
      endcase
    end
  end

  assign cas_cfg.role          = role_q;
  assign cas_cfg.lag           = lag_q;
  assign cas_cfg.apply_lead    = lead_q;
  assign cas_cfg.timeout_merge = merge_q;
  assign cas_cfg.timeout_hold  = hold_q;

  // Offset high word, captured by the low-word read
  logic [31:0] offset_hi_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_hi_q <= '0;
    end else if (read && target == RegCas && addr == AddrCasOffsetLo) begin
      offset_hi_q <= cas_stat.offset[63:32];
    end
  end

  // Counters
  logic [WordWidth-1:0]       word;
  logic [ NumWords-1:0][31:0] count;
  logic [ NumWords-1:0]       clear_one;
  logic [ NumWords-1:0]       inc;

  assign word = WordWidth'((addr - AddrCasIncompleteCnt) >> 2);

  for (genvar w = 0; w < NumWords; w++) begin : g_clear
    assign clear_one[w] = write && target == RegCasCnt && 32'(word) == w;
  end

  always_comb begin
    inc                   = '0;
    inc[MaxBeam-1:0]      = {MaxBeam{cas_stat.incomplete}};
    inc[WordMissing]      = cas_stat.missing;
    inc[WordLate]         = cas_stat.late;
    inc[WordIndexErr]     = cas_stat.index_err;
    inc[WordMarkerLost]   = cas_stat.marker_lost;
    inc[WordAlign]        = cas_stat.align_done;
    inc[WordSeqErr]       = cas_stat.rec_err;
    inc[WordRetSeqErr]    = cas_stat.ret_err;
    inc[WordRecDrop]      = cas_stat.rec_drop;
    inc[WordStale]        = cas_stat.stale;
    inc[WordDisagree]     = cas_stat.disagree;
    inc[WordMergeTimeout] = cas_stat.merge_timeout;
    inc[WordLateUpdate]   = late_update;
    inc[WordHoldTimeout]  = hold_timeout;
    inc[WordFault]        = cas_stat.fault;
  end

  for (genvar w = 0; w < NumWords; w++) begin : g_count
    if (w >= NumBeam && w < MaxBeam) begin : g_unused
      logic unused_inc;

      assign unused_inc = inc[w] ^ clear_one[w];
      assign count[w]   = '0;
    end else begin : g_used
      ndb_sat_counter u_count (
          .clk  (clk),
          .rst_n(rst_n),
          .clear(clear_one[w]),
          .inc  (inc[w]),
          .count(count[w])
      );
    end
  end

  // Read data
  always_comb begin
    read_data = '0;
    if (target == RegCasCnt && 32'(word) < NumWords) begin
      read_data = count[word];
    end else if (target == RegCas) begin
      case (addr)
        AddrCasCtrl: read_data[CasCtrlRoleLsb+:CasCtrlRoleWidth] = role_q;
        AddrCasLag: read_data[CasLagBeatsLsb+:CasLagBeatsWidth] = lag_q;
        AddrCasApplyLead: read_data[CasApplyLeadLeadLsb+:LeadWidth] = lead_q;
        AddrCasTimeout: begin
          read_data[CasTimeoutMergeLsb+:MergeWidth] = merge_q;
          read_data[CasTimeoutHoldLsb+:HoldWidth]   = hold_q;
        end
        AddrCasOffsetLo: read_data = cas_stat.offset[31:0];
        AddrCasOffsetHi: read_data = offset_hi_q;
        AddrCasStatus: begin
          read_data[CasStatusAlignedLsb] = cas_stat.aligned;
          read_data[CasStatusLagValidLsb] = cas_stat.lag_valid;
          read_data[CasStatusLagLsb+:CasStatusLagWidth] = cas_stat.lag;
        end
        default: ;
      endcase
    end
  end

  // A write that would change the role, lag or record timing outside soft
  // reset fails in its first APB clock, so it never reaches the flops above
  always_comb begin
    refuse = 1'b0;
    if (decode_write && !soft_rst) begin
      case (decode_addr)
        AddrCasCtrl: refuse = decode_wdata[CasCtrlRoleLsb+:CasCtrlRoleWidth] != role_q;
        AddrCasLag: refuse = decode_wdata[CasLagBeatsLsb+:CasLagBeatsWidth] != lag_q;
        AddrCasApplyLead: refuse = decode_wdata[CasApplyLeadLeadLsb+:LeadWidth] != lead_q;
        AddrCasTimeout: begin
          refuse = decode_wdata[CasTimeoutMergeLsb+:MergeWidth] != merge_q
              || decode_wdata[CasTimeoutHoldLsb+:HoldWidth] != hold_q;
        end
        default: ;
      endcase
    end
  end

endmodule
