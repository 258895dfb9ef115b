// Checks on the element ingest: index, stream validity and event firing
module ndb_ingest_chk #(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumTarget = 11,
    localparam int unsigned Samples = ndb_pkg::SamplesPerClk,
    localparam int unsigned SampleWidth = 2 * ndb_pkg::RawWidth
) (
    input logic                                                            clk,
    input logic                                                            rst_n,
    input logic                                                            soft_rst,
    input logic                                                            running,
    input logic                                                            playback_active,
    input ndb_pkg::index_t                                                 index_out,
    input logic                                                            out_valid,
    input logic                                                            out_frame,
    input logic            [  Samples-1:0][  NumElem-1:0][SampleWidth-1:0] out_data,
    input logic            [  Samples-1:0][  NumElem-1:0]                  out_overrange,
    input logic            [  Samples-1:0][NumTarget-1:0]                  out_event,
    input logic                                                            out_event_seen,
    input logic            [NumTarget-1:0]                                 slot_armed,
    input ndb_pkg::index_t [NumTarget-1:0]                                 slot_index,
    input logic            [NumTarget-1:0]                                 fire
);

  import ndb_pkg::*;

  logic source_d1;
  logic source_d2;

  always_ff @(posedge clk) begin
    source_d1 <= running || playback_active;
    source_d2 <= source_d1;
  end

  // Index
  a_index_reset :
  assert property (@(posedge clk) !rst_n |=> index_out == '0)
  else $error("ndb_ingest_chk: index %0d after reset", index_out);

  a_index_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> index_out == $past(
      index_out
  ) + IndexWidth'(SamplesPerClk))
  else $error("ndb_ingest_chk: index moved from %0d to %0d", $past(index_out), index_out);

  // Stream
  a_valid_source :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> source_d2)
  else $error("ndb_ingest_chk: valid beat while neither aligned nor in playback");

  a_invalid_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out_valid |-> out_data == '0 && out_overrange == '0 && !out_frame)
  else $error("ndb_ingest_chk: invalid beat carries data");

  a_soft_reset_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) soft_rst |=> !out_valid)
  else $error("ndb_ingest_chk: valid beat during soft reset");

  // Events
  for (genvar t = 0; t < NumTarget; t++) begin : g_target
    a_fire_armed :
    assert property (@(posedge clk) disable iff (!rst_n) fire[t] |-> slot_armed[t])
    else $error("ndb_ingest_chk: target %0d fired while not armed", t);

    a_fire_placed :
    assert property (@(posedge clk) disable iff (!rst_n)
        fire[t] |=> out_event[0][t] ^ out_event[1][t])
    else $error("ndb_ingest_chk: target %0d fired but no single sample tagged", t);

    a_placed_fired :
    assert property (@(posedge clk) disable iff (!rst_n)
        (out_event[0][t] || out_event[1][t]) |-> $past(
        fire[t]
    ))
    else $error("ndb_ingest_chk: target %0d tagged without firing", t);

    a_fire_sample :
    assert property (@(posedge clk) disable iff (!rst_n)
        fire[t] |-> slot_index[t][IndexWidth-1:1] == index_out[IndexWidth-1:1] + 1'b1)
    else
      $error(
          "ndb_ingest_chk: target %0d fired for index %0d with %0d at the output",
          t,
          slot_index[t],
          index_out
      );

    // An armed slot is fired in the clock before its beat leaves, so one
    // still armed behind the output index was passed over.
    a_slot_not_passed :
    assert property (@(posedge clk) disable iff (!rst_n || soft_rst)
        slot_armed[t] |-> slot_index[t] >= index_out + IndexWidth'(SamplesPerClk))
    else
      $error("ndb_ingest_chk: target %0d armed at %0d, passed at %0d", t, slot_index[t], index_out);

    c_fire_odd :
    cover property (@(posedge clk) disable iff (!rst_n) fire[t] && slot_index[t][0]);
  end

  c_valid :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && out_frame);

  // The stream carries no event once a soft reset has started
  a_no_event_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n) soft_rst |-> !out_event_seen)
  else $error("ndb_ingest_chk: event on the stream in a soft-reset clock");

  a_event_on_stream :
  assert property (@(posedge clk) disable iff (!rst_n) !soft_rst |-> out_event_seen == |out_event)
  else $error("ndb_ingest_chk: placed event missing from the stream");

endmodule
