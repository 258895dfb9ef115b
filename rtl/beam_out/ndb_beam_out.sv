// AXI4-Stream beam outputs with one holding register per beam.
//
// The datapath never stalls, so each valid combiner beat either loads the
// holding register (empty, or its beat is accepted in this clock) or is dropped
// and counted. A held beat stays put until accepted, also through a soft
// reset, during which no new beat is loaded.
module ndb_beam_out
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned NumBeam = 4
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          soft_rst,
           ndb_beam_if.sink                               in,
    output logic            [        NumBeam*64-1:0]      m_axis_tdata,
    output logic            [           NumBeam-1:0]      m_axis_tvalid,
    input  logic            [           NumBeam-1:0]      m_axis_tready,
    output logic            [NumBeam*TuserWidth-1:0]      m_axis_tuser,
    output logic            [           NumBeam-1:0]      drop,
    output logic            [           NumBeam-1:0][1:0] saturated
);

  localparam int unsigned BeatWidth = SamplesPerClk * 2 * BeamWidth;
  localparam int unsigned TuserPadWidth = TuserWidth - TuserIncomplete - 1;

  logic                                                   offer;
  logic [NumBeam-1:0]                                     accepted;
  logic [NumBeam-1:0]                                     load;
  logic [NumBeam-1:0]                                     valid_q;
  logic [NumBeam-1:0][SamplesPerClk-1:0][2*BeamWidth-1:0] data_q;
  logic [NumBeam-1:0][   TuserWidth-1:0]                  user_q;
  logic [NumBeam-1:0][   TuserWidth-1:0]                  user_in;

  assign offer = in.valid && !soft_rst;

  for (genvar b = 0; b < NumBeam; b++) begin : g_beam
    assign accepted[b] = valid_q[b] && m_axis_tready[b];
    assign load[b] = offer && (!valid_q[b] || m_axis_tready[b]);
    assign user_in[b] = {
      TuserPadWidth'(0), in.incomplete, in.overrange, in.new_bank[b], in.saturated[b]
    };

    assign m_axis_tdata[b*BeatWidth+:BeatWidth] = {data_q[b][1], data_q[b][0]};
    assign m_axis_tuser[b*TuserWidth+:TuserWidth] = user_q[b];
  end

  // Holding registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBeam; b++) begin
        if (load[b]) begin
          valid_q[b] <= 1'b1;
        end else if (accepted[b]) begin
          valid_q[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < NumBeam; b++) begin
      if (load[b]) begin
        data_q[b] <= in.data[b];
        user_q[b] <= user_in[b];
      end
    end
  end

  // tvalid is forced low as soon as the synchronized reset asserts, before
  // the first clock edge of the reset can clear the flop.
  assign m_axis_tvalid = valid_q & {NumBeam{rst_n}};

  // Drop and saturation reports, one clock late
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop      <= '0;
      saturated <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBeam; b++) begin
        drop[b]      <= offer && valid_q[b] && !m_axis_tready[b];
        saturated[b] <= offer ? in.saturated[b] : 2'b00;
      end
    end
  end

endmodule
