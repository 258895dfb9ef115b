// Single-port RAM of 256-bit columns, one 256x256 macro per column
//
// Every column has its own read enable, write enable and address, so one
// clock can read or write any set of columns, each at its own row. A column
// takes one access per clock. Read data is valid in the clock after a read of
// that column and undefined after any other clock. There is no write mask.
module ndb_ram_cols #(
    parameter  int unsigned Depth     = 256,
    parameter  int unsigned Cols      = 16,
    localparam int unsigned ColWidth  = 256,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic [Cols-1:0]                re,
    input  logic [Cols-1:0]                we,
    input  logic [Cols-1:0][AddrWidth-1:0] addr,
    input  logic [Cols-1:0][ ColWidth-1:0] wdata,
    output logic [Cols-1:0][ ColWidth-1:0] rdata
);

  localparam int unsigned MacroDepth = 256;
  localparam int unsigned MacroAddrWidth = 8;

  if (Depth > MacroDepth) begin : g_depth_check
    $error("ndb_ram_cols: depth %0d exceeds one macro", Depth);
  end

  for (genvar col = 0; col < Cols; col++) begin : g_col
    logic                      access;
    logic [MacroAddrWidth-1:0] macro_addr;

    // No access while in reset, so random control state before the first
    // clock edge of a reset cannot write over memory that reset must keep.
    assign access = (re[col] || we[col]) && rst_n;
    assign macro_addr = MacroAddrWidth'(addr[col]);

    fakeram7_256x256 u_macro (
        .clk    (clk),
        .ce_in  (access),
        .we_in  (we[col]),
        .addr_in(macro_addr),
        .wd_in  (wdata[col]),
        .rd_out (rdata[col])
    );
  end

endmodule
