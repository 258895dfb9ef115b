// Step stage of the NLMS tail: |u|^2, e, p and normalization, then g
//
// The stage sums |u|^2 over the pass beside the sums stage and ends the pass
// in the same clock. A fixed pipeline then forms e, smooths p, normalizes
// delta + p and hands the mantissa to the reciprocal. The reciprocal comes
// back with e and the shift, and g = sat24(rnd(conj(e) * R, 24)) goes to the
// update stage. The stage also holds each u buffer's pass context.
//
// In cascade roles a pass stops after e, which goes with q into its
// contribution record, and the last chip's decisions enter the chain instead
// with the merged e and q and their own context.
module ndb_adapt_step
  import ndb_pkg::*;
  import ndb_adapt_pkg::*;
#(
    parameter  int unsigned NumBeam   = 4,
    parameter  int unsigned Slots     = 2,
    localparam int unsigned SlotWidth = $clog2(Slots),
    localparam int unsigned AccWidth  = 56,
    localparam int unsigned SideWidth = 2 * WaWidth + 6 + SlotWidth,
    localparam int unsigned SumWidth  = 28
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic cascade,

    // Pass context, written when the pass is issued
    input logic                 ctx_write,
    input logic [SlotWidth-1:0] ctx_slot,
    input logic [          1:0] ctx_beam,
    input logic [          5:0] ctx_num_aux,
    input logic [          3:0] ctx_mu,
    input logic [          4:0] ctx_leak,
    input logic [          3:0] ctx_smooth,
    input logic                 ctx_reload,
    input logic [         31:0] ctx_delta,
    input logic [         31:0] ctx_guard,

    output logic [Slots-1:0][ 1:0] slot_beam,
    output logic [Slots-1:0][ 5:0] slot_num_aux,
    output logic [Slots-1:0][ 4:0] slot_leak,
    output logic [Slots-1:0][31:0] slot_guard,

    // u from the MAC array, d on the first word
    input logic    st_valid,
    input logic    st_first,
    input cplx24_t st_value,

    // Sums of the pass that has just ended
    input logic                        launch,
    input logic        [SlotWidth-1:0] launch_slot,
    input logic signed [ AccWidth-1:0] sum_a_re,
    input logic signed [ AccWidth-1:0] sum_a_im,
    input logic        [ AccWidth-1:0] sum_n,
    input cplx24_t     [    Slots-1:0] d_hold,

    // Cascade roles: e, q and the start norm of a pass for its contribution
    // record
    output logic                       con_valid,
    output logic signed [SumWidth-1:0] con_e_re,
    output logic signed [SumWidth-1:0] con_e_im,
    output logic        [AccWidth-1:0] con_q,
    output logic        [AccWidth-1:0] con_norm,

    // Last chip: a decision on a merged pass record, never with launch
    input logic                       dec_valid,
    input logic        [         1:0] dec_beam,
    input logic signed [SumWidth-1:0] dec_e_re,
    input logic signed [SumWidth-1:0] dec_e_im,
    input logic        [AccWidth-1:0] dec_q,
    input logic        [         3:0] dec_mu,
    input logic        [         3:0] dec_smooth,
    input logic                       dec_reload,
    input logic        [        31:0] dec_delta,

    // Reciprocal
    output logic                 recip_valid,
    output logic [         23:0] recip_mantissa,
    output logic [SideWidth-1:0] recip_side,
    input  logic                 r_valid,
    input  logic [         23:0] r_recip,
    input  logic [SideWidth-1:0] r_side,

    // g and h of the pass
    output logic                    result_valid,
    output logic    [SlotWidth-1:0] result_slot,
    output cplx24_t                 result_gain,
    output logic    [          5:0] result_exp
);

  localparam int unsigned PWidth = 56;
  localparam int unsigned PLow = 28;
  localparam int unsigned ErrShift = 20;
  localparam int unsigned GainShift = 24;
  localparam int unsigned ExpOffset = 43;
  localparam int unsigned AccLow = 28;

  logic [NumBeam-1:0][PWidth-1:0] p_mem;

  logic [Slots-1:0][3:0] slot_mu;
  logic [Slots-1:0][3:0] slot_smooth;
  logic [Slots-1:0] slot_reload;
  logic [Slots-1:0][31:0] slot_delta;

  always_ff @(posedge clk) begin
    if (ctx_write) begin
      slot_beam[ctx_slot]    <= ctx_beam;
      slot_num_aux[ctx_slot] <= ctx_num_aux;
      slot_mu[ctx_slot]      <= ctx_mu;
      slot_leak[ctx_slot]    <= ctx_leak;
      slot_smooth[ctx_slot]  <= ctx_smooth;
      slot_reload[ctx_slot]  <= ctx_reload;
      slot_delta[ctx_slot]   <= ctx_delta;
      slot_guard[ctx_slot]   <= ctx_guard;
    end
  end

  // Power sum over the pass
  logic [3:0] s_valid;
  logic [3:0] s_first;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s_valid <= '0;
    end else begin
      s_valid <= {s_valid[2:0], st_valid};
    end
  end

  always_ff @(posedge clk) begin
    s_first <= {s_first[2:0], st_first};
  end

  cplx24_t st_u;
  assign st_u = st_first ? '0 : st_value;

  // Products in order: u re^2, u im^2
  logic signed [Half+WaWidth-1:0] s1_high[2];
  logic signed [Half+WaWidth:0] s1_low[2];
  prod_t [1:0] s2_prod;
  logic signed [ProdWidth:0] s3_q;

  always_ff @(posedge clk) begin
    s1_high[0] <= mul_high(st_u.re, st_u.re[WaWidth-1:Half]);
    s1_low[0]  <= mul_low(st_u.re, st_u.re[Half-1:0]);
    s1_high[1] <= mul_high(st_u.im, st_u.im[WaWidth-1:Half]);
    s1_low[1]  <= mul_low(st_u.im, st_u.im[Half-1:0]);

    for (int prod = 0; prod < 2; prod++) begin
      s2_prod[prod] <= combine(s1_high[prod], s1_low[prod]);
    end

    s3_q <= (ProdWidth + 1)'(s2_prod[0]) + (ProdWidth + 1)'(s2_prod[1]);
  end

  // Sum over the pass, low half first with the carry taken into the high half
  // one clock later
  logic [AccLow-1:0] acc_low;
  logic acc_carry;
  logic [AccWidth-AccLow-1:0] acc_term_high;
  logic [AccWidth-AccLow-1:0] acc_high;
  logic signed [AccWidth-1:0] acc_term;

  assign acc_term = AccWidth'(s3_q);

  always_ff @(posedge clk) begin
    logic [AccLow:0] low_sum;
    low_sum = (AccLow + 1)'(s_first[2] ? '0 : acc_low) + (AccLow + 1)'(acc_term[AccLow-1:0]);
    if (s_valid[2]) begin
      acc_low <= low_sum[AccLow-1:0];
    end
    acc_carry <= low_sum[AccLow];
    acc_term_high <= acc_term[AccWidth-1:AccLow];
    if (s_valid[3]) begin
      acc_high <= (s_first[3] ? '0 : acc_high) + acc_term_high + (AccWidth - AccLow)'(acc_carry);
    end
  end

  logic [AccWidth-1:0] sum_q;
  assign sum_q = {acc_high, acc_low};

  // Scalar chain: e, p, D, normalization
  localparam int unsigned ChainStages = 12;

  logic [ChainStages:1] c_valid;
  logic [ChainStages:1][SlotWidth-1:0] c_slot;

  // A pass of a cascade role (contribution only) and a decision of the last
  // chip, which brings its context along
  typedef struct packed {
    logic [1:0] beam;
    logic [3:0] mu;
    logic [3:0] smooth;
    logic reload;
    logic [31:0] delta;
  } dec_ctx_t;

  logic [ChainStages:1] c_con;
  logic [ChainStages:1] c_dec;
  dec_ctx_t [ChainStages:1] c_ctx;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      c_valid <= '0;
    end else begin
      c_valid <= {c_valid[ChainStages-1:1], launch || dec_valid};
    end
  end

  always_ff @(posedge clk) begin
    c_slot <= {c_slot[ChainStages-1:1], launch_slot};
    c_con <= {c_con[ChainStages-1:1], cascade && launch};
    c_dec <= {c_dec[ChainStages-1:1], dec_valid && !launch};
    c_ctx <= {
      c_ctx[ChainStages-1:1],
      dec_ctx_t
'{beam: dec_beam, mu: dec_mu, smooth: dec_smooth, reload: dec_reload, delta: dec_delta}
    };
  end

  // Context of each chain stage
  logic [3:0] ctx_smooth_2;
  logic ctx_reload_4;
  logic [1:0] ctx_beam_5;
  logic [31:0] ctx_delta_5;
  logic [31:0] ctx_delta_6;
  logic [3:0] ctx_mu_11;

  assign ctx_smooth_2 = c_dec[2] ? c_ctx[2].smooth : slot_smooth[c_slot[2]];
  assign ctx_reload_4 = c_dec[4] ? c_ctx[4].reload : slot_reload[c_slot[4]];
  assign ctx_beam_5   = c_dec[5] ? c_ctx[5].beam : slot_beam[c_slot[5]];
  assign ctx_delta_5  = c_dec[5] ? c_ctx[5].delta : slot_delta[c_slot[5]];
  assign ctx_delta_6  = c_dec[6] ? c_ctx[6].delta : slot_delta[c_slot[6]];
  assign ctx_mu_11    = c_dec[11] ? c_ctx[11].mu : slot_mu[c_slot[11]];

  localparam int unsigned RoundedWidth = AccWidth - ErrShift + 2;

  logic signed [RoundedWidth-1:0] c1_ar_re;
  logic signed [RoundedWidth-1:0] c1_ar_im;
  logic signed [SumWidth-1:0] c1_d_re;
  logic signed [SumWidth-1:0] c1_d_im;
  logic [PWidth-1:0] c1_q;
  logic [PWidth-1:0] c1_p;
  logic [PLow:0] c1_diff_low;

  logic signed [RoundedWidth:0] c2_e_re;
  logic signed [RoundedWidth:0] c2_e_im;
  logic signed [PWidth:0] c2_diff;
  logic [PWidth-1:0] c2_q;
  logic [PWidth-1:0] c2_p;

  logic [AccWidth-1:0] c1_norm;
  logic [AccWidth-1:0] c2_norm;
  logic [AccWidth-1:0] c3_norm;

  cplx24_t c3_e;
  logic signed [SumWidth-1:0] c3_e_re;
  logic signed [SumWidth-1:0] c3_e_im;
  logic [PWidth-1:0] c3_step;
  logic [PWidth-1:0] c3_q;
  logic [PWidth-1:0] c3_p;

  cplx24_t c4_e;
  logic [PLow:0] c4_p_low;
  logic [PWidth-PLow-1:0] c4_step_high;
  logic [PWidth-PLow-1:0] c4_p_high;
  logic [PWidth-1:0] c4_q;

  cplx24_t c5_e;
  logic [PWidth-1:0] c5_p;

  cplx24_t c6_e;
  logic [PLow:0] c6_d_low;
  logic [PWidth-PLow-1:0] c6_p_high;

  cplx24_t c7_e;
  logic [63:0] c7_d;

  cplx24_t c8_e;
  logic [63:0] c8_d;

  cplx24_t c9_e;
  logic [63:0] c9_d;
  logic [3:0][4:0] c9_chunk_zeros;

  cplx24_t c10_e;
  logic [63:0] c10_d;
  logic [5:0] c10_zeros;

  cplx24_t c11_e;
  logic [63:0] c11_d;
  logic [5:0] c11_zeros;

  cplx24_t c12_e;
  logic [23:0] c12_mantissa;
  logic [5:0] c12_exp;

  function automatic logic signed [SumWidth-1:0] sat28(input logic signed [RoundedWidth:0] value);
    if (value > (RoundedWidth + 1)'(2 ** (SumWidth - 1) - 1))
      return {1'b0, {(SumWidth - 1) {1'b1}}};
    if (value < -(RoundedWidth + 1)'(2 ** (SumWidth - 1))) return {1'b1, {(SumWidth - 1) {1'b0}}};
    return value[SumWidth-1:0];
  endfunction

  function automatic logic [4:0] clz16(input logic [15:0] value);
    for (int bit_index = 15; bit_index >= 0; bit_index--) begin
      if (value[bit_index]) return 5'(15 - bit_index);
    end
    return 5'd16;
  endfunction

  always_ff @(posedge clk) begin
    logic [1:0] beam;
    logic [PWidth-1:0] p_old;
    logic [PWidth-PLow-1:0] p_high_sum;
    logic [PWidth-PLow:0] d_high_sum;
    logic signed [7:0] exponent;

    // Stage 1, rnd(A, 20) in two steps, q - p low half. A decision brings
    // its e as d with a zero sum.
    begin
      logic [PWidth-1:0] q_in;
      beam = launch ? slot_beam[launch_slot] : dec_beam;
      q_in = launch ? sum_q : dec_q;
      if (launch) begin
        c1_ar_re <= RoundedWidth'(sum_a_re >>> (ErrShift - 1)) + RoundedWidth'(1);
        c1_ar_im <= RoundedWidth'(sum_a_im >>> (ErrShift - 1)) + RoundedWidth'(1);
        c1_d_re  <= SumWidth'(d_hold[launch_slot].re);
        c1_d_im  <= SumWidth'(d_hold[launch_slot].im);
      end else begin
        c1_ar_re <= '0;
        c1_ar_im <= '0;
        c1_d_re  <= dec_e_re;
        c1_d_im  <= dec_e_im;
      end
      c1_q <= q_in;
      p_old = '0;
      for (int index = 0; index < NumBeam; index++) begin
        if (beam == 2'(index)) begin
          p_old = p_mem[index];
        end
      end
      c1_p <= p_old;
      c1_diff_low <= {1'b0, q_in[PLow-1:0]} - {1'b0, p_old[PLow-1:0]};
    end

    // Start norm, for the contribution record only
    c1_norm <= sum_n;
    c2_norm <= c1_norm;
    c3_norm <= c2_norm;

    // Stage 2, d - rnd(A, 20), q - p high half
    c2_e_re <= (RoundedWidth + 1)'(c1_d_re) - (RoundedWidth + 1)'(c1_ar_re >>> 1);
    c2_e_im <= (RoundedWidth + 1)'(c1_d_im) - (RoundedWidth + 1)'(c1_ar_im >>> 1);
    c2_diff <= {
      (PWidth - PLow + 1)'(c1_q[PWidth-1:PLow]) - (PWidth - PLow + 1)'(c1_p[PWidth-1:PLow])
          - (PWidth - PLow + 1)'(c1_diff_low[PLow]),
      c1_diff_low[PLow-1:0]
    };
    c2_q <= c1_q;
    c2_p <= c1_p;

    // Stage 3, saturate e, floor((q - p) / 2^s)
    c3_e.re <= sat24(64'(c2_e_re));
    c3_e.im <= sat24(64'(c2_e_im));
    c3_e_re <= sat28(c2_e_re);
    c3_e_im <= sat28(c2_e_im);
    c3_step <= PWidth'(c2_diff >>> ctx_smooth_2);
    c3_q <= c2_q;
    c3_p <= c2_p;

    // Stage 4, p + step low half
    c4_e <= c3_e;
    c4_p_low <= {1'b0, c3_p[PLow-1:0]} + {1'b0, c3_step[PLow-1:0]};
    c4_step_high <= c3_step[PWidth-1:PLow];
    c4_p_high <= c3_p[PWidth-1:PLow];
    c4_q <= c3_q;

    // Stage 5, high half, reload
    c5_e <= c4_e;
    p_high_sum = c4_p_high + c4_step_high + (PWidth - PLow)'(c4_p_low[PLow]);
    if (ctx_reload_4) begin
      c5_p <= c4_q;
    end else begin
      c5_p <= {p_high_sum[PWidth-PLow-1:0], c4_p_low[PLow-1:0]};
    end

    // Stage 6, D = p + delta low half
    c6_e <= c5_e;
    c6_d_low <= {1'b0, c5_p[PLow-1:0]} + {1'b0, ctx_delta_5[PLow-1:0]};
    c6_p_high <= c5_p[PWidth-1:PLow];

    // Stage 7, high half
    c7_e <= c6_e;
    d_high_sum = (PWidth - PLow + 1)'(c6_p_high) + (PWidth - PLow + 1)'(ctx_delta_6[31:PLow])
        + (PWidth - PLow + 1)'(c6_d_low[PLow]);
    c7_d <= 64'({d_high_sum, c6_d_low[PLow-1:0]});

    // Stage 8, D = 1 when zero
    c8_e <= c7_e;
    c8_d <= (c7_d == '0) ? 64'd1 : c7_d;

    // Stage 9, leading zeros per 16-bit chunk
    c9_e <= c8_e;
    c9_d <= c8_d;
    for (int chunk = 0; chunk < 4; chunk++) begin
      c9_chunk_zeros[chunk] <= clz16(c8_d[chunk*16+:16]);
    end

    // Stage 10, leading zeros of D
    c10_e <= c9_e;
    c10_d <= c9_d;
    if (!c9_chunk_zeros[3][4]) begin
      c10_zeros <= 6'(c9_chunk_zeros[3]);
    end else if (!c9_chunk_zeros[2][4]) begin
      c10_zeros <= 6'd16 + 6'(c9_chunk_zeros[2]);
    end else if (!c9_chunk_zeros[1][4]) begin
      c10_zeros <= 6'd32 + 6'(c9_chunk_zeros[1]);
    end else begin
      c10_zeros <= 6'd48 + 6'(c9_chunk_zeros[0]);
    end

    // Stage 11, coarse normalization
    c11_e <= c10_e;
    c11_d <= c10_d << {c10_zeros[5:3], 3'b000};
    c11_zeros <= c10_zeros;

    // Stage 12, fine normalization, M and h = max(0, 43 + k - n_z)
    c12_e <= c11_e;
    c12_mantissa <= 24'(c11_d << c11_zeros[2:0] >> 40);
    exponent = 8'(ExpOffset) + 8'(ctx_mu_11) - 8'(c11_zeros);
    c12_exp <= (exponent < 0) ? 6'd0 : 6'(exponent);

    // Power write-back
    for (int index = 0; index < NumBeam; index++) begin
      if (c_valid[5] && !c_con[5] && ctx_beam_5 == 2'(index)) begin
        p_mem[index] <= c5_p;
      end
    end
  end

  assign con_valid      = c_valid[3] && c_con[3];
  assign con_e_re       = c3_e_re;
  assign con_e_im       = c3_e_im;
  assign con_q          = c3_q;
  assign con_norm       = c3_norm;

  assign recip_valid    = c_valid[ChainStages] && !c_con[ChainStages];
  assign recip_mantissa = c12_mantissa;
  assign recip_side     = {c12_e, c12_exp, c_slot[ChainStages]};

  cplx24_t r_e;
  logic [5:0] r_exp;
  logic [SlotWidth-1:0] r_slot;
  assign {r_e, r_exp, r_slot} = r_side;

  // g = sat24(rnd(conj(e) * R, 24))
  logic [3:0] g_valid;
  logic [3:0][SlotWidth-1:0] g_slot;
  logic [3:0][5:0] g_exp;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      g_valid <= '0;
    end else begin
      g_valid <= {g_valid[2:0], r_valid};
    end
  end

  always_ff @(posedge clk) begin
    g_slot <= {g_slot[2:0], r_slot};
    g_exp  <= {g_exp[2:0], r_exp};
  end

  localparam int unsigned GainProdWidth = WaWidth + 1 + WaWidth + 1;

  logic signed [WaWidth:0] neg_e_im;
  assign neg_e_im = -(WaWidth + 1)'(r_e.im);

  logic signed [WaWidth+Half+1:0] g1_part[4];
  logic signed [GainProdWidth-1:0] g2_re;
  logic signed [GainProdWidth-1:0] g2_im;
  logic signed [GainProdWidth-GainShift+1:0] g3_re;
  logic signed [GainProdWidth-GainShift+1:0] g3_im;
  cplx24_t g4_gain;

  always_ff @(posedge clk) begin
    g1_part[0] <= (WaWidth + Half + 2)'(r_e.re) * $signed((WaWidth + Half + 2)'(r_recip[23:Half]));
    g1_part[1] <= (WaWidth + Half + 2)'(r_e.re) * $signed((WaWidth + Half + 2)'(r_recip[Half-1:0]));
    g1_part[2] <= (WaWidth + Half + 2)'(neg_e_im) * $signed(
        (WaWidth + Half + 2)'(r_recip[23:Half])
    );
    g1_part[3] <= (WaWidth + Half + 2)'(neg_e_im) * $signed(
        (WaWidth + Half + 2)'(r_recip[Half-1:0])
    );

    g2_re <= (GainProdWidth'(g1_part[0]) <<< Half) + GainProdWidth'(g1_part[1]);
    g2_im <= (GainProdWidth'(g1_part[2]) <<< Half) + GainProdWidth'(g1_part[3]);

    g3_re <= (GainProdWidth - GainShift + 2)'(g2_re >>> (GainShift - 1)) + (GainProdWidth - GainShift + 2)'(1);
    g3_im <= (GainProdWidth - GainShift + 2)'(g2_im >>> (GainShift - 1)) + (GainProdWidth - GainShift + 2)'(1);

    g4_gain.re <= sat24(64'(g3_re >>> 1));
    g4_gain.im <= sat24(64'(g3_im >>> 1));
  end

  assign result_valid = g_valid[3];
  assign result_slot  = g_slot[3];
  assign result_gain  = g4_gain;
  assign result_exp   = g_exp[3];

  // The last stage's context is not read, and each delta half in one stage
  logic unused_ctx;
  assign unused_ctx = ^{c_dec[ChainStages], c_ctx[ChainStages], ctx_delta_5[31:PLow],
                        ctx_delta_6[PLow-1:0]};

endmodule
