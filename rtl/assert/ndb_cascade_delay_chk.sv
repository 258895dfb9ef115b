// Checks on ndb_cascade_delay: every beat leaves exactly CAS_LAG + 4 clocks
// after it entered, with its data, index and frame flag
module ndb_cascade_delay_chk
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned NumBeam = 4,
    parameter int unsigned FixedDelay = 4
) (
    input logic                                                         clk,
    input logic                                                         rst_n,
    input logic                                                         block_rst_n,
    input logic                                                         soft_rst,
    input logic                                                         enable,
    input logic   [LagWidth-1:0]                                        lag,
    input logic                                                         in_valid,
    input index_t                                                       in_index,
    input logic                                                         in_frame,
    input logic   [ NumBeam-1:0][SamplesPerClk-1:0][1:0][LinkWidth-1:0] in_data,
    input logic                                                         out_valid,
    input index_t                                                       out_index,
    input logic                                                         out_frame,
    input logic   [ NumBeam-1:0][SamplesPerClk-1:0][1:0][LinkWidth-1:0] out_data
);

  // Cascade rst_n known from the fourth clock
  logic powered;

  ndb_cascade_power_up u_power_up (
      .clk,
      .powered
  );

  localparam int unsigned HistDepth = 2 ** LagWidth + FixedDelay;

  typedef struct packed {
    logic valid;
    logic frame;
    index_t index;
    logic [LinkWidth-1:0] first;  // beam 0, sample 0, I
    logic [LinkWidth-1:0] last;  // last beam, sample 1, Q
  } probe_t;

  // Beats entered, newest first, and clocks since the last disturbance
  probe_t      [HistDepth-1:0] hist_q;
  int unsigned                 settled_q;
  probe_t                      now_in;
  probe_t                      expected;
  int unsigned                 delay;

  always_comb begin
    now_in.valid = in_valid && enable && !soft_rst;
    now_in.frame = in_frame && in_valid && enable && !soft_rst;
    now_in.index = in_index;
    now_in.first = in_data[0][0][0];
    now_in.last  = in_data[NumBeam-1][SamplesPerClk-1][1];
  end

  assign delay    = 32'(lag) + FixedDelay;
  assign expected = hist_q[delay-1];

  logic [LagWidth-1:0] lag_q;

  always_ff @(posedge clk) begin
    hist_q <= {hist_q[HistDepth-2:0], now_in};
    lag_q  <= lag;
    if (!rst_n || !block_rst_n || soft_rst || !enable || lag != lag_q) begin
      settled_q <= 0;
    end else if (settled_q < HistDepth) begin
      settled_q <= settled_q + 1;
    end
  end

  // rst_n clears the combiner, CAS_CTRL and CAS_LAG on the first edge and
  // the line on the third, so in between the line still delays by the lag it
  // had while its inputs show their reset values. The delay checks stop on
  // the block reset.
  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !block_rst_n || !powered)
      enable && !soft_rst && settled_q >= delay |-> out_valid == expected.valid)
  else $error("ndb_cascade_delay_chk: delayed valid %0b, expected %0b", out_valid, expected.valid);

  a_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !block_rst_n || !powered)
      enable && !soft_rst && settled_q >= delay && expected.valid |->
      out_frame == expected.frame && out_index == expected.index &&
      out_data[0][0][0] == expected.first &&
      out_data[NumBeam-1][SamplesPerClk-1][1] == expected.last)
  else
    $error(
        "ndb_cascade_delay_chk: delayed beat differs from the beat entered %0d clocks before", delay
    );

  a_index_runs :
  assert property (@(posedge clk) disable iff (!rst_n || !block_rst_n || !powered)
      enable && !soft_rst && settled_q >= delay |-> out_index == expected.index)
  else
    $error(
        "ndb_cascade_delay_chk: delayed index %0h, expected %0h (lag %0d)",
        out_index,
        expected.index,
        lag
    );

  a_quiet_disabled :
  assert property (@(posedge clk) disable iff (!rst_n || !powered) !enable && $past(!enable, 4) |-> !out_valid)
  else $error("ndb_cascade_delay_chk: beat out of a disabled delay");

  c_lag_zero :
  cover property (@(posedge clk) disable iff (!rst_n || !block_rst_n || !powered) enable && lag == '0 && out_valid);

  c_lag_max :
  cover property (@(posedge clk) disable iff (!rst_n || !block_rst_n || !powered) enable && lag == '1 && out_valid);

endmodule
