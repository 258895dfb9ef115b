// Held commits of cascade roles
//
// The commit path forms w on every pass. In cascade roles we keep the w of
// each beam's held pass here until its update record says whether it
// commits, and then write it to the shadow bank in the clock of A with a swap
// on the next clock. A guard commit that meets such a write waits here for
// the next free clock. Otherwise the commit path's own writes pass through
// unchanged.
module ndb_commit_hold
  import ndb_pkg::*;
#(
    parameter  int unsigned NumElem = 16,
    parameter  int unsigned NumBeam = 4,
    localparam int unsigned Entries = NumElem * StTaps
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic cascade,

    // w of a pass, formed by the commit path
    input logic       capture_valid,
    input logic [1:0] capture_beam,

    // Held commits at their apply index
    input logic [NumBeam-1:0] write_req,

    // Guard commit written in this clock
    output logic       guard_write,
    output logic [1:0] guard_write_beam,

    ndb_commit_if.bank   formed,
    ndb_commit_if.commit commit
);

  localparam int unsigned BeamIndexWidth = (NumBeam > 1) ? $clog2(NumBeam) : 1;

  logic [NumBeam-1:0][Entries-1:0][2*WeightWidth-1:0] held_weight;
  logic [NumBeam-1:0] write_wait;
  logic [NumBeam-1:0] guard_wait;

  // Port order: the held commit of this clock's A, then writes that wait,
  // then the commit path's own write
  logic req_any;
  logic [1:0] req_beam;
  logic wait_any;
  logic [1:0] wait_beam;
  logic write_now;
  logic [1:0] write_beam;
  logic guard_defer;

  always_comb begin
    req_any   = 1'b0;
    req_beam  = '0;
    wait_any  = 1'b0;
    wait_beam = '0;
    for (int beam = NumBeam - 1; beam >= 0; beam--) begin
      if (write_req[beam]) begin
        req_any  = 1'b1;
        req_beam = 2'(beam);
      end
      if (write_wait[beam]) begin
        wait_any  = 1'b1;
        wait_beam = 2'(beam);
      end
    end
  end

  assign write_now  = req_any || wait_any;
  assign write_beam = req_any ? req_beam : wait_beam;

  // In cascade roles the commit path writes only guard commits
  assign guard_defer = cascade && formed.valid && write_now;

  always_ff @(posedge clk) begin
    if (capture_valid) begin
      held_weight[BeamIndexWidth'(capture_beam)] <= formed.weight;
    end
    if (guard_defer) begin
      held_weight[BeamIndexWidth'(formed.beam)] <= formed.weight;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      write_wait <= '0;
      guard_wait <= '0;
    end else begin
      for (int beam = 0; beam < NumBeam; beam++) begin
        if (write_now && write_beam == 2'(beam)) begin
          write_wait[beam] <= 1'b0;
          guard_wait[beam] <= 1'b0;
        end else if (write_req[beam]) begin
          write_wait[beam] <= 1'b1;
        end
        if (guard_defer && formed.beam == 2'(beam)) begin
          write_wait[beam] <= 1'b1;
          guard_wait[beam] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (write_now) begin
      commit.valid  = 1'b1;
      commit.beam   = write_beam;
      commit.swap   = 1'b1;
      commit.weight = held_weight[BeamIndexWidth'(write_beam)];
    end else begin
      commit.valid  = formed.valid;
      commit.beam   = formed.beam;
      commit.swap   = formed.swap;
      commit.weight = formed.weight;
    end
    commit.owned = formed.owned;
  end

  assign guard_write = write_now ? !req_any && guard_wait[BeamIndexWidth'(wait_beam)]
                                 : cascade && formed.valid;
  assign guard_write_beam = write_now ? wait_beam : formed.beam;

  // The upper beam bit goes unused below three beams
  logic unused_beam;
  assign unused_beam = ^capture_beam;

endmodule
