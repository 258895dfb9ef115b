// Alignment delay of the local partial stream. Every beat of the combiner is
// written into a 128-deep two-port RAM on every clock and read back CAS_LAG
// clocks later, so the beat reaches the adder exactly CAS_LAG + 4 clocks after
// it left the combiner. The sideband of each beat sits in a flop array beside
// the RAM and is cleared as it is read, so the array holds only beats in
// flight, and a soft reset clears it. A lag of zero would read the word being
// written, so it takes a bypass register.
module ndb_cascade_delay
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned NumBeam = 4
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic enable,
    input logic [LagWidth-1:0] lag,
    ndb_part_if.sink in,
    output logic out_valid,
    output index_t out_index,
    output logic out_frame,
    output logic [NumBeam-1:0][SamplesPerClk-1:0][1:0][LinkWidth-1:0] out_data,
    output logic [NumBeam-1:0][SamplesPerClk-1:0] out_new_bank,
    output logic [SamplesPerClk-1:0] out_overrange,
    output logic [SamplesPerClk-1:0] out_ev_capture,
    output logic [NumBeam-1:0] flushed_new_bank
);

  localparam int unsigned Depth = 2 ** LagWidth;
  localparam int unsigned DataWidth = NumBeam * SamplesPerClk * 2 * LinkWidth;
  localparam int unsigned FixedDelay = 4;

  typedef struct packed {
    logic valid;
    logic frame;
    logic [NumBeam-1:0][SamplesPerClk-1:0] new_bank;
    logic [SamplesPerClk-1:0] overrange;
    logic [SamplesPerClk-1:0] ev_capture;
  } side_t;

  // Write pipeline
  side_t                 side_in;
  side_t                 side_w1_q;
  side_t                 side_w2_q;
  logic  [DataWidth-1:0] data_w1_q;
  logic  [DataWidth-1:0] data_w2_q;

  always_comb begin
    side_in.valid      = in.valid && enable;
    side_in.frame      = in.frame && enable;
    side_in.new_bank   = enable ? in.new_bank : '0;
    side_in.overrange  = enable ? in.overrange : '0;
    side_in.ev_capture = enable ? in.ev_capture : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      side_w1_q <= '0;
      side_w2_q <= '0;
    end else begin
      side_w1_q <= side_in;
      side_w2_q <= side_w1_q;
    end
  end

  always_ff @(posedge clk) begin
    data_w1_q <= in.data;
    data_w2_q <= data_w1_q;
  end

  // Addresses, the read trails the write by the lag
  logic [LagWidth-1:0] write_addr_q;
  logic [LagWidth-1:0] read_addr;
  logic                lag_zero;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_addr_q <= '0;
    end else if (enable) begin
      write_addr_q <= write_addr_q + 1'b1;
    end
  end

  assign read_addr = write_addr_q - lag;
  assign lag_zero  = lag == '0;

  // Data RAM
  logic [DataWidth-1:0] ram_rdata;

  ndb_ram_2p #(
      .Depth(Depth),
      .Width(DataWidth)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (enable),
      .waddr(write_addr_q),
      .wdata(data_w2_q),
      .re   (enable && !lag_zero),
      .raddr(read_addr),
      .rdata(ram_rdata)
  );

  // Sideband array and read registers
  side_t [Depth-1:0] side_mem_q;
  side_t             side_rd_q;
  side_t             side_out_q;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      side_mem_q <= '0;
      side_rd_q  <= '0;
      side_out_q <= '0;
    end else begin
      if (lag_zero) begin
        side_rd_q <= side_w2_q;
      end else begin
        side_mem_q[read_addr] <= '0;
        side_mem_q[write_addr_q] <= side_w2_q;
        side_rd_q <= side_mem_q[read_addr];
      end
      side_out_q <= side_rd_q;
    end
  end

  // Data output register, with a bypass for a lag of zero
  logic [DataWidth-1:0] data_bypass_q;
  logic [DataWidth-1:0] data_out_q;

  always_ff @(posedge clk) begin
    data_bypass_q <= data_w2_q;
    data_out_q    <= lag_zero ? data_bypass_q : ram_rdata;
  end

  // Delayed beat. The index runs on every clock, so it is the index now at the
  // combiner output less the delay, subtracted in halves over two clocks.
  localparam int unsigned Half = IndexWidth / 2;

  logic   [LagWidth+1:0] back;
  logic   [      Half:0] index_lo_q;
  logic   [    Half-1:0] index_hi_q;
  index_t                index_q;

  assign back = {1'b0, lag, 1'b0} + (LagWidth + 2)'(2 * FixedDelay - 2 * 2);

  always_ff @(posedge clk) begin
    index_lo_q <= {1'b0, in.index[Half-1:0]} - (Half + 1)'(back);
    index_hi_q <= in.index[IndexWidth-1:Half];
    index_q    <= {index_hi_q - Half'(index_lo_q[Half]), index_lo_q[Half-1:0]};
  end

  assign out_valid      = side_out_q.valid;
  assign out_frame      = side_out_q.frame;
  assign out_index      = index_q;
  assign out_data       = data_out_q;
  assign out_new_bank   = side_out_q.new_bank;
  assign out_overrange  = side_out_q.overrange;
  assign out_ev_capture = side_out_q.ev_capture;

  // New-bank flags that a soft reset flushes now
  always_comb begin
    for (int b = 0; b < NumBeam; b++) begin
      flushed_new_bank[b] = |side_w1_q.new_bank[b] || |side_w2_q.new_bank[b] ||
          |side_rd_q.new_bank[b] || |side_out_q.new_bank[b];
      for (int k = 0; k < Depth; k++) begin
        flushed_new_bank[b] = flushed_new_bank[b] || |side_mem_q[k].new_bank[b];
      end
    end
  end

endmodule
