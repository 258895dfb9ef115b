// Random stimulus for the beam schedule harness, so its SVA copies run in Verilator
module ndb_schedule_sim
  import ndb_pkg::*;
#(
    parameter int unsigned NumElem = 1,
    parameter int unsigned NumBeam = 2,
    parameter int unsigned Clocks  = 2000000
) (
    output logic done
);

  initial done = 1'b0;

  localparam int unsigned NumTarget = 2 * NumBeam + 3;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       soft_rst = 1'b0;
  sched_cfg_t                 cfg = '0;
  index_t                     now_index = '0;
  logic       [NumTarget-1:0] fired;
  logic                       pick = 1'b0;

  ndb_schedule_prop #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) u_prop (
      .clk          (clk),
      .rst_n        (rst_n),
      .soft_rst     (soft_rst),
      .cfg          (cfg),
      .now_index    (now_index),
      .bank_fired   (fired[NumBeam-1:0]),
      .engine_fired (fired[NumBeam+:NumBeam]),
      .eq_fired     (fired[2*NumBeam]),
      .mask_fired   (fired[2*NumBeam+1]),
      .capture_fired(fired[2*NumBeam+2]),
      .pick         (pick)
  );

  // The ingest fires by its own rule, which the harness models
  assign fired = u_prop.ingest_fire;

  always #1 clk = !clk;

  // A command word with a valid opcode most of the time
  function automatic logic [31:0] random_op();
    logic [31:0] op;
    op = $urandom;
    op[3:0] = ($urandom_range(15) == 0) ? 4'($urandom) : 4'($urandom_range(5, 1));
    op[9:8] = ($urandom_range(7) == 0) ? 2'd3 : 2'($urandom_range(2));
    op[5:4] = 2'($urandom_range(NumBeam - 1));
    return op;
  endfunction

  // Stimulus
  int unsigned clock_count = 0;
  logic        index_changed = 1'b0;

  always @(negedge clk) begin
    logic request;
    logic new_rst_n;
    clock_count <= clock_count + 1;

    // Index from zero after rst_n, two samples a clock
    now_index   <= rst_n ? now_index + index_t'(SamplesPerClk) : '0;
    new_rst_n = clock_count >= 3 && $urandom_range(1499) != 0;
    rst_n    <= new_rst_n;
    soft_rst <= $urandom_range(4999) == 0;
    pick     <= $urandom_range(3) == 0;

    // One request at most every three clocks, CMD_INDEX held the clock before a push
    request = u_prop.run_age == 2'd3 && !u_prop.request_q && !u_prop.request_q2 &&
        $urandom_range(2) == 0;
    cfg.push  <= 1'b0;
    cfg.imm   <= 1'b0;
    cfg.flush <= 1'b0;
    if (request && !index_changed && $urandom_range(4) != 0) begin
      cfg.push <= 1'b1;
      cfg.cmd_op <= random_op();
      index_changed <= 1'b0;
    end else begin
      if (request) begin
        cfg.imm    <= 1'b1;
        cfg.imm_op <= random_op();
      end else begin
        cfg.flush <= $urandom_range(999) == 0;
      end
      if ($urandom_range(1) == 0) begin
        unique case ($urandom_range(
            3
        ))
          0: cfg.cmd_index <= now_index + index_t'($urandom_range(60));
          1: cfg.cmd_index <= u_prop.dut.last_q + index_t'($urandom_range(80));
          2: cfg.cmd_index <= now_index + index_t'(cfg.lookahead) + index_t'($urandom_range(24));
          default: cfg.cmd_index <= now_index + index_t'($urandom_range(400));
        endcase
        index_changed <= 1'b1;
      end else begin
        index_changed <= 1'b0;
      end
    end

    // SCHED_LOOKAHEAD changes now and then
    if ($urandom_range(199) == 0) begin
      cfg.lookahead <= ($urandom_range(3) == 0) ? 16'($urandom_range(15)) :
          16'($urandom_range(300, 16));
    end
  end

  // Antecedents reached, so that a quiet run cannot pass
  int unsigned token_armed;
  int unsigned token_fired;
  int unsigned token_late;
  int unsigned head_waits;
  int unsigned queued_deep;

  always @(posedge clk) begin
    if (rst_n && u_prop.started) begin
      if (u_prop.token_head && u_prop.dut.arm) token_armed++;
      if (u_prop.token_state == 2'd2 && (u_prop.token_wait & fired) != '0) begin
        token_fired++;
      end
      if (u_prop.token_head && u_prop.dut.discard) token_late++;
      if (u_prop.dut.level_q != '0 && !u_prop.dut.discard && !u_prop.dut.arm
          && !u_prop.dut.slots_free && !u_prop.dut.late && u_prop.dut.armable) begin
        head_waits++;
      end
      if (u_prop.dut.level_q >= 4) queued_deep++;
    end
    if (clock_count == Clocks) begin
      $display(
          "ndb_schedule_sim: %0d clocks, tracked command armed %0d, fired %0d, late %0d, head waiting on a slot %0d, four or more queued %0d",
          Clocks, token_armed, token_fired, token_late, head_waits, queued_deep);
      if (token_armed == 0 || token_fired == 0 || token_late == 0 || head_waits == 0) begin
        $fatal(1, "ndb_schedule_sim: stimulus did not reach every antecedent");
      end
      $display("ndb_schedule_sim: PASS");
      done <= 1'b1;
    end
  end

endmodule
