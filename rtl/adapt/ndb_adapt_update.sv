// wa update stage of the adaptation tail, one entry per clock
//
// A pass's g and shift wait here, one result per u buffer, until the stage is
// free. Each entry then becomes sat24(wa - rnd(wa, leak) + rnd(u * g, h)) and
// is written back, and the new norm is summed for the divergence guard. The
// u read, products and rounding of each entry are in ndb_adapt_update_mul
// beside this stage, which issues the entries and holds wa for every beam. It
// also answers the sequencer's wa reads.
//
// In cascade roles the u buffer of each beam holds its pass, the results come
// from the update records at their apply index with their own leakage, and
// the guard is left to the last chip's decision. A trip from a record clears
// wa through the same report as a guard trip, and shows as an update only
// when it discarded a held pass.
module ndb_adapt_update
  import ndb_pkg::*;
  import ndb_adapt_pkg::*;
#(
    parameter  int unsigned NumElem   = 16,
    parameter  int unsigned NumBeam   = 4,
    parameter  int unsigned Slots     = 2,
    localparam int unsigned SlotWidth = $clog2(Slots),
    localparam int unsigned Entries   = NumElem * StTaps,
    localparam int unsigned MaxAux    = Entries - 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic rst_async_n,
    input logic rst_sync_n,
    input logic soft_rst_early,
    input logic cascade,

    // g and h of a finished pass, and the leakage of an update record
    input logic                    result_valid,
    input logic    [SlotWidth-1:0] result_slot,
    input cplx24_t                 result_in_gain,
    input logic    [          5:0] result_in_exp,
    input logic    [          4:0] result_in_leak,

    // Pass context per u buffer
    input logic [Slots-1:0][ 1:0] slot_beam,
    input logic [Slots-1:0][ 5:0] slot_num_aux,
    input logic [Slots-1:0][ 4:0] slot_leak,
    input logic [Slots-1:0][31:0] slot_guard,

    // Cascade roles: trips from update records, and those that count
    input logic [NumBeam-1:0] trip_valid,
    input logic [NumBeam-1:0] trip_counted,

    // Products and rounding, each value in the stage that uses it
    output logic    [SlotWidth-1:0] mul_slot,
    output logic    [          5:0] mul_entry,
    output cplx24_t                 mul_u1_wa,
    output cplx24_t                 mul_u1_gain,
    output logic    [          4:0] mul_u1_leak,
    output logic    [          4:0] mul_u2_leak,
    output logic    [          5:0] mul_u4_exp,
    output logic    [          5:0] mul_u5_exp,
    output logic    [          5:0] mul_u6_exp,
    input  cplx24_t                 mul_new_wa,

    // wa read for the pass issue, data two clocks later
    input  logic    [1:0] rd_beam,
    input  logic    [5:0] rd_entry,
    output cplx24_t       rd_wa,

    input logic [NumBeam-1:0] clear_wa,

    output logic [Slots-1:0] slot_release,
    output logic             done_valid,
    output logic [      1:0] done_beam,
    output logic             done_trip,

    output logic                              update_valid,
    output logic [        1:0]                update_beam,
    output logic [Entries-1:0][2*WaWidth-1:0] update_wa
);

  localparam int unsigned BeamIndexWidth = (NumBeam > 1) ? $clog2(NumBeam) : 1;
  localparam int unsigned EntryWidth = 6;
  localparam int unsigned AccWidth = 56;
  localparam int unsigned AccLow = 28;
  localparam int unsigned NormShift = 24;

  cplx24_t [NumBeam-1:0][MaxAux-1:0] wa_mem;

  // wa read for the issue
  cplx24_t [NumBeam-1:0]             rd_entry_q;
  logic    [        1:0]             rd_beam_q;

  always_ff @(posedge clk) begin
    for (int beam = 0; beam < NumBeam; beam++) begin
      rd_entry_q[beam] <= wa_mem[beam][rd_entry];
    end
    rd_beam_q <= rd_beam;
    for (int beam = 0; beam < NumBeam; beam++) begin
      if (rd_beam_q == 2'(beam)) begin
        rd_wa <= rd_entry_q[beam];
      end
    end
  end

  // Results waiting for the update stage, one per u buffer
  logic [Slots-1:0] result_ready;
  cplx24_t [Slots-1:0] result_gain;
  logic [Slots-1:0][5:0] result_exp;
  logic [Slots-1:0][4:0] result_leak;

  // Update stage
  logic update_active;
  logic [SlotWidth-1:0] update_slot;
  logic update_next_slot;
  logic [SlotWidth-1:0] start_slot;
  logic [EntryWidth-1:0] update_entry;
  logic [EntryWidth-1:0] update_last;
  logic [1:0] update_beam_q;
  cplx24_t update_gain;
  logic [5:0] update_exp;
  logic [4:0] update_leak;
  logic [31:0] update_guard;
  logic [5:0] update_num_aux;
  logic update_start;

  // Standalone results alternate between the two buffers. In cascade roles
  // the lowest beam waiting goes first.
  always_comb begin
    start_slot = SlotWidth'(update_next_slot);
    if (cascade) begin
      for (int slot = Slots - 1; slot >= 0; slot--) begin
        if (result_ready[slot]) begin
          start_slot = SlotWidth'(slot);
        end
      end
    end
  end

  assign update_start = !update_active && result_ready[start_slot];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      result_ready <= '0;
      update_active <= 1'b0;
      update_next_slot <= 1'b0;
      slot_release <= '0;
    end else begin
      slot_release <= '0;
      if (result_valid) begin
        result_ready[result_slot] <= 1'b1;
      end
      if (update_start) begin
        result_ready[start_slot] <= 1'b0;
        slot_release[start_slot] <= 1'b1;
        update_active <= 1'b1;
        update_next_slot <= cascade ? update_next_slot : !update_next_slot;
      end else if (update_active && update_entry == update_last) begin
        update_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid) begin
      result_gain[result_slot] <= result_in_gain;
      result_exp[result_slot]  <= result_in_exp;
      result_leak[result_slot] <= result_in_leak;
    end
    if (update_start) begin
      update_slot    <= start_slot;
      update_entry   <= '0;
      update_last    <= EntryWidth'(slot_num_aux[start_slot] - 1'b1);
      update_beam_q  <= slot_beam[start_slot];
      update_gain    <= result_gain[start_slot];
      update_exp     <= result_exp[start_slot];
      update_leak    <= cascade ? result_leak[start_slot] : slot_leak[start_slot];
      update_guard   <= slot_guard[start_slot];
      update_num_aux <= slot_num_aux[start_slot];
    end else if (update_active) begin
      update_entry <= update_entry + 1'b1;
    end
  end

  // Update pipeline, one wa entry per clock
  typedef struct packed {
    logic first;
    logic last;
    logic [EntryWidth-1:0] entry;
    logic [1:0] beam;
    cplx24_t gain;
    logic [5:0] exp;
    logic [4:0] leak;
    logic [31:0] guard;
    logic [5:0] num_aux;
  } update_tag_t;

  localparam int unsigned UpdateStages = 14;

  logic [UpdateStages:1] u_valid;
  update_tag_t [UpdateStages:1] u_tag;
  update_tag_t issue_tag;

  assign issue_tag = '{
          first: update_entry == '0,
          last: update_entry == update_last,
          entry: update_entry,
          beam: update_beam_q,
          gain: update_gain,
          exp: update_exp,
          leak: update_leak,
          guard: update_guard,
          num_aux: update_num_aux
      };

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      u_valid <= '0;
    end else begin
      u_valid <= {u_valid[UpdateStages-1:1], update_active};
    end
  end

  always_ff @(posedge clk) begin
    u_tag <= {u_tag[UpdateStages-1:1], issue_tag};
  end

  cplx24_t u1_wa;

  cplx24_t u9_wa;

  logic signed [Half+WaWidth-1:0] u10_high[2];
  logic signed [Half+WaWidth:0] u10_low[2];
  prod_t [1:0] u11_square;
  logic [ProdWidth:0] u12_norm;

  logic [AccLow-1:0] n_low;
  logic n_carry;
  logic [AccWidth-AccLow-1:0] n_term_high;
  logic [AccWidth-AccLow-1:0] n_high;

  // U1, read the old wa
  always_ff @(posedge clk) begin
    u1_wa <= wa_mem[BeamIndexWidth'(update_beam_q)][update_entry];
  end

  // U1 to U8 in ndb_adapt_update_mul
  assign mul_slot    = update_slot;
  assign mul_entry   = update_entry;
  assign mul_u1_wa   = u1_wa;
  assign mul_u1_gain = u_tag[1].gain;
  assign mul_u1_leak = u_tag[1].leak;
  assign mul_u2_leak = u_tag[2].leak;
  assign mul_u4_exp  = u_tag[4].exp;
  assign mul_u5_exp  = u_tag[5].exp;
  assign mul_u6_exp  = u_tag[6].exp;

  always_ff @(posedge clk) begin
    // U9, the new wa, also written to wa_mem below
    u9_wa <= mul_new_wa;

    // U10 to U12, |wa|^2
    u10_high[0] <= mul_high(u9_wa.re, u9_wa.re[WaWidth-1:Half]);
    u10_low[0] <= mul_low(u9_wa.re, u9_wa.re[Half-1:0]);
    u10_high[1] <= mul_high(u9_wa.im, u9_wa.im[WaWidth-1:Half]);
    u10_low[1] <= mul_low(u9_wa.im, u9_wa.im[Half-1:0]);

    u11_square[0] <= combine(u10_high[0], u10_low[0]);
    u11_square[1] <= combine(u10_high[1], u10_low[1]);

    u12_norm <= (ProdWidth + 1)'(u11_square[0]) + (ProdWidth + 1)'(u11_square[1]);
  end

  // U13 and U14, norm sum over the entries
  always_ff @(posedge clk) begin
    logic [AccLow:0] low_sum;
    low_sum = (AccLow + 1)'(u_tag[12].first ? '0 : n_low) + (AccLow + 1)'(u12_norm[AccLow-1:0]);
    if (u_valid[12]) begin
      n_low <= low_sum[AccLow-1:0];
    end
    n_carry <= low_sum[AccLow];
    n_term_high <= (AccWidth - AccLow)'(u12_norm[ProdWidth:AccLow]);
    if (u_valid[13]) begin
      n_high <= (u_tag[13].first ? '0 : n_high) + n_term_high + (AccWidth - AccLow)'(n_carry);
    end
  end

  // U15, guard on floor(N / 2^24)
  logic [AccWidth-NormShift-1:0] norm_high;
  assign norm_high = {n_high, n_low[AccLow-1:NormShift]};

  logic u15_done;
  logic u15_counted;
  logic u15_trip;
  logic [1:0] u15_beam;
  logic [5:0] u15_num_aux;

  // Trips of update records wait for a clock without a finished write-back.
  // A trip also waits for the write-back of its own beam that an earlier
  // update record started, which would otherwise write wa after the clear.
  logic [NumBeam-1:0] trip_wait;
  logic [NumBeam-1:0] trip_count_wait;
  logic [NumBeam-1:0] wb_pending;
  logic wb_done;
  logic trip_any;
  logic [1:0] trip_beam;
  logic trip_take;

  assign wb_done = u_valid[14] && u_tag[14].last;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wb_pending <= '0;
    end else begin
      for (int beam = 0; beam < NumBeam; beam++) begin
        if (cascade && result_valid && 32'(result_slot) == beam) begin
          wb_pending[beam] <= 1'b1;
        end else if (wb_done && u_tag[14].beam == 2'(beam)) begin
          wb_pending[beam] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    trip_any  = 1'b0;
    trip_beam = '0;
    for (int beam = NumBeam - 1; beam >= 0; beam--) begin
      if (trip_wait[beam] && !wb_pending[beam]) begin
        trip_any  = 1'b1;
        trip_beam = 2'(beam);
      end
    end
  end

  assign trip_take = !wb_done && trip_any;

  // Two trips of one beam before the first is taken give one report, which
  // counts when either of them does
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      u15_done        <= 1'b0;
      trip_wait       <= '0;
      trip_count_wait <= '0;
    end else begin
      u15_done <= wb_done || trip_any;
      for (int beam = 0; beam < NumBeam; beam++) begin
        logic taken;
        taken = trip_take && trip_beam == 2'(beam);
        if (trip_valid[beam]) begin
          trip_wait[beam]       <= 1'b1;
          trip_count_wait[beam] <= trip_counted[beam] || (trip_count_wait[beam] && !taken);
        end else if (taken) begin
          trip_wait[beam]       <= 1'b0;
          trip_count_wait[beam] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!trip_take) begin
      u15_counted <= 1'b1;
      u15_trip    <= !cascade && 64'(norm_high) > 64'(u_tag[14].guard);
      u15_beam    <= u_tag[14].beam;
      u15_num_aux <= u_tag[14].num_aux;
    end else begin
      u15_counted <= trip_count_wait[BeamIndexWidth'(trip_beam)];
      u15_trip    <= 1'b1;
      u15_beam    <= trip_beam;
      u15_num_aux <= '0;
    end
  end


  assign done_valid = u15_done;
  assign done_beam  = u15_beam;
  assign done_trip  = u15_trip;

  // Reset stages of the wa store, one per beam. They act in the same clock
  // as rst_n and flush, which come through the engine's own stage.
  logic [NumBeam-1:0] wa_rst_n;
  logic [NumBeam-1:0] wa_flush;

  for (genvar beam = 0; beam < NumBeam; beam++) begin : g_wa_reset
    ndb_reset_stage u_reset (
        .clk           (clk),
        .rst_n         (rst_async_n),
        .rst_sync_n    (rst_sync_n),
        .soft_rst_early(soft_rst_early),
        .stage_rst_n   (wa_rst_n[beam]),
        .stage_soft_rst(wa_flush[beam])
    );
  end

  // wa write-back and clears
  always_ff @(posedge clk) begin
    for (int beam = 0; beam < NumBeam; beam++) begin
      if (!wa_rst_n[beam] || wa_flush[beam] || clear_wa[beam]
          || (u15_done && u15_trip && u15_beam == 2'(beam))) begin
        wa_mem[beam] <= '0;
      end else if (u_valid[8] && u_tag[8].beam == 2'(beam)) begin
        wa_mem[beam][u_tag[8].entry] <= mul_new_wa;
      end
    end
  end

  // Update report, one clock after the guard decision so a trip shows wa = 0
  logic [5:0] report_num_aux;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      update_valid <= 1'b0;
    end else begin
      update_valid <= u15_done && u15_counted;
    end
  end

  always_ff @(posedge clk) begin
    update_beam    <= u15_beam;
    report_num_aux <= u15_num_aux;
  end

  always_comb begin
    update_wa = '0;
    for (int entry = 0; entry < MaxAux; entry++) begin
      if (6'(entry) < report_num_aux) begin
        update_wa[entry] = wa_mem[BeamIndexWidth'(update_beam)][entry];
      end
    end
  end

endmodule
