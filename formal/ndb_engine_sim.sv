// Random stimulus for the engine harness with the whole datapath, so its SVA
// copies and the tail contract that the proof assumes run in Verilator
module ndb_engine_sim
  import ndb_pkg::*;
  import ndb_regmap_pkg::*;
#(
    parameter int unsigned NumElem = 1,
    parameter int unsigned NumBeam = 2,
    parameter int unsigned Clocks  = 1000000
) (
    output logic done
);

  initial done = 1'b0;

  localparam int unsigned Entries = NumElem * StTaps;
  localparam int unsigned SampleWidth = 2 * CalWidth;

  logic                                                     clk = 1'b0;
  logic                                                     rst_sync_n = 1'b0;
  logic                                                     soft_rst_early = 1'b0;
  adapt_cfg_t                                               cfg = '0;
  logic                                                     snap_valid = 1'b0;
  logic                                                     snap_has_data = 1'b0;
  logic                                                     snap_buffer = 1'b0;
  index_t                                                   snap_index = '0;
  logic       [  NumBeam-1:0]                               snap_event_valid = '0;
  ectl_t      [  NumBeam-1:0]                               snap_event_op = '0;
  logic       [  NumBeam-1:0][        1:0]                  snap_event_pages = '0;
  logic       [          1:0][Entries-1:0][SampleWidth-1:0] snap_x = '0;
  logic       [  NumBeam-1:0][        1:0]                  pending_pages = '0;
  logic                                                     pick = 1'b0;
  logic                                                     pick_event = 1'b0;
  logic       [          1:0]                               pick_beam = '0;
  logic                                                     mem_req = 1'b0;
  logic                                                     mem_write = 1'b0;
  logic       [AddrWidth-1:0]                               mem_addr = '0;
  logic       [         31:0]                               mem_wdata = '0;

  ndb_engine_prop #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) u_prop (
      .clk             (clk),
      .rst_sync_n      (rst_sync_n),
      .soft_rst_early  (soft_rst_early),
      .cfg             (cfg),
      .snap_valid      (snap_valid),
      .snap_has_data   (snap_has_data),
      .snap_buffer     (snap_buffer),
      .snap_index      (snap_index),
      .snap_event_valid(snap_event_valid),
      .snap_event_op   (snap_event_op),
      .snap_event_pages(snap_event_pages),
      .snap_x          (snap_x),
      .pending_pages   (pending_pages),
      .mem_req         (mem_req),
      .mem_write       (mem_write),
      .mem_addr        (mem_addr),
      .mem_wdata       (mem_wdata),
      .mem_strb        (4'hF),
      .pick            (pick),
      .pick_event      (pick_event),
      .pick_beam       (pick_beam)
  );

  always #1 clk = !clk;

  // Stimulus
  int unsigned clock_count = 0;

  always @(negedge clk) begin
    clock_count <= clock_count + 1;
    rst_sync_n     <= clock_count >= 2 && $urandom_range(4999) != 0;
    soft_rst_early <= $urandom_range(2999) == 0;
    pick        <= $urandom_range(3) == 0;
    pick_event  <= $urandom_range(3) == 0;
    pick_beam   <= 2'($urandom_range(NumBeam - 1));

    // Descriptors, held until taken
    if (!snap_valid || u_prop.snap.ready || !u_prop.rst_n || u_prop.soft_rst) begin
      snap_valid    <= $urandom_range(5) == 0;
      snap_has_data <= $urandom_range(3) != 0;
      snap_buffer   <= 1'($urandom);
      snap_index    <= snap_index + index_t'($urandom_range(64));
      // An event may stand for merged ones, so its mask can hold both pages
      for (int b = 0; b < NumBeam; b++) begin
        logic page;
        page = 1'($urandom);
        snap_event_valid[b]       <= $urandom_range(4) == 0;
        snap_event_op[b].run      <= run_e'($urandom_range(2));
        snap_event_op[b].clear_wa <= $urandom_range(3) == 0;
        snap_event_op[b].page     <= page;
        snap_event_pages[b]       <= 2'b01 << page | 2'($urandom_range(3) == 0 ? 3 : 0);
      end
    end
    for (int buffer = 0; buffer < 2; buffer++) begin
      for (int e = 0; e < Entries; e++) begin
        snap_x[buffer][e] <= SampleWidth'($urandom);
      end
    end
    for (int b = 0; b < NumBeam; b++) begin
      pending_pages[b] <= 2'($urandom);
    end

    // Firmware fills pages through the staging window and PAGE_CMD
    if (mem_req && u_prop.mem.done) begin
      mem_req <= 1'b0;
    end else if (!mem_req && $urandom_range(1) == 0) begin
      mem_req   <= 1'b1;
      mem_write <= 1'b1;
      if ($urandom_range(2) != 0) begin
        mem_addr  <= WinStagingBase + AddrWidth'(4 * $urandom_range(Entries - 1));
        mem_wdata <= $urandom;
      end else begin
        mem_addr <= AddrPageCmd;
        mem_wdata <= 32'($urandom_range(
            NumBeam - 1
        )) << PageCmdBeamLsb | 32'($urandom_range(
            1
        )) << PageCmdPageLsb | 32'($urandom_range(
            Entries
        ));
      end
    end

    // Beam settings now and then
    if ($urandom_range(499) == 0 || clock_count < 2) begin
      for (int b = 0; b < MaxBeam; b++) begin
        cfg.beam[b].num_aux       <= 6'($urandom_range(5));
        cfg.beam[b].commit_period <= 8'($urandom_range(3));
        cfg.beam[b].auto_swap     <= 1'($urandom);
        cfg.beam[b].acq_mu        <= 4'($urandom);
        cfg.beam[b].acq_leak      <= 5'($urandom);
        cfg.beam[b].trk_mu        <= 4'($urandom);
        cfg.beam[b].trk_leak      <= 5'($urandom);
        cfg.beam[b].smooth        <= 4'($urandom);
        cfg.beam[b].acq_len       <= 16'($urandom_range(8));
        cfg.beam[b].delta         <= $urandom;
        cfg.beam[b].guard         <= ($urandom_range(2) == 0) ? 32'($urandom_range(3)) : $urandom;
      end
    end
  end

  // Antecedents reached, so that a quiet run cannot pass
  int unsigned applied;
  int unsigned new_writes;
  int unsigned guard_writes;
  int unsigned waits_on_commit;
  int unsigned trips;
  int unsigned tracked_applied;
  int unsigned tracked_merged;
  int unsigned tracked_waited;
  int unsigned tracked_discarded;

  always @(posedge clk) begin
    if (u_prop.rst_n && !u_prop.soft_rst) begin
      if (u_prop.token_start) applied++;
      if (u_prop.token_active && u_prop.commit.valid && !u_prop.commit_old) new_writes++;
      if (u_prop.commit.valid && u_prop.dut.commit_done_guard) begin
        guard_writes++;
      end
      if (u_prop.dut.u_adapt.u_seq.state == 3'd1 && !u_prop.dut.u_adapt.u_seq.all_idle
          && u_prop.pipe_valid != '0) begin
        waits_on_commit++;
      end
      if (u_prop.done_valid && u_prop.done_trip) trips++;
      if (u_prop.tracked_applied) tracked_applied++;
      if (u_prop.tracked_applied && u_prop.tracked_merged) tracked_merged++;
      if (u_prop.tracked_applied && u_prop.tracked_waited) tracked_waited++;
    end
    if (u_prop.rst_n && u_prop.soft_rst && u_prop.tracked_active) begin
      tracked_discarded++;
    end
    if (clock_count == Clocks) begin
      $display(
          "ndb_engine_sim: %0d clocks, tracked events applied %0d, later commit writes %0d, guard writes %0d, trips %0d, events waiting on a pass %0d",
          Clocks, applied, new_writes, guard_writes, trips, waits_on_commit);
      $display(
          "ndb_engine_sim: held events applied %0d, merged with a newer one %0d, behind a pass %0d, discarded by a soft reset %0d",
          tracked_applied, tracked_merged, tracked_waited, tracked_discarded);
      if (applied == 0 || new_writes == 0 || guard_writes == 0 || waits_on_commit == 0
          || tracked_applied == 0 || tracked_merged == 0 || tracked_waited == 0
          || tracked_discarded == 0) begin
        $fatal(1, "ndb_engine_sim: stimulus did not reach every antecedent");
      end
      $display("ndb_engine_sim: PASS");
      done <= 1'b1;
    end
  end

endmodule
