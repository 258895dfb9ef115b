// Checks on the ports of ndb_top: AXI4-Stream beats, reset, AXI4 master in reset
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
    input logic [           AxiBits-1:0] axi_handshake
);

  localparam int unsigned TuserSpare = TuserWidth - TuserOverrange - SamplesPerClk - 1;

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
        |-> m_axis_tuser[b*TuserWidth+TuserOverrange+SamplesPerClk+1+:TuserSpare] == '0)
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

endmodule
