// APB4 register file. The configuration and status registers, the counters
// and the window routing sit in submodules below.
//
// An access is decoded in its first APB clock (normally the setup phase) and
// answered from a flop, so PREADY is low in at least the first access clock.
// Window accesses and PAGE_CMD become a request on the unit's memory bus, and
// CMD_OP and IMM_EVENT writes wait for the schedule's answer one clock after
// the push pulse.
module ndb_regs
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
  import ndb_regmap_pkg::*;
  import ndb_regs_pkg::*;
#(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4,
    parameter int unsigned CapRows = 256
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
    output cas_cfg_t                       cas_cfg,
    input  cas_stat_t                      cas_stat,
           ndb_mem_if.host                 mem_eq,
           ndb_mem_if.host                 mem_weight,
           ndb_mem_if.host                 mem_engine,
           ndb_mem_if.host                 mem_cov,
           ndb_mem_if.host                 mem_capture,
    output logic                           irq
);

  localparam logic [3:0] FullStrobe = 4'hF;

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
  logic cas_refuse;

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
  assign fail_now = !decode_now.mapped || page_cmd_beam_bad || cas_refuse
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
  ndb_regs_window u_window (
      .port       (port_q),
      .req        (req_q),
      .write      (write_q),
      .addr       (addr_q),
      .wdata      (wdata_q),
      .strb       (strb_q),
      .done       (mem_done),
      .error      (mem_error),
      .rdata      (mem_rdata),
      .mem_eq     (mem_eq),
      .mem_weight (mem_weight),
      .mem_engine (mem_engine),
      .mem_cov    (mem_cov),
      .mem_capture(mem_capture)
  );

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

  // Configuration registers
  logic [ 1:0] ctrl;
  logic [31:0] config_value;

  ndb_regs_config #(
      .NumElem(NumElem)
  ) u_config (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (reg_write),
      .target    (decode_q.target),
      .beam      (decode_q.beam),
      .wdata     (wdata_q),
      .read_data (config_value),
      .ctrl      (ctrl),
      .ingest_cfg(ingest_cfg),
      .beam_cfg  (beam_cfg),
      .sched_cfg (sched_cfg),
      .adapt_cfg (adapt_cfg),
      .cov_cfg   (cov_cfg),
      .cap_cfg   (cap_cfg)
  );

  // Soft reset, one clock ahead of CTRL
  // A CTRL write goes from its first clock through ApbAccess to ApbResp
  // without a wait, so its SOFT_RESET bit is taken here in the first clock.
  // The unit reset stages delay it by one clock, and the units then act on
  // it in the clock in which CTRL changes.
  logic ctrl_write_now;

  assign ctrl_write_now = (state_q == ApbIdle) && psel && pwrite && !fail_now
      && (decode_now.target == RegCtrl);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_rst <= ResetCtrl[CtrlSoftResetLsb];
    end else if (ctrl_write_now) begin
      soft_rst <= pwdata[CtrlSoftResetLsb];
    end
  end

  // Status registers and interrupt
  logic [        31:0] status_value;
  logic [IrqWidth-1:0] irq_status;
  logic [IrqWidth-1:0] irq_enable;

  ndb_regs_status #(
      .NumElem(NumElem),
      .NumBeam(NumBeam),
      .CapRows(CapRows)
  ) u_status (
      .clk          (clk),
      .rst_n        (rst_n),
      .write        (reg_write),
      .read         (reg_read),
      .target       (decode_q.target),
      .beam         (decode_q.beam),
      .wdata        (wdata_q),
      .soft_rst     (ctrl[CtrlSoftResetLsb]),
      .counter_value(counter_value),
      .ingest_stat  (ingest_stat),
      .beam_stat    (beam_stat),
      .sched_stat   (sched_stat),
      .adapt_stat   (adapt_stat),
      .cov_stat     (cov_stat),
      .cap_stat     (cap_stat),
      .cas_stat     (cas_stat),
      .read_data    (status_value),
      .irq_status   (irq_status),
      .irq_enable   (irq_enable),
      .irq          (irq)
  );

  // Cascade registers
  logic [31:0] cascade_value;

  ndb_regs_cascade #(
      .NumBeam(NumBeam)
  ) u_cascade (
      .clk         (clk),
      .rst_n       (rst_n),
      .soft_rst    (soft_rst),
      .decode_addr (paddr),
      .decode_write(pwrite && decode_now.target == RegCas),
      .decode_wdata(pwdata),
      .refuse      (cas_refuse),
      .write       (reg_write),
      .read        (reg_read),
      .target      (decode_q.target),
      .addr        (addr_q),
      .wdata       (wdata_q),
      .read_data   (cascade_value),
      .cas_cfg     (cas_cfg),
      .cas_stat    (cas_stat),
      .late_update (adapt_stat.late_update),
      .hold_timeout(adapt_stat.hold_timeout)
  );

  // Every target is read back by exactly one of the submodules, and the
  // others return zero.
  assign read_value = config_value | status_value | cascade_value;

  // Inputs the register file does not use
  logic unused;
  assign unused = ^{pprot, penable, decode_q.mapped, decode_q.read_only};

endmodule
