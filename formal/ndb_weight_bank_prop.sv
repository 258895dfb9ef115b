// Weight bank proof harness: swap atomicity and commit isolation

// Harness state is read by one branch only, and the proof needs its first-clock flag
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off PROCASSINIT */
module ndb_weight_bank_prop
  import ndb_pkg::*;
  import ndb_regmap_pkg::*;
#(
    parameter  int unsigned NumElem   = 1,
    parameter  int unsigned NumBeam   = 2,
    localparam int unsigned Entries   = NumElem * StTaps,
    localparam int unsigned WordWidth = 2 * WeightWidth
) (
    input logic                                    clk,
    input logic                                    rst_sync_n,
    input logic                                    in_valid,
    input logic [SamplesPerClk-1:0][  NumBeam-1:0] ev_bank,
    input logic                                    commit_valid,
    input logic [              1:0]                commit_beam,
    input logic                                    commit_swap,
    input logic [      Entries-1:0][WordWidth-1:0] commit_weight,
    input logic [      NumBeam-1:0]                commit_owned,
    input logic                                    mem_req,
    input logic                                    mem_write,
    input logic [    AddrWidth-1:0]                mem_addr,
    input logic [             31:0]                mem_wdata,
    input logic [              3:0]                mem_strb
);

  typedef logic [Entries-1:0][WordWidth-1:0] bank_t;

  ndb_elem_if #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) elem ();
  ndb_weight_if #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) weights ();
  ndb_commit_if #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) commit ();
  ndb_mem_if mem ();

  // Free stimulus
  assign elem.valid      = in_valid;
  assign elem.index      = '0;
  assign elem.frame      = 1'b0;
  assign elem.data       = '0;
  assign elem.overrange  = '0;
  assign elem.ev_bank    = ev_bank;
  assign elem.ev_engine  = '0;
  assign elem.ev_eq      = '0;
  assign elem.ev_mask    = '0;
  assign elem.ev_capture = '0;
  assign elem.engine_op  = '0;

  assign commit.valid    = commit_valid;
  assign commit.beam     = commit_beam;
  assign commit.swap     = commit_swap;
  assign commit.weight   = commit_weight;
  assign commit.owned    = commit_owned;

  assign mem.req         = mem_req;
  assign mem.write       = mem_write;
  assign mem.addr        = mem_addr;
  assign mem.wdata       = mem_wdata;
  assign mem.strb        = mem_strb;

  ndb_weight_bank #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) dut (
      .clk        (clk),
      .rst_async_n(rst_sync_n),
      .rst_sync_n (rst_sync_n),
      .in         (elem),
      .weights    (weights),
      .commit     (commit),
      .mem        (mem)
  );

  // Reset as the bank acts on it. The port clears the bank's stages at once
  // and releases them a clock later. The bank stages of the beams follow the
  // same port, so they equal this one.
  logic rst_n;

  assign rst_n = dut.rst_n;

  // Swap requests seen from the ports. An auto-swap acts one clock after its commit.
  logic [NumBeam-1:0] commit_hit;
  logic [NumBeam-1:0] auto_swap_q;
  logic [NumBeam-1:0] swap;

  for (genvar b = 0; b < NumBeam; b++) begin : g_swap
    assign commit_hit[b] = commit_valid && (32'(commit_beam) == b);
    assign swap[b] = ev_bank[0][b] || ev_bank[1][b] || auto_swap_q[b];
  end

  // State one clock back
  logic                started = 1'b0;
  logic                checking;
  logic                rst_n_q;
  logic  [NumBeam-1:0] swap_q;
  logic  [NumBeam-1:0] commit_hit_q;
  bank_t [NumBeam-1:0] active_q;
  bank_t [NumBeam-1:0] shadow_q;
  bank_t               commit_weight_q;
  logic  [NumBeam-1:0] ev_bank_q;
  logic  [NumBeam-1:0] commit_swap_q;
  logic  [NumBeam-1:0] commit_swap_q2;
  bank_t               commit_weight_q2;
  bank_t [NumBeam-1:0] presented_q;
  logic  [NumBeam-1:0] owned_q;
  logic                rst_n_q2;

  always_ff @(posedge clk) begin
    started          <= 1'b1;
    rst_n_q          <= rst_n;
    swap_q           <= swap;
    commit_hit_q     <= commit_hit;
    active_q         <= dut.active_q;
    shadow_q         <= dut.shadow_q;
    commit_weight_q  <= commit_weight;
    commit_weight_q2 <= commit_weight_q;
    commit_swap_q2   <= commit_swap_q;
    ev_bank_q        <= ev_bank[0] | ev_bank[1];
    owned_q          <= commit_owned;
    rst_n_q2         <= rst_n_q;
    for (int unsigned b = 0; b < NumBeam; b++) begin
      commit_swap_q[b] <= commit_hit[b] && commit_swap;
      presented_q[b]   <= weights.weight[SamplesPerClk-1][b];
    end
    for (int unsigned b = 0; b < NumBeam; b++) begin
      auto_swap_q[b] <= rst_n && commit_hit[b] && commit_swap;
    end
  end

  assign checking = started && rst_n && rst_n_q;

`ifdef FORMAL
  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (dut.bank_rst_n == '0);
    end
    a_bank_reset_same : assert (dut.bank_rst_n == {NumBeam{rst_n}});
  end

  for (genvar b = 0; b < NumBeam; b++) begin : g_prove
    always_comb begin
      if (started) begin
        // Same auto-swap timing as the bank keeps
        a_auto_swap_timing : assert (auto_swap_q[b] == dut.commit_swap_q[b]);
      end
      if (checking) begin
        a_swap_copies_old_shadow : assert (!swap_q[b] || dut.active_q[b] == shadow_q[b]);
        a_active_held_without_swap : assert (swap_q[b] || dut.active_q[b] == active_q[b]);
        a_commit_fills_shadow : assert (!commit_hit_q[b] || dut.shadow_q[b] == commit_weight_q);

        // The combiner sees after a swap exactly the bank that becomes active
        a_swap_presented_whole : assert (!swap_q[b] || dut.active_q[b] == presented_q[b]);

        // While the engine owns the beam only a commit changes the shadow
        a_owned_shadow_commit_only :
        assert (!owned_q[b] || commit_hit_q[b] || dut.shadow_q[b] == shadow_q[b]);
      end
      if (checking && rst_n_q2) begin
        // A commit with swap is active, whole, two clocks later
        a_commit_swap_new : assert (!commit_swap_q2[b] || dut.active_q[b] == commit_weight_q2);
      end
    end

    always_comb begin
      if (checking) begin
        c_swap_with_commit :
        cover (swap_q[b] && commit_hit_q[b] && dut.active_q[b] != dut.shadow_q[b]);
        c_commit_swap_with_event :
        cover (swap_q[b] && commit_swap_q[b] && ev_bank_q[b] && dut.active_q[b] != commit_weight_q);
        c_swap_with_apb_write :
        cover (swap_q[b] && !commit_hit_q[b] && dut.shadow_q[b] != shadow_q[b]
            && dut.active_q[b] != dut.shadow_q[b]);
      end
    end
  end
`else
  // Simulation copies of the proof properties
  default clocking cb @(posedge clk);
  endclocking

  for (genvar b = 0; b < NumBeam; b++) begin : g_check
    a_auto_swap_timing_sva :
    assert property (disable iff (!started) auto_swap_q[b] == dut.commit_swap_q[b])
    else $error("ndb_weight_bank_prop: beam %0d auto-swap timing differs from the bank", b);

    a_swap_copies_old_shadow_sva :
    assert property (disable iff (!rst_n) swap[b] |=> dut.active_q[b] == $past(dut.shadow_q[b]))
    else $error("ndb_weight_bank_prop: beam %0d swap did not copy the old shadow", b);

    a_active_held_without_swap_sva :
    assert property (disable iff (!rst_n) !swap[b] |=> $stable(dut.active_q[b]))
    else $error("ndb_weight_bank_prop: beam %0d active bank changed without a swap", b);

    a_commit_fills_shadow_sva :
    assert property (disable iff (!rst_n) commit_hit[b] |=> dut.shadow_q[b] == $past(commit_weight))
    else $error("ndb_weight_bank_prop: beam %0d commit did not fill the shadow", b);

    a_swap_presented_whole_sva :
    assert property (disable iff (!rst_n) swap[b] |=> dut.active_q[b] == $past(
        weights.weight[SamplesPerClk-1][b]
    ))
    else
      $error(
          "ndb_weight_bank_prop: beam %0d combiner saw another bank than the swap made active", b
      );

    a_owned_shadow_commit_only_sva :
    assert property (disable iff (!rst_n) commit_owned[b] && !commit_hit[b] |=> $stable(
        dut.shadow_q[b]
    ))
    else $error("ndb_weight_bank_prop: beam %0d shadow written while the engine owns it", b);

    a_commit_swap_new_sva :
    assert property (disable iff (!rst_n) commit_hit[b] && commit_swap ##1 1 |=> dut.active_q[b] == $past(
        commit_weight, 2
    ))
    else $error("ndb_weight_bank_prop: beam %0d commit with swap not active two clocks later", b);
  end
`endif

endmodule
