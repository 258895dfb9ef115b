// Checks on one ingest lane FIFO
module ndb_ingest_lane_chk #(
    parameter int unsigned Depth = 16
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic write,
    input logic read,
    input logic active,
    input logic started
);

  localparam int unsigned LevelWidth = $clog2(Depth + 2);

  // Occupancy from the FIFO's own write and read strobes
  logic [LevelWidth-1:0] level;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      level <= '0;
    end else begin
      level <= level + LevelWidth'(write) - LevelWidth'(read);
    end
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      write && !read |-> 32'(level) < Depth)
  else $error("ndb_ingest_lane_chk: write into a full FIFO");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush) read |-> level != '0)
  else $error("ndb_ingest_lane_chk: read from an empty FIFO");

  // Released lanes write and read every clock, so the level holds
  a_steady :
  assert property (@(posedge clk) disable iff (!rst_n || flush) active |-> write && read)
  else $error("ndb_ingest_lane_chk: released lane missed a write or read");

  a_started_before_read :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> started)
  else $error("ndb_ingest_lane_chk: lane read before it started");

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) 32'(level) == Depth);

endmodule
