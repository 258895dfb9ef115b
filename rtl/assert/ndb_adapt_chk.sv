// Checks on the adaptation cluster: buffers, commits, freeze and pages
module ndb_adapt_chk
  import ndb_pkg::*;
#(
    parameter int unsigned NumBeam = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    soft_rst,
    // Snapshot channel
    input logic                    snap_valid,
    input logic                    snap_ready,
    input logic                    snap_has_data,
    input logic                    snap_buffer,
    input logic [        1:0]      release_buffer,
    // Page words of the passes
    input logic                    page_valid,
    input logic                    page_last,
    input logic                    page_do_commit,
    input logic [        1:0]      page_beam,
    // Commits formed by the commit path, and the writes to the shadow banks,
    // which in cascade roles also carry the held commits
    input logic                    commit_valid,
    input logic [        1:0]      commit_beam,
    input logic                    write_valid,
    input logic [        1:0]      write_beam,
    input logic [NumBeam-1:0]      commit_owned,
    // Beam state
    input logic [NumBeam-1:0]      frozen,
    input logic [NumBeam-1:0]      page_sel,
    input logic [NumBeam-1:0][1:0] page_held,
    // Page store writes and PAGE_CMD
    input logic                    ram_write,
    input logic [        1:0]      ram_write_beam,
    input logic                    ram_write_page,
    input logic                    mem_req,
    input logic                    mem_write,
    input logic [       17:0]      mem_addr,
    input logic                    mem_done
);

  localparam int unsigned CommitLatency = 6;
  localparam int unsigned PageCmdBound = 80;
  localparam int unsigned BeamIndexWidth = (NumBeam > 1) ? $clog2(NumBeam) : 1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || soft_rst);

  // Buffers the engine holds, from the accepted descriptor to its release
  logic [1:0] owned;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      owned <= '0;
    end else begin
      owned <= owned & ~release_buffer;
      if (snap_valid && snap_ready && snap_has_data) begin
        owned[snap_buffer] <= 1'b1;
      end
    end
  end

  a_release_owned :
  assert property (release_buffer != '0 |-> (release_buffer & ~owned) == '0)
  else $error("ndb_adapt_chk: release of buffer %b not owned", release_buffer);

  a_accept_free :
  assert property (snap_valid && snap_ready && snap_has_data |-> !owned[snap_buffer])
  else $error("ndb_adapt_chk: descriptor for buffer %0d already owned", snap_buffer);

  // Exactly one commit write per committing pass
  a_commit_follows_pass :
  assert property (page_valid && page_last && page_do_commit |-> ##CommitLatency commit_valid)
  else $error("ndb_adapt_chk: committing pass without its commit write");

  a_commit_has_pass :
  assert property (commit_valid |-> $past(page_valid && page_last && page_do_commit, CommitLatency))
  else $error("ndb_adapt_chk: commit write without a committing pass");

  a_commit_beam :
  assert property (commit_valid |-> commit_beam == $past(page_beam, CommitLatency))
  else $error("ndb_adapt_chk: commit for beam %0d, not the beam of the pass", commit_beam);

  // No commit into a frozen beam's shadow
  a_commit_unfrozen :
  assert property (write_valid |-> !frozen[BeamIndexWidth'(write_beam)])
  else $error("ndb_adapt_chk: commit for frozen beam %0d", write_beam);

  a_owned :
  assert property (commit_owned == ~frozen)
  else $error("ndb_adapt_chk: shadow ownership differs from the freeze state");

  // Pages in use or selected by a waiting event are never written
  a_page_protect :
  assert property (ram_write |-> !(!frozen[BeamIndexWidth'(ram_write_beam)]
      && page_sel[BeamIndexWidth'(ram_write_beam)] == ram_write_page)
      && !page_held[BeamIndexWidth'(ram_write_beam)][ram_write_page])
  else
    $error("ndb_adapt_chk: write to locked page %0d of beam %0d", ram_write_page, ram_write_beam);

  // PAGE_CMD answered within its bound
  logic page_cmd;
  assign page_cmd = mem_req && mem_write && mem_addr == ndb_regmap_pkg::AddrPageCmd;

  a_page_cmd_bound :
  assert property ($rose(page_cmd) |-> ##[1:PageCmdBound] mem_done)
  else $error("ndb_adapt_chk: PAGE_CMD not done within %0d clocks", PageCmdBound);

  c_commit :
  cover property (write_valid);

  c_page_cmd :
  cover property (page_cmd && mem_done);

  c_page_write :
  cover property (ram_write);

endmodule
