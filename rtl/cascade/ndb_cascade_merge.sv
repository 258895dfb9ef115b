// Merge of a chip's own contribution records with those taken from the
// partial-sum link. Each side waits in a FIFO. A decision takes two clocks:
// in the first the heads are compared and the low halves of their sums are
// formed and registered, in the second one head is discarded as stale or the
// heads are popped by the rules of the record protocol, and the merged record
// is registered for the output. The compare is used only while the heads are
// as they were, so decisions come at most every other clock. A first chip
// (alone) passes its own records through unchanged.
//
// A stale head that is a trip request is popped alone as one rather than
// discarded, because a lost trip lets a chip run on unseen while an extra one
// only trips the beam everywhere. It does not move the key of the last pop.
module ndb_cascade_merge
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned Depth = RecFifoDepth,
    localparam int unsigned AgeWidth = 16,
    localparam int unsigned FillWidth = $clog2(Depth) + 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic                     alone,
    input  logic     [ AgeWidth-1:0] timeout,
    input  logic                     own_push,
    input  contrib_t                 own_rec,
    input  logic                     up_push,
    input  contrib_t                 up_rec,
    output logic                     out_valid,
    input  logic                     out_ready,
    output contrib_t                 out,
    output logic                     own_drop,       // pushed into a full FIFO and lost
    output logic                     up_drop,
    output logic                     stale,
    output logic                     disagree,
    output logic                     merge_timeout,
    output logic     [FillWidth-1:0] own_fill,
    output logic     [FillWidth-1:0] up_fill
);

  localparam int unsigned Half = RecSumWidth / 2;

  typedef logic signed [RecPayloadWidth:0] error_sum_t;
  typedef logic [Half:0] half_sum_t;  // with carry

  // Record FIFOs
  logic                    own_valid;
  contrib_t                own_head;
  logic     [AgeWidth-1:0] own_age;
  logic                    own_full;
  logic                    own_pop;
  logic                    up_valid;
  contrib_t                up_head;
  logic     [AgeWidth-1:0] up_age;
  logic                    up_full;
  logic                    up_pop;

  ndb_cascade_rec_fifo #(
      .Width   ($bits(contrib_t)),
      .Depth   (Depth),
      .Aged    (1'b1),
      .AgeWidth(AgeWidth)
  ) u_own (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push      (own_push),
      .push_data (own_rec),
      .pop       (own_pop),
      .head_valid(own_valid),
      .head_data (own_head),
      .head_age  (own_age),
      .full      (own_full),
      .fill      (own_fill)
  );

  ndb_cascade_rec_fifo #(
      .Width   ($bits(contrib_t)),
      .Depth   (Depth),
      .Aged    (1'b1),
      .AgeWidth(AgeWidth)
  ) u_up (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push      (up_push),
      .push_data (up_rec),
      .pop       (up_pop),
      .head_valid(up_valid),
      .head_data (up_head),
      .head_age  (up_age),
      .full      (up_full),
      .fill      (up_fill)
  );

  assign own_drop = own_push && own_full;
  assign up_drop  = up_push && up_full;

  // Key order: by snapshot index modulo 2^28, then by beam
  function automatic logic precedes(input rec_index_t a_snap, input logic [1:0] a_beam,
                                    input rec_index_t b_snap, input logic [1:0] b_beam);
    rec_index_t difference;
    difference = a_snap - b_snap;
    return difference[RecPayloadWidth-1] || (difference == '0 && a_beam < b_beam);
  endfunction

  function automatic logic [RecPayloadWidth-1:0] sat_error(input error_sum_t sum);
    if (sum[RecPayloadWidth] != sum[RecPayloadWidth-1])
      return {sum[RecPayloadWidth], {(RecPayloadWidth - 1) {!sum[RecPayloadWidth]}}};
    return sum[RecPayloadWidth-1:0];
  endfunction

  // Key of the last pop
  logic                             last_valid_q;
  rec_index_t                       last_snap_q;
  logic       [                1:0] last_beam_q;

  // Compare stage
  logic                             acted;
  logic                             cmp_fresh_q;
  logic                             cmp_own_valid_q;
  logic                             cmp_up_valid_q;
  logic                             cmp_same_q;
  logic                             cmp_own_first_q;
  logic                             cmp_own_stale_q;
  logic                             cmp_up_stale_q;
  logic                             cmp_own_fault_q;
  logic                             cmp_up_fault_q;
  logic                             cmp_own_expired_q;
  logic                             cmp_up_expired_q;
  logic       [RecPayloadWidth-1:0] cmp_e_re_q;
  logic       [RecPayloadWidth-1:0] cmp_e_im_q;
  half_sum_t                        cmp_q_low_q;
  half_sum_t                        cmp_norm_low_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cmp_fresh_q       <= 1'b0;
      cmp_own_valid_q   <= 1'b0;
      cmp_up_valid_q    <= 1'b0;
      cmp_same_q        <= 1'b0;
      cmp_own_first_q   <= 1'b0;
      cmp_own_stale_q   <= 1'b0;
      cmp_up_stale_q    <= 1'b0;
      cmp_own_fault_q   <= 1'b0;
      cmp_up_fault_q    <= 1'b0;
      cmp_own_expired_q <= 1'b0;
      cmp_up_expired_q  <= 1'b0;
    end else begin
      cmp_fresh_q <= !acted;
      cmp_own_valid_q <= own_valid;
      cmp_up_valid_q <= up_valid;
      cmp_same_q <= own_head.snap == up_head.snap && own_head.beam == up_head.beam;
      cmp_own_first_q <= precedes(own_head.snap, own_head.beam, up_head.snap, up_head.beam);
      cmp_own_stale_q <= last_valid_q && !precedes(
          last_snap_q, last_beam_q, own_head.snap, own_head.beam
      );
      cmp_up_stale_q <= last_valid_q && !precedes(
          last_snap_q, last_beam_q, up_head.snap, up_head.beam
      );
      cmp_own_fault_q <= own_head.fault;
      cmp_up_fault_q <= up_head.fault;
      cmp_own_expired_q <= {1'b0, own_age} + 1'b1 >= {1'b0, timeout};
      cmp_up_expired_q <= {1'b0, up_age} + 1'b1 >= {1'b0, timeout};
    end
  end

  always_ff @(posedge clk) begin
    cmp_e_re_q     <= sat_error(error_sum_t'(own_head.e_re) + error_sum_t'(up_head.e_re));
    cmp_e_im_q     <= sat_error(error_sum_t'(own_head.e_im) + error_sum_t'(up_head.e_im));
    cmp_q_low_q    <= {1'b0, own_head.q[Half-1:0]} + {1'b0, up_head.q[Half-1:0]};
    cmp_norm_low_q <= {1'b0, own_head.norm[Half-1:0]} + {1'b0, up_head.norm[Half-1:0]};
  end

  // Decision stage
  logic usable;
  logic out_free;
  logic drop_up;
  logic drop_own;
  logic pair;
  logic own_alone;
  logic up_alone;
  logic by_order;
  logic by_timeout;
  logic stale_trip;

  assign usable   = cmp_fresh_q && cmp_own_valid_q == own_valid && cmp_up_valid_q == up_valid;
  assign out_free = !out_valid || out_ready;

  always_comb begin
    drop_up    = 1'b0;
    drop_own   = 1'b0;
    pair       = 1'b0;
    own_alone  = 1'b0;
    up_alone   = 1'b0;
    by_order   = 1'b0;
    by_timeout = 1'b0;
    stale_trip = 1'b0;
    if (usable) begin
      if (alone) begin
        own_alone = own_valid && out_free;
      end else if (up_valid && cmp_up_stale_q) begin
        drop_up    = !cmp_up_fault_q;
        up_alone   = cmp_up_fault_q && out_free;
        stale_trip = cmp_up_fault_q && out_free;
      end else if (own_valid && cmp_own_stale_q) begin
        drop_own   = !cmp_own_fault_q;
        own_alone  = cmp_own_fault_q && out_free;
        stale_trip = cmp_own_fault_q && out_free;
      end else if (out_free) begin
        if (own_valid && up_valid) begin
          pair      = cmp_same_q;
          own_alone = !cmp_same_q && cmp_own_first_q;
          up_alone  = !cmp_same_q && !cmp_own_first_q;
          by_order  = !cmp_same_q;
        end else if (own_valid && cmp_own_expired_q) begin
          own_alone  = 1'b1;
          by_timeout = 1'b1;
        end else if (up_valid && cmp_up_expired_q) begin
          up_alone   = 1'b1;
          by_timeout = 1'b1;
        end
      end
    end
  end

  assign own_pop = drop_own || pair || own_alone;
  assign up_pop  = drop_up || pair || up_alone;
  assign acted   = own_pop || up_pop;

  // Merged record
  logic     timed_out;
  logic     requested;
  logic     kinds_differ;
  logic     found;
  contrib_t combined;
  contrib_t single;
  contrib_t merged;

  assign timed_out = own_head.timeout || up_head.timeout;
  assign requested = own_head.fault || up_head.fault;
  assign kinds_differ = own_head.frozen != up_head.frozen || own_head.is_void != up_head.is_void ||
      (!own_head.is_void && !up_head.is_void && own_head.applied != up_head.applied);
  assign found = !timed_out && kinds_differ;

  always_comb begin
    combined = own_head;
    combined.timeout = timed_out;
    combined.fault = requested || found;
    combined.is_void = requested || found || own_head.is_void || up_head.is_void;
    combined.e_re = cmp_e_re_q;
    combined.e_im = cmp_e_im_q;
    combined.q = {
      own_head.q[RecSumWidth-1:Half] + up_head.q[RecSumWidth-1:Half] + Half'(cmp_q_low_q[Half]),
      cmp_q_low_q[Half-1:0]
    };
    combined.norm = {
      own_head.norm[RecSumWidth-1:Half] + up_head.norm[RecSumWidth-1:Half] +
                     Half'(cmp_norm_low_q[Half]),
      cmp_norm_low_q[Half-1:0]
    };
    if (combined.is_void) begin
      combined.e_re = '0;
      combined.e_im = '0;
      combined.q    = '0;
      combined.norm = '0;
    end

    single = own_alone ? own_head : up_head;
    if (!alone) begin
      single.fault   = single.fault || by_order;
      single.timeout = single.timeout || by_timeout;
      single.is_void = 1'b1;
      single.e_re    = '0;
      single.e_im    = '0;
      single.q       = '0;
      single.norm    = '0;
    end

    merged = pair ? combined : single;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid    <= 1'b0;
      last_valid_q <= 1'b0;
      last_snap_q  <= '0;
      last_beam_q  <= '0;
    end else begin
      if (pair || own_alone || up_alone) begin
        out_valid <= 1'b1;
        if (!stale_trip) begin
          last_valid_q <= 1'b1;
          last_snap_q  <= merged.snap;
          last_beam_q  <= merged.beam;
        end
      end else if (out_ready) begin
        out_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pair || own_alone || up_alone) out <= merged;
  end

  // Counts
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      stale         <= 1'b0;
      disagree      <= 1'b0;
      merge_timeout <= 1'b0;
    end else begin
      stale         <= drop_up || drop_own || stale_trip;
      disagree      <= by_order || (pair && found && !requested);
      merge_timeout <= by_timeout;
    end
  end

endmodule
