// Random stimulus for the cascade merge harness, so its SVA copies run in Verilator
module ndb_cascade_merge_sim
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned Depth   = 2,
    parameter int unsigned NumBeam = 2,
    parameter int unsigned Clocks  = 1000000
) (
    output logic done
);

  initial done = 1'b0;

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  logic            clear = 1'b0;
  logic            alone = 1'b0;
  logic     [15:0] timeout = 16'd4;
  logic            own_push = 1'b0;
  contrib_t        own_rec = '0;
  logic            up_push = 1'b0;
  contrib_t        up_rec = '0;
  logic            out_ready = 1'b0;
  logic            pick_own = 1'b0;
  logic            pick_up = 1'b0;

  ndb_cascade_merge_prop #(
      .Depth  (Depth),
      .NumBeam(NumBeam)
  ) u_prop (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .alone    (alone),
      .timeout  (timeout),
      .own_push (own_push),
      .own_rec  (own_rec),
      .up_push  (up_push),
      .up_rec   (up_rec),
      .out_ready(out_ready),
      .pick_own (pick_own),
      .pick_up  (pick_up)
  );

  always #1 clk = !clk;

  // Both sides walk one sequence of keys at their own pace and now and then
  // skip a key, which gives pairs, lone records, time-outs and stale heads
  int unsigned clock_count = 0;
  rec_index_t own_snap = '0;
  logic [1:0] own_beam = '0;
  rec_index_t up_snap = '0;
  logic [1:0] up_beam = '0;

  function automatic contrib_t random_record(input rec_index_t snap, input logic [1:0] beam);
    contrib_t record;
    record         = '0;
    record.beam    = beam;
    record.snap    = snap;
    record.is_void = $urandom_range(5) == 0;
    record.frozen  = record.is_void && $urandom_range(1) == 0;
    record.fault   = $urandom_range(15) == 0;
    record.is_void = record.is_void || record.fault;
    record.applied = AppliedWidth'($urandom_range(1));
    if (!record.is_void) begin
      record.e_re = RecPayloadWidth'($urandom);
      record.e_im = RecPayloadWidth'($urandom);
      record.q    = {$urandom, $urandom} >> 11;
      record.norm = {$urandom, $urandom} >> 11;
    end
    return record;
  endfunction

  task automatic step(inout rec_index_t snap, inout logic [1:0] beam);
    if (beam == 2'(NumBeam - 1)) begin
      beam = '0;
      snap = snap + RecPayloadWidth'($urandom_range(1, 3));
    end else begin
      beam = beam + 1'b1;
    end
  endtask

  always @(negedge clk) begin
    rec_index_t snap;
    logic [1:0] beam;
    clock_count <= clock_count + 1;
    rst_n <= clock_count >= 1 && $urandom_range(4999) != 0;
    clear <= $urandom_range(2999) == 0;
    if (!rst_n || clear) begin
      alone   <= $urandom_range(7) == 0;
      timeout <= 16'($urandom_range(12));
      own_snap = RecPayloadWidth'($urandom);
      own_beam = '0;
      up_snap  = own_snap;
      up_beam  = '0;
    end
    out_ready <= $urandom_range(3) != 0;
    pick_own  <= $urandom_range(7) == 0;
    pick_up   <= $urandom_range(7) == 0;

    own_push  <= 1'b0;
    up_push   <= 1'b0;
    if ($urandom_range(3) == 0) begin
      if ($urandom_range(15) == 0) step(own_snap, own_beam);
      own_push <= 1'b1;
      own_rec  <= random_record(own_snap, own_beam);
      step(own_snap, own_beam);
    end
    if ($urandom_range(3) == 0) begin
      if ($urandom_range(15) == 0) step(up_snap, up_beam);
      up_push <= 1'b1;
      up_rec <= random_record(up_snap, up_beam);
      up_rec.timeout <= $urandom_range(15) == 0;
      step(up_snap, up_beam);
    end
  end

  // Antecedents reached, so that a quiet run cannot pass
  int unsigned pairs;
  int unsigned stale_heads;
  int unsigned stale_trips;
  int unsigned own_out;
  int unsigned up_out;
  int unsigned own_waits;
  int unsigned up_waits;
  int unsigned full_drops;

  always @(posedge clk) begin
    if (rst_n && !clear && u_prop.started) begin
      if (u_prop.expect_valid) pairs++;
      if (u_prop.own_stale_left || u_prop.up_stale_left) stale_heads++;
      if (u_prop.out_stale_trip) stale_trips++;
      if (u_prop.own_left_out) own_out++;
      if (u_prop.up_left_out) up_out++;
      if (!alone && u_prop.own_alone_wait && u_prop.own_waited_q &&
          u_prop.dut.own_age >= timeout && u_prop.dut.out_free)
        own_waits++;
      if (!alone && u_prop.up_alone_wait && u_prop.up_waited_q &&
          u_prop.dut.up_age >= timeout && u_prop.dut.out_free)
        up_waits++;
      if (u_prop.own_drop || u_prop.up_drop) full_drops++;
    end
    if (clock_count == Clocks) begin
      $display(
          "ndb_cascade_merge_sim: %0d clocks, pairs %0d, tracked records out %0d and %0d, stale %0d, stale trips %0d, time-outs %0d and %0d, full %0d",
          Clocks, pairs, own_out, up_out, stale_heads, stale_trips, own_waits, up_waits, full_drops);
      if (pairs == 0 || own_out == 0 || up_out == 0 || stale_heads == 0 || stale_trips == 0 || own_waits == 0 ||
          up_waits == 0 || full_drops == 0) begin
        $fatal(1, "ndb_cascade_merge_sim: stimulus did not reach every antecedent");
      end
      $display("ndb_cascade_merge_sim: PASS");
      done <= 1'b1;
    end
  end

endmodule
