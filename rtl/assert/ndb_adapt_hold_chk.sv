// Checks on the held passes of a cascade role
module ndb_adapt_hold_chk #(
    parameter int unsigned NumBeam = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    input logic [NumBeam-1:0] held,
    input logic [NumBeam-1:0] fire,
    input logic               hold_valid,
    input logic [        1:0] hold_beam,
    input logic               wb_valid,
    input logic [        1:0] wb_beam,
    input logic [NumBeam-1:0] applied,
    input logic [NumBeam-1:0] commit_write,
    input logic [NumBeam-1:0] trip_valid
);

  localparam int unsigned BeamIndexWidth = (NumBeam > 1) ? $clog2(NumBeam) : 1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // Applications since each beam's pass started
  logic [NumBeam-1:0] applied_once;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      applied_once <= '0;
    end else begin
      for (int beam = 0; beam < NumBeam; beam++) begin
        if (hold_valid && hold_beam == 2'(beam)) begin
          applied_once[beam] <= 1'b0;
        end else if (applied[beam]) begin
          applied_once[beam] <= 1'b1;
        end
      end
    end
  end

  for (genvar beam = 0; beam < NumBeam; beam++) begin : g_beam
    // An update record acts only on a pass that is held
    a_fire_held :
    assert property (fire[beam] |-> held[beam])
    else $error("ndb_adapt_hold_chk: update of beam %0d without a held pass", beam);

    a_apply_once :
    assert property (applied[beam] |-> !applied_once[beam])
    else $error("ndb_adapt_hold_chk: held pass of beam %0d applied twice", beam);

    a_commit_applied :
    assert property (commit_write[beam] |-> applied[beam])
    else $error("ndb_adapt_hold_chk: held commit of beam %0d written without its update", beam);

    // A trip leaves no key, also none of a pass that started in the clock of
    // A and registers its key two clocks later
    a_trip_clears_keys :
    assert property (trip_valid[beam] |-> !held[beam] ##1 !held[beam] ##1 !held[beam])
    else $error("ndb_adapt_hold_chk: key of beam %0d held after its trip", beam);
  end

  // Every write-back belongs to a held pass applied in that clock
  a_wb_applied :
  assert property (wb_valid |-> applied[BeamIndexWidth'(wb_beam)])
  else $error("ndb_adapt_hold_chk: write-back of beam %0d without its held pass", wb_beam);

  a_wb_one :
  assert property ($onehot0(applied))
  else $error("ndb_adapt_hold_chk: two write-backs start in one clock");

  c_apply :
  cover property (wb_valid);

endmodule
