// Checks on ndb_regs: APB4 protocol, bounded PREADY, window and push handshakes
module ndb_regs_chk
  import ndb_regmap_pkg::*;
  import ndb_cascade_pkg::cas_cfg_t;
#(
    localparam int unsigned NumPorts   = 5,
    localparam int unsigned EnginePort = 2
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic     [           AddrWidth-1:0] paddr,
    input logic                                psel,
    input logic                                penable,
    input logic                                pwrite,
    input logic     [                    31:0] pwdata,
    input logic     [                     3:0] pstrb,
    input logic                                pready,
    input logic                                pslverr,
    input logic     [                    31:0] prdata,
    input logic     [            NumPorts-1:0] mem_req,
    input logic     [            NumPorts-1:0] mem_done,
    input logic     [            NumPorts-1:0] mem_error,
    input logic     [           AddrWidth-1:0] mem_addr,
    input logic                                mem_write,
    input logic     [                    31:0] mem_wdata,
    input logic                                push,
    input logic                                push_accept,
    input logic                                push_reject,
    input logic                                imm,
    input logic                                imm_accept,
    input logic                                imm_reject,
    input logic     [IrqEnableEnableWidth-1:0] irq_status,
    input logic     [IrqEnableEnableWidth-1:0] irq_enable,
    input logic                                irq,
    input logic                                soft_rst_early,
    input logic                                ctrl_soft_rst,
    input cas_cfg_t                            cas_cfg
);

  // Wait bounds in access-phase clocks
  localparam int unsigned RegisterWait = 4;
  localparam int unsigned PageCmdWait = 80;
  localparam int unsigned WindowAnswer = RegisterWait;
  localparam int unsigned EngineAnswer = PageCmdWait;

  logic [7:0] wait_count;
  logic       access_wait;

  assign access_wait = psel && penable && !pready;

  always_ff @(posedge clk) begin
    if (!rst_n || !access_wait) begin
      wait_count <= '0;
    end else if (wait_count != '1) begin
      wait_count <= wait_count + 8'd1;
    end
  end

  // Slave side of APB4
  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("ndb_regs_chk: PREADY outside an access phase");

  a_first_access_clock_waits :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> !pready)
  else $error("ndb_regs_chk: no wait state in the first access clock");

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("ndb_regs_chk: PSLVERR without PREADY");

  a_pready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready)
  else $error("ndb_regs_chk: PREADY high in reset");

  a_bounded_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_wait |-> 32'(wait_count) < ((paddr == AddrPageCmd && pwrite) ? PageCmdWait
                                                                            : RegisterWait))
  else $error("ndb_regs_chk: PREADY low for more than the bound at 0x%05x", paddr);

  a_read_known :
  assert property (@(posedge clk) disable iff (!rst_n) pready && !pwrite |-> !$isunknown(
      prdata
  ) && !$isunknown(
      pslverr
  ))
  else $error("ndb_regs_chk: read data unknown at 0x%05x", paddr);

  // Master side, as the slave relies on it
  a_master_holds :
  assert property (@(posedge clk) disable iff (!rst_n) access_wait |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("ndb_regs_chk: APB master changed an access before PREADY");

  a_master_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("ndb_regs_chk: APB setup phase not followed by an access phase");

  // Window requests
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mem_req))
  else $error("ndb_regs_chk: more than one window request");

  // Clocks each request has waited. The counters sit outside the generate
  // loop, because in version 5.052 Verilator mixes up generate-local nets
  // between loop instances.
  logic [NumPorts-1:0][7:0] age;

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (!rst_n || !mem_req[p] || mem_done[p]) begin
        age[p] <= '0;
      end else if (age[p] != '1) begin
        age[p] <= age[p] + 8'd1;
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port

    a_req_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        mem_req[p] && !mem_done[p] |=> mem_req[p] && $stable(
        mem_addr
    ) && $stable(
        mem_write
    ) && $stable(
        mem_wdata
    ))
    else $error("ndb_regs_chk: window request %0d dropped before done", p);

    a_req_ends :
    assert property (@(posedge clk) disable iff (!rst_n) mem_done[p] |=> !mem_req[p])
    else $error("ndb_regs_chk: window request %0d held after done", p);

    a_done_with_req :
    assert property (@(posedge clk) disable iff (!rst_n) mem_done[p] |-> mem_req[p])
    else $error("ndb_regs_chk: window done %0d without a request", p);

    a_error_with_done :
    assert property (@(posedge clk) disable iff (!rst_n) mem_error[p] |-> mem_done[p])
    else $error("ndb_regs_chk: window error %0d without done", p);

    a_answer_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        mem_req[p] |-> 32'(age[p]) < ((p == EnginePort) ? EngineAnswer : WindowAnswer))
    else $error("ndb_regs_chk: window request %0d not answered in time", p);
  end

  // Schedule answers one clock after each push
  a_push_answer :
  assert property (@(posedge clk) disable iff (!rst_n) push |=> push_accept != push_reject)
  else $error("ndb_regs_chk: push not answered exactly once");

  a_push_answer_solicited :
  assert property (@(posedge clk) disable iff (!rst_n) push_accept || push_reject |-> $past(push))
  else $error("ndb_regs_chk: push answer without a push");

  a_imm_answer :
  assert property (@(posedge clk) disable iff (!rst_n) imm |=> imm_accept != imm_reject)
  else $error("ndb_regs_chk: immediate event not answered exactly once");

  a_imm_answer_solicited :
  assert property (@(posedge clk) disable iff (!rst_n) imm_accept || imm_reject |-> $past(imm))
  else $error("ndb_regs_chk: immediate answer without a request");

  // Interrupt follows status and enable
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(|(irq_status & irq_enable)))
  else $error("ndb_regs_chk: irq does not follow IRQ_STATUS & IRQ_ENABLE");

  // Cascade role, lag and record timing change only in soft reset
  a_cas_cfg_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$stable(
      cas_cfg
  ) |-> $past(
      soft_rst_early
  ))
  else $error("ndb_regs_chk: cascade settings changed outside soft reset");

  c_error :
  cover property (@(posedge clk) disable iff (!rst_n) pready && pslverr);

  c_page_cmd :
  cover property (@(posedge clk) disable iff (!rst_n) mem_req[EnginePort] && mem_done[EnginePort]);

  c_push_reject :
  cover property (@(posedge clk) disable iff (!rst_n) push_reject);

  // The soft-reset output runs one clock ahead of CTRL.SOFT_RESET, so that
  // the units' stages line it up with CTRL again
  a_soft_rst_ahead_of_ctrl :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> ctrl_soft_rst == $past(
      soft_rst_early
  ))
  else
    $error(
        "ndb_regs_chk: CTRL.SOFT_RESET %0d is not the soft-reset output of the clock before",
        ctrl_soft_rst
    );

endmodule
