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
    input logic                          draining,
    input logic [ NumBeam*BeatWidth-1:0] m_axis_tdata,
    input logic [           NumBeam-1:0] m_axis_tvalid,
    input logic [           NumBeam-1:0] m_axis_tready,
    input logic [NumBeam*TuserWidth-1:0] m_axis_tuser,
    input logic                          pready,
    input logic                          irq,
    input logic [           AxiBits-1:0] axi_handshake
);

  // A soft reset closes the beam outputs for the combiner latency at most
  localparam int unsigned DrainLimit = 64;
  localparam int unsigned TuserSpare = TuserWidth - TuserOverrange - SamplesPerClk;

  logic [7:0] drain_clocks;

  always_ff @(posedge clk) begin
    if (!rst_sync_n || soft_rst || !draining) begin
      drain_clocks <= '0;
    end else if (drain_clocks != '1) begin
      drain_clocks <= drain_clocks + 8'd1;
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

  // Beam outputs reopen after a soft reset
  a_drain_bounded :
  assert property (@(posedge clk) disable iff (!rst_sync_n) 32'(drain_clocks) < DrainLimit)
  else $error("ndb_top_chk: beam outputs still closed %0d clocks after soft reset", DrainLimit);

  // Every AXI4 valid and ready output is low in reset
  a_axi_reset :
  assert property (@(posedge clk) !rst_sync_n |-> axi_handshake == '0)
  else $error("ndb_top_chk: AXI4 valid or ready output high in reset");

  c_soft_reset_drain :
  cover property (@(posedge clk) disable iff (!rst_sync_n) !soft_rst && draining);

endmodule
