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
        .m_axi_awid       (),
        .m_axi_awaddr     (),
        .m_axi_awlen      (),
        .m_axi_awsize     (),
        .m_axi_awburst    (),
        .m_axi_awlock     (),
        .m_axi_awcache    (),
        .m_axi_awprot     (),
        .m_axi_awqos      (),
        .m_axi_awvalid    (),
        .m_axi_awready    (1'b0),
        .m_axi_wdata      (),
        .m_axi_wstrb      (),
        .m_axi_wlast      (),
        .m_axi_wvalid     (),
        .m_axi_wready     (1'b0),
        .m_axi_bid        (4'h0),
        .m_axi_bresp      (2'b00),
        .m_axi_bvalid     (1'b0),
        .m_axi_bready     (),
        .m_axi_arid       (),
        .m_axi_araddr     (),
        .m_axi_arlen      (),
        .m_axi_arsize     (),
        .m_axi_arburst    (),
        .m_axi_arlock     (),
        .m_axi_arcache    (),
        .m_axi_arprot     (),
        .m_axi_arqos      (),
        .m_axi_arvalid    (),
        .m_axi_arready    (1'b0),
        .m_axi_rid        (4'h0),
        .m_axi_rdata      (128'h0),
        .m_axi_rresp      (2'b00),
        .m_axi_rlast      (1'b0),
        .m_axi_rvalid     (1'b0),
        .m_axi_rready     (),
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

    initial begin
      ndb_cas_vifs::lane[c] = lane_if;
      ndb_cas_vifs::axis[c] = axis_if;
      ndb_cas_vifs::apb[c]  = apb_if;
      ndb_cas_vifs::link[c] = link_if;
    end
  end

  ndb_cas_env   env;
  ndb_cas_tests tests;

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
