// Cover points of the test plan, on the nets of ndb_top
module ndb_cover
  import ndb_pkg::*;
  import ndb_regmap_pkg::*;
#(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4
) (
    input logic                          clk,
    input logic                          rst_sync_n,
    input logic                          soft_rst,
    input logic                          psel,
    input logic                          frame_pulse,
    input logic [           NumElem-1:0] lane_marker,
    input logic [           NumBeam-1:0] m_axis_tvalid,
    input logic [           NumBeam-1:0] m_axis_tready,
    input logic [NumBeam*TuserWidth-1:0] m_axis_tuser,
    input ingest_stat_t                  ingest_stat,
    input beam_stat_t                    beam_stat,
    input sched_cfg_t                    sched_cfg,
    input sched_stat_t                   sched_stat,
          ndb_elem_if                    raw_stream,
          ndb_mem_if                     mem_eq,
          ndb_mem_if                     mem_weight
);

  localparam int unsigned StampWidth = 32;
  localparam int unsigned MaxSkew = 8;
  localparam int unsigned PulseHistory = 4;
  localparam int unsigned CarryWidth = 8;
  localparam logic [CarryWidth-1:0] CarryClocks = 16;
  localparam int unsigned EqElemLsb = 5;
  localparam int unsigned EqElemBits = $clog2(MaxElem);
  localparam logic [3:0] OpcodeBankSwap = 4'(OP_BANK_SWAP);

  // Accepted beats per tuser bit
  logic [NumBeam-1:0] accepted;
  logic [SamplesPerClk-1:0] saturated_beat;
  logic [SamplesPerClk-1:0] new_bank_beat;
  logic [SamplesPerClk-1:0] overrange_beat;

  assign accepted = m_axis_tvalid & m_axis_tready;

  always_comb begin
    saturated_beat = '0;
    new_bank_beat  = '0;
    overrange_beat = '0;
    for (int unsigned b = 0; b < NumBeam; b++) begin
      for (int unsigned s = 0; s < SamplesPerClk; s++) begin
        saturated_beat[s] |= accepted[b] && m_axis_tuser[b*TuserWidth+s];
        new_bank_beat[s]  |= accepted[b] && m_axis_tuser[b*TuserWidth+SamplesPerClk+s];
        overrange_beat[s] |= accepted[b] && m_axis_tuser[b*TuserWidth+TuserOverrange+s];
      end
    end
  end

  // Events per sample of the raw stream
  logic [SamplesPerClk-1:0] event_sample;

  always_comb begin
    for (int unsigned s = 0; s < SamplesPerClk; s++) begin
      event_sample[s] = |{raw_stream.ev_bank[s], raw_stream.ev_engine[s], raw_stream.ev_eq[s],
                          raw_stream.ev_mask[s], raw_stream.ev_capture[s]};
    end
  end

  // Two bank swap commands on one index
  logic pushed_bank_q;
  index_t pushed_index_q;
  logic have_bank_q;
  index_t last_bank_index_q;
  logic shared_index_q;
  logic [NumBeam-1:0] bank_fired_now;
  logic bank_fired_multi;

  always_ff @(posedge clk) begin
    if (!rst_sync_n || soft_rst) begin
      pushed_bank_q     <= 1'b0;
      pushed_index_q    <= '0;
      have_bank_q       <= 1'b0;
      last_bank_index_q <= '0;
      shared_index_q    <= 1'b0;
    end else begin
      if (sched_cfg.push) begin
        pushed_bank_q  <= sched_cfg.cmd_op[3:0] == OpcodeBankSwap;
        pushed_index_q <= sched_cfg.cmd_index;
      end
      if (sched_stat.push_accept && pushed_bank_q) begin
        have_bank_q       <= 1'b1;
        last_bank_index_q <= pushed_index_q;
        if (have_bank_q && last_bank_index_q == pushed_index_q) begin
          shared_index_q <= 1'b1;
        end
      end
      if (bank_fired_multi) begin
        shared_index_q <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NumBeam; b++) begin
      bank_fired_now[b] = raw_stream.ev_bank[0][b] || raw_stream.ev_bank[1][b];
    end
  end
  assign bank_fired_multi = $countones(bank_fired_now) > 1;

  // Reset release, held beats and the end of an alignment
  logic rst_sync_q;
  logic soft_rst_q;
  logic aligned_q;
  logic [PulseHistory-1:0] pulse_history_q;
  logic [NumBeam-1:0] held;
  logic [NumBeam-1:0] carried_q;
  logic [CarryWidth-1:0] soft_clocks_q;

  assign held = m_axis_tvalid & ~m_axis_tready;

  always_ff @(posedge clk) begin
    rst_sync_q <= rst_sync_n;
    if (!rst_sync_n) begin
      soft_rst_q <= 1'b0;
      aligned_q  <= 1'b0;
    end else begin
      soft_rst_q <= soft_rst;
      aligned_q  <= ingest_stat.aligned;
    end
  end

  // Beats held when a soft reset starts, until they are accepted
  always_ff @(posedge clk) begin
    if (!rst_sync_n) begin
      carried_q     <= '0;
      soft_clocks_q <= '0;
    end else if (soft_rst && !soft_rst_q) begin
      carried_q     <= held;
      soft_clocks_q <= '0;
    end else begin
      carried_q <= carried_q & held;
      if (soft_clocks_q != '1) begin
        soft_clocks_q <= soft_clocks_q + 1'b1;
      end
    end
  end

  // Frame pulses of the last clocks, which reach back over the synchronizer
  always_ff @(posedge clk) begin
    pulse_history_q <= {pulse_history_q[PulseHistory-2:0], frame_pulse};
  end

  // Lane skew at an alignment, from the clock of each lane's last marker
  logic [StampWidth-1:0] now_q;
  logic [NumElem-1:0][StampWidth-1:0] marker_stamp_q;
  logic [StampWidth-1:0] stamp_first;
  logic [StampWidth-1:0] stamp_last;
  logic [NumElem-1:0] taking_part;

  always_ff @(posedge clk) begin
    if (!rst_sync_n) begin
      now_q <= '0;
      marker_stamp_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      for (int unsigned l = 0; l < NumElem; l++) begin
        if (lane_marker[l]) begin
          marker_stamp_q[l] <= now_q;
        end
      end
    end
  end

  assign taking_part = ~ingest_stat.elem_mask[NumElem-1:0];

  always_comb begin
    stamp_first = '1;
    stamp_last  = '0;
    for (int unsigned l = 0; l < NumElem; l++) begin
      if (taking_part[l] && marker_stamp_q[l] < stamp_first) begin
        stamp_first = marker_stamp_q[l];
      end
      if (taking_part[l] && marker_stamp_q[l] > stamp_last) begin
        stamp_last = marker_stamp_q[l];
      end
    end
  end

  // Equalizer shadow elements written since the last swap
  logic [EqElemBits-1:0] eq_elem;
  logic eq_shadow_write;
  logic eq_swap;
  logic [MaxElem-1:0] eq_written_q;

  assign eq_elem = EqElemBits'((mem_eq.addr - WinEqShadowBase) >> EqElemLsb);
  assign eq_shadow_write = mem_eq.req && mem_eq.write && mem_eq.done && !mem_eq.error &&
      mem_eq.addr >= WinEqShadowBase && mem_eq.addr < WinEqActiveBase;
  assign eq_swap = |raw_stream.ev_eq;

  always_ff @(posedge clk) begin
    if (!rst_sync_n || eq_swap) begin
      eq_written_q <= '0;
    end else if (eq_shadow_write) begin
      eq_written_q[eq_elem] <= 1'b1;
    end
  end

  logic unused;
  assign unused = ^{ingest_stat, beam_stat, sched_cfg, sched_stat};

  // Output stream
  c_tuser_saturated_sample0 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) saturated_beat[0]);
  c_tuser_saturated_sample1 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) saturated_beat[1]);
  c_tuser_new_bank_sample0 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) new_bank_beat[0]);
  c_tuser_new_bank_sample1 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) new_bank_beat[1]);
  c_tuser_overrange_sample0 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) overrange_beat[0]);
  c_tuser_overrange_sample1 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) overrange_beat[1]);
  c_beat_dropped :
  cover property (@(posedge clk) disable iff (!rst_sync_n) |beam_stat.drop[NumBeam-1:0]);
  c_beat_held_at_stream_end :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      aligned_q && !ingest_stat.aligned && |held);
  c_beat_held_through_soft_reset :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      |(carried_q & accepted) && soft_clocks_q >= CarryClocks);

  // Timed events
  c_event_even_index :
  cover property (@(posedge clk) disable iff (!rst_sync_n) event_sample[0]);
  c_event_odd_index :
  cover property (@(posedge clk) disable iff (!rst_sync_n) event_sample[1]);
  c_bank_swaps_sharing_an_index :
  cover property (@(posedge clk) disable iff (!rst_sync_n) shared_index_q && bank_fired_multi);
  c_timed_mask_set :
  cover property (@(posedge clk) disable iff (!rst_sync_n) |raw_stream.ev_mask);
  c_eq_swap_after_one_element :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      eq_swap && $countones(eq_written_q) == 1);
  c_push_rejected :
  cover property (@(posedge clk) disable iff (!rst_sync_n) sched_stat.push_reject);
  c_late_command : cover property (@(posedge clk) disable iff (!rst_sync_n) sched_stat.late);
  c_shadow_write_refused :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      mem_weight.req && mem_weight.write && mem_weight.done && mem_weight.error &&
      mem_weight.addr >= WinWeightShadowBase && mem_weight.addr < WinWeightActiveBase);

  // Alignment
  c_alignment_ended :
  cover property (@(posedge clk) disable iff (!rst_sync_n) aligned_q && !ingest_stat.aligned);
  c_alignment_refused_late_lane :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      !aligned_q && !ingest_stat.aligned && |ingest_stat.marker_err);
  c_alignment_at_skew_8 :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      ingest_stat.align_done && stamp_last - stamp_first == MaxSkew);
  c_valid_gap_while_aligned :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      ingest_stat.aligned && |ingest_stat.valid_err);
  c_auto_realign_on_marker_error :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ingest_stat.align_lost);

  // Accesses right after a reset
  c_access_and_frame_pulse_first_clock_after_rst_n :
  cover property (@(posedge clk) rst_sync_n && !rst_sync_q && psel && |pulse_history_q);
  c_access_first_clock_after_soft_reset :
  cover property (@(posedge clk) disable iff (!rst_sync_n) soft_rst_q && !soft_rst && psel);

endmodule
