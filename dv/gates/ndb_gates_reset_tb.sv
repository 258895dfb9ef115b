// Gate netlist out of reset from X: every control output must be known
`timescale 1ps / 1ps

module ndb_gates_reset_tb;

  localparam int unsigned NumElem = `NDB_GATES_NUM_ELEM;
  localparam int unsigned NumBeam = `NDB_GATES_NUM_BEAM;
  localparam int HalfPeriod = 1356;
  localparam int ResetClocks = 16;
  localparam int ResetCheckClocks = 4;
  localparam int CheckClocks = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #HalfPeriod clk = ~clk;

  // Inputs held idle and known
  logic [NumElem*48-1:0] lane_data = '0;
  logic [   NumElem-1:0] lane_valid = '0;
  logic [   NumElem-1:0] lane_marker = '0;
  logic                  frame_pulse = 1'b0;
  logic [   NumBeam-1:0] m_axis_tready = '1;
  logic [          17:0] paddr = '0;
  logic                  psel = 1'b0;
  logic                  penable = 1'b0;
  logic                  pwrite = 1'b0;
  logic [          31:0] pwdata = '0;
  logic [           3:0] pstrb = '0;
  logic [           2:0] pprot = '0;
  logic                  m_axi_awready = 1'b0;
  logic                  m_axi_wready = 1'b0;
  logic [           3:0] m_axi_bid = '0;
  logic [           1:0] m_axi_bresp = '0;
  logic                  m_axi_bvalid = 1'b0;
  logic                  m_axi_arready = 1'b0;
  logic [           3:0] m_axi_rid = '0;
  logic [         127:0] m_axi_rdata = '0;
  logic [           1:0] m_axi_rresp = '0;
  logic                  m_axi_rlast = 1'b0;
  logic                  m_axi_rvalid = 1'b0;
  logic                  cas_in_valid = 1'b0;
  logic                  cas_in_marker = 1'b0;
  logic [          63:0] cas_in_index = '0;
  logic [NumBeam*96-1:0] cas_in_data = '0;
  logic                  cas_in_rec_valid = 1'b0;
  logic [          31:0] cas_in_rec = '0;
  logic                  ret_in_valid = 1'b0;
  logic [          31:0] ret_in_rec = '0;

  wire  [NumBeam*64-1:0] m_axis_tdata;
  wire  [   NumBeam-1:0] m_axis_tvalid;
  wire  [ NumBeam*8-1:0] m_axis_tuser;
  wire  [          31:0] prdata;
  wire                   pready;
  wire                   pslverr;
  wire  [           3:0] m_axi_awid;
  wire  [          63:0] m_axi_awaddr;
  wire  [           7:0] m_axi_awlen;
  wire  [           2:0] m_axi_awsize;
  wire  [           1:0] m_axi_awburst;
  wire                   m_axi_awlock;
  wire  [           3:0] m_axi_awcache;
  wire  [           2:0] m_axi_awprot;
  wire  [           3:0] m_axi_awqos;
  wire                   m_axi_awvalid;
  wire  [         127:0] m_axi_wdata;
  wire  [          15:0] m_axi_wstrb;
  wire                   m_axi_wlast;
  wire                   m_axi_wvalid;
  wire                   m_axi_bready;
  wire  [           3:0] m_axi_arid;
  wire  [          63:0] m_axi_araddr;
  wire  [           7:0] m_axi_arlen;
  wire  [           2:0] m_axi_arsize;
  wire  [           1:0] m_axi_arburst;
  wire                   m_axi_arlock;
  wire  [           3:0] m_axi_arcache;
  wire  [           2:0] m_axi_arprot;
  wire  [           3:0] m_axi_arqos;
  wire                   m_axi_arvalid;
  wire                   m_axi_rready;
  wire                   irq;
  wire                   cas_out_valid;
  wire                   cas_out_marker;
  wire  [          63:0] cas_out_index;
  wire  [NumBeam*96-1:0] cas_out_data;
  wire                   cas_out_rec_valid;
  wire  [          31:0] cas_out_rec;
  wire                   ret_out_valid;
  wire  [          31:0] ret_out_rec;

  ndb_top #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .lane_data    (lane_data),
      .lane_valid   (lane_valid),
      .lane_marker  (lane_marker),
      .frame_pulse  (frame_pulse),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tuser (m_axis_tuser),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .irq          (irq),
      .cas_in_valid     (cas_in_valid),
      .cas_in_marker    (cas_in_marker),
      .cas_in_index     (cas_in_index),
      .cas_in_data      (cas_in_data),
      .cas_in_rec_valid (cas_in_rec_valid),
      .cas_in_rec       (cas_in_rec),
      .cas_out_valid    (cas_out_valid),
      .cas_out_marker   (cas_out_marker),
      .cas_out_index    (cas_out_index),
      .cas_out_data     (cas_out_data),
      .cas_out_rec_valid(cas_out_rec_valid),
      .cas_out_rec      (cas_out_rec),
      .ret_in_valid     (ret_in_valid),
      .ret_in_rec       (ret_in_rec),
      .ret_out_valid    (ret_out_valid),
      .ret_out_rec      (ret_out_rec)
  );

  // Control outputs under check, one bit each
  localparam int NumControls = NumBeam + 12;

  wire [NumControls-1:0] controls = {
    m_axis_tvalid,
    cas_out_valid,
    cas_out_rec_valid,
    ret_out_valid,
    pready,
    pslverr,
    irq,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_wlast,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready
  };

  // Outputs that must also be low in reset and the three clocks after it
  wire [NumControls-1:0] quiet_in_reset = {{NumBeam{1'b1}}, 3'b111, 1'b1, 1'b0, 1'b0, 1'b1, 1'b1,
                                           1'b0, 1'b1, 1'b1, 1'b1};
  localparam int SyncClocks = 3;

  string names[NumControls];
  int checked = 0;
  int unknown = 0;
  int active = 0;

  initial begin
    // Names in the order of the vector above, from its low end
    names[0] = "m_axi_rready";
    names[1] = "m_axi_arvalid";
    names[2] = "m_axi_bready";
    names[3] = "m_axi_wlast";
    names[4] = "m_axi_wvalid";
    names[5] = "m_axi_awvalid";
    names[6] = "irq";
    names[7] = "pslverr";
    names[8] = "pready";
    names[9] = "ret_out_valid";
    names[10] = "cas_out_rec_valid";
    names[11] = "cas_out_valid";
    for (int beam = 0; beam < NumBeam; beam++) begin
      names[12+beam] = $sformatf("m_axis_tvalid[%0d]", beam);
    end

    // The check starts in the last clocks of reset and runs on past the
    // release, so the three clocks of the reset release are inside it
    repeat (ResetClocks - ResetCheckClocks) @(posedge clk);
    for (int cycle = -ResetCheckClocks; cycle < CheckClocks; cycle++) begin
      @(negedge clk);
      for (int bit_index = 0; bit_index < NumControls; bit_index++) begin
        if (cycle == -ResetCheckClocks) begin
          $display("  %-20s %b", names[bit_index], controls[bit_index]);
          checked++;
        end
        if (controls[bit_index] !== 1'b0 && controls[bit_index] !== 1'b1) begin
          if (unknown < 20) begin
            $display("  unknown: %s is %b at clock %0d from the release of rst_n",
                     names[bit_index], controls[bit_index], cycle);
          end
          unknown++;
        end else if (quiet_in_reset[bit_index] && cycle < SyncClocks &&
                     controls[bit_index] === 1'b1) begin
          if (active < 20) begin
            $display("  active in reset: %s at clock %0d from the release of rst_n",
                     names[bit_index], cycle);
          end
          active++;
        end
      end
      if (cycle == -1) rst_n = 1'b1;
    end

    if (checked == 0) begin
      $display("FAIL gates-reset (no output was checked)");
    end else if (unknown > 0 || active > 0) begin
      $display("FAIL gates-reset (%0d unknown and %0d active values on %0d outputs over %0d clocks)",
               unknown, active, checked, ResetCheckClocks + CheckClocks);
    end else begin
      $display("PASS gates-reset (%0d control outputs known, %0d clocks in reset and %0d after)",
               checked, ResetCheckClocks, CheckClocks);
    end
    $finish;
  end

endmodule
