// Trajectory record select and status decode of the adaptation engine
module ndb_engine_status
  import ndb_pkg::*;
#(
    parameter int unsigned NumBeam = 4
) (
    input logic traj_per_update,

    input logic       commit_done,
    input logic [1:0] commit_done_beam,
    input logic       commit_done_commit,
    input logic       commit_done_guard,

    input index_t [NumBeam-1:0]       pass_index,
    input logic   [NumBeam-1:0][31:0] pass_count,

    output logic          traj_valid,
    output logic   [ 1:0] traj_beam,
    output logic   [31:0] traj_update_count,
    output index_t        traj_index,

    input logic [NumBeam-1:0] frozen,
    input logic [NumBeam-1:0] page_sel,
    input logic [NumBeam-1:0] tripped,
    input logic [NumBeam-1:0] acquiring,
    input logic [NumBeam-1:0] trip_pulse,

    input logic       update_valid,
    input logic [1:0] update_beam,
    input logic       commit_valid,
    input logic [1:0] commit_beam,

    output adapt_stat_t stat
);

  localparam int unsigned BeamIndexWidth = (NumBeam > 1) ? $clog2(NumBeam) : 1;

  // Trajectory records, per commit or per update
  logic [BeamIndexWidth-1:0] done_index;
  assign done_index = BeamIndexWidth'(commit_done_beam);

  assign traj_valid = traj_per_update ? (commit_done && !commit_done_guard)
                                      : (commit_done && commit_done_commit);
  assign traj_beam = commit_done_beam;
  assign traj_update_count = pass_count[done_index];
  assign traj_index = pass_index[done_index];

  // The upper beam bit goes unused below three beams
  logic unused_beam;
  assign unused_beam = ^{update_beam, commit_beam};

  // Status
  always_comb begin
    stat = '0;
    stat.frozen = '1;
    for (int beam = 0; beam < NumBeam; beam++) begin
      stat.frozen[beam]    = frozen[beam];
      stat.page[beam]      = page_sel[beam];
      stat.tripped[beam]   = tripped[beam];
      stat.acquiring[beam] = acquiring[beam];
      stat.update[beam]    = update_valid && BeamIndexWidth'(update_beam) == BeamIndexWidth'(beam);
      stat.commit[beam]    = commit_valid && BeamIndexWidth'(commit_beam) == BeamIndexWidth'(beam);
      stat.trip[beam]      = trip_pulse[beam];
    end
    stat.snap_drop = 1'b0;
  end

endmodule
