// NLMS tail of the adaptation engine: error, power, step and wa write-back
//
// The sums stage stores the d and u stream of a pass in one of two u buffers
// and sums conj(wa)*u, and the step stage sums |u|^2 beside it. At the end
// of the pass the step stage forms e, smooths p and normalizes delta + p, the
// reciprocal inverts it, and the step stage forms g. The update stage then
// rewrites wa one entry per clock.
// The next beam's pass streams into the other u buffer meanwhile, and a buffer
// is handed back to the sequencer as soon as its update has started reading it.
//
// In cascade roles each beam has its own u buffer, a pass ends in e and q for
// its contribution record, the write-back takes g, h and the leakage from the
// update record, and the last chip's decisions use the step stage and the
// reciprocal.
module ndb_adapt_tail
  import ndb_pkg::*;
  import ndb_adapt_pkg::*;
#(
    parameter  int unsigned NumElem   = 16,
    parameter  int unsigned NumBeam   = 4,
    parameter  int unsigned Slots     = 2,
    localparam int unsigned SlotWidth = $clog2(Slots),
    localparam int unsigned Entries   = NumElem * StTaps,
    localparam int unsigned SumWidth  = 28,
    localparam int unsigned AccWidth  = 56
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic rst_async_n,
    input logic rst_sync_n,
    input logic soft_rst_early,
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

    // d and u from the MAC array
    input logic                    st_valid,
    input logic                    st_first,
    input logic                    st_last,
    input logic    [SlotWidth-1:0] st_slot,
    input logic    [          5:0] st_word,
    input cplx24_t                 st_value,
    input cplx24_t                 st_wa,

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
    output logic [Entries-1:0][2*WaWidth-1:0] update_wa,

    // Cascade roles: e and q of each pass, and the norm of each beam's wa
    output logic                       con_valid,
    output logic signed [SumWidth-1:0] con_e_re,
    output logic signed [SumWidth-1:0] con_e_im,
    output logic        [AccWidth-1:0] con_q,
    output logic        [AccWidth-1:0] con_norm,

    // Last chip's decisions through the step stage
    output logic                       launch,
    input  logic                       dec_valid,
    input  logic        [         1:0] dec_beam,
    input  logic signed [SumWidth-1:0] dec_e_re,
    input  logic signed [SumWidth-1:0] dec_e_im,
    input  logic        [AccWidth-1:0] dec_q,
    input  logic        [         3:0] dec_mu,
    input  logic        [         3:0] dec_smooth,
    input  logic                       dec_reload,
    input  logic        [        31:0] dec_delta,
    output logic                       dec_result_valid,
    output cplx24_t                    dec_result_gain,
    output logic        [         5:0] dec_result_exp,

    // Update records at their apply index
    input logic                  wb_valid,
    input logic    [        1:0] wb_beam,
    input cplx24_t               wb_gain,
    input logic    [        5:0] wb_exp,
    input logic    [        4:0] wb_leak,
    input logic    [NumBeam-1:0] trip_valid,
    input logic    [NumBeam-1:0] trip_counted
);

  localparam int unsigned MaxAux = Entries - 1;
  localparam int unsigned SideWidth = 2 * WaWidth + 6 + SlotWidth;

  // Sums to step stage
  cplx24_t     [    Slots-1:0][MaxAux-1:0] ubuf;
  cplx24_t     [    Slots-1:0]             d_hold;
  logic        [SlotWidth-1:0]             launch_slot;
  logic signed [ AccWidth-1:0]             sum_a_re;
  logic signed [ AccWidth-1:0]             sum_a_im;
  logic        [ AccWidth-1:0]             sum_n;

  // Pass context of each u buffer
  logic        [    Slots-1:0][       1:0] slot_beam;
  logic        [    Slots-1:0][       5:0] slot_num_aux;
  logic        [    Slots-1:0][       4:0] slot_leak;
  logic        [    Slots-1:0][      31:0] slot_guard;

  // Step stage and reciprocal
  logic                                    recip_valid;
  logic        [         23:0]             recip_mantissa;
  logic        [SideWidth-1:0]             recip_side;
  logic                                    r_valid;
  logic        [         23:0]             r_recip;
  logic        [SideWidth-1:0]             r_side;

  // Step stage to update stage, or to the decisions in cascade roles
  logic                                    step_valid;
  logic        [SlotWidth-1:0]             step_slot;
  cplx24_t                                 step_gain;
  logic        [          5:0]             step_exp;
  logic                                    result_valid;
  logic        [SlotWidth-1:0]             result_slot;
  cplx24_t                                 result_gain;
  logic        [          5:0]             result_exp;

  // Update stage to its products and rounding
  logic        [SlotWidth-1:0]             mul_slot;
  logic        [          5:0]             mul_entry;
  cplx24_t                                 mul_u1_wa;
  cplx24_t                                 mul_u1_gain;
  logic        [          4:0]             mul_u1_leak;
  logic        [          4:0]             mul_u2_leak;
  logic        [          5:0]             mul_u4_exp;
  logic        [          5:0]             mul_u5_exp;
  logic        [          5:0]             mul_u6_exp;
  cplx24_t                                 mul_new_wa;

  ndb_adapt_sums #(
      .NumElem(NumElem),
      .Slots  (Slots)
  ) u_sums (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .st_valid   (st_valid),
      .st_first   (st_first),
      .st_last    (st_last),
      .st_slot    (st_slot),
      .st_word    (st_word),
      .st_value   (st_value),
      .st_wa      (st_wa),
      .ubuf       (ubuf),
      .d_hold     (d_hold),
      .launch     (launch),
      .launch_slot(launch_slot),
      .sum_a_re   (sum_a_re),
      .sum_a_im   (sum_a_im)
  );

  // Start norm of each pass, for cascade roles
  ndb_adapt_norm u_norm (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .st_valid(st_valid),
      .st_first(st_first),
      .st_wa   (st_wa),
      .sum_n   (sum_n)
  );

  ndb_adapt_step #(
      .NumBeam(NumBeam),
      .Slots  (Slots)
  ) u_step (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .cascade       (cascade),
      .ctx_write     (ctx_write),
      .ctx_slot      (ctx_slot),
      .ctx_beam      (ctx_beam),
      .ctx_num_aux   (ctx_num_aux),
      .ctx_mu        (ctx_mu),
      .ctx_leak      (ctx_leak),
      .ctx_smooth    (ctx_smooth),
      .ctx_reload    (ctx_reload),
      .ctx_delta     (ctx_delta),
      .ctx_guard     (ctx_guard),
      .slot_beam     (slot_beam),
      .slot_num_aux  (slot_num_aux),
      .slot_leak     (slot_leak),
      .slot_guard    (slot_guard),
      .st_valid      (st_valid),
      .st_first      (st_first),
      .st_value      (st_value),
      .launch        (launch),
      .launch_slot   (launch_slot),
      .sum_a_re      (sum_a_re),
      .sum_a_im      (sum_a_im),
      .sum_n         (sum_n),
      .d_hold        (d_hold),
      .con_valid     (con_valid),
      .con_e_re      (con_e_re),
      .con_e_im      (con_e_im),
      .con_q         (con_q),
      .con_norm      (con_norm),
      .dec_valid     (dec_valid),
      .dec_beam      (dec_beam),
      .dec_e_re      (dec_e_re),
      .dec_e_im      (dec_e_im),
      .dec_q         (dec_q),
      .dec_mu        (dec_mu),
      .dec_smooth    (dec_smooth),
      .dec_reload    (dec_reload),
      .dec_delta     (dec_delta),
      .recip_valid   (recip_valid),
      .recip_mantissa(recip_mantissa),
      .recip_side    (recip_side),
      .r_valid       (r_valid),
      .r_recip       (r_recip),
      .r_side        (r_side),
      .result_valid  (step_valid),
      .result_slot   (step_slot),
      .result_gain   (step_gain),
      .result_exp    (step_exp)
  );

  // In cascade roles the step stage's results are decisions, and the update
  // stage takes the update records
  assign dec_result_valid = cascade && step_valid;
  assign dec_result_gain  = step_gain;
  assign dec_result_exp   = step_exp;

  assign result_valid     = cascade ? wb_valid : step_valid;
  assign result_slot      = cascade ? SlotWidth'(wb_beam) : step_slot;
  assign result_gain      = cascade ? wb_gain : step_gain;
  assign result_exp       = cascade ? wb_exp : step_exp;

  // The upper beam bit goes unused below three beams
  logic unused_beam;
  assign unused_beam = ^wb_beam;

  ndb_recip #(
      .SideWidth(SideWidth)
  ) u_recip (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .in_valid   (recip_valid),
      .in_mantissa(recip_mantissa),
      .in_side    (recip_side),
      .out_valid  (r_valid),
      .out_recip  (r_recip),
      .out_side   (r_side)
  );

  // Update stage
  ndb_adapt_update #(
      .NumElem(NumElem),
      .NumBeam(NumBeam),
      .Slots  (Slots)
  ) u_update (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .rst_async_n   (rst_async_n),
      .rst_sync_n    (rst_sync_n),
      .soft_rst_early(soft_rst_early),
      .cascade       (cascade),
      .result_valid  (result_valid),
      .result_slot   (result_slot),
      .result_in_gain(result_gain),
      .result_in_exp (result_exp),
      .result_in_leak(wb_leak),
      .slot_beam     (slot_beam),
      .slot_num_aux  (slot_num_aux),
      .slot_leak     (slot_leak),
      .slot_guard    (slot_guard),
      .trip_valid    (trip_valid),
      .trip_counted  (trip_counted),
      .mul_slot      (mul_slot),
      .mul_entry     (mul_entry),
      .mul_u1_wa     (mul_u1_wa),
      .mul_u1_gain   (mul_u1_gain),
      .mul_u1_leak   (mul_u1_leak),
      .mul_u2_leak   (mul_u2_leak),
      .mul_u4_exp    (mul_u4_exp),
      .mul_u5_exp    (mul_u5_exp),
      .mul_u6_exp    (mul_u6_exp),
      .mul_new_wa    (mul_new_wa),
      .rd_beam       (rd_beam),
      .rd_entry      (rd_entry),
      .rd_wa         (rd_wa),
      .clear_wa      (clear_wa),
      .slot_release  (slot_release),
      .done_valid    (done_valid),
      .done_beam     (done_beam),
      .done_trip     (done_trip),
      .update_valid  (update_valid),
      .update_beam   (update_beam),
      .update_wa     (update_wa)
  );

  // Products and rounding of the update stage
  ndb_adapt_update_mul #(
      .NumElem(NumElem),
      .Slots  (Slots)
  ) u_update_mul (
      .clk    (clk),
      .ubuf   (ubuf),
      .slot   (mul_slot),
      .entry  (mul_entry),
      .u1_wa  (mul_u1_wa),
      .u1_gain(mul_u1_gain),
      .u1_leak(mul_u1_leak),
      .u2_leak(mul_u2_leak),
      .u4_exp (mul_u4_exp),
      .u5_exp (mul_u5_exp),
      .u6_exp (mul_u6_exp),
      .new_wa (mul_new_wa)
  );

endmodule
