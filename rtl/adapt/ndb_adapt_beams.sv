// Per-beam state of the pass sequencer
//
// Each beam's freeze, page, trip and busy state, its guard pass request, and
// the counts that pick its setting and commits. The sequencer's pass starts,
// the tail's and commit path's reports, the held passes of cascade roles and
// the engine-control events move them.
module ndb_adapt_beams
  import ndb_pkg::*;
#(
    parameter int unsigned NumBeam = 4
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic cascade,

    input adapt_cfg_t cfg,

    // Sequencer
    input logic                 start_pass,
    input logic   [        1:0] pick_beam,
    input index_t               cur_index,
    input logic                 start_guard,
    input logic   [        1:0] guard_beam,
    input logic                 apply_events,
    input logic   [NumBeam-1:0] cur_ev_valid,
    input ectl_t  [NumBeam-1:0] cur_ev_op,

    // Tail and commit path
    input logic       tail_done_valid,
    input logic [1:0] tail_done_beam,
    input logic       tail_done_trip,
    input logic       commit_done,
    input logic [1:0] commit_done_beam,
    input logic       commit_done_guard,

    // Held passes and decisions of cascade roles
    input logic [NumBeam-1:0] hold_release,
    input logic [NumBeam-1:0] hold_applied,
    input logic [NumBeam-1:0] hold_trip,
    input logic               dec_taken,
    input logic [        1:0] dec_beam,
    input logic               dec_step,

    output logic   [NumBeam-1:0]       frozen,
    output logic   [NumBeam-1:0]       page_sel,
    output logic   [NumBeam-1:0]       tripped,
    output logic   [NumBeam-1:0]       acquiring,
    output logic   [NumBeam-1:0]       trip_pulse,
    output index_t [NumBeam-1:0]       pass_index,
    output logic   [NumBeam-1:0][31:0] pass_count,
    output logic   [NumBeam-1:0]       busy,
    output logic   [NumBeam-1:0]       guard_req,
    output logic   [NumBeam-1:0]       marked,
    output logic   [NumBeam-1:0][ 7:0] applied,
    output logic   [NumBeam-1:0]       commit_due,
    output logic   [NumBeam-1:0]       reload_mark,
    output logic   [NumBeam-1:0]       acquiring_now
);

  logic [NumBeam-1:0][15:0] acq_count;
  logic [NumBeam-1:0][7:0] countdown;

  logic [NumBeam-1:0] guard_wait;
  logic [NumBeam-1:0] guard_done;

  always_comb begin
    for (int beam = 0; beam < NumBeam; beam++) begin
      guard_done[beam] = commit_done && commit_done_guard && commit_done_beam == 2'(beam);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frozen      <= '1;
      page_sel    <= '0;
      tripped     <= '0;
      busy        <= '0;
      guard_req   <= '0;
      guard_wait  <= '0;
      reload_mark <= '1;
      acq_count   <= '0;
      countdown   <= '0;
      trip_pulse  <= '0;
      pass_count  <= '0;
      marked      <= '1;
      applied     <= '0;
    end else if (soft_rst) begin
      // A trip already reported outlives the soft reset. The guard commit still
      // in flight is lost, so the guard pass is asked for again and the beam
      // stays busy until its commit is written.
      busy        <= guard_wait & ~guard_done;
      guard_req   <= guard_wait & ~guard_done;
      guard_wait  <= guard_wait & ~guard_done;
      reload_mark <= '1;
      acq_count   <= '0;
      countdown   <= '0;
      trip_pulse  <= guard_done;
      marked      <= '1;
      applied     <= '0;
      for (int beam = 0; beam < NumBeam; beam++) begin
        if (guard_done[beam]) begin
          frozen[beam]  <= 1'b1;
          tripped[beam] <= 1'b1;
        end
      end
    end else begin
      trip_pulse <= '0;
      for (int beam = 0; beam < NumBeam; beam++) begin
        // Pass start
        if (start_pass && pick_beam == 2'(beam)) begin
          busy[beam] <= 1'b1;
          if (!cascade) begin
            reload_mark[beam] <= 1'b0;
            if (acq_count[beam] != '1) begin
              acq_count[beam] <= acq_count[beam] + 1'b1;
            end
            countdown[beam] <= (countdown[beam] == '0) ? cfg.beam[beam].commit_period
                                                       : countdown[beam] - 1'b1;
          end
          pass_count[beam] <= pass_count[beam] + 1'b1;
          pass_index[beam] <= cur_index;
        end

        // Cascade roles: the last chip's decisions move p and the countdown,
        // and the applied updates move the acquisition count
        if (dec_taken && dec_beam == 2'(beam)) begin
          reload_mark[beam] <= 1'b0;
          if (dec_step) begin
            countdown[beam] <= (countdown[beam] == '0) ? cfg.beam[beam].commit_period
                                                       : countdown[beam] - 1'b1;
          end
        end

        if (hold_applied[beam]) begin
          applied[beam] <= applied[beam] + 1'b1;
          if (acq_count[beam] != '1) begin
            acq_count[beam] <= acq_count[beam] + 1'b1;
          end
        end

        if (hold_release[beam]) begin
          busy[beam] <= 1'b0;
        end

        // Tail finished; a trip clears wa there and asks for a guard pass
        // here. In cascade roles a trip may come for a beam without a pass.
        // On a frozen beam the shadow bank is firmware's, so the trip is
        // reported at once and runs no guard pass.
        if (tail_done_valid && tail_done_beam == 2'(beam)) begin
          if (tail_done_trip && cascade && frozen[beam]) begin
            busy[beam]       <= 1'b0;
            tripped[beam]    <= 1'b1;
            trip_pulse[beam] <= 1'b1;
            acq_count[beam]  <= '0;
            countdown[beam]  <= '0;
            marked[beam]     <= 1'b0;
            applied[beam]    <= '0;
          end else if (tail_done_trip) begin
            frozen[beam]     <= 1'b0;
            busy[beam]       <= 1'b1;
            guard_req[beam]  <= 1'b1;
            guard_wait[beam] <= 1'b1;
            acq_count[beam]  <= '0;
            countdown[beam]  <= '0;
            marked[beam]     <= 1'b0;
            applied[beam]    <= '0;
          end else begin
            busy[beam] <= 1'b0;
          end
        end

        // From the clock after a trip's A the beam starts no pass and no
        // event acts on it until the tail has reported the trip
        if (hold_trip[beam]) begin
          busy[beam] <= 1'b1;
        end

        if (start_guard && guard_beam == 2'(beam)) begin
          guard_req[beam] <= 1'b0;
        end

        // Guard commit written, the beam now belongs to firmware
        if (guard_done[beam]) begin
          busy[beam] <= 1'b0;
          guard_wait[beam] <= 1'b0;
          frozen[beam] <= 1'b1;
          tripped[beam] <= 1'b1;
          trip_pulse[beam] <= 1'b1;
        end

        // Engine-control events
        if (apply_events && cur_ev_valid[beam]) begin
          page_sel[beam] <= cur_ev_op[beam].page;
          if (cur_ev_op[beam].clear_wa) begin
            acq_count[beam]   <= '0;
            countdown[beam]   <= '0;
            reload_mark[beam] <= 1'b1;
            marked[beam]      <= 1'b0;
            applied[beam]     <= '0;
          end
          unique case (cur_ev_op[beam].run)
            RUN_FREEZE: frozen[beam] <= 1'b1;
            RUN_THAW: begin
              frozen[beam] <= 1'b0;
              tripped[beam] <= 1'b0;
              reload_mark[beam] <= 1'b1;
            end
            RUN_RSVD: begin
              frozen[beam] <= 1'b1;
              tripped[beam] <= 1'b0;
              reload_mark[beam] <= 1'b1;
            end
            default: ;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int beam = 0; beam < NumBeam; beam++) begin
      acquiring[beam] <= acq_count[beam] < cfg.beam[beam].acq_len;
    end
  end

  always_comb begin
    for (int beam = 0; beam < NumBeam; beam++) begin
      commit_due[beam]    = countdown[beam] == '0;
      acquiring_now[beam] = acq_count[beam] < cfg.beam[beam].acq_len;
    end
  end

  // Snapshot timing belongs to the former
  logic unused_cfg;
  assign unused_cfg = ^{cfg.snap_en, cfg.traj_per_update, cfg.snap_interval, cfg.snap_next,
                        cfg.snap_next_write};

endmodule
