// Cascade registers: role and lag, the hop offset with its coherent high word,
// link status and the link error counters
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
    input  cas_stat_t                 cas_stat
);

  localparam int unsigned NumWords = (32'(AddrCasRetSeqErrCnt) - 32'(AddrCasIncompleteCnt)) / 4 + 1;
  localparam int unsigned WordMissing = (32'(AddrCasMissingCnt) - 32'(AddrCasIncompleteCnt)) / 4;
  localparam int unsigned WordLate = (32'(AddrCasLateCnt) - 32'(AddrCasIncompleteCnt)) / 4;
  localparam int unsigned WordIndexErr = (32'(AddrCasIndexErrCnt) - 32'(AddrCasIncompleteCnt)) / 4;
  localparam int unsigned WordMarkerLost =
      (32'(AddrCasMarkerLostCnt) - 32'(AddrCasIncompleteCnt)) / 4;
  localparam int unsigned WordAlign = (32'(AddrCasAlignCnt) - 32'(AddrCasIncompleteCnt)) / 4;
  localparam int unsigned WordSeqErr = (32'(AddrCasSeqErrCnt) - 32'(AddrCasIncompleteCnt)) / 4;
  localparam int unsigned WordRetSeqErr =
      (32'(AddrCasRetSeqErrCnt) - 32'(AddrCasIncompleteCnt)) / 4;
  localparam int unsigned WordWidth = $clog2(NumWords);

  // Role and lag. The register file rejects a changing write outside soft
  // reset before it gets here.
  cas_role_e                role_q;
  logic      [LagWidth-1:0] lag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      role_q <= cas_role_e'(ResetCasCtrl[CasCtrlRoleLsb+:CasCtrlRoleWidth]);
      lag_q  <= ResetCasLag[CasLagBeatsLsb+:CasLagBeatsWidth];
    end else if (write && target == RegCas) begin
      case (addr)
        AddrCasCtrl: role_q <= cas_role_e'(wdata[CasCtrlRoleLsb+:CasCtrlRoleWidth]);
        AddrCasLag: lag_q <= wdata[CasLagBeatsLsb+:CasLagBeatsWidth];
        default: ;
      endcase
    end
  end

  assign cas_cfg.role          = role_q;
  assign cas_cfg.lag           = lag_q;
  assign cas_cfg.apply_lead    = 16'd96;
  assign cas_cfg.timeout_merge = 16'd112;
  assign cas_cfg.timeout_hold  = 16'd224;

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
    inc                 = '0;
    inc[MaxBeam-1:0]    = {MaxBeam{cas_stat.incomplete}};
    inc[WordMissing]    = cas_stat.missing;
    inc[WordLate]       = cas_stat.late;
    inc[WordIndexErr]   = cas_stat.index_err;
    inc[WordMarkerLost] = cas_stat.marker_lost;
    inc[WordAlign]      = cas_stat.align_done;
    inc[WordSeqErr]     = cas_stat.rec_err;
    inc[WordRetSeqErr]  = cas_stat.ret_err;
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

  // A write that would change the role or lag outside soft reset fails in
  // its first APB clock, so it never reaches the flops above
  always_comb begin
    refuse = 1'b0;
    if (decode_write && !soft_rst) begin
      if (decode_addr == AddrCasCtrl) begin
        refuse = decode_wdata[CasCtrlRoleLsb+:CasCtrlRoleWidth] != role_q;
      end else if (decode_addr == AddrCasLag) begin
        refuse = decode_wdata[CasLagBeatsLsb+:CasLagBeatsWidth] != lag_q;
      end
    end
  end

  logic unused;
  assign unused = ^{decode_wdata[31:LagWidth], wdata[31:LagWidth]};

endmodule
