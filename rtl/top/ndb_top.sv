// Narmada-DBF top level
module ndb_top
  import ndb_pkg::*;
#(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [NumElem*48-1:0] lane_data,
    input  logic [   NumElem-1:0] lane_valid,
    input  logic [   NumElem-1:0] lane_marker,
    input  logic                  frame_pulse,
    output logic [NumBeam*64-1:0] m_axis_tdata,
    output logic [   NumBeam-1:0] m_axis_tvalid,
    input  logic [   NumBeam-1:0] m_axis_tready,
    output logic [ NumBeam*8-1:0] m_axis_tuser,
    input  logic [          17:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic [           3:0] m_axi_awid,
    output logic [          63:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           3:0] m_axi_awqos,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [         127:0] m_axi_wdata,
    output logic [          15:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [           3:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [           3:0] m_axi_arid,
    output logic [          63:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic [           3:0] m_axi_arqos,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [           3:0] m_axi_rid,
    input  logic [         127:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    output logic                  irq
);

  // Reset
  logic rst_sync_n;

  ndb_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Unit connections
  logic         soft_rst;
  ingest_cfg_t  ingest_cfg;
  ingest_stat_t ingest_stat;
  beam_cfg_t    beam_cfg;
  beam_stat_t   beam_stat;
  sched_cfg_t   sched_cfg;
  sched_stat_t  sched_stat;
  adapt_cfg_t   adapt_cfg;
  adapt_stat_t  adapt_stat;
  cov_cfg_t     cov_cfg;
  cov_stat_t    cov_stat;
  cap_cfg_t     cap_cfg;
  cap_stat_t    cap_stat;

  ndb_elem_if #(
      .NumElem(NumElem),
      .NumBeam(NumBeam),
      .Width  (RawWidth)
  ) raw_stream ();

  ndb_elem_if #(
      .NumElem(NumElem),
      .NumBeam(NumBeam),
      .Width  (CalWidth)
  ) cal_stream ();

  ndb_event_if #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) events ();

  ndb_playback_if #(.NumElem(NumElem)) playback ();

  ndb_weight_if #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) weights ();

  ndb_commit_if #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) commit ();

  ndb_beam_if #(.NumBeam(NumBeam)) beams ();

  ndb_mem_if mem_eq ();
  ndb_mem_if mem_weight ();
  ndb_mem_if mem_engine ();
  ndb_mem_if mem_cov ();
  ndb_mem_if mem_capture ();

  // Register file
  ndb_regs #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) u_regs (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .paddr      (paddr),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .soft_rst   (soft_rst),
      .ingest_cfg (ingest_cfg),
      .ingest_stat(ingest_stat),
      .beam_cfg   (beam_cfg),
      .beam_stat  (beam_stat),
      .sched_cfg  (sched_cfg),
      .sched_stat (sched_stat),
      .adapt_cfg  (adapt_cfg),
      .adapt_stat (adapt_stat),
      .cov_cfg    (cov_cfg),
      .cov_stat   (cov_stat),
      .cap_cfg    (cap_cfg),
      .cap_stat   (cap_stat),
      .mem_eq     (mem_eq),
      .mem_weight (mem_weight),
      .mem_engine (mem_engine),
      .mem_cov    (mem_cov),
      .mem_capture(mem_capture),
      .irq        (irq)
  );

  // Element ingest and schedule
  ndb_ingest #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) u_ingest (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .soft_rst   (soft_rst),
      .lane_data  (lane_data),
      .lane_valid (lane_valid),
      .lane_marker(lane_marker),
      .frame_pulse(frame_pulse),
      .cfg        (ingest_cfg),
      .stat       (ingest_stat),
      .events     (events),
      .playback   (playback),
      .out        (raw_stream)
  );

  ndb_schedule #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) u_schedule (
      .clk     (clk),
      .rst_n   (rst_sync_n),
      .soft_rst(soft_rst),
      .cfg     (sched_cfg),
      .stat    (sched_stat),
      .events  (events)
  );

  // Full-rate datapath
  logic eq_saturated;

  ndb_equalizer #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) u_equalizer (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .in       (raw_stream),
      .out      (cal_stream),
      .mem      (mem_eq),
      .saturated(eq_saturated)
  );

  ndb_weight_bank #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) u_weight_bank (
      .clk    (clk),
      .rst_n  (rst_sync_n),
      .in     (cal_stream),
      .weights(weights),
      .commit (commit),
      .mem    (mem_weight)
  );

  ndb_combiner #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) u_combiner (
      .clk    (clk),
      .rst_n  (rst_sync_n),
      .in     (cal_stream),
      .weights(weights),
      .shift  (beam_cfg.shift[NumBeam-1:0]),
      .out    (beams)
  );

  // The equalizer and combiner have no soft reset, so beats that were in
  // flight when it started still leave the combiner after it ends. The beam
  // outputs stay closed until the beat that was at the ingest output in the
  // last soft-reset clock has passed them.
  index_t drain_index_q;
  logic   draining_q;
  logic   beam_soft_rst;

  always_ff @(posedge clk) begin
    if (!rst_sync_n) begin
      draining_q <= 1'b0;
    end else if (soft_rst) begin
      draining_q <= 1'b1;
    end else if (beams.index == drain_index_q) begin
      draining_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (soft_rst) begin
      drain_index_q <= ingest_stat.index;
    end
  end

  assign beam_soft_rst = soft_rst || draining_q;

  logic [NumBeam-1:0]      beam_drop;
  logic [NumBeam-1:0][1:0] beam_saturated;

  ndb_beam_out #(
      .NumBeam(NumBeam)
  ) u_beam_out (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .soft_rst     (beam_soft_rst),
      .in           (beams),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tuser (m_axis_tuser),
      .drop         (beam_drop),
      .saturated    (beam_saturated)
  );

  assign beam_stat.eq_saturated = eq_saturated;
  for (genvar b = 0; b < MaxBeam; b++) begin : g_beam_stat
    if (b < NumBeam) begin : g_used
      assign beam_stat.drop[b] = beam_drop[b];
      assign beam_stat.saturated[b] = beam_saturated[b];
    end else begin : g_unused
      assign beam_stat.drop[b] = 1'b0;
      assign beam_stat.saturated[b] = 2'b00;
    end
  end

  // Adaptation stand-in: every beam frozen on page 0, no commits, and the
  // staging window and PAGE_CMD answer with an error.
  assign commit.valid = 1'b0;
  assign commit.beam = '0;
  assign commit.swap = 1'b0;
  assign commit.weight = '0;
  assign commit.owned = '0;

  assign adapt_stat.frozen = '1;
  assign adapt_stat.page = '0;
  assign adapt_stat.tripped = '0;
  assign adapt_stat.acquiring = '0;
  assign adapt_stat.update = '0;
  assign adapt_stat.commit = '0;
  assign adapt_stat.trip = '0;
  assign adapt_stat.snap_drop = 1'b0;

  logic engine_done_q;

  always_ff @(posedge clk) begin
    if (!rst_sync_n) begin
      engine_done_q <= 1'b0;
    end else begin
      engine_done_q <= mem_engine.req && !engine_done_q;
    end
  end

  assign mem_engine.done  = engine_done_q;
  assign mem_engine.error = engine_done_q;
  assign mem_engine.rdata = '0;

  // Covariance and capture are not built. Their windows answer with an
  // error, playback is off and the AXI4 master stays idle.
  logic cov_done_q;
  logic capture_done_q;

  always_ff @(posedge clk) begin
    if (!rst_sync_n) begin
      cov_done_q     <= 1'b0;
      capture_done_q <= 1'b0;
    end else begin
      cov_done_q     <= mem_cov.req && !cov_done_q;
      capture_done_q <= mem_capture.req && !capture_done_q;
    end
  end

  assign mem_cov.done      = cov_done_q;
  assign mem_cov.error     = cov_done_q;
  assign mem_cov.rdata     = '0;
  assign mem_capture.done  = capture_done_q;
  assign mem_capture.error = capture_done_q;
  assign mem_capture.rdata = '0;

  assign cov_stat          = '0;
  assign cap_stat          = '0;

  assign playback.active   = 1'b0;
  assign playback.data     = '0;

  assign m_axi_awid        = '0;
  assign m_axi_awaddr      = '0;
  assign m_axi_awlen       = '0;
  assign m_axi_awsize      = '0;
  assign m_axi_awburst     = '0;
  assign m_axi_awlock      = 1'b0;
  assign m_axi_awcache     = '0;
  assign m_axi_awprot      = '0;
  assign m_axi_awqos       = '0;
  assign m_axi_awvalid     = 1'b0;
  assign m_axi_wdata       = '0;
  assign m_axi_wstrb       = '0;
  assign m_axi_wlast       = 1'b0;
  assign m_axi_wvalid      = 1'b0;
  assign m_axi_bready      = 1'b0;
  assign m_axi_arid        = '0;
  assign m_axi_araddr      = '0;
  assign m_axi_arlen       = '0;
  assign m_axi_arsize      = '0;
  assign m_axi_arburst     = '0;
  assign m_axi_arlock      = 1'b0;
  assign m_axi_arcache     = '0;
  assign m_axi_arprot      = '0;
  assign m_axi_arqos       = '0;
  assign m_axi_arvalid     = 1'b0;
  assign m_axi_rready      = 1'b0;

  // Signals with no reader in this build
  logic unused;
  assign unused = ^{
    adapt_cfg,
    cov_cfg,
    cap_cfg,
    beam_cfg.shift,
    playback.take,
    beams.ev_capture,
    m_axi_awready,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    mem_engine.write,
    mem_engine.addr,
    mem_engine.wdata,
    mem_engine.strb,
    mem_cov.write,
    mem_cov.addr,
    mem_cov.wdata,
    mem_cov.strb,
    mem_capture.write,
    mem_capture.addr,
    mem_capture.wdata,
    mem_capture.strb
  };

endmodule
