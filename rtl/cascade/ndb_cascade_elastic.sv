// Elastic buffer of upstream partials. A beat is stored in the slot picked by
// the low bits of its local beat number, with the bits above as a tag, and
// waits there until the delayed local beat of the same number reads the slot.
// The slot is read and cleared on every clock, so an entry lives for at most
// Depth clocks and a beat that came too early or too late fails the tag.
module ndb_cascade_elastic
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned NumBeam = 4,
    parameter int unsigned Depth = 8,
    parameter int unsigned KeyWidth = 7,
    localparam int unsigned SlotWidth = $clog2(Depth)
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic                                                       soft_rst,
    input  logic                                                       write,
    input  logic [KeyWidth-1:0]                                        write_key,
    input  logic [ NumBeam-1:0][SamplesPerClk-1:0][1:0][LinkWidth-1:0] write_data,
    input  logic [KeyWidth-1:0]                                        read_key,
    output logic                                                       read_hit,
    output logic [ NumBeam-1:0][SamplesPerClk-1:0][1:0][LinkWidth-1:0] read_data
);

  localparam int unsigned TagWidth = KeyWidth - SlotWidth;
  localparam int unsigned DataWidth = NumBeam * SamplesPerClk * 2 * LinkWidth;

  logic [SlotWidth-1:0] write_slot;
  logic [SlotWidth-1:0] read_slot;

  assign write_slot = write_key[SlotWidth-1:0];
  assign read_slot  = read_key[SlotWidth-1:0];

  // Slot state
  logic [Depth-1:0]                full_q;
  logic [Depth-1:0][ TagWidth-1:0] tag_q;
  logic [Depth-1:0][DataWidth-1:0] data_q;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      full_q <= '0;
      tag_q  <= '0;
    end else begin
      full_q[read_slot] <= 1'b0;
      if (write) begin
        full_q[write_slot] <= 1'b1;
        tag_q[write_slot]  <= write_key[KeyWidth-1:SlotWidth];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      data_q[write_slot] <= write_data;
    end
  end

  // Read
  assign read_hit  = full_q[read_slot] && tag_q[read_slot] == read_key[KeyWidth-1:SlotWidth];
  assign read_data = data_q[read_slot];

endmodule
