// Random stimulus for the snapshot former harness, so its SVA copies run in Verilator
module ndb_snapshot_sim
  import ndb_pkg::*;
#(
    parameter int unsigned NumElem = 1,
    parameter int unsigned NumBeam = 2,
    parameter int unsigned Clocks  = 2000000
) (
    output logic done
);

  initial done = 1'b0;

  localparam int unsigned SampleWidth = 2 * CalWidth;

  logic                                                         clk = 1'b0;
  logic                                                         rst_n = 1'b0;
  logic                                                         soft_rst = 1'b0;
  logic                                                         cascade = 1'b0;
  logic                                                         in_valid = 1'b0;
  index_t                                                       in_index = '0;
  logic       [SamplesPerClk-1:0][NumElem-1:0][SampleWidth-1:0] in_data = '0;
  logic       [SamplesPerClk-1:0][NumBeam-1:0]                  ev_engine = '0;
  ectl_t      [      NumBeam-1:0]                               engine_op = '0;
  adapt_cfg_t                                                   cfg = '0;
  logic                                                         ready = 1'b0;
  logic       [              1:0]                               release_buffer = '0;
  logic                                                         pick = 1'b0;

  ndb_snapshot_prop #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) u_prop (
      .clk           (clk),
      .rst_n         (rst_n),
      .soft_rst      (soft_rst),
      .cascade       (cascade),
      .in_valid      (in_valid),
      .in_index      (in_index),
      .in_data       (in_data),
      .ev_engine     (ev_engine),
      .engine_op     (engine_op),
      .cfg           (cfg),
      .ready         (ready),
      .release_buffer(release_buffer),
      .pick          (pick)
  );

  always #1 clk = !clk;

  // Stimulus
  int unsigned clock_count = 0;
  int unsigned stall = 0;
  logic        later_events = 1'b0;

  always @(negedge clk) begin
    logic tracking;
    clock_count <= clock_count + 1;
    tracking = u_prop.tracking;

    // Index from zero after rst_n, two samples a clock
    in_index <= rst_n ? in_index + index_t'(SamplesPerClk) : '0;
    rst_n    <= clock_count >= 1 && $urandom_range(2999) != 0;
    soft_rst <= !tracking && $urandom_range(1999) == 0;
    if (!rst_n) begin
      cascade <= $urandom_range(1) == 0;
    end
    in_valid <= $urandom_range(7) != 0;
    for (int s = 0; s < SamplesPerClk; s++) begin
      for (int e = 0; e < NumElem; e++) begin
        in_data[s][e] <= SampleWidth'($urandom);
      end
    end

    // Engine events, one a beat per beam. Beam 0 gets further events during
    // about half of the tracked events' lives.
    if (!tracking) begin
      later_events <= $urandom_range(1) == 0;
    end
    ev_engine <= '0;
    for (int b = 0; b < NumBeam; b++) begin
      if (!(b == 0 && tracking && !later_events) && $urandom_range(11) == 0) begin
        ev_engine[$urandom_range(1)][b] <= 1'b1;
      end
      engine_op[b] <= ectl_t'($urandom);
    end
    pick <= $urandom_range(1) == 0;

    // Engine side, releasing only buffers it holds. Now and then it stalls
    // long enough for drops to fill the queue.
    if (stall != 0) begin
      stall <= stall - 1;
    end else if ($urandom_range(499) == 0) begin
      stall <= $urandom_range(150);
    end
    ready <= stall == 0 && $urandom_range(3) != 0;
    release_buffer <= u_prop.held & 2'($urandom) & {2{$urandom_range(3) == 0}};

    // Snapshot timing
    cfg.snap_next_write <= 1'b0;
    if ($urandom_range(999) == 0) begin
      cfg.snap_en       <= $urandom_range(4) != 0;
      cfg.snap_interval <= 16'($urandom_range(40));
    end
    if ($urandom_range(1999) == 0) begin
      cfg.snap_next       <= in_index + index_t'($urandom_range(100));
      cfg.snap_next_write <= 1'b1;
    end
  end

  // Antecedents reached, so that a quiet run cannot pass
  int unsigned attached;
  int unsigned lone;
  int unsigned held_waits;
  int unsigned both_owned;
  int unsigned with_dropped;
  int unsigned lost;
  int unsigned after_newer;
  int unsigned merged;
  int unsigned both_pages;
  logic        first_take;

  // Later beam 0 events are taken too, so only the first take is the tracked event
  assign first_take = u_prop.token_take && !u_prop.delivered;

  always @(posedge clk) begin
    if (rst_n && u_prop.started) begin
      if (first_take && u_prop.snap.has_data) attached++;
      if (first_take && !u_prop.snap.has_data && !u_prop.snap.dropped) lone++;
      if (first_take && u_prop.snap.dropped) with_dropped++;
      if (u_prop.drop_lost) lost++;
      if (first_take && u_prop.newer && !u_prop.merged) after_newer++;
      if (first_take && u_prop.merged) merged++;
      if (u_prop.pending_pages[0] == 2'b11) both_pages++;
      if (u_prop.snap.valid && !ready) held_waits++;
      if (u_prop.owned == 2'b11) both_owned++;
    end
    if (clock_count == Clocks) begin
      $display(
          "ndb_snapshot_sim: %0d clocks, tracked event with a snapshot %0d, alone %0d, with a dropped snapshot %0d, after an unmerged later event %0d, merged with one %0d, descriptor held %0d, both buffers owned %0d, drops lost %0d, both pages of beam 0 pending %0d",
          Clocks, attached, lone, with_dropped, after_newer, merged, held_waits, both_owned, lost,
          both_pages);
      if (attached == 0 || lone == 0 || with_dropped == 0 || after_newer == 0 || merged == 0
          || held_waits == 0 || both_owned == 0 || lost == 0 || both_pages == 0) begin
        $fatal(1, "ndb_snapshot_sim: stimulus did not reach every antecedent");
      end
      $display("ndb_snapshot_sim: PASS");
      done <= 1'b1;
    end
  end

endmodule
