// Port protocol assertions for ndb_top, seen from the testbench
module ndb_tb_protocol #(
    parameter int unsigned NumBeam = 4,
    // tuser[6] flags an incomplete beat of a cascade chip, so only bit 7 is spare there
    parameter bit Cascade = 1'b0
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
    input logic                  rready,
    output int unsigned          failures
);

  localparam int unsigned SpareLsb = Cascade ? 7 : 6;

  // rst_n as sampled at the last four edges, newest in bit 0
  logic [3:0] rst_seen;
  logic       reset_window;

  initial failures = 0;

  always @(posedge clk) rst_seen <= {rst_seen[2:0], rst_n};

  // Outputs after an edge that saw rst_n low, and in the three clocks after
  // the release (two in the synchronizer, one in the reset stages), must be quiet
  assign reset_window = rst_seen != 4'b1111;

  quiet_in_reset :
  assert property (@(posedge clk) disable iff (!enable)
    reset_window |-> (tvalid == '0 && !pready && !awvalid && !wvalid && !arvalid && !bready && !rready))
  else begin
    failures++;
    ndb_tb_pkg::ndb_log::error("output active in reset");
  end

  // APB
  first_access_waits :
  assert property (@(posedge clk) disable iff (!enable || reset_window || !rst_n)
    (psel && !penable) |=> !pready)
  else begin
    failures++;
    ndb_tb_pkg::ndb_log::error("PREADY high in the first access clock");
  end

  // AXI4-Stream
  for (genvar b = 0; b < NumBeam; b++) begin : g_beam
    beat_held :
    assert property (@(posedge clk) disable iff (!enable || reset_window || !rst_n)
      (tvalid[b] && !tready[b]) |=> (tvalid[b] && $stable(
        tdata[64*b+:64]
    ) && $stable(
        tuser[8*b+:8]
    )))
    else begin
      failures++;
      ndb_tb_pkg::ndb_log::error($sformatf("beam %0d changed or dropped a beat before it was accepted",
                                           b));
    end

    tuser_spare :
    assert property (@(posedge clk) disable iff (!enable) tvalid[b] |-> tuser[8*b+7:8*b+SpareLsb] == '0)
    else begin
      failures++;
      ndb_tb_pkg::ndb_log::error($sformatf("beam %0d tuser[7:%0d] not zero", b, SpareLsb));
    end
  end

  // AXI4 master: valid holds with its payload until the handshake
  aw_held :
  assert property (@(posedge clk) disable iff (!enable || reset_window || !rst_n)
    (awvalid && !awready) |=> (awvalid && $stable(
      aw_payload
  )))
  else begin
    failures++;
    ndb_tb_pkg::ndb_log::error("AXI AW valid or payload changed before the handshake");
  end

  w_held :
  assert property (@(posedge clk) disable iff (!enable || reset_window || !rst_n)
    (wvalid && !wready) |=> (wvalid && $stable(
      w_payload
  )))
  else begin
    failures++;
    ndb_tb_pkg::ndb_log::error("AXI W valid or payload changed before the handshake");
  end

  ar_held :
  assert property (@(posedge clk) disable iff (!enable || reset_window || !rst_n)
    (arvalid && !arready) |=> (arvalid && $stable(
      ar_payload
  )))
  else begin
    failures++;
    ndb_tb_pkg::ndb_log::error("AXI AR valid or payload changed before the handshake");
  end

endmodule
