// Port protocol assertions for ndb_top, seen from the testbench
module ndb_tb_protocol #(
    parameter int unsigned NumBeam = 4
) (
    input logic                  clk,
    input logic                  enable,
    input logic                  rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  pready,
    input logic [   NumBeam-1:0] tvalid,
    input logic [   NumBeam-1:0] tready,
    input logic [NumBeam*64-1:0] tdata,
    input logic [ NumBeam*8-1:0] tuser,
    input logic                  awvalid,
    input logic                  awready,
    input logic [          92:0] aw_payload,
    input logic                  wvalid,
    input logic                  wready,
    input logic [         144:0] w_payload,
    input logic                  bready,
    input logic                  arvalid,
    input logic                  arready,
    input logic [          92:0] ar_payload,
    input logic                  rready
);

  // rst_n as sampled at the last three edges, newest in bit 0
  logic [2:0] rst_seen;
  logic       reset_window;

  always @(posedge clk) rst_seen <= {rst_seen[1:0], rst_n};

  // Outputs after an edge that saw rst_n low, or one of the synchronizer's
  // two clocks after it, must be quiet
  assign reset_window = rst_seen != 3'b111;

  quiet_in_reset :
  assert property (@(posedge clk) disable iff (!enable)
    reset_window |-> (tvalid == '0 && !pready && !awvalid && !wvalid && !arvalid && !bready && !rready))
  else ndb_tb_pkg::ndb_log::error("output active in reset");

  // APB
  first_access_waits :
  assert property (@(posedge clk) disable iff (!enable || reset_window || !rst_n)
    (psel && !penable) |=> !pready)
  else ndb_tb_pkg::ndb_log::error("PREADY high in the first access clock");

  // AXI4-Stream
  for (genvar b = 0; b < NumBeam; b++) begin : g_beam
    beat_held :
    assert property (@(posedge clk) disable iff (!enable || reset_window || !rst_n)
      (tvalid[b] && !tready[b]) |=> (tvalid[b] && $stable(
        tdata[64*b+:64]
    ) && $stable(
        tuser[8*b+:8]
    )))
    else
      ndb_tb_pkg::ndb_log::error($sformatf(
                                 "beam %0d changed or dropped a beat before it was accepted", b));

    tuser_spare :
    assert property (@(posedge clk) disable iff (!enable) tvalid[b] |-> tuser[8*b+6+:2] == 2'b00)
    else ndb_tb_pkg::ndb_log::error($sformatf("beam %0d tuser[7:6] not zero", b));
  end

  // AXI4 master: valid holds with its payload until the handshake
  aw_held :
  assert property (@(posedge clk) disable iff (!enable || reset_window || !rst_n)
    (awvalid && !awready) |=> (awvalid && $stable(
      aw_payload
  )))
  else ndb_tb_pkg::ndb_log::error("AXI AW valid or payload changed before the handshake");

  w_held :
  assert property (@(posedge clk) disable iff (!enable || reset_window || !rst_n)
    (wvalid && !wready) |=> (wvalid && $stable(
      w_payload
  )))
  else ndb_tb_pkg::ndb_log::error("AXI W valid or payload changed before the handshake");

  ar_held :
  assert property (@(posedge clk) disable iff (!enable || reset_window || !rst_n)
    (arvalid && !arready) |=> (arvalid && $stable(
      ar_payload
  )))
  else ndb_tb_pkg::ndb_log::error("AXI AR valid or payload changed before the handshake");

endmodule
