// Adaptation engine: pass sequencer, 64-lane MAC array and NLMS tail
//
// The sequencer streams each beam's page, one word per clock, to the MAC array
// and the commit path. The MAC array forms d and one u_l per clock, and the
// tail turns them into the beam's new wa.
module ndb_adapt
  import ndb_pkg::*;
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

  // Sequencer to MAC array
  logic                                   mac_in_valid;
  logic                                   mac_in_first;
  logic                                   mac_in_last;
  logic                                   mac_in_slot;
  logic    [        5:0]                  mac_in_word;
  cplx24_t                                mac_in_wa;
  logic    [Entries-1:0][2*CoefWidth-1:0] mac_in_word_data;
  logic    [Entries-1:0][ 2*CalWidth-1:0] mac_in_sample;

  // MAC array to tail
  logic                                   mac_valid;
  logic                                   mac_first;
  logic                                   mac_last;
  logic                                   mac_slot;
  logic    [        5:0]                  mac_word;
  cplx24_t                                mac_value;
  cplx24_t                                mac_wa;

  // Sequencer and tail
  logic                                   tail_ctx_write;
  logic                                   tail_ctx_slot;
  logic    [        1:0]                  tail_ctx_beam;
  logic    [        5:0]                  tail_ctx_num_aux;
  logic    [        3:0]                  tail_ctx_mu;
  logic    [        4:0]                  tail_ctx_leak;
  logic    [        3:0]                  tail_ctx_smooth;
  logic                                   tail_ctx_reload;
  logic    [       31:0]                  tail_ctx_delta;
  logic    [       31:0]                  tail_ctx_guard;
  logic    [        1:0]                  tail_rd_beam;
  logic    [        5:0]                  tail_rd_entry;
  cplx24_t                                tail_rd_wa;
  logic    [NumBeam-1:0]                  tail_clear_wa;
  logic    [        1:0]                  tail_slot_release;
  logic                                   tail_done_valid;
  logic    [        1:0]                  tail_done_beam;
  logic                                   tail_done_trip;

  ndb_adapt_seq #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .soft_rst         (soft_rst),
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
      .tail_done_trip   (tail_done_trip)
  );

  ndb_adapt_mac #(
      .NumElem(NumElem)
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
      .NumBeam(NumBeam)
  ) u_tail (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (soft_rst),
      .rst_async_n   (rst_async_n),
      .rst_sync_n    (rst_sync_n),
      .soft_rst_early(soft_rst_early),
      .ctx_write     (tail_ctx_write),
      .ctx_slot      (tail_ctx_slot),
      .ctx_beam      (tail_ctx_beam),
      .ctx_num_aux   (tail_ctx_num_aux),
      .ctx_mu        (tail_ctx_mu),
      .ctx_leak      (tail_ctx_leak),
      .ctx_smooth    (tail_ctx_smooth),
      .ctx_reload    (tail_ctx_reload),
      .ctx_delta     (tail_ctx_delta),
      .ctx_guard     (tail_ctx_guard),
      .st_valid      (mac_valid),
      .st_first      (mac_first),
      .st_last       (mac_last),
      .st_slot       (mac_slot),
      .st_word       (mac_word),
      .st_value      (mac_value),
      .st_wa         (mac_wa),
      .rd_beam       (tail_rd_beam),
      .rd_entry      (tail_rd_entry),
      .rd_wa         (tail_rd_wa),
      .clear_wa      (tail_clear_wa),
      .slot_release  (tail_slot_release),
      .done_valid    (tail_done_valid),
      .done_beam     (tail_done_beam),
      .done_trip     (tail_done_trip),
      .update_valid  (update_valid),
      .update_beam   (update_beam),
      .update_wa     (update_wa)
  );

endmodule
