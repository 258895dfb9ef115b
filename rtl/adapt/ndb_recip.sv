// Newton reciprocal R ~ 2^47 / M of a normalized 24-bit mantissa
//
// The seed comes from a 64-entry constant table indexed by the six bits below
// the mantissa's leading one, and two Newton steps
// R' = floor(R * (2^48 - M * R) / 2^47) refine it. Every wide product is split
// into registered 24x12 partial products, so the pipeline is 13 clocks long
// and accepts a new operand every clock. A sideband rides along unchanged.
module ndb_recip #(
    parameter int unsigned SideWidth = 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 flush,
    input  logic                 in_valid,
    input  logic [         23:0] in_mantissa,
    input  logic [SideWidth-1:0] in_side,
    output logic                 out_valid,
    output logic [         23:0] out_recip,
    output logic [SideWidth-1:0] out_side
);

  localparam int unsigned Width = 24;
  localparam int unsigned Half = 12;
  localparam int unsigned SeedEntries = 64;
  localparam int unsigned Steps = 2;
  localparam int unsigned StepStages = 6;

  typedef logic [SeedEntries-1:0][Width-1:0] seed_table_t;

  // Seed R0 = floor(2^47 / ((129 + 2i) * 2^16)), evaluated at elaboration
  function automatic seed_table_t build_seed_table();
    seed_table_t table_value;
    for (int unsigned i = 0; i < SeedEntries; i++) begin
      table_value[i] = Width'((64'd1 << 31) / 64'(129 + 2 * i));
    end
    return table_value;
  endfunction

  localparam seed_table_t SeedTable = build_seed_table();

  // Seed stage
  logic                 seed_valid;
  logic [    Width-1:0] seed_mantissa;
  logic [    Width-1:0] seed_recip;
  logic [SideWidth-1:0] seed_side;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      seed_valid <= 1'b0;
    end else begin
      seed_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    seed_mantissa <= in_mantissa;
    seed_recip    <= SeedTable[in_mantissa[Width-2-:6]];
    seed_side     <= in_side;
  end

  // Newton steps
  logic [Steps:0]                step_valid;
  logic [Steps:0][    Width-1:0] step_mantissa;
  logic [Steps:0][    Width-1:0] step_recip;
  logic [Steps:0][SideWidth-1:0] step_side;

  assign step_valid[0]    = seed_valid;
  assign step_mantissa[0] = seed_mantissa;
  assign step_recip[0]    = seed_recip;
  assign step_side[0]     = seed_side;

  for (genvar step = 0; step < Steps; step++) begin : g_step
    logic [             StepStages-1:0]                 valid_q;
    logic [             StepStages-1:0][     Width-1:0] mantissa_q;
    logic [                        2:0][     Width-1:0] recip_q;
    logic [             StepStages-1:0][ SideWidth-1:0] side_q;

    // M * R as two partial products
    logic [      2*Half+Width-Half-1:0]                 mr_low;
    logic [      2*Half+Width-Half-1:0]                 mr_high;
    // M * R, then T = 2^48 - M * R
    logic [                2*Width-1:0]                 mr;
    logic [                2*Width-1:0]                 t_value;
    // R * T as four partial products
    logic [                        3:0][Width+Half-1:0] rt_part;
    logic [             Width+2*Half:0]                 rt_low;
    logic [             Width+2*Half:0]                 rt_high;
    logic [Width+2*Half+Width-Half+1:0]                 rt_upper;

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        valid_q <= '0;
      end else begin
        valid_q <= {valid_q[StepStages-2:0], step_valid[step]};
      end
    end

    always_ff @(posedge clk) begin
      mantissa_q <= {mantissa_q[StepStages-2:0], step_mantissa[step]};
      recip_q    <= {recip_q[1:0], step_recip[step]};
      side_q     <= {side_q[StepStages-2:0], step_side[step]};
    end

    always_ff @(posedge clk) begin
      // Stage 1, M * R partial products
      mr_low <= (Width + Half)'(step_mantissa[step]) * (Width + Half)'(step_recip[step][Half-1:0]);
      mr_high <= (Width + Half)'(step_mantissa[step]) * (Width + Half)'(step_recip[step][Width-1:Half]);

      // Stage 2, sum of the partial products
      mr[Half-1:0] <= mr_low[Half-1:0];
      mr[2*Width-1:Half] <= (2 * Width - Half)'(mr_high) + (2 * Width - Half)'(mr_low[Width+Half-1:Half]);

      // Stage 3, M * R never reaches 2^48, so 2^48 - M * R is its negation in 48 bits
      t_value <= ~mr + 1'b1;

      // Stage 4, R * T partial products
      for (int part = 0; part < 4; part++) begin
        rt_part[part] <= (Width + Half)'(recip_q[2]) * (Width + Half)'(t_value[part*Half+:Half]);
      end

      // Stage 5, pairs
      rt_low  <= (Width + 2 * Half + 1)'({rt_part[1], {Half{1'b0}}}) + (Width + 2 * Half + 1)'(rt_part[0]);
      rt_high <= (Width + 2 * Half + 1)'({rt_part[3], {Half{1'b0}}}) + (Width + 2 * Half + 1)'(rt_part[2]);

      // Stage 6, upper sum; the low 24 bits of rt_low only feed bits below 2^47
      rt_upper <= (Width + 2 * Half + Width - Half + 2)'(rt_high)
          + (Width + 2 * Half + Width - Half + 2)'(rt_low[Width+2*Half:Width]);
    end

    assign step_valid[step+1]    = valid_q[StepStages-1];
    assign step_mantissa[step+1] = mantissa_q[StepStages-1];
    assign step_side[step+1]     = side_q[StepStages-1];
    // R' = floor((rt_high * 2^24 + rt_low) / 2^47) is below 2^24
    assign step_recip[step+1]    = rt_upper[47-Width+Width-1:47-Width];

    logic unused_step;
    assign unused_step = ^{rt_upper[$bits(
        rt_upper
    )-1:47], rt_upper[47-Width-1:0], rt_low[Width-1:0]};
  end

  assign out_valid = step_valid[Steps];
  assign out_recip = step_recip[Steps];
  assign out_side  = step_side[Steps];

  logic unused_mantissa;
  assign unused_mantissa = ^{in_mantissa[Width-1], in_mantissa[Width-8:0], step_mantissa[Steps]};

endmodule
