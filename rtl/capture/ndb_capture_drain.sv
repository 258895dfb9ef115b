// Drain column supply for the capture AXI master
//
// One column read gives two 128-bit beats, low half first. The head register
// sends them and a second register takes the column read ahead, so beats stay
// back to back on W even when W stalls. A column is read only when a place is
// free for it in the clock its data arrives.
module ndb_capture_drain #(
    parameter  int unsigned PtrWidth  = 13,
    localparam int unsigned ColWidth  = 256,
    localparam int unsigned BeatWidth = 128
) (
    input logic clk,
    input logic rst_n,

    input  logic                run,      // low empties the supply
    input  logic                start,    // one clock, restart at column 0
    input  logic [PtrWidth-1:0] total,    // columns to send
    output logic                fetch,    // read column ptr in this clock
    output logic [PtrWidth-1:0] ptr,
    output logic                arrived,  // column holds the read data
    input  logic [ColWidth-1:0] column,
    output logic                read_all, // every column read and arrived

    output logic [BeatWidth-1:0] beat_data,
    output logic                 beat_valid,
    input  logic                 beat_ready
);

  logic [PtrWidth-1:0] ptr_q;
  logic                fetch_q;
  logic [ColWidth-1:0] head_q;
  logic [ColWidth-1:0] ahead_q;
  logic                head_valid_q;
  logic                ahead_valid_q;
  logic                half_q;
  logic                take;
  logic                pop;

  assign take = beat_valid && beat_ready;
  assign pop = take && half_q;
  assign fetch = run && (ptr_q != total) && (!(head_valid_q && (ahead_valid_q || fetch_q)) || pop);
  assign ptr = ptr_q;
  assign arrived = fetch_q;
  assign read_all = (ptr_q == total) && !fetch_q;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      ptr_q <= '0;
    end else if (fetch) begin
      ptr_q <= ptr_q + 1'b1;
    end
  end

  // Head and read-ahead places
  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      fetch_q       <= 1'b0;
      head_valid_q  <= 1'b0;
      ahead_valid_q <= 1'b0;
      half_q        <= 1'b0;
    end else begin
      fetch_q <= fetch;
      if (take) begin
        half_q <= !half_q;
      end
      if (pop) begin
        head_valid_q  <= ahead_valid_q || fetch_q;
        ahead_valid_q <= ahead_valid_q && fetch_q;
      end else if (fetch_q) begin
        head_valid_q  <= 1'b1;
        ahead_valid_q <= head_valid_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      head_q <= ahead_valid_q ? ahead_q : column;
    end else if (fetch_q && !head_valid_q) begin
      head_q <= column;
    end
    if (fetch_q && (pop ? ahead_valid_q : head_valid_q)) begin
      ahead_q <= column;
    end
  end

  assign beat_valid = run && head_valid_q;
  assign beat_data  = half_q ? head_q[BeatWidth+:BeatWidth] : head_q[0+:BeatWidth];

endmodule
