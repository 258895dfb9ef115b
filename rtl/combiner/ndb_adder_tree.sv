// Pipelined signed adder tree, up to three terms per node and a register per level
module ndb_adder_tree #(
    parameter  int unsigned NumTerms = 17,
    parameter  int unsigned InWidth  = 28,
    parameter  int unsigned Levels   = 3,
    localparam int unsigned OutWidth = InWidth + $clog2(NumTerms)
) (
    input  logic                                    clk,
    input  logic        [NumTerms-1:0][InWidth-1:0] terms,
    output logic signed [OutWidth-1:0]              sum
);

  localparam int unsigned Radix = 3;

  function automatic int unsigned node_count(int unsigned level);
    int unsigned count = NumTerms;
    for (int unsigned l = 0; l < level; l++) begin
      count = (count + Radix - 1) / Radix;
    end
    return count;
  endfunction

  function automatic int unsigned node_width(int unsigned level);
    int unsigned span = 1;
    for (int unsigned l = 0; l < level; l++) begin
      if (span < NumTerms) span = span * Radix;
    end
    if (span > NumTerms) span = NumTerms;
    return InWidth + $clog2(span);
  endfunction

  // Node widths follow the number of input terms below them, so the sum is
  // exact. Levels past the natural depth pass the sum on, which lets the
  // reduced build keep the latency of the full one.
  if (node_count(Levels) != 1) begin : g_too_shallow
    $error("ndb_adder_tree: %0d levels cannot sum %0d terms", Levels, NumTerms);
  end

  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Count = node_count(level);
    localparam int unsigned Width = node_width(level);

    logic signed [Width-1:0] node[Count];

    if (level == 0) begin : g_in
      for (genvar i = 0; i < Count; i++) begin : g_term
        assign node[i] = terms[i];
      end
    end else begin : g_add
      localparam int unsigned Below = node_count(level - 1);

      for (genvar i = 0; i < Count; i++) begin : g_node
        localparam int unsigned First = Radix * i;
        localparam int unsigned Size = (Below - First < Radix) ? Below - First : Radix;

        if (Size == 1) begin : g_one
          always_ff @(posedge clk) begin
            node[i] <= Width'(g_level[level-1].node[First]);
          end
        end else if (Size == 2) begin : g_two
          always_ff @(posedge clk) begin
            node[i] <= Width'(g_level[level-1].node[First]) +
                Width'(g_level[level-1].node[First+1]);
          end
        end else begin : g_three
          always_ff @(posedge clk) begin
            node[i] <= Width'(g_level[level-1].node[First]) +
                Width'(g_level[level-1].node[First+1]) + Width'(g_level[level-1].node[First+2]);
          end
        end
      end
    end
  end

  assign sum = g_level[Levels].node[0];

endmodule
