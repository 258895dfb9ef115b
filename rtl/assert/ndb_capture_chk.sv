// Checks on ndb_capture: AXI4 master rules, window response, column writes and reads, playback
module ndb_capture_chk #(
    parameter int unsigned Cols      = 16,
    parameter int unsigned ChunkCols = 4
) (
    input logic            clk,
    input logic            rst_n,
    input logic            soft_rst,
    input logic            busy,
    input logic            stop,
    input logic            capturing,
    input logic            filling,
    input logic            draining,
    input logic            win_writing,
    input logic            cols_done,
    input logic            record,
    input logic            fill_pair,
    input logic            row_open,
    input logic [Cols-1:0] col_read,
    input logic [Cols-1:0] col_write,
    input logic [Cols-1:0] col_taken,
    input logic            wbeat_valid,
    input logic            wbeat_ready,
    input logic            drain_read_all,
    input logic            soft_rst_ready,
    input logic            mem_req,
    input logic            mem_done,
    input logic            mem_error,
    input logic            playback_active,
    input logic            playback_take,
    input logic [     3:0] m_axi_awid,
    input logic [    63:0] m_axi_awaddr,
    input logic [     7:0] m_axi_awlen,
    input logic [     2:0] m_axi_awsize,
    input logic [     1:0] m_axi_awburst,
    input logic            m_axi_awlock,
    input logic [     3:0] m_axi_awcache,
    input logic [     2:0] m_axi_awprot,
    input logic [     3:0] m_axi_awqos,
    input logic            m_axi_awvalid,
    input logic            m_axi_awready,
    input logic [   127:0] m_axi_wdata,
    input logic [    15:0] m_axi_wstrb,
    input logic            m_axi_wlast,
    input logic            m_axi_wvalid,
    input logic            m_axi_wready,
    input logic            m_axi_bvalid,
    input logic            m_axi_bready,
    input logic [     3:0] m_axi_arid,
    input logic [    63:0] m_axi_araddr,
    input logic [     7:0] m_axi_arlen,
    input logic [     2:0] m_axi_arsize,
    input logic [     1:0] m_axi_arburst,
    input logic            m_axi_arlock,
    input logic [     3:0] m_axi_arcache,
    input logic [     2:0] m_axi_arprot,
    input logic [     3:0] m_axi_arqos,
    input logic            m_axi_arvalid,
    input logic            m_axi_arready,
    input logic            m_axi_rlast,
    input logic            m_axi_rvalid,
    input logic            m_axi_rready
);

  localparam int MaxOutstanding = 4;
  localparam int unsigned BurstBeats = 16;
  localparam int unsigned BeatBytes = 16;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned WindowBound = 3;

  // Handshakes
  logic aw_done;
  logic w_done;
  logic b_done;
  logic ar_done;
  logic r_last_done;

  assign aw_done = m_axi_awvalid && m_axi_awready;
  assign w_done = m_axi_wvalid && m_axi_wready;
  assign b_done = m_axi_bvalid && m_axi_bready;
  assign ar_done = m_axi_arvalid && m_axi_arready;
  assign r_last_done = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  // Valid held until ready, payload stable
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awlock,
       m_axi_awcache, m_axi_awprot, m_axi_awqos}
  ))
  else $error("ndb_capture_chk: AW changed or dropped before awready");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("ndb_capture_chk: W changed or dropped before wready");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arlock,
       m_axi_arcache, m_axi_arprot, m_axi_arqos}
  ))
  else $error("ndb_capture_chk: AR changed or dropped before arready");

  // Burst shape: INCR of up to 16 beats of 16 bytes, aligned, inside one 4 KB page
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> 32'(m_axi_awlen) < BurstBeats && m_axi_awsize == 3'd4
      && m_axi_awburst == 2'b01 && m_axi_awaddr[3:0] == 4'd0 && m_axi_awid == 4'd0)
  else $error("ndb_capture_chk: AW burst shape");

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> 32'(m_axi_arlen) < BurstBeats && m_axi_arsize == 3'd4
      && m_axi_arburst == 2'b01 && m_axi_araddr[3:0] == 4'd0 && m_axi_arid == 4'd0)
  else $error("ndb_capture_chk: AR burst shape");

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> 32'(m_axi_awaddr[11:0]) + (32'(m_axi_awlen) + 1) * BeatBytes <= PageBytes)
  else $error("ndb_capture_chk: write burst at %h crosses 4 KB", m_axi_awaddr);

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> 32'(m_axi_araddr[11:0]) + (32'(m_axi_arlen) + 1) * BeatBytes <= PageBytes)
  else $error("ndb_capture_chk: read burst at %h crosses 4 KB", m_axi_araddr);

  a_wstrb :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb == '1)
  else $error("ndb_capture_chk: partial write strobes");

  // Outstanding bursts per direction
  int write_open;
  int read_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_open <= 0;
      read_open  <= 0;
    end else begin
      write_open <= write_open + int'(aw_done) - int'(b_done);
      read_open  <= read_open + int'(ar_done) - int'(r_last_done);
    end
  end

  a_write_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_open <= MaxOutstanding && write_open >= 0)
  else $error("ndb_capture_chk: %0d write bursts outstanding", write_open);

  a_read_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_open <= MaxOutstanding && read_open >= 0)
  else $error("ndb_capture_chk: %0d read bursts outstanding", read_open);

  a_ready_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      soft_rst_ready |-> write_open == 0 && read_open == 0 && !m_axi_awvalid && !m_axi_arvalid)
  else $error("ndb_capture_chk: soft_rst_ready with a burst outstanding");

  // Write data against the burst lengths in address order. An address counts
  // from the first clock it is presented, since W may lead the AW handshake.
  logic [7:0] len_queue[$];
  int unsigned w_beat;
  logic aw_new;
  logic aw_pending_q;

  assign aw_new = m_axi_awvalid && !aw_pending_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_pending_q <= 1'b0;
      w_beat <= 0;
      len_queue.delete();
    end else begin
      aw_pending_q <= m_axi_awvalid && !m_axi_awready;
      if (aw_new) begin
        len_queue.push_back(m_axi_awlen);
      end
      if (w_done) begin
        if (len_queue.size() == 0) begin
          $error("ndb_capture_chk: write data before its address");
        end else if (m_axi_wlast != (w_beat == 32'(len_queue[0]))) begin
          $error("ndb_capture_chk: wlast on beat %0d of a %0d-beat burst", w_beat + 1,
                 32'(len_queue[0]) + 1);
        end
        if (m_axi_wlast) begin
          w_beat <= 0;
          if (len_queue.size() > 0) begin
            void'(len_queue.pop_front());
          end
        end else begin
          w_beat <= w_beat + 1;
        end
      end
    end
  end

  // No valid and no ready in reset
  a_reset :
  assert property (@(posedge clk)
      !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !m_axi_bready
      && !m_axi_rready)
  else $error("ndb_capture_chk: AXI valid or ready in reset");

  // Window answers within the bound, with an error while busy
  int unsigned window_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !mem_req || mem_done) begin
      window_wait <= 0;
    end else begin
      window_wait <= window_wait + 1;
    end
  end

  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n) window_wait <= WindowBound)
  else $error("ndb_capture_chk: window access open for %0d clocks", window_wait);

  a_window_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) mem_done |=> !mem_done)
  else $error("ndb_capture_chk: window done longer than one clock");

  a_window_busy :
  assert property (@(posedge clk) disable iff (!rst_n) mem_req && !mem_done && busy && !$past(
      mem_req
  ) |=> mem_done && mem_error)
  else $error("ndb_capture_chk: window access while busy not refused at once");

  // Capture writes only completed columns or a whole trajectory row, and
  // none in the clock of a stop or soft reset
  a_capture_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      capturing && |col_write |-> (cols_done || record) && !stop && !soft_rst)
  else $error("ndb_capture_chk: capture column written without a completed column");

  a_capture_width :
  assert property (@(posedge clk) disable iff (!rst_n) capturing && !record |-> $countones(
      col_write
  ) <= ChunkCols)
  else $error("ndb_capture_chk: %0d capture columns written in one clock", $countones(col_write));

  a_record_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      capturing && record && |col_write |-> &col_write)
  else $error("ndb_capture_chk: trajectory row written in part");

  a_stop_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      capturing && (stop || soft_rst) |=> col_write == '0)
  else $error("ndb_capture_chk: column written after a stop");

  // A fill writes one column on its second beat, a window write its own column
  a_fill_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      filling && |col_write |-> fill_pair && $onehot(
      col_write
  ))
  else $error("ndb_capture_chk: fill column written without both beats");

  a_window_write :
  assert property (@(posedge clk) disable iff (!rst_n) win_writing |-> $onehot(col_write))
  else $error("ndb_capture_chk: window write not to exactly one column");

  a_idle_write :
  assert property (@(posedge clk) disable iff (!rst_n) !busy && !win_writing |-> col_write == '0)
  else $error("ndb_capture_chk: column written while idle");

  // Read data is taken only in the clock after the read of its column
  for (genvar col = 0; col < Cols; col++) begin : g_col
    a_taken_after_read :
    assert property (@(posedge clk) disable iff (!rst_n) col_taken[col] |-> $past(
        col_read[col]
    ) && $past(
        rst_n
    ))
    else $error("ndb_capture_chk: column %0d read data used without a read", col);
  end

  // Drain beats stay back to back until every column has been read
  a_drain_supply :
  assert property (@(posedge clk) disable iff (!rst_n) draining && $past(
      draining && wbeat_valid
  ) && !wbeat_valid |-> drain_read_all)
  else $error("ndb_capture_chk: drain ran out of read-ahead columns");

  // The AXI side takes a drain beat only when one is offered
  a_drain_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) wbeat_ready |-> wbeat_valid)
  else $error("ndb_capture_chk: drain beat ready without a valid beat");

  // The ingest takes a playback beat in every clock
  a_playback_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      playback_active && !soft_rst |-> playback_take)
  else $error("ndb_capture_chk: playback beat not taken");

  c_stop_in_row :
  cover property (@(posedge clk) disable iff (!rst_n) capturing && row_open && stop);

  c_soft_reset_in_row :
  cover property (@(posedge clk) disable iff (!rst_n) capturing && row_open && soft_rst);

  c_two_rows :
  cover property (@(posedge clk) disable iff (!rst_n)
      capturing && col_write[0] && col_write[Cols-1] && Cols > ChunkCols);

  c_drain_stall :
  cover property (@(posedge clk) disable iff (!rst_n) draining && wbeat_valid && !wbeat_ready);

  c_full_burst :
  cover property (@(posedge clk) disable iff (!rst_n) aw_done && m_axi_awlen == 8'd15);

  c_short_burst :
  cover property (@(posedge clk) disable iff (!rst_n) ar_done && m_axi_arlen != 8'd15);

  c_four_writes :
  cover property (@(posedge clk) disable iff (!rst_n) write_open == MaxOutstanding);

  c_four_reads :
  cover property (@(posedge clk) disable iff (!rst_n) read_open == MaxOutstanding);

endmodule
