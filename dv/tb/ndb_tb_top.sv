// Narmada-DBF top-level testbench
module ndb_tb_top #(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4,
    parameter int unsigned CapRows = 256
);
  import ndb_tb_pkg::*;

  timeunit 1ps; timeprecision 1ps;

  // 368.64 MHz
  localparam int HalfPeriod = 1356;

  // A declaration initializer rather than an initial assignment, because the
  // X-initial value of clk could be 1, and its fall at time 0 would then add
  // a clock to the test for some seeds
  logic clk = 1'b0;
  logic checks_on;

  initial begin
    checks_on = 1'b0;
    #(20 * HalfPeriod) checks_on = 1'b1;
  end

  always #HalfPeriod clk = ~clk;

  ndb_lane_tb_if lane_if (.clk(clk));
  ndb_axis_tb_if axis_if (.clk(clk));
  ndb_apb_tb_if apb_if (.clk(clk));
  ndb_axi_tb_if axi_if (.clk(clk));

  // Ports at the build's own sizes
  logic [NumBeam*64-1:0] m_axis_tdata;
  logic [   NumBeam-1:0] m_axis_tvalid;
  logic [ NumBeam*8-1:0] m_axis_tuser;

  assign axis_if.tdata  = 256'(m_axis_tdata);
  assign axis_if.tvalid = 4'(m_axis_tvalid);
  assign axis_if.tuser  = 32'(m_axis_tuser);

  ndb_top #(
      .NumElem(NumElem),
      .NumBeam(NumBeam),
      .CapRows(CapRows)
  ) u_dut (
      .clk          (clk),
      .rst_n        (lane_if.rst_n),
      .lane_data    (lane_if.lane_data[NumElem*48-1:0]),
      .lane_valid   (lane_if.lane_valid[NumElem-1:0]),
      .lane_marker  (lane_if.lane_marker[NumElem-1:0]),
      .frame_pulse  (lane_if.frame_pulse),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(axis_if.tready[NumBeam-1:0]),
      .m_axis_tuser (m_axis_tuser),
      .paddr        (apb_if.paddr),
      .psel         (apb_if.psel),
      .penable      (apb_if.penable),
      .pwrite       (apb_if.pwrite),
      .pwdata       (apb_if.pwdata),
      .pstrb        (apb_if.pstrb),
      .pprot        (apb_if.pprot),
      .prdata       (apb_if.prdata),
      .pready       (apb_if.pready),
      .pslverr      (apb_if.pslverr),
      .m_axi_awid   (axi_if.awid),
      .m_axi_awaddr (axi_if.awaddr),
      .m_axi_awlen  (axi_if.awlen),
      .m_axi_awsize (axi_if.awsize),
      .m_axi_awburst(axi_if.awburst),
      .m_axi_awlock (axi_if.awlock),
      .m_axi_awcache(axi_if.awcache),
      .m_axi_awprot (axi_if.awprot),
      .m_axi_awqos  (axi_if.awqos),
      .m_axi_awvalid(axi_if.awvalid),
      .m_axi_awready(axi_if.awready),
      .m_axi_wdata  (axi_if.wdata),
      .m_axi_wstrb  (axi_if.wstrb),
      .m_axi_wlast  (axi_if.wlast),
      .m_axi_wvalid (axi_if.wvalid),
      .m_axi_wready (axi_if.wready),
      .m_axi_bid    (axi_if.bid),
      .m_axi_bresp  (axi_if.bresp),
      .m_axi_bvalid (axi_if.bvalid),
      .m_axi_bready (axi_if.bready),
      .m_axi_arid   (axi_if.arid),
      .m_axi_araddr (axi_if.araddr),
      .m_axi_arlen  (axi_if.arlen),
      .m_axi_arsize (axi_if.arsize),
      .m_axi_arburst(axi_if.arburst),
      .m_axi_arlock (axi_if.arlock),
      .m_axi_arcache(axi_if.arcache),
      .m_axi_arprot (axi_if.arprot),
      .m_axi_arqos  (axi_if.arqos),
      .m_axi_arvalid(axi_if.arvalid),
      .m_axi_arready(axi_if.arready),
      .m_axi_rid    (axi_if.rid),
      .m_axi_rdata  (axi_if.rdata),
      .m_axi_rresp  (axi_if.rresp),
      .m_axi_rlast  (axi_if.rlast),
      .m_axi_rvalid (axi_if.rvalid),
      .m_axi_rready (axi_if.rready),
      .irq          (apb_if.irq),
      .cas_in_valid     (1'b0),
      .cas_in_marker    (1'b0),
      .cas_in_index     (64'd0),
      .cas_in_data      ('0),
      .cas_in_rec_valid (1'b0),
      .cas_in_rec       (32'd0),
      .cas_out_valid    (),
      .cas_out_marker   (),
      .cas_out_index    (),
      .cas_out_data     (),
      .cas_out_rec_valid(),
      .cas_out_rec      (),
      .ret_in_valid     (1'b0),
      .ret_in_rec       (32'd0),
      .ret_out_valid    (),
      .ret_out_rec      ()
  );

  ndb_tb_protocol #(
      .NumBeam(NumBeam)
  ) u_protocol (
      .clk(clk),
      .enable(checks_on),
      .rst_n(lane_if.rst_n),
      .psel(apb_if.psel),
      .penable(apb_if.penable),
      .pready(apb_if.pready),
      .tvalid(m_axis_tvalid),
      .tready(axis_if.tready[NumBeam-1:0]),
      .tdata(m_axis_tdata),
      .tuser(m_axis_tuser),
      .awvalid(axi_if.awvalid),
      .awready(axi_if.awready),
      .aw_payload({
        axi_if.awid,
        axi_if.awaddr,
        axi_if.awlen,
        axi_if.awsize,
        axi_if.awburst,
        axi_if.awlock,
        axi_if.awcache,
        axi_if.awprot,
        axi_if.awqos
      }),
      .wvalid(axi_if.wvalid),
      .wready(axi_if.wready),
      .w_payload({axi_if.wdata, axi_if.wstrb, axi_if.wlast}),
      .bready(axi_if.bready),
      .arvalid(axi_if.arvalid),
      .arready(axi_if.arready),
      .ar_payload({
        axi_if.arid,
        axi_if.araddr,
        axi_if.arlen,
        axi_if.arsize,
        axi_if.arburst,
        axi_if.arlock,
        axi_if.arcache,
        axi_if.arprot,
        axi_if.arqos
      }),
      .rready(axi_if.rready)
  );

  ndb_env   env;
  ndb_tests tests;

`ifndef NDB_GATES
  // AD_SWAP_INDEX of each beam, every new value handed to the engine model,
  // which puts that commit live from that index on. The gate-level build has
  // no such hierarchy, and its one test runs no engine.
  for (genvar b = 0; b < NumBeam; b++) begin : g_swap_index
    longint last = -1;
    always @(negedge clk) begin
      longint now;
      now = longint'(u_dut.u_regs.u_status.u_swap_index.index_q[b]);
      if (lane_if.rst_n && now != last && now != -1) ndb_adapt_swap_index(b, now);
      last = now;
    end
  end
`endif

  always @(negedge clk) if (env != null && !env.finished) env.tick();

  // Outputs before the first clock edge hold their initial values only
  initial begin
    #50;
    ndb_digest::sample_power_up($sformatf(
                                "%h %h %h %h %b %b %b %b %h %h %b %h %h %b %b %h %b %b",
                                m_axis_tdata,
                                m_axis_tvalid,
                                m_axis_tuser,
                                apb_if.prdata,
                                apb_if.pready,
                                apb_if.pslverr,
                                apb_if.irq,
                                axi_if.awvalid,
                                axi_if.awaddr,
                                axi_if.awlen,
                                axi_if.wvalid,
                                axi_if.wdata,
                                axi_if.wstrb,
                                axi_if.wlast,
                                axi_if.arvalid,
                                axi_if.araddr,
                                axi_if.bready,
                                axi_if.rready
                                ));
  end

  initial begin
    string name;
    int seed;
    int printed;
    if (!$value$plusargs("TEST=%s", name)) name = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if ($value$plusargs("ERRPRINT=%d", printed)) ndb_log::max_printed = printed;
    if ($test$plusargs("DIGEST")) ndb_digest::start();
    env = new(lane_if, axis_if, apb_if, axi_if, NumElem, NumBeam);
    env.cap_rows = CapRows;
    env.test_name = name;
    env.build(seed);
    ndb_log::info($sformatf(
                  "test %s, seed %0d, %0d elements, %0d beams", name, seed, NumElem, NumBeam));
    tests = new(env);
    tests.run(name);
    if (name == "") ndb_log::error("no +TEST given");
    env.finish();
  end

endmodule
