// Narmada-DBF multi-chip testbench: chips of ndb_top in a chain
module ndb_cascade_tb_top #(
    parameter int unsigned NumChips = 2,
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4
);
  import ndb_tb_pkg::*;
  import ndb_cascade_tb_pkg::*;

  timeunit 1ps; timeprecision 1ps;

  // 368.64 MHz
  localparam int HalfPeriod = 1356;

  logic clk = 1'b0;
  logic checks_on;

  // Every test asserts rst_n of each chip at its start, well before this
  initial begin
    checks_on = 1'b0;
    #(20 * HalfPeriod) checks_on = 1'b1;
  end

  always #HalfPeriod clk = ~clk;

  for (genvar c = 0; c < NumChips; c++) begin : g_chip
    ndb_lane_tb_if lane_if (.clk(clk));
    ndb_axis_tb_if axis_if (.clk(clk));
    ndb_apb_tb_if apb_if (.clk(clk));
    ndb_link_tb_if link_if (.clk(clk));

    logic [NumBeam*64-1:0] m_axis_tdata;
    logic [   NumBeam-1:0] m_axis_tvalid;
    logic [ NumBeam*8-1:0] m_axis_tuser;
    logic [NumBeam*96-1:0] cas_out_data;

    // AXI4 master outputs, watched by the protocol checker only
    logic [3:0] awid, arid;
    logic [63:0] awaddr, araddr;
    logic [7:0] awlen, arlen;
    logic [2:0] awsize, arsize, awprot, arprot;
    logic [1:0] awburst, arburst;
    logic awlock, arlock;
    logic [3:0] awcache, arcache, awqos, arqos;
    logic awvalid, arvalid, wvalid, wlast, bready, rready;
    logic [127:0] wdata;
    logic [15:0] wstrb;

    assign axis_if.tdata = 256'(m_axis_tdata);
    assign axis_if.tvalid = 4'(m_axis_tvalid);
    assign axis_if.tuser = 32'(m_axis_tuser);
    assign link_if.out_data = 384'(cas_out_data);

    ndb_top #(
        .NumElem(NumElem),
        .NumBeam(NumBeam)
    ) u_dut (
        .clk              (clk),
        .rst_n            (lane_if.rst_n),
        .lane_data        (lane_if.lane_data[NumElem*48-1:0]),
        .lane_valid       (lane_if.lane_valid[NumElem-1:0]),
        .lane_marker      (lane_if.lane_marker[NumElem-1:0]),
        .frame_pulse      (lane_if.frame_pulse),
        .m_axis_tdata     (m_axis_tdata),
        .m_axis_tvalid    (m_axis_tvalid),
        .m_axis_tready    (axis_if.tready[NumBeam-1:0]),
        .m_axis_tuser     (m_axis_tuser),
        .paddr            (apb_if.paddr),
        .psel             (apb_if.psel),
        .penable          (apb_if.penable),
        .pwrite           (apb_if.pwrite),
        .pwdata           (apb_if.pwdata),
        .pstrb            (apb_if.pstrb),
        .pprot            (apb_if.pprot),
        .prdata           (apb_if.prdata),
        .pready           (apb_if.pready),
        .pslverr          (apb_if.pslverr),
        .m_axi_awid       (awid),
        .m_axi_awaddr     (awaddr),
        .m_axi_awlen      (awlen),
        .m_axi_awsize     (awsize),
        .m_axi_awburst    (awburst),
        .m_axi_awlock     (awlock),
        .m_axi_awcache    (awcache),
        .m_axi_awprot     (awprot),
        .m_axi_awqos      (awqos),
        .m_axi_awvalid    (awvalid),
        .m_axi_awready    (1'b0),
        .m_axi_wdata      (wdata),
        .m_axi_wstrb      (wstrb),
        .m_axi_wlast      (wlast),
        .m_axi_wvalid     (wvalid),
        .m_axi_wready     (1'b0),
        .m_axi_bid        (4'h0),
        .m_axi_bresp      (2'b00),
        .m_axi_bvalid     (1'b0),
        .m_axi_bready     (bready),
        .m_axi_arid       (arid),
        .m_axi_araddr     (araddr),
        .m_axi_arlen      (arlen),
        .m_axi_arsize     (arsize),
        .m_axi_arburst    (arburst),
        .m_axi_arlock     (arlock),
        .m_axi_arcache    (arcache),
        .m_axi_arprot     (arprot),
        .m_axi_arqos      (arqos),
        .m_axi_arvalid    (arvalid),
        .m_axi_arready    (1'b0),
        .m_axi_rid        (4'h0),
        .m_axi_rdata      (128'h0),
        .m_axi_rresp      (2'b00),
        .m_axi_rlast      (1'b0),
        .m_axi_rvalid     (1'b0),
        .m_axi_rready     (rready),
        .irq              (apb_if.irq),
        .cas_in_valid     (link_if.in_valid),
        .cas_in_marker    (link_if.in_marker),
        .cas_in_index     (link_if.in_index),
        .cas_in_data      (link_if.in_data[NumBeam*96-1:0]),
        .cas_in_rec_valid (link_if.in_rec_valid),
        .cas_in_rec       (link_if.in_rec),
        .cas_out_valid    (link_if.out_valid),
        .cas_out_marker   (link_if.out_marker),
        .cas_out_index    (link_if.out_index),
        .cas_out_data     (cas_out_data),
        .cas_out_rec_valid(link_if.out_rec_valid),
        .cas_out_rec      (link_if.out_rec),
        .ret_in_valid     (link_if.ret_in_valid),
        .ret_in_rec       (link_if.ret_in_rec),
        .ret_out_valid    (link_if.ret_out_valid),
        .ret_out_rec      (link_if.ret_out_rec)
    );

    ndb_tb_protocol #(
        .NumBeam(NumBeam),
        .Cascade(1'b1)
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
        .awvalid(awvalid),
        .awready(1'b0),
        .aw_payload({awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}),
        .wvalid(wvalid),
        .wready(1'b0),
        .w_payload({wdata, wstrb, wlast}),
        .bready(bready),
        .arvalid(arvalid),
        .arready(1'b0),
        .ar_payload({arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos}),
        .rready(rready),
        .failures()
    );

    // AD_SWAP_INDEX of each beam, every new value handed to the adaptation
    // model, which puts the chip's next commit live from that index on
    for (genvar b = 0; b < NumBeam; b++) begin : g_swap_index
      longint last = -1;
      always @(negedge clk) begin
        longint now;
        now = longint'(u_dut.u_regs.u_status.u_swap_index.index_q[b]);
        if (lane_if.rst_n && now != last && now != -1) ndb_casad_swap(c, b, now);
        last = now;
      end
    end

    initial begin
      ndb_cas_vifs::lane[c] = lane_if;
      ndb_cas_vifs::axis[c] = axis_if;
      ndb_cas_vifs::apb[c]  = apb_if;
      ndb_cas_vifs::link[c] = link_if;
    end
  end

  // A checker on testbench signals, for the test of its own reset window
  ndb_probe_tb_if probe_if (.clk(clk));

  ndb_tb_protocol #(
      .NumBeam(4),
      .Cascade(1'b1)
  ) u_probe (
      .clk(clk),
      .enable(probe_if.enable),
      .rst_n(probe_if.rst_n),
      .psel(probe_if.psel),
      .penable(probe_if.penable),
      .pready(probe_if.pready),
      .tvalid(probe_if.tvalid),
      .tready(4'hF),
      .tdata(256'h0),
      .tuser(32'h0),
      .awvalid(probe_if.awvalid),
      .awready(1'b1),
      .aw_payload(93'h0),
      .wvalid(1'b0),
      .wready(1'b1),
      .w_payload(145'h0),
      .bready(1'b0),
      .arvalid(1'b0),
      .arready(1'b1),
      .ar_payload(93'h0),
      .rready(probe_if.rready),
      .failures(probe_if.failures)
  );

  initial begin
    probe_if.enable = 1'b0;
    probe_if.rst_n = 1'b0;
    probe_if.psel = 1'b0;
    probe_if.penable = 1'b0;
    probe_if.pready = 1'b0;
    probe_if.tvalid = '0;
    probe_if.awvalid = 1'b0;
    probe_if.rready = 1'b0;
    ndb_cas_vifs::probe = probe_if;
  end

  ndb_cas_env   env;
  ndb_cas_page_random_tests tests;

  always @(negedge clk) if (env != null && !env.finished) env.tick();

  initial begin
    string name;
    int seed;
    int printed;
    if (!$value$plusargs("TEST=%s", name)) name = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if ($value$plusargs("ERRPRINT=%d", printed)) ndb_log::max_printed = printed;
    #1;
    env = new(NumChips, NumElem, NumBeam, seed);
    ndb_log::info($sformatf(
                  "test %s, seed %0d, %0d chips of %0d elements and %0d beams",
                  name, seed, NumChips, NumElem, NumBeam));
    tests = new(env);
    tests.run(name);
    if (name == "") ndb_log::error("no +TEST given");
    env.finish(name);
  end

endmodule
