// Single-port RAM, one clock read latency, no write mask
//
// Arrays of up to FlopMaxBits are a flop array. Larger ones are tiled from
// 256x256 macros over width and depth, with the row select registered beside
// the macro output. Read data is valid in the clock after a read (en and not
// we) and undefined after any other clock.
module ndb_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 en,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    Width-1:0] wdata,
    output logic [    Width-1:0] rdata
);

  // No access while in reset, so random control state before the first
  // clock edge of a reset cannot write over memory that reset must keep.
  logic access;
  assign access = en && rst_n;

  localparam int unsigned Bits = Depth * Width;
  localparam int unsigned FlopMaxBits = 4096;

  // Macro geometry
  localparam int unsigned TileDepth = 256;
  localparam int unsigned TileWidth = 256;
  localparam int unsigned TileAddrWidth = 8;
  localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned PadWidth = Cols * TileWidth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

  if (Bits <= FlopMaxBits) begin : g_flop
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (access) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end

  end else begin : g_macro
    logic [TileAddrWidth+RowWidth-1:0] wide_addr;
    logic [TileAddrWidth-1:0] tile_addr;
    logic [RowWidth-1:0] row_sel;
    logic [PadWidth-1:0] tile_wdata;
    logic [Rows-1:0] row_en;
    logic [Rows-1:0][PadWidth-1:0] row_rdata;
    logic [PadWidth-1:0] mux_rdata;

    // Address split and write data padding
    always_comb begin
      wide_addr = '0;
      wide_addr[AddrWidth-1:0] = addr;
      tile_wdata = '0;
      tile_wdata[Width-1:0] = wdata;
    end

    assign tile_addr = wide_addr[TileAddrWidth-1:0];
    assign row_sel   = wide_addr[TileAddrWidth+:RowWidth];

    for (genvar row = 0; row < Rows; row++) begin : g_row
      localparam logic [RowWidth-1:0] RowIndex = RowWidth'(row);

      assign row_en[row] = access && (row_sel == RowIndex);

      for (genvar col = 0; col < Cols; col++) begin : g_col
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (row_en[row]),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata[col*TileWidth+:TileWidth]),
            .rd_out (row_rdata[row][col*TileWidth+:TileWidth])
        );
      end
    end

    // Read mux, select taken with the macro read
    if (Rows > 1) begin : g_mux
      logic [RowWidth-1:0] row_sel_q;

      always_ff @(posedge clk) begin
        if (access) begin
          row_sel_q <= row_sel;
        end
      end

      assign mux_rdata = row_rdata[row_sel_q];
    end else begin : g_no_mux
      logic unused_row_sel;

      assign unused_row_sel = row_sel[0];
      assign mux_rdata = row_rdata[0];
    end

    assign rdata = mux_rdata[Width-1:0];

    if (PadWidth > Width) begin : g_pad
      logic unused_pad;

      assign unused_pad = ^mux_rdata[PadWidth-1:Width];
    end
  end

endmodule
