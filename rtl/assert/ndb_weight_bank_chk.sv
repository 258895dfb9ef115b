// Checks on ndb_weight_bank: swap atomicity, shadow ownership, new-bank flags
module ndb_weight_bank_chk
  import ndb_pkg::*;
  import ndb_regmap_pkg::*;
#(
    parameter  int unsigned NumElem   = 16,
    parameter  int unsigned NumBeam   = 4,
    localparam int unsigned Entries   = NumElem * StTaps,
    localparam int unsigned WordWidth = 2 * WeightWidth
) (
    input logic                                                                clk,
    input logic                                                                rst_n,
    input logic                                                                in_valid,
    input logic [SamplesPerClk-1:0][NumBeam-1:0]                               ev_bank,
    input logic                                                                commit_valid,
    input logic [              1:0]                                            commit_beam,
    input logic                                                                commit_swap,
    input logic [      NumBeam-1:0]                                            commit_owned,
    input logic [      NumBeam-1:0][Entries-1:0][WordWidth-1:0]                active,
    input logic [      NumBeam-1:0][Entries-1:0][WordWidth-1:0]                shadow,
    input logic [SamplesPerClk-1:0][NumBeam-1:0][  Entries-1:0][WordWidth-1:0] weight,
    input logic [SamplesPerClk-1:0][NumBeam-1:0]                               new_bank,
    input logic                                                                mem_req,
    input logic                                                                mem_write,
    input logic [    AddrWidth-1:0]                                            mem_addr,
    input logic                                                                mem_done,
    input logic                                                                mem_error
);

  localparam int unsigned WindowBytes = 4 * WinWeightShadowWords;

  // Reference for the swap timing and the carried flag
  logic [NumBeam-1:0] commit_swap_seen;
  logic [NumBeam-1:0] flag_carried;
  logic [NumBeam-1:0] swap_sample0;
  logic [NumBeam-1:0] swap_any;
  logic               mem_accept;
  logic               shadow_access;
  logic [        1:0] access_beam;

  for (genvar b = 0; b < NumBeam; b++) begin : g_ref
    assign swap_sample0[b] = ev_bank[0][b] || commit_swap_seen[b];
    assign swap_any[b] = swap_sample0[b] || ev_bank[1][b];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_swap_seen <= '0;
      flag_carried     <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBeam; b++) begin
        commit_swap_seen[b] <= commit_valid && commit_swap && (32'(commit_beam) == b);
        flag_carried[b]     <= !in_valid && (flag_carried[b] || swap_any[b]);
      end
    end
  end

  assign mem_accept = mem_req && !mem_done;
  assign shadow_access = (32'(mem_addr) >= 32'(WinWeightShadowBase))
      && (32'(mem_addr) < 32'(WinWeightShadowBase) + WindowBytes);
  assign access_beam = mem_addr[9:8];

  for (genvar b = 0; b < NumBeam; b++) begin : g_beam
    // The active bank changes only on a swap, and then all at once
    a_active_only_on_swap :
    assert property (@(posedge clk) disable iff (!rst_n) !swap_any[b] |=> $stable(active[b]))
    else $error("ndb_weight_bank_chk: beam %0d active bank changed without a swap", b);

    a_swap_copies_shadow :
    assert property (@(posedge clk) disable iff (!rst_n) swap_any[b] |=> active[b] == $past(
        shadow[b]
    ))
    else $error("ndb_weight_bank_chk: beam %0d swap did not copy the old shadow", b);

    // Weights presented for each sample
    a_weight_sample0 :
    assert property (@(posedge clk) disable iff (!rst_n)
        weight[0][b] == (swap_sample0[b] ? shadow[b] : active[b]))
    else $error("ndb_weight_bank_chk: beam %0d sample 0 weights wrong", b);

    a_weight_sample1 :
    assert property (@(posedge clk) disable iff (!rst_n)
        weight[1][b] == (swap_any[b] ? shadow[b] : active[b]))
    else $error("ndb_weight_bank_chk: beam %0d sample 1 weights wrong", b);

    // First valid sample after a swap carries the flag
    a_new_bank_sample0 :
    assert property (@(posedge clk) disable iff (!rst_n)
        new_bank[0][b] == (in_valid && (flag_carried[b] || swap_sample0[b])))
    else $error("ndb_weight_bank_chk: beam %0d sample 0 new-bank flag wrong", b);

    a_new_bank_sample1 :
    assert property (@(posedge clk) disable iff (!rst_n)
        new_bank[1][b] == (in_valid && ev_bank[1][b]))
    else $error("ndb_weight_bank_chk: beam %0d sample 1 new-bank flag wrong", b);

    // Shadow written only by a commit or an accepted firmware write
    a_shadow_writers :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(commit_valid && 32'(commit_beam) == b)
        && !(mem_accept && mem_write && shadow_access && 32'(access_beam) == b
             && !commit_owned[b])
        |=> $stable(
        shadow[b]
    ))
    else $error("ndb_weight_bank_chk: beam %0d shadow changed with no writer", b);

    a_owned_write_rejected :
    assert property (@(posedge clk) disable iff (!rst_n)
        mem_accept && mem_write && shadow_access && 32'(access_beam) == b && commit_owned[b]
        |=> mem_error)
    else $error("ndb_weight_bank_chk: beam %0d shadow written while the engine owns it", b);

    c_odd_swap :
    cover property (@(posedge clk) disable iff (!rst_n)
        in_valid && ev_bank[1][b] && !ev_bank[0][b]);

    c_swap_invalid_beat :
    cover property (@(posedge clk) disable iff (!rst_n) !in_valid && swap_any[b]);

    c_commit_and_swap :
    cover property (@(posedge clk) disable iff (!rst_n)
        commit_valid && 32'(commit_beam) == b && (ev_bank[0][b] || ev_bank[1][b]));
  end

  // Engine writes only beams it owns
  logic commit_beam_owned;

  always_comb begin
    commit_beam_owned = 1'b0;
    for (int unsigned b = 0; b < NumBeam; b++) begin
      if (32'(commit_beam) == b) begin
        commit_beam_owned = commit_owned[b];
      end
    end
  end

  a_commit_owned :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> commit_beam_owned)
  else $error("ndb_weight_bank_chk: commit to beam %0d it does not own", commit_beam);

  // Window answers in the next clock
  a_mem_answer :
  assert property (@(posedge clk) disable iff (!rst_n) mem_accept |=> mem_done)
  else $error("ndb_weight_bank_chk: window request not answered in one clock");

  a_mem_done_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) mem_done |-> mem_req)
  else $error("ndb_weight_bank_chk: done without a request");

endmodule
