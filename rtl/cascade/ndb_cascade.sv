// Multi-chip cascade. A middle or last chip delays its own partial beam by
// CAS_LAG beats, adds the upstream partial of the same sample index from the
// link, rounds the sum to its beam outputs and, on a middle chip, sends it on.
// A first chip sends its own partial, and a first or standalone chip rounds
// its own partial to the beam outputs. The frame flag at the combiner input
// lets the receiver check the marker of a beat that arrives before its local
// beat. The record path of the distributed adaptation runs beside it on the
// record words of both links. Every link output comes straight from a flop.
// The flops clear from the first clock of a soft reset, and the unit's reset
// asserts on a clock edge, so the link outputs change only on clock edges.
module ndb_cascade
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned NumBeam = 4,
    localparam int unsigned LinkDataWidth = NumBeam * SamplesPerClk * 2 * LinkWidth
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  soft_rst,
    input  logic                                  soft_rst_early,
    input  cas_cfg_t                              cfg,
    output cas_stat_t                             stat,
    input  logic                                  early_frame,
           ndb_part_if.sink                       part,
           ndb_beam_if.source                     out,
    input  logic                                  cas_in_valid,
    input  logic                                  cas_in_marker,
    input  logic              [   IndexWidth-1:0] cas_in_index,
    input  logic              [LinkDataWidth-1:0] cas_in_data,
    input  logic                                  cas_in_rec_valid,
    input  logic              [     RecWidth-1:0] cas_in_rec,
    output logic                                  cas_out_valid,
    output logic                                  cas_out_marker,
    output logic              [   IndexWidth-1:0] cas_out_index,
    output logic              [LinkDataWidth-1:0] cas_out_data,
    output logic                                  cas_out_rec_valid,
    output logic              [     RecWidth-1:0] cas_out_rec,
    input  logic                                  ret_in_valid,
    input  logic              [     RecWidth-1:0] ret_in_rec,
    output logic                                  ret_out_valid,
    output logic              [     RecWidth-1:0] ret_out_rec,
    input  index_t                                index,
    input  logic                                  frame,
    input  logic                                  contrib_valid,
    input  contrib_t                              contrib,
    input  logic                                  snap_lost,
    output logic                                  merged_valid,
    input  logic                                  merged_ready,
    output contrib_t                              merged,
    input  logic                                  decided_valid,
    input  update_t                               decided,
    output logic                                  rec_update_valid,
    output update_t                               rec_update,
    output index_t                                rec_update_apply,
    output logic                                  rec_update_late
);

  localparam int unsigned KeyWidth = LagWidth;
  localparam int unsigned ElasticDepth = 8;

  typedef logic [NumBeam-1:0][SamplesPerClk-1:0][1:0][LinkWidth-1:0] link_beat_t;

  // Roles
  logic receives;

  assign receives = cfg.role == RoleMiddle || cfg.role == RoleLast;

  // Alignment delay of the own partial
  logic                                              local_valid;
  index_t                                            local_index;
  logic                                              local_frame;
  link_beat_t                                        local_data;
  logic       [      NumBeam-1:0][SamplesPerClk-1:0] local_new_bank;
  logic       [SamplesPerClk-1:0]                    local_overrange;
  logic       [SamplesPerClk-1:0]                    local_ev_capture;
  logic       [      NumBeam-1:0]                    flushed_new_bank;

  ndb_cascade_delay #(
      .NumBeam(NumBeam)
  ) u_delay (
      .clk             (clk),
      .rst_n           (rst_n),
      .soft_rst        (soft_rst),
      .enable          (receives),
      .lag             (cfg.lag),
      .in              (part),
      .out_valid       (local_valid),
      .out_index       (local_index),
      .out_frame       (local_frame),
      .out_data        (local_data),
      .out_new_bank    (local_new_bank),
      .out_overrange   (local_overrange),
      .out_ev_capture  (local_ev_capture),
      .flushed_new_bank(flushed_new_bank)
  );

  // Link receive and elastic buffer
  logic                      write;
  logic       [KeyWidth-1:0] write_key;
  link_beat_t                write_data;
  logic       [KeyWidth-1:0] read_key;
  logic                      read_hit;
  link_beat_t                read_data;
  logic                      armed;
  logic                      aligned_now;

  ndb_cascade_rx #(
      .NumBeam (NumBeam),
      .KeyWidth(KeyWidth)
  ) u_rx (
      .clk        (clk),
      .rst_n      (rst_n),
      .soft_rst   (soft_rst),
      .enable     (receives),
      .cas_lag    (cfg.lag),
      .link_valid (cas_in_valid),
      .link_marker(cas_in_marker),
      .link_index (cas_in_index),
      .link_data  (cas_in_data),
      .local_index(part.index),
      .local_frame(part.valid && part.frame),
      .early_frame(early_frame),
      .write      (write),
      .write_key  (write_key),
      .write_data (write_data),
      .aligned    (stat.aligned),
      .aligned_now(aligned_now),
      .armed      (armed),
      .offset     (stat.offset),
      .lag        (stat.lag),
      .lag_valid  (stat.lag_valid),
      .align_done (stat.align_done),
      .late       (stat.late),
      .index_err  (stat.index_err),
      .marker_lost(stat.marker_lost)
  );

  ndb_cascade_elastic #(
      .NumBeam (NumBeam),
      .Depth   (ElasticDepth),
      .KeyWidth(KeyWidth)
  ) u_elastic (
      .clk       (clk),
      .rst_n     (rst_n),
      .soft_rst  (soft_rst),
      .write     (write),
      .write_key (write_key),
      .write_data(write_data),
      .read_key  (read_key),
      .read_hit  (read_hit),
      .read_data (read_data)
  );

  // Adder, link transmit and final rounding
  ndb_cascade_sum #(
      .NumBeam (NumBeam),
      .KeyWidth(KeyWidth)
  ) u_sum (
      .clk             (clk),
      .rst_n           (rst_n),
      .soft_rst        (soft_rst),
      .soft_rst_early  (soft_rst_early),
      .role            (cfg.role),
      .own             (part),
      .local_valid     (local_valid),
      .local_index     (local_index),
      .local_frame     (local_frame),
      .local_data      (local_data),
      .local_new_bank  (local_new_bank),
      .local_overrange (local_overrange),
      .local_ev_capture(local_ev_capture),
      .flushed_new_bank(flushed_new_bank),
      .read_key        (read_key),
      .read_hit        (read_hit),
      .armed           (armed),
      .read_data       (read_data),
      .tx_valid        (cas_out_valid),
      .tx_marker       (cas_out_marker),
      .tx_index        (cas_out_index),
      .tx_data         (cas_out_data),
      .out             (out),
      .missing         (stat.missing),
      .incomplete      (stat.incomplete)
  );

  // Records of the distributed adaptation. The record path takes words and
  // sends update records by the alignment in the clock of arrival, which
  // counts the clock of the marker beat that aligns the link.
  ndb_cascade_records #(
      .NumBeam(NumBeam)
  ) u_records (
      .clk           (clk),
      .rst_n         (rst_n),
      .soft_rst      (soft_rst),
      .soft_rst_early(soft_rst_early),
      .role          (cfg.role),
      .apply_lead    (cfg.apply_lead),
      .timeout_merge (cfg.timeout_merge),
      .aligned       (aligned_now),
      .offset        (stat.offset),
      .index         (index),
      .frame         (frame),
      .in_valid      (cas_in_rec_valid),
      .in_rec        (cas_in_rec),
      .out_valid     (cas_out_rec_valid),
      .out_rec       (cas_out_rec),
      .ret_in_valid  (ret_in_valid),
      .ret_in_rec    (ret_in_rec),
      .ret_out_valid (ret_out_valid),
      .ret_out_rec   (ret_out_rec),
      .contrib_valid (contrib_valid),
      .contrib       (contrib),
      .snap_lost     (snap_lost),
      .merged_valid  (merged_valid),
      .merged_ready  (merged_ready),
      .merged        (merged),
      .decided_valid (decided_valid),
      .decided       (decided),
      .update_valid  (rec_update_valid),
      .update        (rec_update),
      .update_apply  (rec_update_apply),
      .update_late   (rec_update_late),
      .seq_err       (stat.rec_err),
      .ret_seq_err   (stat.ret_err),
      .rec_drop      (stat.rec_drop),
      .stale         (stat.stale),
      .disagree      (stat.disagree),
      .merge_timeout (stat.merge_timeout),
      .fault         (stat.fault)
  );

  // The hold time-out is the engine's
  logic unused_cfg;

  assign unused_cfg = ^cfg.timeout_hold;

endmodule
