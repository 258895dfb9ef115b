// Held commits of a cascade role
//
// The commit path forms w on every pass. In cascade roles we keep the w of
// each beam's held pass here until its update record says whether it
// commits, and then write it to the shadow bank with a swap on the next clock.
// Otherwise the commit path's own writes pass through unchanged. A held write
// that meets a guard commit of the commit path waits one clock.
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

    // w of a pass, formed by the commit path
    input logic       capture_valid,
    input logic [1:0] capture_beam,

    input  logic [NumBeam-1:0] write_req,
    output logic               write_now,
    output logic [        1:0] write_beam,

    ndb_commit_if.bank   formed,
    ndb_commit_if.commit commit
);

  localparam int unsigned BeamIndexWidth = (NumBeam > 1) ? $clog2(NumBeam) : 1;

  logic [NumBeam-1:0][Entries-1:0][2*WeightWidth-1:0] held_weight;
  logic [NumBeam-1:0] write_wait;
  logic write_any;

  always_ff @(posedge clk) begin
    if (capture_valid) begin
      held_weight[BeamIndexWidth'(capture_beam)] <= formed.weight;
    end
  end

  always_comb begin
    write_any  = 1'b0;
    write_beam = '0;
    for (int beam = NumBeam - 1; beam >= 0; beam--) begin
      if (write_wait[beam] || write_req[beam]) begin
        write_any  = 1'b1;
        write_beam = 2'(beam);
      end
    end
  end

  assign write_now = write_any && !formed.valid;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      write_wait <= '0;
    end else begin
      for (int beam = 0; beam < NumBeam; beam++) begin
        if (write_now && write_beam == 2'(beam)) begin
          write_wait[beam] <= 1'b0;
        end else if (write_req[beam]) begin
          write_wait[beam] <= 1'b1;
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

  // The upper beam bit goes unused below three beams
  logic unused_beam;
  assign unused_beam = ^capture_beam;

endmodule
