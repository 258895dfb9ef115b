// Checks on the ports of ndb_top: AXI4-Stream beats, reset, AXI4 master in
// reset, and the reset stages of the units
module ndb_top_chk
  import ndb_pkg::*;
#(
    parameter  int unsigned NumBeam   = 4,
    localparam int unsigned BeatWidth = SamplesPerClk * 2 * BeamWidth,
    localparam int unsigned AxiBits   = 5
) (
    input logic                          clk,
    input logic                          rst_sync_n,
    input logic                          soft_rst,
    input logic [ NumBeam*BeatWidth-1:0] m_axis_tdata,
    input logic [           NumBeam-1:0] m_axis_tvalid,
    input logic [           NumBeam-1:0] m_axis_tready,
    input logic [NumBeam*TuserWidth-1:0] m_axis_tuser,
    input logic                          pready,
    input logic                          irq,
    input logic [           AxiBits-1:0] axi_handshake,
    input logic                          soft_rst_early,
    input logic                          staged_rst_all,
    input logic                          staged_rst_any,
    input logic                          staged_soft_all,
    input logic                          staged_soft_any,
    input logic                          regs_rst_n,
    input logic                          beam_out_rst_n,
    input logic                          capture_rst_n,
    input logic                          capture_soft_rst
);

  localparam int unsigned TuserSpare = TuserWidth - TuserOverrange - SamplesPerClk;

  // Ingest output to beam port: equalizer 6, combiner 9 and the holding register
  localparam int unsigned PipeClocks = 16;

  // Soft reset in the clocks a beat now on a port spent in the datapath
  logic [PipeClocks-1:0] soft_past;

  always_ff @(posedge clk) begin
    if (!rst_sync_n) begin
      soft_past <= '0;
    end else begin
      soft_past <= {soft_past[PipeClocks-2:0], soft_rst};
    end
  end

  // Properties index the port vectors directly. In version 5.052 Verilator
  // mixes up generate-local nets between loop instances inside |=> and $past.
  for (genvar b = 0; b < NumBeam; b++) begin : g_beam
    a_axis_hold :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
        m_axis_tvalid[b] && !m_axis_tready[b]
        |=> m_axis_tvalid[b] && $stable(
        m_axis_tdata[b*BeatWidth+:BeatWidth]
    ) && $stable(
        m_axis_tuser[b*TuserWidth+:TuserWidth]
    ))
    else $error("ndb_top_chk: beam %0d tvalid dropped or beat changed before tready", b);

    a_axis_known :
    assert property (@(posedge clk) disable iff (!rst_sync_n) m_axis_tvalid[b] |-> !$isunknown(
        m_axis_tdata[b*BeatWidth+:BeatWidth]
    ) && !$isunknown(
        m_axis_tuser[b*TuserWidth+:TuserWidth]
    ))
    else $error("ndb_top_chk: beam %0d beat unknown", b);

    // Only a beat held since before the soft reset may be on a port
    a_no_beat_through_soft_reset :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
        |soft_past && m_axis_tvalid[b] |-> $past(
        m_axis_tvalid[b] && !m_axis_tready[b]
    ))
    else $error("ndb_top_chk: beam %0d beat from before a soft reset reached the port", b);

    a_tuser_spare_zero :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
        m_axis_tvalid[b]
        |-> m_axis_tuser[b*TuserWidth+TuserOverrange+SamplesPerClk+:TuserSpare] == '0)
    else $error("ndb_top_chk: beam %0d spare tuser bits set", b);
  end

  // Outputs in reset
  a_reset_outputs :
  assert property (@(posedge clk) !rst_sync_n |-> m_axis_tvalid == '0 && !pready)
  else $error("ndb_top_chk: tvalid or PREADY high in reset");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !$isunknown(
      m_axis_tvalid
  ) && !$isunknown(
      pready
  ) && !$isunknown(
      irq
  ))
  else $error("ndb_top_chk: control output unknown");

  // Every AXI4 valid and ready output is low in reset
  a_axi_reset :
  assert property (@(posedge clk) !rst_sync_n |-> axi_handshake == '0)
  else $error("ndb_top_chk: AXI4 valid or ready output high in reset");

  // Reset stages
  // Every unit's copy of each reset is its source one clock later, so all
  // units act on a reset in the same clock. rst_n also clears the stages at
  // once, together with the synchronizer. The capture unit's soft reset may
  // stay on longer, until its AXI4 bursts are in.
  // The first clock has no past to compare with
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  a_reset_stage_latency :
  assert property (@(posedge clk) disable iff (!started) staged_rst_all == ($past(
      rst_sync_n
  ) && rst_sync_n) && staged_rst_any == ($past(
      rst_sync_n
  ) && rst_sync_n))
  else $error("ndb_top_chk: a unit's reset does not follow the synchronizer by one clock");

  a_soft_stage_latency :
  assert property (@(posedge clk) disable iff (!started || !rst_sync_n) staged_soft_all == $past(
      soft_rst_early
  ) && staged_soft_any == $past(
      soft_rst_early
  ))
  else $error("ndb_top_chk: a unit's soft reset does not follow the register file by one clock");

  a_capture_soft_stage_latency :
  assert property (@(posedge clk) disable iff (!started || !rst_sync_n) $past(
      soft_rst_early
  ) |-> capture_soft_rst)
  else $error("ndb_top_chk: capture soft reset missing a clock after the register file's");

  // Ports stay closed while the unit behind them is in reset
  a_ports_closed_in_unit_reset :
  assert property (@(posedge clk) (!regs_rst_n |-> !pready)
      and (!beam_out_rst_n |-> m_axis_tvalid == '0)
      and (!capture_rst_n |-> axi_handshake == '0))
  else $error("ndb_top_chk: a port is open while the unit behind it is in reset");

endmodule
