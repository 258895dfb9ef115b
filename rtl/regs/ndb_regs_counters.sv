// Event counters of the register file, addressed by slot
module ndb_regs_counters
  import ndb_pkg::*;
  import ndb_regmap_pkg::*;
#(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  ingest_stat_t                 ingest_stat,
    input  beam_stat_t                   beam_stat,
    input  sched_stat_t                  sched_stat,
    input  adapt_stat_t                  adapt_stat,
    input  logic                         cov_missed,
    input  logic         [AddrWidth-1:0] decode_addr,
    output logic                         decode_counter,
    output logic                         decode_present,
    input  logic         [AddrWidth-1:0] access_addr,
    input  logic                         clear,
    output logic         [         31:0] read_data
);

  // Slots 0 to 62 follow the addresses from MARKER_ERR_CNT on, the per-beam
  // engine counters come after them.
  localparam int unsigned CounterBase = 32'(AddrMarkerErrCnt);
  localparam int unsigned SlotMarkerErr = 0;
  localparam int unsigned SlotValidErr = (32'(AddrValidErrCnt) - CounterBase) / 4;
  localparam int unsigned SlotOvr = (32'(AddrOvrCnt) - CounterBase) / 4;
  localparam int unsigned SlotBeamDrop = (32'(AddrBeamDropCnt) - CounterBase) / 4;
  localparam int unsigned SlotBeamSat = (32'(AddrBeamSatCnt) - CounterBase) / 4;
  localparam int unsigned SlotEqSat = (32'(AddrEqSatCnt) - CounterBase) / 4;
  localparam int unsigned SlotAlign = (32'(AddrAlignCnt) - CounterBase) / 4;
  localparam int unsigned SlotSnapDrop = (32'(AddrSnapDropCnt) - CounterBase) / 4;
  localparam int unsigned SlotLateCmd = (32'(AddrLateCmdCnt) - CounterBase) / 4;
  localparam int unsigned SlotPushReject = (32'(AddrPushRejectCnt) - CounterBase) / 4;
  localparam int unsigned SlotEvent = (32'(AddrEventCnt) - CounterBase) / 4;
  localparam int unsigned SlotCovMissed = (32'(AddrCovMissedCnt) - CounterBase) / 4;
  localparam int unsigned SlotAdUpdate = 64;
  localparam int unsigned SlotAdCommit = SlotAdUpdate + MaxBeam;
  localparam int unsigned SlotAdTrip = SlotAdCommit + MaxBeam;

  localparam int unsigned NumSlots = SlotAdTrip + MaxBeam;
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  localparam int unsigned LaneBits = $clog2(MaxElem);
  localparam int unsigned BeamIndexBits = $clog2(MaxBeam);
  localparam int unsigned BeamBits = $clog2(BeamStride);

  localparam int unsigned MaxEvents = 11;

  typedef struct packed {
    logic counter;
    logic present;
    logic [SlotWidth-1:0] slot;
  } slot_t;

  // Address to slot, and whether this build has the lane or beam
  function automatic slot_t slot_of(input logic [AddrWidth-1:0] addr);
    slot_t result;
    logic [AddrWidth-1:0] word;
    logic [AddrWidth-1:0] beam;
    logic [AddrWidth-1:0] beam_base;
    result = '0;
    word = (addr - AddrMarkerErrCnt) >> 2;
    beam = (addr - AddrAdCfg) >> BeamBits;
    beam_base = addr - (beam << BeamBits);
    if (addr[1:0] != 2'b00) begin
      result = '0;
    end else if (addr >= AddrMarkerErrCnt && addr <= AddrCovMissedCnt) begin
      result.counter = 1'b1;
      result.slot = SlotWidth'(word);
      if (32'(word) < SlotBeamDrop) begin
        result.present = 32'(word[LaneBits-1:0]) < NumElem;
      end else if (32'(word) < SlotEqSat) begin
        result.present = 32'(word[BeamIndexBits-1:0]) < NumBeam;
      end else begin
        result.present = 1'b1;
      end
    end else if (addr >= AddrAdCfg && 32'(beam) < MaxBeam) begin
      result.present = 32'(beam) < NumBeam;
      case (beam_base)
        AddrAdUpdateCnt: begin
          result.counter = 1'b1;
          result.slot = SlotWidth'(SlotAdUpdate + beam);
        end
        AddrAdCommitCnt: begin
          result.counter = 1'b1;
          result.slot = SlotWidth'(SlotAdCommit + beam);
        end
        AddrAdTripCnt: begin
          result.counter = 1'b1;
          result.slot = SlotWidth'(SlotAdTrip + beam);
        end
        default: result = '0;
      endcase
    end
    return result;
  endfunction

  slot_t decode_slot;
  slot_t access_slot;

  assign decode_slot = slot_of(decode_addr);
  assign access_slot = slot_of(access_addr);
  assign decode_counter = decode_slot.counter;
  assign decode_present = decode_slot.counter && decode_slot.present;

  logic [NumSlots-1:0][31:0] count;
  logic [NumSlots-1:0] clear_one;

  for (genvar s = 0; s < NumSlots; s++) begin : g_clear
    assign clear_one[s] = clear && access_slot.counter && (32'(access_slot.slot) == s);
  end

  // Per-lane counters
  for (genvar l = 0; l < MaxElem; l++) begin : g_lane
    if (l < NumElem) begin : g_used
      ndb_sat_counter u_marker_err (
          .clk  (clk),
          .rst_n(rst_n),
          .clear(clear_one[SlotMarkerErr+l]),
          .inc  (ingest_stat.marker_err[l]),
          .count(count[SlotMarkerErr+l])
      );

      ndb_sat_counter u_valid_err (
          .clk  (clk),
          .rst_n(rst_n),
          .clear(clear_one[SlotValidErr+l]),
          .inc  (ingest_stat.valid_err[l]),
          .count(count[SlotValidErr+l])
      );

      ndb_sat_counter #(
          .MaxInc(SamplesPerClk)
      ) u_ovr (
          .clk  (clk),
          .rst_n(rst_n),
          .clear(clear_one[SlotOvr+l]),
          .inc  (ingest_stat.overrange[l]),
          .count(count[SlotOvr+l])
      );
    end else begin : g_unused
      assign count[SlotMarkerErr+l] = '0;
      assign count[SlotValidErr+l]  = '0;
      assign count[SlotOvr+l]       = '0;
    end
  end

  // Per-beam counters
  for (genvar b = 0; b < MaxBeam; b++) begin : g_beam
    if (b < NumBeam) begin : g_used
      logic [1:0] sat_samples;
      assign sat_samples = 2'(beam_stat.saturated[b][0]) + 2'(beam_stat.saturated[b][1]);

      ndb_sat_counter u_beam_drop (
          .clk  (clk),
          .rst_n(rst_n),
          .clear(clear_one[SlotBeamDrop+b]),
          .inc  (beam_stat.drop[b]),
          .count(count[SlotBeamDrop+b])
      );

      ndb_sat_counter #(
          .MaxInc(SamplesPerClk)
      ) u_beam_sat (
          .clk  (clk),
          .rst_n(rst_n),
          .clear(clear_one[SlotBeamSat+b]),
          .inc  (sat_samples),
          .count(count[SlotBeamSat+b])
      );

      ndb_sat_counter u_ad_update (
          .clk  (clk),
          .rst_n(rst_n),
          .clear(clear_one[SlotAdUpdate+b]),
          .inc  (adapt_stat.update[b]),
          .count(count[SlotAdUpdate+b])
      );

      ndb_sat_counter u_ad_commit (
          .clk  (clk),
          .rst_n(rst_n),
          .clear(clear_one[SlotAdCommit+b]),
          .inc  (adapt_stat.commit[b]),
          .count(count[SlotAdCommit+b])
      );

      ndb_sat_counter u_ad_trip (
          .clk  (clk),
          .rst_n(rst_n),
          .clear(clear_one[SlotAdTrip+b]),
          .inc  (adapt_stat.trip[b]),
          .count(count[SlotAdTrip+b])
      );
    end else begin : g_unused
      assign count[SlotBeamDrop+b] = '0;
      assign count[SlotBeamSat+b]  = '0;
      assign count[SlotAdUpdate+b] = '0;
      assign count[SlotAdCommit+b] = '0;
      assign count[SlotAdTrip+b]   = '0;
    end
  end

  // Block counters
  ndb_sat_counter u_eq_sat (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_one[SlotEqSat]),
      .inc  (beam_stat.eq_saturated),
      .count(count[SlotEqSat])
  );

  ndb_sat_counter u_align (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_one[SlotAlign]),
      .inc  (ingest_stat.align_done),
      .count(count[SlotAlign])
  );

  ndb_sat_counter u_snap_drop (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_one[SlotSnapDrop]),
      .inc  (adapt_stat.snap_drop),
      .count(count[SlotSnapDrop])
  );

  ndb_sat_counter u_late_cmd (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_one[SlotLateCmd]),
      .inc  (sched_stat.late),
      .count(count[SlotLateCmd])
  );

  ndb_sat_counter u_push_reject (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_one[SlotPushReject]),
      .inc  (sched_stat.push_reject),
      .count(count[SlotPushReject])
  );

  ndb_sat_counter #(
      .MaxInc(MaxEvents)
  ) u_event (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_one[SlotEvent]),
      .inc  (sched_stat.fired),
      .count(count[SlotEvent])
  );

  ndb_sat_counter u_cov_missed (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_one[SlotCovMissed]),
      .inc  (cov_missed),
      .count(count[SlotCovMissed])
  );

  // Address gap after COV_MISSED_CNT
  for (genvar s = SlotCovMissed + 1; s < SlotAdUpdate; s++) begin : g_gap
    assign count[s] = '0;
  end

  assign read_data = access_slot.counter ? count[access_slot.slot] : '0;

  // Status fields counted elsewhere
  logic unused;
  assign unused = ^{
    ingest_stat.aligned,
    ingest_stat.align_lost,
    ingest_stat.elem_mask,
    ingest_stat.index,
    ingest_stat.frame_index,
    sched_stat.push_accept,
    sched_stat.imm_accept,
    sched_stat.imm_reject,
    sched_stat.level,
    sched_stat.armed,
    sched_stat.next_index,
    sched_stat.imm_index,
    adapt_stat.frozen,
    adapt_stat.page,
    adapt_stat.tripped,
    adapt_stat.acquiring,
    adapt_stat.swap,
    adapt_stat.swap_index,
    adapt_stat.late_update,
    adapt_stat.hold_timeout,
    decode_slot.slot,
    access_slot.present
  };

endmodule
