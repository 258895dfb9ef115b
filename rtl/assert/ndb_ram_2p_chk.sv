// Checks on the ports of ndb_ram_2p
module ndb_ram_2p_chk #(
    parameter int unsigned Depth = 128,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 we,
    input logic [AddrWidth-1:0] waddr,
    input logic                 re,
    input logic [AddrWidth-1:0] raddr
);

  // Enables always known, addresses known and in range when used
  a_enables_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({we, re}))
  else $error("ndb_ram_2p_chk: enables unknown");

  a_waddr_known :
  assert property (@(posedge clk) disable iff (!rst_n) we |-> !$isunknown(waddr))
  else $error("ndb_ram_2p_chk: waddr unknown with we");

  a_raddr_known :
  assert property (@(posedge clk) disable iff (!rst_n) re |-> !$isunknown(raddr))
  else $error("ndb_ram_2p_chk: raddr unknown with re");

  a_waddr_range :
  assert property (@(posedge clk) disable iff (!rst_n) we |-> (32'(waddr) < Depth))
  else $error("ndb_ram_2p_chk: waddr %0d beyond depth %0d", waddr, Depth);

  a_raddr_range :
  assert property (@(posedge clk) disable iff (!rst_n) re |-> (32'(raddr) < Depth))
  else $error("ndb_ram_2p_chk: raddr %0d beyond depth %0d", raddr, Depth);

  // The macro returns undefined data for a read of the word being written
  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !(we && re && waddr == raddr))
  else $error("ndb_ram_2p_chk: read and write of address %0d in one clock", raddr);

  // Port activity
  c_write_and_read :
  cover property (@(posedge clk) we && re);

  c_read_after_write :
  cover property (@(posedge clk) we ##1 re && raddr == $past(waddr));

endmodule
