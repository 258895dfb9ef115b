// Checks on ndb_cascade_elastic: a stored beat is found by its own key only,
// and a slot is emptied by its read
module ndb_cascade_elastic_chk #(
    parameter int unsigned Depth = 8,
    parameter int unsigned KeyWidth = 7,
    localparam int unsigned SlotWidth = $clog2(Depth)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                soft_rst,
    input logic                write,
    input logic [KeyWidth-1:0] write_key,
    input logic [KeyWidth-1:0] read_key,
    input logic                read_hit,
    input logic [   Depth-1:0] full
);

  // Cascade rst_n known from the fourth clock
  logic powered;

  ndb_cascade_power_up u_power_up (
      .clk,
      .powered
  );

  // Shadow of the stored keys
  logic [Depth-1:0]               shadow_full_q;
  logic [Depth-1:0][KeyWidth-1:0] shadow_key_q;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      shadow_full_q <= '0;
    end else begin
      shadow_full_q[read_key[SlotWidth-1:0]] <= 1'b0;
      if (write) begin
        shadow_full_q[write_key[SlotWidth-1:0]] <= 1'b1;
        shadow_key_q[write_key[SlotWidth-1:0]]  <= write_key;
      end
    end
  end

  a_keys_known :
  assert property (@(posedge clk) disable iff (!rst_n || !powered) !$isunknown(
      {write, read_key}
  ) && (!write || !$isunknown(
      write_key
  )))
  else $error("ndb_cascade_elastic_chk: unknown key or write");

  a_full :
  assert property (@(posedge clk) disable iff (!rst_n || !powered) full == shadow_full_q)
  else $error("ndb_cascade_elastic_chk: slot occupancy %0h, expected %0h", full, shadow_full_q);

  a_hit :
  assert property (@(posedge clk) disable iff (!rst_n || !powered)
      read_hit == (shadow_full_q[read_key[SlotWidth-1:0]] &&
                   shadow_key_q[read_key[SlotWidth-1:0]] == read_key))
  else $error("ndb_cascade_elastic_chk: hit %0b for key %0h", read_hit, read_key);

  a_no_write_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !powered) soft_rst |-> !write)
  else $error("ndb_cascade_elastic_chk: write during soft reset");

  c_hit :
  cover property (@(posedge clk) disable iff (!rst_n || !powered) read_hit);

  c_stale :
  cover property (@(posedge clk) disable iff (!rst_n || !powered)
      shadow_full_q[read_key[SlotWidth-1:0]] && !read_hit);

  c_write_read_slot :
  cover property (@(posedge clk) disable iff (!rst_n || !powered)
      write && write_key[SlotWidth-1:0] == read_key[SlotWidth-1:0]);

endmodule
