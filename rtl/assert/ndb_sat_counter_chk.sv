// Checks on ndb_sat_counter: clear, exact increment, saturation
module ndb_sat_counter_chk #(
    parameter int unsigned Width = 32,
    parameter int unsigned MaxInc = 1,
    localparam int unsigned IncWidth = $clog2(MaxInc + 1)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                clear,
    input logic [IncWidth-1:0] inc,
    input logic [   Width-1:0] count
);

  localparam logic [Width-1:0] CountMax = '1;

  // Wide sum, cannot wrap
  logic [Width+IncWidth:0] wide_sum;
  assign wide_sum = (Width + IncWidth + 1)'(count) + (Width + IncWidth + 1)'(inc);

  a_reset :
  assert property (@(posedge clk) !rst_n |=> count == '0)
  else $error("ndb_sat_counter_chk: count %0d after reset", count);

  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> count == '0)
  else $error("ndb_sat_counter_chk: count %0d after clear", count);

  a_never_decreases :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> count >= $past(count))
  else $error("ndb_sat_counter_chk: count fell to %0d", count);

  a_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear && wide_sum <= (Width + IncWidth + 1)'(CountMax)
      |=> (Width + IncWidth + 1)'(count) == $past(
      wide_sum
  ))
  else $error("ndb_sat_counter_chk: count %0d, increment lost or doubled", count);

  a_saturate :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear && wide_sum > (Width + IncWidth + 1)'(CountMax) |=> count == CountMax)
  else $error("ndb_sat_counter_chk: count %0d did not saturate", count);

  a_inc_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(inc) <= MaxInc)
  else $error("ndb_sat_counter_chk: increment %0d above %0d", inc, MaxInc);

  c_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) count == CountMax);

  c_clear_with_inc :
  cover property (@(posedge clk) disable iff (!rst_n) clear && inc != '0);

endmodule
