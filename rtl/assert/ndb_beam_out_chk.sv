// Checks on ndb_beam_out: holding-register rule, drops, soft reset
module ndb_beam_out_chk
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter  int unsigned NumBeam   = 4,
    localparam int unsigned BeatWidth = SamplesPerClk * 2 * BeamWidth
) (
    input logic                                                              clk,
    input logic                                                              rst_n,
    input logic                                                              soft_rst,
    input logic                                                              in_valid,
    input logic [           NumBeam-1:0][SamplesPerClk-1:0][2*BeamWidth-1:0] in_data,
    input logic [           NumBeam-1:0][SamplesPerClk-1:0]                  in_saturated,
    input logic                                                              in_incomplete,
    input logic [ NumBeam*BeatWidth-1:0]                                     m_axis_tdata,
    input logic [           NumBeam-1:0]                                     m_axis_tvalid,
    input logic [           NumBeam-1:0]                                     m_axis_tready,
    input logic [NumBeam*TuserWidth-1:0]                                     m_axis_tuser,
    input logic [           NumBeam-1:0]                                     drop,
    input logic [           NumBeam-1:0][SamplesPerClk-1:0]                  saturated
);

  // Properties index the port vectors directly. In version 5.052 Verilator
  // mixes up generate-local nets between loop instances inside |=> and $past.
  logic offered;

  assign offered = in_valid && !soft_rst;

  for (genvar b = 0; b < NumBeam; b++) begin : g_beam
    // AXI4-Stream: a beat is held unchanged until accepted
    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid[b] && !m_axis_tready[b]
        |=> m_axis_tvalid[b] && $stable(
        m_axis_tdata[b*BeatWidth+:BeatWidth]
    ) && $stable(
        m_axis_tuser[b*TuserWidth+:TuserWidth]
    ))
    else $error("ndb_beam_out_chk: beam %0d beat changed or dropped before acceptance", b);

    // Offered beat loads when the register is free
    a_load :
    assert property (@(posedge clk) disable iff (!rst_n)
        offered && (!m_axis_tvalid[b] || m_axis_tready[b])
        |=> m_axis_tvalid[b]
        && m_axis_tdata[b*BeatWidth+:BeatWidth] == $past(
        {in_data[b][1], in_data[b][0]}
    ))
    else $error("ndb_beam_out_chk: beam %0d offered beat not loaded", b);

    // Cascade-incomplete bit follows the offered beat, the pad bits stay low
    a_incomplete :
    assert property (@(posedge clk) disable iff (!rst_n)
        offered && (!m_axis_tvalid[b] || m_axis_tready[b])
        |=> m_axis_tuser[b*TuserWidth+TuserIncomplete] == $past(
        in_incomplete
    ))
    else $error("ndb_beam_out_chk: beam %0d cascade-incomplete bit wrong", b);

    a_tuser_pad :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid[b] |-> m_axis_tuser[b*TuserWidth+TuserIncomplete+1+:TuserWidth-TuserIncomplete-1]
        == '0)
    else $error("ndb_beam_out_chk: beam %0d tuser pad bits set", b);

    a_empty_after_accept :
    assert property (@(posedge clk) disable iff (!rst_n)
        !offered && m_axis_tvalid[b] && m_axis_tready[b] |=> !m_axis_tvalid[b])
    else $error("ndb_beam_out_chk: beam %0d beat repeated after acceptance", b);

    // No new beat during soft reset
    a_soft_reset :
    assert property (@(posedge clk) disable iff (!rst_n)
        soft_rst && !(m_axis_tvalid[b] && !m_axis_tready[b]) |=> !m_axis_tvalid[b])
    else $error("ndb_beam_out_chk: beam %0d took a beat in soft reset", b);

    // Drop and saturation reports, one clock after the beat
    a_drop :
    assert property (@(posedge clk) disable iff (!rst_n)
        offered && m_axis_tvalid[b] && !m_axis_tready[b] |=> drop[b])
    else $error("ndb_beam_out_chk: beam %0d drop not reported", b);

    a_no_drop :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(offered && m_axis_tvalid[b] && !m_axis_tready[b]) |=> !drop[b])
    else $error("ndb_beam_out_chk: beam %0d drop reported for a loaded beat", b);

    a_saturated :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> saturated[b] == $past(
        offered ? in_saturated[b] : '0
    ))
    else $error("ndb_beam_out_chk: beam %0d saturation report wrong", b);

    c_drop :
    cover property (@(posedge clk) disable iff (!rst_n) drop[b]);

    c_held_through_soft_reset :
    cover property (@(posedge clk) disable iff (!rst_n)
        soft_rst && m_axis_tvalid[b] && !m_axis_tready[b]);
  end

  a_reset :
  assert property (@(posedge clk) !rst_n |-> m_axis_tvalid == '0)
  else $error("ndb_beam_out_chk: tvalid high in reset");

endmodule
