// Checks on the ports of ndb_ram_cols
module ndb_ram_cols_chk #(
    parameter  int unsigned Depth     = 256,
    parameter  int unsigned Cols      = 16,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [Cols-1:0]                re,
    input logic [Cols-1:0]                we,
    input logic [Cols-1:0][AddrWidth-1:0] addr
);

  for (genvar col = 0; col < Cols; col++) begin : g_col
    // One access per macro and clock
    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) !(re[col] && we[col]))
    else $error("ndb_ram_cols_chk: column %0d read and written in one clock", col);

    a_enable_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({re[col], we[col]}))
    else $error("ndb_ram_cols_chk: column %0d enable unknown", col);

    a_addr_known :
    assert property (@(posedge clk) disable iff (!rst_n) re[col] || we[col] |-> !$isunknown(
        addr[col]
    ))
    else $error("ndb_ram_cols_chk: column %0d address unknown with an enable", col);

    a_addr_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        re[col] || we[col] |-> (32'(addr[col]) < Depth))
    else $error("ndb_ram_cols_chk: column %0d address %0d beyond depth %0d", col, addr[col], Depth);
  end

  // Port activity
  c_read :
  cover property (@(posedge clk) |re);

  c_write :
  cover property (@(posedge clk) |we);

  c_write_several :
  cover property (@(posedge clk) $countones(we) > 1);

  c_read_several :
  cover property (@(posedge clk) $countones(re) > 1);

endmodule
