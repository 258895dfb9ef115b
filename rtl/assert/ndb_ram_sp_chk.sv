// Checks on the ports of ndb_ram_sp
module ndb_ram_sp_chk #(
    parameter int unsigned Depth = 256,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 en,
    input logic                 we,
    input logic [AddrWidth-1:0] addr
);

  // Control known whenever the RAM is enabled
  a_we_known :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> !$isunknown(we))
  else $error("ndb_ram_sp_chk: we unknown with en");

  a_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> !$isunknown(addr))
  else $error("ndb_ram_sp_chk: addr unknown with en");

  // Address in range
  a_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> (32'(addr) < Depth))
  else $error("ndb_ram_sp_chk: addr %0d beyond depth %0d", addr, Depth);

  // Port activity
  c_read :
  cover property (@(posedge clk) en && !we);

  c_write :
  cover property (@(posedge clk) en && we);

  c_read_after_write :
  cover property (@(posedge clk) en && we ##1 en && !we && $stable(addr));

endmodule
