// Narmada-DBF top level
module ndb_top
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4,
    parameter int unsigned CapRows = 256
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
    output logic                  irq,
    input  logic                  cas_in_valid,
    input  logic                  cas_in_marker,
    input  logic [          63:0] cas_in_index,
    input  logic [NumBeam*96-1:0] cas_in_data,
    input  logic                  cas_in_rec_valid,
    input  logic [          31:0] cas_in_rec,
    output logic                  cas_out_valid,
    output logic                  cas_out_marker,
    output logic [          63:0] cas_out_index,
    output logic [NumBeam*96-1:0] cas_out_data,
    output logic                  cas_out_rec_valid,
    output logic [          31:0] cas_out_rec,
    input  logic                  ret_in_valid,
    input  logic [          31:0] ret_in_rec,
    output logic                  ret_out_valid,
    output logic [          31:0] ret_out_rec
);

  // Reset
  logic rst_sync_n;

  ndb_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Reset stages
  // Every unit sees both resets through one registered stage, which rst_n
  // also clears at once. The small units get theirs here, and the combiner,
  // equalizer, engine, covariance estimator and weight bank hold their own,
  // with a copy per element or beam where the reset flops are many. The
  // register file raises soft_rst_early one clock ahead of CTRL.SOFT_RESET,
  // so the staged soft reset acts in the same clock as CTRL.
  logic soft_rst_early;
  logic regs_rst_n;
  logic regs_soft_rst;
  logic ingest_rst_n;
  logic ingest_soft_rst;
  logic schedule_rst_n;
  logic schedule_soft_rst;
  logic beam_out_rst_n;
  logic beam_out_soft_rst;
  logic snapshot_rst_n;
  logic snapshot_soft_rst;
  logic cascade_rst_n;
  logic cascade_soft_rst;
  logic capture_rst_n;
  logic capture_soft_rst;
  logic capture_soft_next;

  ndb_reset_stage u_regs_reset (
      .clk           (clk),
      .rst_n         (rst_n),
      .rst_sync_n    (rst_sync_n),
      .soft_rst_early(soft_rst_early),
      .stage_rst_n   (regs_rst_n),
      .stage_soft_rst(regs_soft_rst)
  );

  ndb_reset_stage u_ingest_reset (
      .clk           (clk),
      .rst_n         (rst_n),
      .rst_sync_n    (rst_sync_n),
      .soft_rst_early(soft_rst_early),
      .stage_rst_n   (ingest_rst_n),
      .stage_soft_rst(ingest_soft_rst)
  );

  ndb_reset_stage u_schedule_reset (
      .clk           (clk),
      .rst_n         (rst_n),
      .rst_sync_n    (rst_sync_n),
      .soft_rst_early(soft_rst_early),
      .stage_rst_n   (schedule_rst_n),
      .stage_soft_rst(schedule_soft_rst)
  );

  ndb_reset_stage u_beam_out_reset (
      .clk           (clk),
      .rst_n         (rst_n),
      .rst_sync_n    (rst_sync_n),
      .soft_rst_early(soft_rst_early),
      .stage_rst_n   (beam_out_rst_n),
      .stage_soft_rst(beam_out_soft_rst)
  );

  ndb_reset_stage u_snapshot_reset (
      .clk           (clk),
      .rst_n         (rst_n),
      .rst_sync_n    (rst_sync_n),
      .soft_rst_early(soft_rst_early),
      .stage_rst_n   (snapshot_rst_n),
      .stage_soft_rst(snapshot_soft_rst)
  );

  // The cascade takes the assertion of rst_n on a clock edge too, so its link
  // outputs, which the other chips sample while this one resets, change only
  // on clock edges
  ndb_reset_stage #(
      .SyncAssert(1'b1)
  ) u_cascade_reset (
      .clk           (clk),
      .rst_n         (rst_n),
      .rst_sync_n    (rst_sync_n),
      .soft_rst_early(soft_rst_early),
      .stage_rst_n   (cascade_rst_n),
      .stage_soft_rst(cascade_soft_rst)
  );

  // The capture unit's soft reset is held on after CTRL.SOFT_RESET clears
  // until no AXI burst is outstanding, so a start cannot be taken while an
  // aborted drain or fill still waits for its responses. The hold goes
  // through the unit's own stage.
  logic capture_ready;

  assign capture_soft_next = soft_rst_early || (capture_soft_rst && !capture_ready && rst_sync_n);

  ndb_reset_stage u_capture_reset (
      .clk           (clk),
      .rst_n         (rst_n),
      .rst_sync_n    (rst_sync_n),
      .soft_rst_early(capture_soft_next),
      .stage_rst_n   (capture_rst_n),
      .stage_soft_rst(capture_soft_rst)
  );

  // Unit connections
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
  cas_cfg_t     cas_cfg;
  cas_stat_t    cas_stat;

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

  ndb_part_if #(.NumBeam(NumBeam)) partials ();
  ndb_beam_if #(.NumBeam(NumBeam)) beams ();

  ndb_traj_if #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) traj ();

  ndb_snap_if #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) snaps ();

  ndb_mem_if mem_eq ();
  ndb_mem_if mem_weight ();
  ndb_mem_if mem_engine ();
  ndb_mem_if mem_cov ();
  ndb_mem_if mem_capture ();

  // Register file
  ndb_regs #(
      .NumElem(NumElem),
      .NumBeam(NumBeam),
      .CapRows(CapRows)
  ) u_regs (
      .clk        (clk),
      .rst_n      (regs_rst_n),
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
      .soft_rst   (soft_rst_early),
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
      .cas_cfg    (cas_cfg),
      .cas_stat   (cas_stat),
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
      .rst_n      (ingest_rst_n),
      .soft_rst   (ingest_soft_rst),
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
      .rst_n   (schedule_rst_n),
      .soft_rst(schedule_soft_rst),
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
      .rst_async_n   (rst_n),
      .rst_sync_n    (rst_sync_n),
      .soft_rst_early(soft_rst_early),
      .in       (raw_stream),
      .out      (cal_stream),
      .mem      (mem_eq),
      .saturated(eq_saturated)
  );

  logic [NumBeam-1:0] commit_swapped;

  ndb_weight_bank #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) u_weight_bank (
      .clk           (clk),
      .rst_async_n   (rst_n),
      .rst_sync_n    (rst_sync_n),
      .in            (cal_stream),
      .weights       (weights),
      .commit        (commit),
      .mem           (mem_weight),
      .commit_swapped(commit_swapped)
  );

  ndb_combiner #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) u_combiner (
      .clk     (clk),
      .rst_async_n   (rst_n),
      .rst_sync_n    (rst_sync_n),
      .soft_rst_early(soft_rst_early),
      .in      (cal_stream),
      .weights (weights),
      .shift   (beam_cfg.shift[NumBeam-1:0]),
      .out     (partials)
  );

  // Records between the engine and the cascade's record path
  logic     rec_contrib_valid;
  contrib_t rec_contrib;
  logic     rec_merged_valid;
  logic     rec_merged_ready;
  contrib_t rec_merged;
  logic     rec_decided_valid;
  update_t  rec_decided;
  logic     snap_lost;
  logic     rec_update_valid;
  update_t  rec_update;
  index_t   rec_update_apply;
  logic     rec_update_late;

  // Cascade links, partial-sum adder and final rounding
  ndb_cascade #(
      .NumBeam(NumBeam)
  ) u_cascade (
      .clk              (clk),
      .rst_n            (cascade_rst_n),
      .soft_rst         (cascade_soft_rst),
      .soft_rst_early   (soft_rst_early),
      .cfg              (cas_cfg),
      .stat             (cas_stat),
      .early_frame      (cal_stream.valid && cal_stream.frame),
      .part             (partials),
      .out              (beams),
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
      .ret_out_rec      (ret_out_rec),
      .index            (ingest_stat.index),
      .frame            (raw_stream.valid && raw_stream.frame),
      .contrib_valid    (rec_contrib_valid),
      .contrib          (rec_contrib),
      .snap_lost        (snap_lost),
      .merged_valid     (rec_merged_valid),
      .merged_ready     (rec_merged_ready),
      .merged           (rec_merged),
      .decided_valid    (rec_decided_valid),
      .decided          (rec_decided),
      .rec_update_valid (rec_update_valid),
      .rec_update       (rec_update),
      .rec_update_apply (rec_update_apply),
      .rec_update_late  (rec_update_late)
  );

  logic [NumBeam-1:0]      beam_drop;
  logic [NumBeam-1:0][1:0] beam_saturated;

  ndb_beam_out #(
      .NumBeam(NumBeam)
  ) u_beam_out (
      .clk          (clk),
      .rst_n        (beam_out_rst_n),
      .soft_rst     (beam_out_soft_rst),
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

  // Adaptation cluster
  logic                                            snap_drop;
  logic        [       NumBeam-1:0][          1:0] pending_pages;
  adapt_stat_t                                     engine_stat;
  logic                                            update_valid;
  logic        [               1:0]                update_beam;
  logic        [NumElem*StTaps-1:0][2*WaWidth-1:0] update_wa;

  ndb_snapshot #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) u_snapshot (
      .clk          (clk),
      .rst_n        (snapshot_rst_n),
      .soft_rst     (snapshot_soft_rst),
      .cascade      (cas_cfg.role != RoleStandalone),
      .in           (cal_stream),
      .cfg          (adapt_cfg),
      .drop         (snap_drop),
      .drop_lost    (snap_lost),
      .snap         (snaps),
      .pending_pages(pending_pages)
  );

  ndb_engine #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) u_engine (
      .clk          (clk),
      .rst_async_n   (rst_n),
      .rst_sync_n    (rst_sync_n),
      .soft_rst_early(soft_rst_early),
      .cfg          (adapt_cfg),
      .stat         (engine_stat),
      .snap         (snaps),
      .pending_pages(pending_pages),
      .commit       (commit),
      .traj         (traj),
      .mem          (mem_engine),
      .update_valid (update_valid),
      .update_beam  (update_beam),
      .update_wa    (update_wa),
      .role            (cas_cfg.role),
      .hold_timeout    (cas_cfg.timeout_hold),
      .index           (ingest_stat.index),
      .contrib_valid   (rec_contrib_valid),
      .contrib         (rec_contrib),
      .merged_valid    (rec_merged_valid),
      .merged_ready    (rec_merged_ready),
      .merged          (rec_merged),
      .decided_valid   (rec_decided_valid),
      .decided         (rec_decided),
      .rec_update_valid(rec_update_valid),
      .rec_update      (rec_update),
      .rec_update_apply(rec_update_apply),
      .rec_update_late (rec_update_late)
  );

  always_comb begin
    adapt_stat            = engine_stat;
    adapt_stat.snap_drop  = snap_drop;
    adapt_stat.swap       = MaxBeam'(commit_swapped);
    adapt_stat.swap_index = cal_stream.index;
  end

  // Covariance estimator
  ndb_covariance #(
      .NumElem(NumElem)
  ) u_covariance (
      .clk     (clk),
      .rst_async_n   (rst_n),
      .rst_sync_n    (rst_sync_n),
      .soft_rst_early(soft_rst_early),
      .raw     (raw_stream),
      .cal     (cal_stream),
      .cfg     (cov_cfg),
      .stat    (cov_stat),
      .mem     (mem_cov)
  );

  // Capture unit
  logic capture_awvalid;
  logic capture_wvalid;
  logic capture_bready;
  logic capture_arvalid;
  logic capture_rready;

  ndb_capture #(
      .NumElem(NumElem),
      .NumBeam(NumBeam),
      .CapRows(CapRows)
  ) u_capture (
      .clk           (clk),
      .rst_n         (capture_rst_n),
      .soft_rst      (capture_soft_rst),
      .raw           (raw_stream),
      .cal           (cal_stream),
      .beams         (beams),
      .traj          (traj),
      .cfg           (cap_cfg),
      .stat          (cap_stat),
      .mem           (mem_capture),
      .playback      (playback),
      .soft_rst_ready(capture_ready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awqos   (m_axi_awqos),
      .m_axi_awvalid (capture_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (capture_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (capture_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arqos   (m_axi_arqos),
      .m_axi_arvalid (capture_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (capture_rready)
  );

  // AXI4 valid and ready outputs follow the capture unit's reset stage, which
  // rst_n clears at once, before the first reset edge clears the unit's flops
  assign m_axi_awvalid = capture_awvalid && capture_rst_n;
  assign m_axi_wvalid  = capture_wvalid && capture_rst_n;
  assign m_axi_bready  = capture_bready && capture_rst_n;
  assign m_axi_arvalid = capture_arvalid && capture_rst_n;
  assign m_axi_rready  = capture_rready && capture_rst_n;

  // The engine's per-update wa has no reader at the top, and the engine
  // leaves snapshot drops to the former.
  logic unused;
  assign unused = ^{beam_cfg.shift, engine_stat.snap_drop, update_valid, update_beam, update_wa};

  // The register file keeps its state through a soft reset
  logic unused_soft_rst;
  assign unused_soft_rst = regs_soft_rst;

endmodule
