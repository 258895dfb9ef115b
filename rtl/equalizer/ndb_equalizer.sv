// Calibration equalizer: an 8-tap complex FIR per element at two samples per
// clock. Each element has an active and a shadow coefficient bank in flops.
// Firmware writes the shadow through the memory window, and an equalizer swap
// event copies every shadow into its active bank from the tagged sample on.
// The sideband travels with the samples, so the output beat keeps its index.
// A soft reset clears every beat in flight down to its index, so no beat
// that entered before the soft reset ends leaves after it.
module ndb_equalizer
  import ndb_pkg::*;
  import ndb_regmap_pkg::*;
#(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4,
    parameter int unsigned Taps = EqTaps
) (
    input  logic              clk,
    input  logic              rst_async_n,
    input  logic              rst_sync_n,
    input  logic              soft_rst_early,
           ndb_elem_if.sink   in,
           ndb_elem_if.source out,
           ndb_mem_if.unit    mem,
    output logic              saturated
);

  // Pipeline
  localparam int unsigned TreeLevels = 3;  // 17 terms, three per node
  localparam int unsigned Latency = TreeLevels + 3;
  localparam int unsigned NumTerms = 2 * Taps + 1;
  localparam int unsigned RoundedWidth = CoefWidth + RawWidth + $clog2(NumTerms) - EqShift;
  localparam int unsigned PartRe = 0;
  localparam int unsigned PartIm = 1;

  // Window decode, laid out for EqTaps taps per element in every build
  localparam int unsigned WordLsb = 2;
  localparam int unsigned TapBits = $clog2(EqTaps);
  localparam int unsigned ElemBits = $clog2(MaxElem);
  localparam logic [AddrWidth-1:0] WindowBytes = AddrWidth'(WinEqShadowWords << WordLsb);
  localparam int unsigned OffsetWidth = WordLsb + TapBits + ElemBits;
  localparam logic [3:0] StrbAll = 4'hF;

  localparam cplx16_t CoefZero = '{re: '0, im: '0};
  localparam cplx16_t CoefUnity = '{re: 16'sd16384, im: '0};

  typedef struct packed {
    logic valid;
    index_t index;
    logic frame;
    logic [SamplesPerClk-1:0][NumElem-1:0] overrange;
    logic [SamplesPerClk-1:0][NumBeam-1:0] ev_bank;
    logic [SamplesPerClk-1:0][NumBeam-1:0] ev_engine;
    logic [SamplesPerClk-1:0] ev_eq;
    logic [SamplesPerClk-1:0] ev_mask;
    logic [SamplesPerClk-1:0] ev_capture;
    ectl_t [NumBeam-1:0] engine_op;
  } sideband_t;

  // Reset stages
  // The coefficient banks hold most of the unit's reset flops, so each
  // element's banks get a stage of their own beside the one for the sideband.
  logic               rst_n;
  logic               soft_rst;
  logic [NumElem-1:0] bank_rst_n;
  logic [NumElem-1:0] unused_bank_soft_rst;

  ndb_reset_stage u_unit_reset (
      .clk           (clk),
      .rst_n         (rst_async_n),
      .rst_sync_n    (rst_sync_n),
      .soft_rst_early(soft_rst_early),
      .stage_rst_n   (rst_n),
      .stage_soft_rst(soft_rst)
  );

  for (genvar e = 0; e < NumElem; e++) begin : g_bank_reset
    ndb_reset_stage u_bank_reset (
        .clk           (clk),
        .rst_n         (rst_async_n),
        .rst_sync_n    (rst_sync_n),
        .soft_rst_early(soft_rst_early),
        .stage_rst_n   (bank_rst_n[e]),
        .stage_soft_rst(unused_bank_soft_rst[e])
    );
  end

  // Sideband pipeline
  sideband_t sideband_in;
  sideband_t sideband_q  [Latency];

  assign sideband_in = '{
          valid: in.valid,
          index: in.index,
          frame: in.frame,
          overrange: in.overrange,
          ev_bank: in.ev_bank,
          ev_engine: in.ev_engine,
          ev_eq: in.ev_eq,
          ev_mask: in.ev_mask,
          ev_capture: in.ev_capture,
          engine_op: in.engine_op
      };

  // Only the index runs on through a soft reset
  function automatic sideband_t cleared(input index_t index);
    sideband_t result;
    result       = '0;
    result.index = index;
    return result;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < Latency; k++) begin
        sideband_q[k] <= '0;
      end
    end else begin
      sideband_q[0] <= soft_rst ? cleared(sideband_in.index) : sideband_in;
      for (int k = 1; k < Latency; k++) begin
        sideband_q[k] <= soft_rst ? cleared(sideband_q[k-1].index) : sideband_q[k-1];
      end
    end
  end

  // Stages read in this clock
  logic      [SamplesPerClk-1:0] eq_event;
  sideband_t                     sideband_last;

  assign eq_event = soft_rst ? '0 : sideband_q[0].ev_eq;
  assign sideband_last = soft_rst ? cleared(sideband_q[Latency-1].index) : sideband_q[Latency-1];

  // Window access
  logic [  AddrWidth-1:0] shadow_offset;
  logic [  AddrWidth-1:0] active_offset;
  logic                   hit_shadow;
  logic                   hit_active;
  logic [OffsetWidth-1:0] offset;
  logic [   ElemBits-1:0] word_elem;
  logic [    TapBits-1:0] word_tap;
  logic                   access_error;
  logic                   access;
  logic                   shadow_write;
  logic                   write_wait;

  assign shadow_offset = mem.addr - WinEqShadowBase;
  assign active_offset = mem.addr - WinEqActiveBase;
  assign hit_shadow = shadow_offset < WindowBytes;
  assign hit_active = active_offset < WindowBytes;
  assign offset = hit_shadow ? shadow_offset[OffsetWidth-1:0] : active_offset[OffsetWidth-1:0];
  assign word_tap = offset[WordLsb+:TapBits];
  assign word_elem = offset[WordLsb+TapBits+:ElemBits];

  assign access_error = !(hit_shadow || hit_active) || offset[WordLsb-1:0] != '0 ||
      32'(word_elem) >= NumElem || 32'(word_tap) >= Taps ||
      (mem.write && (hit_active || mem.strb != StrbAll));

  // A shadow write waits one clock when a swap event enters the pipeline,
  // because the copy into the active bank happens a clock later and has to
  // see the shadow as it was before the write
  assign write_wait = mem.write && !access_error && |in.ev_eq;
  assign access = mem.req && !mem.done && !write_wait;
  assign shadow_write = access && mem.write && !access_error;

  // Coefficient banks
  cplx16_t [NumElem-1:0][Taps-1:0] shadow;
  cplx16_t [NumElem-1:0][Taps-1:0] active;
  logic                            swap;

  assign swap = |eq_event;

  for (genvar e = 0; e < NumElem; e++) begin : g_bank
    always_ff @(posedge clk) begin
      if (!bank_rst_n[e]) begin
        for (int t = 0; t < Taps; t++) begin
          shadow[e][t] <= (t == 0) ? CoefUnity : CoefZero;
          active[e][t] <= (t == 0) ? CoefUnity : CoefZero;
        end
      end else begin
        if (swap) begin
          active[e] <= shadow[e];
        end
        for (int t = 0; t < Taps; t++) begin
          if (shadow_write && word_elem == ElemBits'(e) && word_tap == TapBits'(t)) begin
            shadow[e][t] <= mem.wdata;
          end
        end
      end
    end
  end

  // Read mux and response
  logic [31:0] read_word;

  always_comb begin
    read_word = '0;
    for (int e = 0; e < NumElem; e++) begin
      for (int t = 0; t < Taps; t++) begin
        if (word_elem == ElemBits'(e) && word_tap == TapBits'(t)) begin
          read_word = hit_shadow ? shadow[e][t] : active[e][t];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem.done  <= 1'b0;
      mem.error <= 1'b0;
    end else begin
      mem.done  <= access;
      mem.error <= access && access_error;
    end
  end

  always_ff @(posedge clk) begin
    mem.rdata <= (mem.write || access_error) ? '0 : read_word;
  end

  // Coefficients per sample of the beat in the multiply stage. A swap on
  // sample 1 leaves sample 0 on the old bank.
  cplx16_t [NumElem-1:0][SamplesPerClk-1:0][Taps-1:0] coef;

  always_comb begin
    for (int e = 0; e < NumElem; e++) begin
      coef[e][0] = eq_event[0] ? shadow[e] : active[e];
      coef[e][1] = swap ? shadow[e] : active[e];
    end
  end

  // Filters
  logic [SamplesPerClk-1:0][NumElem-1:0][1:0][RoundedWidth-1:0] rounded;

  for (genvar e = 0; e < NumElem; e++) begin : g_elem
    raw_t [SamplesPerClk-1:0] x;
    logic [SamplesPerClk-1:0][1:0][RoundedWidth-1:0] fir_rounded;

    for (genvar s = 0; s < SamplesPerClk; s++) begin : g_sample
      assign x[s] = in.data[s][e];
      assign rounded[s][e] = fir_rounded[s];
    end

    ndb_eq_fir #(
        .Taps      (Taps),
        .TreeLevels(TreeLevels)
    ) u_fir (
        .clk    (clk),
        .x      (x),
        .coef   (coef[e]),
        .rounded(fir_rounded)
    );
  end

  // Saturation
  localparam logic signed [RoundedWidth-1:0] CalMax = RoundedWidth'(2 ** (CalWidth - 1) - 1);
  localparam logic signed [RoundedWidth-1:0] CalMin = -RoundedWidth'(2 ** (CalWidth - 1));

  logic [SamplesPerClk-1:0][NumElem-1:0][1:0][CalWidth-1:0] calibrated;
  logic [SamplesPerClk-1:0][NumElem-1:0][1:0]               sat_flags;

  always_ff @(posedge clk) begin
    for (int s = 0; s < SamplesPerClk; s++) begin
      for (int e = 0; e < NumElem; e++) begin
        for (int part = 0; part < 2; part++) begin
          if ($signed(rounded[s][e][part]) > CalMax) begin
            calibrated[s][e][part] <= CalMax[CalWidth-1:0];
            sat_flags[s][e][part]  <= 1'b1;
          end else if ($signed(rounded[s][e][part]) < CalMin) begin
            calibrated[s][e][part] <= CalMin[CalWidth-1:0];
            sat_flags[s][e][part]  <= 1'b1;
          end else begin
            calibrated[s][e][part] <= rounded[s][e][part][CalWidth-1:0];
            sat_flags[s][e][part]  <= 1'b0;
          end
        end
      end
    end
  end

  // Output
  assign out.valid = sideband_last.valid;
  assign out.index = sideband_last.index;
  assign out.frame = sideband_last.frame;
  assign out.overrange = sideband_last.overrange;
  assign out.ev_bank = sideband_last.ev_bank;
  assign out.ev_engine = sideband_last.ev_engine;
  assign out.ev_eq = sideband_last.ev_eq;
  assign out.ev_mask = sideband_last.ev_mask;
  assign out.ev_capture = sideband_last.ev_capture;
  assign out.engine_op = sideband_last.engine_op;

  for (genvar s = 0; s < SamplesPerClk; s++) begin : g_out_sample
    for (genvar e = 0; e < NumElem; e++) begin : g_out_elem
      assign out.data[s][e] = {calibrated[s][e][PartIm], calibrated[s][e][PartRe]};
    end
  end

  assign saturated = out.valid && |sat_flags;

endmodule
