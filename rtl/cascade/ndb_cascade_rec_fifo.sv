// Record FIFO in flops. With Aged set, each entry counts the clocks since its
// push, saturating, and the head's count is given beside it. A push into a
// full FIFO is the caller's to prevent.
module ndb_cascade_rec_fifo #(
    parameter int unsigned Width = 1,
    parameter int unsigned Depth = 16,
    parameter bit Aged = 1'b0,
    parameter int unsigned AgeWidth = 16,
    localparam int unsigned PtrWidth = $clog2(Depth)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic                push,
    input  logic [   Width-1:0] push_data,
    input  logic                pop,
    output logic                head_valid,
    output logic [   Width-1:0] head_data,
    output logic [AgeWidth-1:0] head_age,
    output logic                full,
    output logic [  PtrWidth:0] fill
);

  logic [   Depth-1:0][Width-1:0] data_q;
  logic [PtrWidth-1:0]            read_q;
  logic [PtrWidth-1:0]            write_q;
  logic                           do_push;
  logic                           do_pop;

  assign head_valid = fill != '0;
  assign full       = fill == (PtrWidth + 1)'(Depth);
  assign head_data  = data_q[read_q];
  assign do_push    = push && !full;
  assign do_pop     = pop && head_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_q  <= '0;
      write_q <= '0;
      fill    <= '0;
    end else begin
      if (do_push) write_q <= write_q + 1'b1;
      if (do_pop) read_q <= read_q + 1'b1;
      fill <= fill + (PtrWidth + 1)'(do_push) - (PtrWidth + 1)'(do_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (do_push) data_q[write_q] <= push_data;
  end

  if (Aged) begin : g_age
    logic [Depth-1:0][AgeWidth-1:0] age_q;

    always_ff @(posedge clk) begin
      for (int unsigned i = 0; i < Depth; i++) begin
        if (do_push && write_q == PtrWidth'(i)) age_q[i] <= AgeWidth'(1);
        else if (age_q[i] != '1) age_q[i] <= age_q[i] + 1'b1;
      end
    end

    assign head_age = age_q[read_q];
  end else begin : g_no_age
    assign head_age = '0;
  end

endmodule
