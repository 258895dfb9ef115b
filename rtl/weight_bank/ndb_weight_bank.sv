// Active and shadow weight banks of every beam, held in flops.
//
// The combiner reads the whole active bank every clock, so we present for each
// sample of the beat now on the calibrated stream the bank that applies to it.
// A swap (timed event or auto-swap after an engine commit) selects the shadow
// combinationally for the samples at and after the swap and copies it into the
// active bank at the clock edge. Firmware reaches both banks through the
// register windows, and shadow writes are refused while the engine owns a beam.
module ndb_weight_bank
  import ndb_pkg::*;
  import ndb_regmap_pkg::*;
#(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4
) (
    input logic              clk,
    input logic              rst_async_n,
    input logic              rst_sync_n,
          ndb_elem_if.sink   in,
          ndb_weight_if.bank weights,
          ndb_commit_if.bank commit,
          ndb_mem_if.unit    mem,
    output logic   [NumBeam-1:0] commit_swapped
);

  localparam int unsigned Entries = NumElem * StTaps;
  localparam int unsigned WordWidth = 2 * WeightWidth;
  localparam int unsigned BeamIndexWidth = (NumBeam > 1) ? $clog2(NumBeam) : 1;
  localparam int unsigned EntryIndexWidth = $clog2(Entries);

  // Window layout, 64 words per beam whatever the build size
  localparam int unsigned WindowWordBits = $clog2(WinWeightShadowWords);
  localparam int unsigned WindowByteBits = WindowWordBits + 2;
  localparam int unsigned BeamWordBits = $clog2(PageWords);
  localparam int unsigned WindowBeamBits = WindowWordBits - BeamWordBits;
  localparam logic [AddrWidth-WindowByteBits-1:0] ShadowTag =
      WinWeightShadowBase[AddrWidth-1:WindowByteBits];
  localparam logic [AddrWidth-WindowByteBits-1:0] ActiveTag =
      WinWeightActiveBase[AddrWidth-1:WindowByteBits];

  typedef logic [Entries-1:0][WordWidth-1:0] bank_t;

  // Reset stages. The banks are most of the unit's reset flops, so each
  // beam's banks get a stage of their own beside the one for the control flops.
  // The weight bank keeps its state through a soft reset.
  logic               rst_n;
  logic [NumBeam-1:0] bank_rst_n;
  logic [NumBeam:0]   unused_soft_rst;

  ndb_reset_stage u_unit_reset (
      .clk           (clk),
      .rst_n         (rst_async_n),
      .rst_sync_n    (rst_sync_n),
      .soft_rst_early(1'b0),
      .stage_rst_n   (rst_n),
      .stage_soft_rst(unused_soft_rst[NumBeam])
  );

  for (genvar b = 0; b < NumBeam; b++) begin : g_bank_reset
    ndb_reset_stage u_bank_reset (
        .clk           (clk),
        .rst_n         (rst_async_n),
        .rst_sync_n    (rst_sync_n),
        .soft_rst_early(1'b0),
        .stage_rst_n   (bank_rst_n[b]),
        .stage_soft_rst(unused_soft_rst[b])
    );
  end

  bank_t [NumBeam-1:0] active_q;
  bank_t [NumBeam-1:0] shadow_q;
  logic  [NumBeam-1:0] commit_swap_q;
  logic  [NumBeam-1:0] flag_pending_q;
  logic  [NumBeam-1:0] swap_sample0;
  logic  [NumBeam-1:0] swap_any;
  logic  [NumBeam-1:0] commit_write;

  // Swaps of this beat
  for (genvar b = 0; b < NumBeam; b++) begin : g_swap
    assign swap_sample0[b] = in.ev_bank[0][b] || commit_swap_q[b];
    assign swap_any[b] = swap_sample0[b] || in.ev_bank[1][b];
    assign commit_write[b] = commit.valid && (32'(commit.beam) == b);

    assign weights.weight[0][b] = swap_sample0[b] ? shadow_q[b] : active_q[b];
    assign weights.weight[1][b] = swap_any[b] ? shadow_q[b] : active_q[b];

    // A swap on an invalid beat marks the next valid sample instead
    assign weights.new_bank[0][b] = in.valid && (flag_pending_q[b] || swap_sample0[b]);
    assign weights.new_bank[1][b] = in.valid && in.ev_bank[1][b];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_swap_q  <= '0;
      flag_pending_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBeam; b++) begin
        commit_swap_q[b]  <= commit_write[b] && commit.swap;
        flag_pending_q[b] <= !in.valid && (flag_pending_q[b] || swap_any[b]);
      end
    end
  end

  // An engine commit goes live on sample 0 of this beat
  assign commit_swapped = commit_swap_q;

  // Window decode
  logic                       mem_accept;
  logic                       hit_shadow;
  logic                       hit_active;
  logic [ WindowBeamBits-1:0] window_beam;
  logic [   BeamWordBits-1:0] window_entry;
  logic [ BeamIndexWidth-1:0] beam_index;
  logic [EntryIndexWidth-1:0] entry_index;
  logic                       in_range;
  logic                       shadow_write;
  logic                       access_error;
  logic                       done_q;
  logic                       error_q;
  logic [               31:0] rdata_q;
  logic [      WordWidth-1:0] read_word;

  assign mem_accept = mem.req && !done_q;
  assign hit_shadow = mem.addr[AddrWidth-1:WindowByteBits] == ShadowTag;
  assign hit_active = mem.addr[AddrWidth-1:WindowByteBits] == ActiveTag;
  assign window_beam = mem.addr[WindowByteBits-1-:WindowBeamBits];
  assign window_entry = mem.addr[2+:BeamWordBits];
  assign beam_index = window_beam[BeamIndexWidth-1:0];
  assign entry_index = window_entry[EntryIndexWidth-1:0];
  assign in_range = (32'(window_beam) < NumBeam) && (32'(window_entry) < Entries)
      && (mem.addr[1:0] == 2'b00);

  assign shadow_write = mem_accept && mem.write && hit_shadow && in_range
      && (mem.strb == 4'hF) && !commit.owned[beam_index];

  always_comb begin
    access_error = 1'b0;
    if (!(hit_shadow || hit_active) || !in_range) begin
      access_error = 1'b1;
    end else if (mem.write) begin
      access_error = hit_active || (mem.strb != 4'hF) || commit.owned[beam_index];
    end
  end

  assign read_word = hit_active ? active_q[beam_index][entry_index]
                                : shadow_q[beam_index][entry_index];

  // Window response, one clock after the request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q  <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      done_q  <= mem_accept;
      error_q <= mem_accept && access_error;
      if (mem_accept) begin
        rdata_q <= (mem.write || access_error) ? '0 : read_word;
      end
    end
  end

  assign mem.done  = done_q;
  assign mem.error = error_q;
  assign mem.rdata = rdata_q;

  // Banks. A swap copies the shadow as it was before any write in the same clock.
  for (genvar b = 0; b < NumBeam; b++) begin : g_bank
    always_ff @(posedge clk) begin
      if (!bank_rst_n[b]) begin
        active_q[b] <= '0;
        shadow_q[b] <= '0;
      end else begin
        if (swap_any[b]) begin
          active_q[b] <= shadow_q[b];
        end
        if (commit_write[b]) begin
          shadow_q[b] <= commit.weight;
        end else if (shadow_write && (32'(beam_index) == b)) begin
          shadow_q[b][entry_index] <= mem.wdata;
        end
      end
    end
  end

endmodule
