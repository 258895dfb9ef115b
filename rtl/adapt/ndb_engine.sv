// Adaptation cluster: sequencer and MAC array, constraint store, commit path
//
// The cluster takes snapshot descriptors from the former, runs the passes, and
// writes committed weights into the shadow banks. It also answers the staging
// window and PAGE_CMD, and locks every page that an unfrozen beam uses or that
// an engine-control event on its way will select.
//
// In a cascade role the passes end in contribution records and wait for
// their update records, and on the last chip the engine also decides the
// updates. The weights of a held pass wait in ndb_commit_hold.
module ndb_engine
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4
) (
    input logic clk,
    input logic rst_async_n,
    input logic rst_sync_n,
    input logic soft_rst_early,

    input  adapt_cfg_t  cfg,
    output adapt_stat_t stat,

    ndb_snap_if.engine snap,

    input logic [NumBeam-1:0][1:0] pending_pages,

    ndb_commit_if.commit commit,
    ndb_traj_if.engine   traj,
    ndb_mem_if.unit      mem,

    output logic                                     update_valid,
    output logic [               1:0]                update_beam,
    output logic [NumElem*StTaps-1:0][2*WaWidth-1:0] update_wa,

    // Distributed adaptation
    input  cas_role_e        role,
    input  logic      [15:0] hold_timeout,
    input  index_t           index,
    output logic             contrib_valid,
    output contrib_t         contrib,
    input  logic             merged_valid,
    output logic             merged_ready,
    input  contrib_t         merged,
    output logic             decided_valid,
    output update_t          decided,
    input  logic             rec_update_valid,
    input  update_t          rec_update,
    input  index_t           rec_update_apply,
    input  logic             rec_update_late
);

  localparam int unsigned Entries = NumElem * StTaps;
  localparam int unsigned BeamIndexWidth = (NumBeam > 1) ? $clog2(NumBeam) : 1;

  // Reset stage of the sequencer, MAC array, tail, constraint store and
  // commit path. The wa store of each beam has its own in ndb_adapt_update.
  logic rst_n;
  logic soft_rst;

  ndb_reset_stage u_reset (
      .clk           (clk),
      .rst_n         (rst_async_n),
      .rst_sync_n    (rst_sync_n),
      .soft_rst_early(soft_rst_early),
      .stage_rst_n   (rst_n),
      .stage_soft_rst(soft_rst)
  );

  ndb_page_if #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) page_bus ();

  ndb_commit_if #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) formed_bus ();

  logic cascade;
  logic last;
  logic [NumBeam-1:0] commit_write;
  logic late_update;
  logic hold_expired;
  adapt_stat_t status_stat;
  logic guard_write;
  logic [1:0] guard_write_beam;
  logic status_traj_valid;
  logic [1:0] status_traj_beam;
  logic [31:0] status_traj_count;
  index_t status_traj_index;

  assign cascade = role != RoleStandalone;
  assign last = role == RoleLast;

  logic                                  rd_en;
  logic   [        1:0]                  rd_beam;
  logic                                  rd_page;
  logic   [        5:0]                  rd_word;
  logic   [Entries-1:0][2*CoefWidth-1:0] rd_data;

  logic                                  commit_done;
  logic   [        1:0]                  commit_done_beam;
  logic                                  commit_done_commit;
  logic                                  commit_done_guard;
  logic                                  commit_idle;

  // Commit reports to the sequencer
  logic                                  seq_done;
  logic   [        1:0]                  seq_done_beam;
  logic                                  seq_done_guard;

  logic   [NumBeam-1:0]                  frozen;
  logic   [NumBeam-1:0]                  page_sel;
  logic   [NumBeam-1:0]                  tripped;
  logic   [NumBeam-1:0]                  acquiring;
  logic   [NumBeam-1:0][            1:0] page_held;
  logic   [NumBeam-1:0]                  trip_pulse;
  index_t [NumBeam-1:0]                  pass_index;
  logic   [NumBeam-1:0][           31:0] pass_count;

  logic   [NumBeam-1:0][            1:0] page_lock;
  logic   [NumBeam-1:0]                  auto_swap;

  // Sequencer, MAC array and tail
  ndb_adapt #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) u_adapt (
      .clk              (clk),
      .rst_n            (rst_n),
      .soft_rst         (soft_rst),
      .rst_async_n      (rst_async_n),
      .rst_sync_n       (rst_sync_n),
      .soft_rst_early   (soft_rst_early),
      .cascade          (cascade),
      .last             (last),
      .hold_timeout     (hold_timeout),
      .index            (index),
      .contrib_valid    (contrib_valid),
      .contrib          (contrib),
      .merged_valid     (merged_valid),
      .merged_ready     (merged_ready),
      .merged           (merged),
      .decided_valid    (decided_valid),
      .decided          (decided),
      .rec_update_valid (rec_update_valid),
      .rec_update       (rec_update),
      .rec_update_apply (rec_update_apply),
      .rec_update_late  (rec_update_late),
      .commit_write     (commit_write),
      .late_update      (late_update),
      .hold_expired     (hold_expired),
      .cfg              (cfg),
      .snap             (snap),
      .rd_en            (rd_en),
      .rd_beam          (rd_beam),
      .rd_page          (rd_page),
      .rd_word          (rd_word),
      .rd_data          (rd_data),
      .page             (page_bus.engine),
      .commit_done      (seq_done),
      .commit_done_beam (seq_done_beam),
      .commit_done_guard(seq_done_guard),
      .commit_idle      (commit_idle),
      .frozen           (frozen),
      .page_sel         (page_sel),
      .tripped          (tripped),
      .acquiring        (acquiring),
      .page_held        (page_held),
      .trip_pulse       (trip_pulse),
      .pass_index       (pass_index),
      .pass_count       (pass_count),
      .update_valid     (update_valid),
      .update_beam      (update_beam),
      .update_wa        (update_wa)
  );

  // Page locks
  ndb_page_lock #(
      .NumBeam(NumBeam)
  ) u_page_lock (
      .clk          (clk),
      .frozen       (frozen),
      .page_sel     (page_sel),
      .page_held    (page_held),
      .pending_pages(pending_pages),
      .page_lock    (page_lock)
  );

  ndb_cstore #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) u_cstore (
      .clk      (clk),
      .rst_n    (rst_n),
      .mem      (mem),
      .rd_en    (rd_en),
      .rd_beam  (rd_beam),
      .rd_page  (rd_page),
      .rd_word  (rd_word),
      .rd_data  (rd_data),
      .page_lock(page_lock)
  );

  // Commit path
  always_comb begin
    for (int beam = 0; beam < NumBeam; beam++) begin
      auto_swap[beam] = cfg.beam[beam].auto_swap;
    end
  end

  ndb_commit #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) u_commit (
      .clk        (clk),
      .rst_n      (rst_n),
      .soft_rst   (soft_rst),
      .page       (page_bus.commit),
      .auto_swap  (auto_swap),
      .owned      (~frozen),
      .commit     (formed_bus),
      .done_valid (commit_done),
      .done_beam  (commit_done_beam),
      .done_commit(commit_done_commit),
      .done_guard (commit_done_guard),
      .idle       (commit_idle)
  );

  // Held commits of cascade roles
  ndb_commit_hold #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) u_commit_hold (
      .clk             (clk),
      .rst_n           (rst_n),
      .soft_rst        (soft_rst),
      .cascade         (cascade),
      .capture_valid   (cascade && commit_done && !commit_done_guard),
      .capture_beam    (commit_done_beam),
      .write_req       (commit_write),
      .guard_write     (guard_write),
      .guard_write_beam(guard_write_beam),
      .formed          (formed_bus),
      .commit          (commit)
  );

  // The sequencer only takes the guard reports. In cascade roles a guard
  // commit can wait behind a held commit, and the beam freezes at its write.
  assign seq_done       = cascade ? guard_write : commit_done;
  assign seq_done_beam  = cascade ? guard_write_beam : commit_done_beam;
  assign seq_done_guard = cascade || commit_done_guard;

  // Trajectory record select and status
  ndb_engine_status #(
      .NumBeam(NumBeam)
  ) u_status (
      .traj_per_update   (cfg.traj_per_update),
      .commit_done       (commit_done),
      .commit_done_beam  (commit_done_beam),
      .commit_done_commit(commit_done_commit),
      .commit_done_guard (commit_done_guard),
      .pass_index        (pass_index),
      .pass_count        (pass_count),
      .traj_valid        (status_traj_valid),
      .traj_beam         (status_traj_beam),
      .traj_update_count (status_traj_count),
      .traj_index        (status_traj_index),
      .frozen            (frozen),
      .page_sel          (page_sel),
      .tripped           (tripped),
      .acquiring         (acquiring),
      .trip_pulse        (trip_pulse),
      .update_valid      (update_valid),
      .update_beam       (update_beam),
      .commit_valid      (commit.valid),
      .commit_beam       (commit.beam),
      .stat              (status_stat)
  );

  always_comb begin
    stat              = status_stat;
    stat.late_update  = late_update;
    stat.hold_timeout = hold_expired;
  end

  // In cascade roles a commit offers its record when it is written, with the
  // count and index of its pass, which is still the beam's latest. That holds
  // for a guard commit that waited as well.
  logic commit_record;
  assign commit_record = cascade && !cfg.traj_per_update;

  always_comb begin
    if (commit_record) begin
      traj.valid        = commit.valid;
      traj.beam         = commit.beam;
      traj.update_count = pass_count[BeamIndexWidth'(commit.beam)];
      traj.index        = pass_index[BeamIndexWidth'(commit.beam)];
      traj.weight       = commit.weight;
    end else begin
      traj.valid        = status_traj_valid;
      traj.beam         = status_traj_beam;
      traj.update_count = status_traj_count;
      traj.index        = status_traj_index;
      traj.weight       = formed_bus.weight;
    end
  end


endmodule
