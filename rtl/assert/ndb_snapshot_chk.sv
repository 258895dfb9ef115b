// Checks on the snapshot former's descriptor channel and buffers
module ndb_snapshot_chk
  import ndb_pkg::*;
#(
    parameter  int unsigned NumElem = 16,
    parameter  int unsigned NumBeam = 4,
    localparam int unsigned Entries = NumElem * StTaps
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              soft_rst,
    input logic                                              cascade,
    input logic                                              valid,
    input logic                                              ready,
    input logic                                              has_data,
    input logic                                              dropped,
    input logic                                              buffer,
    input index_t                                            index,
    input logic   [NumBeam-1:0]                              event_valid,
    input ectl_t  [NumBeam-1:0]                              event_op,
    input logic   [        1:0]                              release_buffer,
    input logic   [        1:0]                              busy,
    input logic                                              capture,
    input logic                                              capture_buffer,
    input logic   [        1:0][Entries-1:0][2*CalWidth-1:0] x
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || soft_rst);

  // Handshake: held until taken, unchanged meanwhile
  a_valid_held :
  assert property (valid && !ready |=> valid)
  else $error("ndb_snapshot_chk: descriptor withdrawn before ready");

  a_desc_stable :
  assert property (valid && !ready |=> $stable(
      {has_data, dropped, buffer, index, event_valid, event_op}
  ))
  else $error("ndb_snapshot_chk: descriptor changed while waiting");

  // A descriptor carries a snapshot or an event, or in a cascade role a
  // dropped snapshot, which has neither
  a_desc_not_empty :
  assert property (valid |-> has_data || event_valid != '0 || (cascade && dropped))
  else $error("ndb_snapshot_chk: descriptor with neither snapshot nor event");

  a_dropped_cascade :
  assert property (valid && dropped |-> cascade)
  else $error("ndb_snapshot_chk: dropped snapshot outside a cascade role");

  a_dropped_empty :
  assert property (valid && dropped |-> !has_data && event_valid == '0)
  else $error("ndb_snapshot_chk: dropped snapshot with data or an event");

  // Buffer ownership
  a_capture_free :
  assert property (capture |-> !busy[capture_buffer] || release_buffer[capture_buffer])
  else $error("ndb_snapshot_chk: capture into buffer %0d owned by the engine", capture_buffer);

  a_desc_buffer_busy :
  assert property (valid && has_data |-> busy[buffer])
  else $error("ndb_snapshot_chk: descriptor for a buffer that is not filled");

  a_release_owned :
  assert property (release_buffer != '0 |-> (release_buffer & ~busy) == '0)
  else $error("ndb_snapshot_chk: release of a free buffer %b", release_buffer);

  for (genvar index_buffer = 0; index_buffer < 2; index_buffer++) begin : g_buffer
    a_buffer_stable :
    assert property (busy[index_buffer] && !release_buffer[index_buffer] |=> $stable(
        x[index_buffer]
    ))
    else $error("ndb_snapshot_chk: buffer %0d changed while owned", index_buffer);
  end

  c_capture :
  cover property (capture);

  c_lone_event :
  cover property (valid && ready && !has_data);

  c_dropped :
  cover property (valid && ready && dropped);

  c_attached_event :
  cover property (valid && ready && has_data && event_valid != '0);

  c_both_busy :
  cover property (busy == 2'b11);

endmodule
