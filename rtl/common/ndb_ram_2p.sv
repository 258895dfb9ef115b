// Two-port RAM, one write and one read port on one clock, one clock read
// latency, no write mask
//
// Arrays of up to FlopMaxBits are a flop array. Larger ones are tiled from
// 128x64 register-file macros over width and depth, with the row select
// registered beside the macro output. Read data is valid in the clock after a
// read and undefined after any other clock, and a read of the address written
// in the same clock returns undefined data.
module ndb_ram_2p #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 we,
    input  logic [AddrWidth-1:0] waddr,
    input  logic [    Width-1:0] wdata,
    input  logic                 re,
    input  logic [AddrWidth-1:0] raddr,
    output logic [    Width-1:0] rdata
);

  // No write while in reset, so random control state before the first clock
  // edge of a reset cannot write over memory
  logic write;
  logic read;

  assign write = we && rst_n;
  assign read  = re && rst_n;

  localparam int unsigned Bits = Depth * Width;
  localparam int unsigned FlopMaxBits = 4096;

  // Macro geometry
  localparam int unsigned TileDepth = 128;
  localparam int unsigned TileWidth = 64;
  localparam int unsigned TileAddrWidth = 7;
  localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned PadWidth = Cols * TileWidth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

  if (Bits <= FlopMaxBits) begin : g_flop
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (write) begin
        mem[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (read) begin
        rdata <= mem[raddr];
      end
    end

  end else begin : g_macro
    logic [TileAddrWidth+RowWidth-1:0] wide_waddr;
    logic [TileAddrWidth+RowWidth-1:0] wide_raddr;
    logic [RowWidth-1:0] wrow_sel;
    logic [RowWidth-1:0] rrow_sel;
    logic [PadWidth-1:0] tile_wdata;
    logic [Rows-1:0] row_we;
    logic [Rows-1:0] row_re;
    logic [Rows-1:0][PadWidth-1:0] row_rdata;
    logic [PadWidth-1:0] mux_rdata;

    // Address split and write data padding
    always_comb begin
      wide_waddr = '0;
      wide_waddr[AddrWidth-1:0] = waddr;
      wide_raddr = '0;
      wide_raddr[AddrWidth-1:0] = raddr;
      tile_wdata = '0;
      tile_wdata[Width-1:0] = wdata;
    end

    assign wrow_sel = wide_waddr[TileAddrWidth+:RowWidth];
    assign rrow_sel = wide_raddr[TileAddrWidth+:RowWidth];

    for (genvar row = 0; row < Rows; row++) begin : g_row
      localparam logic [RowWidth-1:0] RowIndex = RowWidth'(row);

      assign row_we[row] = write && (wrow_sel == RowIndex);
      assign row_re[row] = read && (rrow_sel == RowIndex);

      for (genvar col = 0; col < Cols; col++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (row_re[row]),
            .raddr_in (wide_raddr[TileAddrWidth-1:0]),
            .rdata_out(row_rdata[row][col*TileWidth+:TileWidth]),
            .wclk     (clk),
            .wen_in   (row_we[row]),
            .waddr_in (wide_waddr[TileAddrWidth-1:0]),
            .wdata_in (tile_wdata[col*TileWidth+:TileWidth]),
            .wmask_in ({TileWidth{1'b1}})
        );
      end
    end

    // Read mux, select taken with the macro read
    if (Rows > 1) begin : g_mux
      logic [RowWidth-1:0] rrow_sel_q;

      always_ff @(posedge clk) begin
        if (read) begin
          rrow_sel_q <= rrow_sel;
        end
      end

      assign mux_rdata = row_rdata[rrow_sel_q];
    end else begin : g_no_mux
      logic unused_row_sel;

      assign unused_row_sel = ^{wrow_sel, rrow_sel};
      assign mux_rdata = row_rdata[0];
    end

    assign rdata = mux_rdata[Width-1:0];

    if (PadWidth > Width) begin : g_pad
      logic unused_pad;

      assign unused_pad = ^mux_rdata[PadWidth-1:Width];
    end
  end

endmodule
