// AXI4 master for capture drain and fill
//
// A transfer moves a number of 128-bit beats from or to a base address in INCR
// bursts of up to 16 beats, each ending at the next 256-byte boundary at the
// latest, so no burst crosses 4 KB. Up to four bursts are outstanding. An
// error response or a stop ends the issue of new bursts, and the transfer
// finishes once every outstanding burst has its response.
module ndb_capture_axi #(
    parameter  int unsigned MaxBeats   = 8192,
    localparam int unsigned BeatsWidth = $clog2(MaxBeats + 1)
) (
    input logic clk,
    input logic rst_n,

    // Transfer control
    input  logic                  start,
    input  logic                  write,       // 1 drain, 0 fill
    input  logic [          63:0] base,
    input  logic [BeatsWidth-1:0] beats,
    input  logic                  stop,
    output logic                  finish,      // one clock, nothing outstanding
    output logic                  quiet,       // no burst outstanding
    output logic                  error,       // one clock, after the first error response
    output logic [           1:0] error_resp,
    output logic [          63:0] error_addr,

    // Drain beats in order
    input  logic [127:0] wbeat_data,
    input  logic         wbeat_valid,
    output logic         wbeat_ready,

    // Fill beats in order, up to the first error
    output logic [127:0] rbeat_data,
    output logic         rbeat_valid,

    // AXI4 master
    output logic [  3:0] m_axi_awid,
    output logic [ 63:0] m_axi_awaddr,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic         m_axi_awlock,
    output logic [  3:0] m_axi_awcache,
    output logic [  2:0] m_axi_awprot,
    output logic [  3:0] m_axi_awqos,
    output logic         m_axi_awvalid,
    input  logic         m_axi_awready,
    output logic [127:0] m_axi_wdata,
    output logic [ 15:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,
    input  logic [  3:0] m_axi_bid,
    input  logic [  1:0] m_axi_bresp,
    input  logic         m_axi_bvalid,
    output logic         m_axi_bready,
    output logic [  3:0] m_axi_arid,
    output logic [ 63:0] m_axi_araddr,
    output logic [  7:0] m_axi_arlen,
    output logic [  2:0] m_axi_arsize,
    output logic [  1:0] m_axi_arburst,
    output logic         m_axi_arlock,
    output logic [  3:0] m_axi_arcache,
    output logic [  2:0] m_axi_arprot,
    output logic [  3:0] m_axi_arqos,
    output logic         m_axi_arvalid,
    input  logic         m_axi_arready,
    input  logic [  3:0] m_axi_rid,
    input  logic [127:0] m_axi_rdata,
    input  logic [  1:0] m_axi_rresp,
    input  logic         m_axi_rlast,
    input  logic         m_axi_rvalid,
    output logic         m_axi_rready
);

  localparam int unsigned MaxOutstanding = 4;
  localparam int unsigned CountWidth = $clog2(MaxOutstanding + 1);
  localparam int unsigned QueueWidth = $clog2(MaxOutstanding);
  localparam int unsigned BurstBeats = 16;
  localparam int unsigned LenWidth = $clog2(BurstBeats + 1);
  localparam int unsigned BeatBytesLog2 = 4;
  localparam int unsigned BlockLog2 = 8;

  localparam logic [2:0] BeatSize = 3'(BeatBytesLog2);
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheNormal = 4'b0011;

  // Transfer state
  logic                  active_q;
  logic                  write_q;
  logic                  stopping_q;
  logic                  error_seen_q;
  logic [          63:0] addr_q;
  logic [BeatsWidth-1:0] remaining_q;
  logic [CountWidth-1:0] outstanding_q;
  logic [  LenWidth-1:0] to_boundary;
  logic [  LenWidth-1:0] burst_len;
  logic                  issue;
  logic                  retire;
  logic                  error_now;
  logic                  aw_free;
  logic                  ar_free;

  // Beats to the next 256-byte boundary
  assign to_boundary = LenWidth'(BurstBeats) - LenWidth'(addr_q[BlockLog2-1:BeatBytesLog2]);
  assign burst_len = (remaining_q < BeatsWidth'(to_boundary)) ? LenWidth'(remaining_q) : to_boundary;

  assign aw_free = !m_axi_awvalid || m_axi_awready;
  assign ar_free = !m_axi_arvalid || m_axi_arready;
  assign issue = active_q && !stopping_q && (remaining_q != '0)
      && (outstanding_q < CountWidth'(MaxOutstanding)) && (write_q ? aw_free : ar_free);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      stopping_q    <= 1'b0;
      remaining_q   <= '0;
      outstanding_q <= '0;
    end else begin
      if (start && !active_q) begin
        active_q    <= 1'b1;
        stopping_q  <= 1'b0;
        remaining_q <= beats;
      end else begin
        if (finish) begin
          active_q <= 1'b0;
        end
        if (active_q && (stop || error_now)) begin
          stopping_q <= 1'b1;
        end
        if (issue) begin
          remaining_q <= remaining_q - BeatsWidth'(burst_len);
        end
      end

      case ({
        issue, retire
      })
        2'b10:   outstanding_q <= outstanding_q + 1'b1;
        2'b01:   outstanding_q <= outstanding_q - 1'b1;
        default: ;
      endcase
    end
  end

  // After the first burst the address sits on a 256-byte boundary
  always_ff @(posedge clk) begin
    if (start && !active_q) begin
      write_q <= write;
      addr_q  <= {base[63:BeatBytesLog2], BeatBytesLog2'(0)};
    end else if (issue) begin
      addr_q <= {addr_q[63:BlockLog2] + 1'b1, BlockLog2'(0)};
    end
  end

  assign finish = active_q && (stopping_q || remaining_q == '0) && (outstanding_q == '0);
  assign quiet  = (outstanding_q == '0);

  // Burst addresses in issue order, for the error report
  logic [MaxOutstanding-1:0][63:0] addr_fifo_q;
  logic [    QueueWidth-1:0]       addr_wr_q;
  logic [    QueueWidth-1:0]       addr_rd_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      addr_wr_q <= '0;
      addr_rd_q <= '0;
    end else begin
      if (issue) begin
        addr_wr_q <= addr_wr_q + 1'b1;
      end
      if (retire) begin
        addr_rd_q <= addr_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      addr_fifo_q[addr_wr_q] <= addr_q;
    end
  end

  // Address channels
  logic        awvalid_q;
  logic        arvalid_q;
  logic [63:0] ax_addr_q;
  logic [ 7:0] ax_len_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
      arvalid_q <= 1'b0;
    end else begin
      if (issue && write_q) begin
        awvalid_q <= 1'b1;
      end else if (m_axi_awready) begin
        awvalid_q <= 1'b0;
      end
      if (issue && !write_q) begin
        arvalid_q <= 1'b1;
      end else if (m_axi_arready) begin
        arvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      ax_addr_q <= addr_q;
      ax_len_q  <= 8'(burst_len - 1'b1);
    end
  end

  assign m_axi_awvalid = awvalid_q && rst_n;
  assign m_axi_arvalid = arvalid_q && rst_n;
  assign m_axi_awaddr  = ax_addr_q;
  assign m_axi_araddr  = ax_addr_q;
  assign m_axi_awlen   = ax_len_q;
  assign m_axi_arlen   = ax_len_q;
  assign m_axi_awid    = '0;
  assign m_axi_arid    = '0;
  assign m_axi_awsize  = BeatSize;
  assign m_axi_arsize  = BeatSize;
  assign m_axi_awburst = BurstIncr;
  assign m_axi_arburst = BurstIncr;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_awcache = CacheNormal;
  assign m_axi_arcache = CacheNormal;
  assign m_axi_awprot  = '0;
  assign m_axi_arprot  = '0;
  assign m_axi_awqos   = '0;
  assign m_axi_arqos   = '0;

  // Write data, one burst length per issued write burst
  logic [MaxOutstanding-1:0][LenWidth-1:0] len_fifo_q;
  logic [    QueueWidth-1:0]               len_wr_q;
  logic [    QueueWidth-1:0]               len_rd_q;
  logic [    CountWidth-1:0]               len_count_q;
  logic [      LenWidth-1:0]               wbeat_q;
  logic                                    wvalid_q;
  logic                                    wlast_q;
  logic [             127:0]               wdata_q;
  logic                                    w_load;
  logic                                    w_last_beat;

  assign w_load = (!wvalid_q || m_axi_wready) && (len_count_q != '0) && wbeat_valid;
  assign w_last_beat = (wbeat_q + 1'b1) == len_fifo_q[len_rd_q];
  assign wbeat_ready = w_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      len_wr_q    <= '0;
      len_rd_q    <= '0;
      len_count_q <= '0;
      wbeat_q     <= '0;
      wvalid_q    <= 1'b0;
      wlast_q     <= 1'b0;
    end else begin
      if (issue && write_q) begin
        len_wr_q <= len_wr_q + 1'b1;
      end
      if (w_load && w_last_beat) begin
        len_rd_q <= len_rd_q + 1'b1;
      end
      case ({
        issue && write_q, w_load && w_last_beat
      })
        2'b10:   len_count_q <= len_count_q + 1'b1;
        2'b01:   len_count_q <= len_count_q - 1'b1;
        default: ;
      endcase

      if (w_load) begin
        wbeat_q <= w_last_beat ? '0 : wbeat_q + 1'b1;
        wlast_q <= w_last_beat;
      end

      if (w_load) begin
        wvalid_q <= 1'b1;
      end else if (m_axi_wready) begin
        wvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue && write_q) begin
      len_fifo_q[len_wr_q] <= burst_len;
    end
    if (w_load) begin
      wdata_q <= wbeat_data;
    end
  end

  assign m_axi_wvalid = wvalid_q && rst_n;
  assign m_axi_wdata  = wdata_q;
  assign m_axi_wlast  = wlast_q;
  assign m_axi_wstrb  = '1;

  // Responses
  logic       b_done;
  logic       r_take;
  logic       r_done;
  logic [1:0] resp;
  logic       resp_valid;
  logic       resp_bad;
  logic       error_q;

  assign m_axi_bready = active_q && write_q && rst_n;
  assign m_axi_rready = active_q && !write_q && rst_n;

  assign b_done = m_axi_bvalid && m_axi_bready;
  assign r_take = m_axi_rvalid && m_axi_rready;
  assign r_done = r_take && m_axi_rlast;
  assign retire = b_done || r_done;

  assign resp = write_q ? m_axi_bresp : m_axi_rresp;
  assign resp_valid = write_q ? b_done : r_take;
  assign resp_bad = resp_valid && resp[1];

  assign error_now = resp_bad && !error_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_seen_q <= 1'b0;
      error_q      <= 1'b0;
    end else begin
      error_q <= error_now;
      if (start && !active_q) begin
        error_seen_q <= 1'b0;
      end else if (resp_bad) begin
        error_seen_q <= 1'b1;
      end
    end
  end

  assign error = error_q;

  always_ff @(posedge clk) begin
    if (error_now) begin
      error_resp <= resp;
      error_addr <= addr_fifo_q[addr_rd_q];
    end
  end

  assign rbeat_data  = m_axi_rdata;
  assign rbeat_valid = r_take && !resp[1] && !error_seen_q;

  // Every transaction uses ID 0, and CAP_ADDR is taken as 16-byte aligned
  logic unused;
  assign unused = ^{m_axi_bid, m_axi_rid, base[BeatBytesLog2-1:0]};

endmodule
