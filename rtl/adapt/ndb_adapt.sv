// Adaptation engine: pass sequencer, 64-lane MAC array and NLMS tail
//
// The sequencer streams each beam's page, one word per clock, to the MAC array
// and the commit path. The MAC array forms d and one u_l per clock, and the
// tail turns them into the beam's new wa.
//
// In cascade roles the passes end in contribution records, the held passes
// wait for their update records, and the last chip decides on its merged
// records.
module ndb_adapt
  import ndb_pkg::*;
  import ndb_adapt_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter  int unsigned NumElem = 16,
    parameter  int unsigned NumBeam = 4,
    localparam int unsigned Entries = NumElem * StTaps
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic rst_async_n,
    input logic rst_sync_n,
    input logic soft_rst_early,

    // Distributed adaptation
    input  logic                   cascade,
    input  logic                   last,
    input  logic     [       15:0] hold_timeout,
    input  index_t                 index,
    output logic                   contrib_valid,
    output contrib_t               contrib,
    input  logic                   merged_valid,
    output logic                   merged_ready,
    input  contrib_t               merged,
    output logic                   decided_valid,
    output update_t                decided,
    input  logic                   rec_update_valid,
    input  update_t                rec_update,
    input  index_t                 rec_update_apply,
    input  logic                   rec_update_late,
    output logic     [NumBeam-1:0] commit_write,
    output logic                   late_update,
    output logic                   hold_expired,

    input adapt_cfg_t cfg,

    ndb_snap_if.engine snap,

    // Page store read port, data one clock after rd_en
    output logic                                rd_en,
    output logic [        1:0]                  rd_beam,
    output logic                                rd_page,
    output logic [        5:0]                  rd_word,
    input  logic [Entries-1:0][2*CoefWidth-1:0] rd_data,

    ndb_page_if.engine page,

    // Commit path, one report per pass
    input logic       commit_done,
    input logic [1:0] commit_done_beam,
    input logic       commit_done_guard,
    input logic       commit_idle,

    output logic   [NumBeam-1:0]       frozen,
    output logic   [NumBeam-1:0]       page_sel,
    output logic   [NumBeam-1:0]       tripped,
    output logic   [NumBeam-1:0]       acquiring,
    output logic   [NumBeam-1:0][ 1:0] page_held,
    output logic   [NumBeam-1:0]       trip_pulse,
    output index_t [NumBeam-1:0]       pass_index,
    output logic   [NumBeam-1:0][31:0] pass_count,

    output logic                              update_valid,
    output logic [        1:0]                update_beam,
    output logic [Entries-1:0][2*WaWidth-1:0] update_wa
);

  // One u buffer per beam, which cascade roles need to hold their passes
  localparam int unsigned Slots = (NumBeam > 2) ? NumBeam : 2;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned SumWidth = 28;
  localparam int unsigned AccWidth = 56;

  // Sequencer to MAC array
  logic                                         mac_in_valid;
  logic                                         mac_in_first;
  logic                                         mac_in_last;
  logic        [SlotWidth-1:0]                  mac_in_slot;
  logic        [          5:0]                  mac_in_word;
  cplx24_t                                      mac_in_wa;
  logic        [  Entries-1:0][2*CoefWidth-1:0] mac_in_word_data;
  logic        [  Entries-1:0][ 2*CalWidth-1:0] mac_in_sample;

  // MAC array to tail
  logic                                         mac_valid;
  logic                                         mac_first;
  logic                                         mac_last;
  logic        [SlotWidth-1:0]                  mac_slot;
  logic        [          5:0]                  mac_word;
  cplx24_t                                      mac_value;
  cplx24_t                                      mac_wa;

  // Sequencer and tail
  logic                                         tail_ctx_write;
  logic        [SlotWidth-1:0]                  tail_ctx_slot;
  logic        [          1:0]                  tail_ctx_beam;
  logic        [          5:0]                  tail_ctx_num_aux;
  logic        [          3:0]                  tail_ctx_mu;
  logic        [          4:0]                  tail_ctx_leak;
  logic        [          3:0]                  tail_ctx_smooth;
  logic                                         tail_ctx_reload;
  logic        [         31:0]                  tail_ctx_delta;
  logic        [         31:0]                  tail_ctx_guard;
  logic        [          1:0]                  tail_rd_beam;
  logic        [          5:0]                  tail_rd_entry;
  cplx24_t                                      tail_rd_wa;
  logic        [  NumBeam-1:0]                  tail_clear_wa;
  logic        [    Slots-1:0]                  tail_slot_release;
  logic                                         tail_done_valid;
  logic        [          1:0]                  tail_done_beam;
  logic                                         tail_done_trip;

  // Contribution records
  logic                                         rec_push;
  rec_kind_e                                    rec_kind;
  logic        [          1:0]                  rec_beam;
  logic        [         27:0]                  rec_snap;
  logic        [          7:0]                  rec_applied;
  logic                                         rec_frozen;
  logic                                         rec_ready;
  logic                                         con_valid;
  logic signed [ SumWidth-1:0]                  con_e_re;
  logic signed [ SumWidth-1:0]                  con_e_im;
  logic        [ AccWidth-1:0]                  con_q;
  logic        [ AccWidth-1:0]                  con_norm;
  logic                                         pass_end;
  logic        [          1:0]                  pass_end_beam;

  // Held passes
  logic                                         wb_valid;
  logic        [          1:0]                  wb_beam;
  cplx24_t                                      wb_gain;
  logic        [          5:0]                  wb_exp;
  logic        [          4:0]                  wb_leak;
  logic        [  NumBeam-1:0]                  hold_trip;
  logic        [  NumBeam-1:0]                  hold_trip_counted;
  logic        [  NumBeam-1:0]                  hold_release;
  logic        [  NumBeam-1:0]                  hold_applied;

  // Decisions
  logic        [  NumBeam-1:0]                  dec_reload;
  logic        [  NumBeam-1:0]                  dec_commit_due;
  logic        [  NumBeam-1:0]                  dec_acquiring;
  logic                                         dec_taken;
  logic        [          1:0]                  dec_beam;
  logic                                         dec_step;
  logic                                         launch;
  logic                                         dec_valid;
  logic signed [ SumWidth-1:0]                  dec_e_re;
  logic signed [ SumWidth-1:0]                  dec_e_im;
  logic        [ AccWidth-1:0]                  dec_q;
  logic        [          3:0]                  dec_mu;
  logic        [          3:0]                  dec_smooth;
  logic                                         dec_reload_in;
  logic        [         31:0]                  dec_delta;
  logic                                         dec_result_valid;
  cplx24_t                                      dec_result_gain;
  logic        [          5:0]                  dec_result_exp;

  ndb_adapt_seq #(
      .NumElem(NumElem),
      .NumBeam(NumBeam),
      .Slots  (Slots)
  ) u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .soft_rst         (soft_rst),
      .cascade          (cascade),
      .cfg              (cfg),
      .snap             (snap),
      .rd_en            (rd_en),
      .rd_beam          (rd_beam),
      .rd_page          (rd_page),
      .rd_word          (rd_word),
      .rd_data          (rd_data),
      .page             (page),
      .commit_done      (commit_done),
      .commit_done_beam (commit_done_beam),
      .commit_done_guard(commit_done_guard),
      .commit_idle      (commit_idle),
      .frozen           (frozen),
      .page_sel         (page_sel),
      .tripped          (tripped),
      .acquiring        (acquiring),
      .page_held        (page_held),
      .trip_pulse       (trip_pulse),
      .pass_index       (pass_index),
      .pass_count       (pass_count),
      .mac_in_valid     (mac_in_valid),
      .mac_in_first     (mac_in_first),
      .mac_in_last      (mac_in_last),
      .mac_in_slot      (mac_in_slot),
      .mac_in_word      (mac_in_word),
      .mac_in_wa        (mac_in_wa),
      .mac_in_word_data (mac_in_word_data),
      .mac_in_sample    (mac_in_sample),
      .tail_ctx_write   (tail_ctx_write),
      .tail_ctx_slot    (tail_ctx_slot),
      .tail_ctx_beam    (tail_ctx_beam),
      .tail_ctx_num_aux (tail_ctx_num_aux),
      .tail_ctx_mu      (tail_ctx_mu),
      .tail_ctx_leak    (tail_ctx_leak),
      .tail_ctx_smooth  (tail_ctx_smooth),
      .tail_ctx_reload  (tail_ctx_reload),
      .tail_ctx_delta   (tail_ctx_delta),
      .tail_ctx_guard   (tail_ctx_guard),
      .tail_rd_beam     (tail_rd_beam),
      .tail_rd_entry    (tail_rd_entry),
      .tail_rd_wa       (tail_rd_wa),
      .tail_clear_wa    (tail_clear_wa),
      .tail_slot_release(tail_slot_release),
      .tail_done_valid  (tail_done_valid),
      .tail_done_beam   (tail_done_beam),
      .tail_done_trip   (tail_done_trip),
      .rec_push         (rec_push),
      .rec_kind         (rec_kind),
      .rec_beam         (rec_beam),
      .rec_snap         (rec_snap),
      .rec_applied      (rec_applied),
      .rec_frozen       (rec_frozen),
      .rec_ready        (rec_ready),
      .hold_release     (hold_release),
      .hold_applied     (hold_applied),
      .hold_trip        (hold_trip),
      .dec_taken        (dec_taken),
      .dec_beam         (dec_beam),
      .dec_step         (dec_step),
      .dec_reload       (dec_reload),
      .dec_commit_due   (dec_commit_due),
      .dec_acquiring    (dec_acquiring)
  );

  ndb_adapt_mac #(
      .NumElem(NumElem),
      .Slots  (Slots)
  ) u_mac (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (soft_rst),
      .in_valid    (mac_in_valid),
      .in_first    (mac_in_first),
      .in_last     (mac_in_last),
      .in_slot     (mac_in_slot),
      .in_word     (mac_in_word),
      .in_wa       (mac_in_wa),
      .in_word_data(mac_in_word_data),
      .in_sample   (mac_in_sample),
      .out_valid   (mac_valid),
      .out_first   (mac_first),
      .out_last    (mac_last),
      .out_slot    (mac_slot),
      .out_word    (mac_word),
      .out_value   (mac_value),
      .out_wa      (mac_wa)
  );

  ndb_adapt_tail #(
      .NumElem(NumElem),
      .NumBeam(NumBeam),
      .Slots  (Slots)
  ) u_tail (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (soft_rst),
      .rst_async_n     (rst_async_n),
      .rst_sync_n      (rst_sync_n),
      .soft_rst_early  (soft_rst_early),
      .cascade         (cascade),
      .con_valid       (con_valid),
      .con_e_re        (con_e_re),
      .con_e_im        (con_e_im),
      .con_q           (con_q),
      .con_norm        (con_norm),
      .launch          (launch),
      .dec_valid       (dec_valid),
      .dec_beam        (dec_beam),
      .dec_e_re        (dec_e_re),
      .dec_e_im        (dec_e_im),
      .dec_q           (dec_q),
      .dec_mu          (dec_mu),
      .dec_smooth      (dec_smooth),
      .dec_reload      (dec_reload_in),
      .dec_delta       (dec_delta),
      .dec_result_valid(dec_result_valid),
      .dec_result_gain (dec_result_gain),
      .dec_result_exp  (dec_result_exp),
      .wb_valid        (wb_valid),
      .wb_beam         (wb_beam),
      .wb_gain         (wb_gain),
      .wb_exp          (wb_exp),
      .wb_leak         (wb_leak),
      .trip_valid      (hold_trip),
      .trip_counted    (hold_trip_counted),
      .ctx_write       (tail_ctx_write),
      .ctx_slot        (tail_ctx_slot),
      .ctx_beam        (tail_ctx_beam),
      .ctx_num_aux     (tail_ctx_num_aux),
      .ctx_mu          (tail_ctx_mu),
      .ctx_leak        (tail_ctx_leak),
      .ctx_smooth      (tail_ctx_smooth),
      .ctx_reload      (tail_ctx_reload),
      .ctx_delta       (tail_ctx_delta),
      .ctx_guard       (tail_ctx_guard),
      .st_valid        (mac_valid),
      .st_first        (mac_first),
      .st_last         (mac_last),
      .st_slot         (mac_slot),
      .st_word         (mac_word),
      .st_value        (mac_value),
      .st_wa           (mac_wa),
      .rd_beam         (tail_rd_beam),
      .rd_entry        (tail_rd_entry),
      .rd_wa           (tail_rd_wa),
      .clear_wa        (tail_clear_wa),
      .slot_release    (tail_slot_release),
      .done_valid      (tail_done_valid),
      .done_beam       (tail_done_beam),
      .done_trip       (tail_done_trip),
      .update_valid    (update_valid),
      .update_beam     (update_beam),
      .update_wa       (update_wa)
  );

  // Contribution records in key order
  ndb_adapt_contrib #(
      .NumBeam(NumBeam)
  ) u_contrib (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (soft_rst),
      .rec_push       (rec_push),
      .rec_kind       (rec_kind),
      .rec_beam       (rec_beam),
      .rec_snap       (rec_snap),
      .rec_applied    (rec_applied),
      .rec_frozen     (rec_frozen),
      .rec_ready      (rec_ready),
      .con_valid      (con_valid),
      .con_e_re       (con_e_re),
      .con_e_im       (con_e_im),
      .con_q          (con_q),
      .con_norm       (con_norm),
      .abandon        (hold_trip),
      .contrib_valid  (contrib_valid),
      .contrib        (contrib),
      .pass_end       (pass_end),
      .pass_end_beam  (pass_end_beam)
  );

  // Held passes and their update records
  ndb_adapt_hold #(
      .NumBeam(NumBeam)
  ) u_hold (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (soft_rst),
      .hold_timeout    (hold_timeout),
      .index           (index),
      .hold_valid      (rec_push && rec_kind == KindPass),
      .hold_beam       (rec_beam),
      .hold_snap       (rec_snap),
      .pass_end        (pass_end),
      .pass_end_beam   (pass_end_beam),
      .rec_update_valid(rec_update_valid && cascade),
      .rec_update      (rec_update),
      .rec_update_apply(rec_update_apply),
      .rec_update_late (rec_update_late),
      .wb_valid        (wb_valid),
      .wb_beam         (wb_beam),
      .wb_gain         (wb_gain),
      .wb_exp          (wb_exp),
      .wb_leak         (wb_leak),
      .commit_write    (commit_write),
      .trip_valid      (hold_trip),
      .trip_counted    (hold_trip_counted),
      .release_pass    (hold_release),
      .applied         (hold_applied),
      .late_update     (late_update),
      .hold_expired    (hold_expired)
  );

  // Decisions of the last chip
  ndb_adapt_decide #(
      .NumBeam(NumBeam)
  ) u_decide (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (soft_rst),
      .last          (last),
      .cfg           (cfg),
      .merged_valid  (merged_valid),
      .merged_ready  (merged_ready),
      .merged        (merged),
      .dec_reload    (dec_reload),
      .dec_commit_due(dec_commit_due),
      .dec_acquiring (dec_acquiring),
      .dec_taken     (dec_taken),
      .dec_beam      (dec_beam),
      .dec_step      (dec_step),
      .launch        (launch),
      .step_valid    (dec_valid),
      .step_e_re     (dec_e_re),
      .step_e_im     (dec_e_im),
      .step_q        (dec_q),
      .step_mu       (dec_mu),
      .step_smooth   (dec_smooth),
      .step_reload   (dec_reload_in),
      .step_delta    (dec_delta),
      .result_valid  (dec_result_valid),
      .result_gain   (dec_result_gain),
      .result_exp    (dec_result_exp),
      .decided_valid (decided_valid),
      .decided       (decided)
  );

endmodule
