// Capture buffer with capture, drain, fill, playback and window access
//
// The buffer is CapRows rows of CapCols columns, and each column of 256 bits
// (8 words) is one RAM macro with its own enables and address. Every mode
// moves whole columns: the packer hands out each column it completes, a
// drain reads one column per two AXI beats with the next column read ahead,
// a fill writes a column once its second beat arrives, playback reads the
// columns of the next beat each clock, and a window write reads its column
// and writes it back with one word replaced. One state machine runs one mode
// at a time, and a window access while it is busy completes at once with an
// error.
module ndb_capture #(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4,
    parameter int unsigned CapRows = 256,
    parameter int unsigned CapCols = 16
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           soft_rst,
           ndb_elem_if.sink                raw,
           ndb_elem_if.sink                cal,
           ndb_beam_if.sink                beams,
           ndb_traj_if.capture             traj,
    input  ndb_pkg::cap_cfg_t              cfg,
    output ndb_pkg::cap_stat_t             stat,
           ndb_mem_if.unit                 mem,
           ndb_playback_if.capture         playback,
    output logic                           soft_rst_ready,
    output logic                   [  3:0] m_axi_awid,
    output logic                   [ 63:0] m_axi_awaddr,
    output logic                   [  7:0] m_axi_awlen,
    output logic                   [  2:0] m_axi_awsize,
    output logic                   [  1:0] m_axi_awburst,
    output logic                           m_axi_awlock,
    output logic                   [  3:0] m_axi_awcache,
    output logic                   [  2:0] m_axi_awprot,
    output logic                   [  3:0] m_axi_awqos,
    output logic                           m_axi_awvalid,
    input  logic                           m_axi_awready,
    output logic                   [127:0] m_axi_wdata,
    output logic                   [ 15:0] m_axi_wstrb,
    output logic                           m_axi_wlast,
    output logic                           m_axi_wvalid,
    input  logic                           m_axi_wready,
    input  logic                   [  3:0] m_axi_bid,
    input  logic                   [  1:0] m_axi_bresp,
    input  logic                           m_axi_bvalid,
    output logic                           m_axi_bready,
    output logic                   [  3:0] m_axi_arid,
    output logic                   [ 63:0] m_axi_araddr,
    output logic                   [  7:0] m_axi_arlen,
    output logic                   [  2:0] m_axi_arsize,
    output logic                   [  1:0] m_axi_arburst,
    output logic                           m_axi_arlock,
    output logic                   [  3:0] m_axi_arcache,
    output logic                   [  2:0] m_axi_arprot,
    output logic                   [  3:0] m_axi_arqos,
    output logic                           m_axi_arvalid,
    input  logic                           m_axi_arready,
    input  logic                   [  3:0] m_axi_rid,
    input  logic                   [127:0] m_axi_rdata,
    input  logic                   [  1:0] m_axi_rresp,
    input  logic                           m_axi_rlast,
    input  logic                           m_axi_rvalid,
    output logic                           m_axi_rready
);

  import ndb_pkg::*;

  // Buffer geometry
  localparam int unsigned NumRows = CapRows;
  localparam int unsigned RowAddrWidth = $clog2(NumRows);
  localparam int unsigned RowCountWidth = RowAddrWidth + 1;
  localparam int unsigned WordBits = 32;
  localparam int unsigned ColWidth = 256;
  localparam int unsigned ColWords = ColWidth / WordBits;
  localparam int unsigned ColWordBits = $clog2(ColWords);
  localparam int unsigned ColBits = $clog2(CapCols);
  localparam int unsigned ColIndexWidth = (CapCols > 1) ? ColBits : 1;
  localparam int unsigned ColPtrWidth = RowCountWidth + ColBits;
  localparam int unsigned RowWidth = CapCols * ColWidth;
  localparam int unsigned RowWords = CapCols * ColWords;
  localparam int unsigned BeatWidth = 128;
  localparam int unsigned RowBeats = RowWidth / BeatWidth;
  localparam int unsigned MaxBeats = NumRows * RowBeats;
  localparam int unsigned BeatsWidth = $clog2(MaxBeats + 1);

  // Window words keep the stride of the full row, 128 words
  localparam int unsigned WinWordWidth = 7;
  localparam int unsigned WinColWidth = WinWordWidth - ColWordBits;
  localparam int unsigned MaxRowAddrWidth = 8;

  // Packer window, enough columns for the widest beat
  localparam int unsigned PackWords = 2 * ((NumElem > NumBeam) ? NumElem : NumBeam);
  localparam int unsigned ChunkCols = 1 << $clog2((PackWords + ColWords - 1) / ColWords);
  localparam int unsigned ChunkBits = $clog2(ChunkCols);
  localparam int unsigned ChunkCountWidth = $clog2(ChunkCols + 1);
  localparam int unsigned Groups = CapCols / ChunkCols;
  localparam int unsigned GroupBits = $clog2(Groups);
  localparam int unsigned RecordWidth = 128 + NumElem * StTaps * WordBits;

  // Playback beats in the raw all-lane format, read a span of columns each
  localparam int unsigned PlayWords = SamplesPerClk * NumElem;
  localparam int unsigned PlayBeats = RowWords / PlayWords;
  localparam int unsigned PlayBeatBits = $clog2(PlayBeats);
  localparam int unsigned PlayBeatWidth = (PlayBeats > 1) ? PlayBeatBits : 1;
  localparam int unsigned PlaySpanWords = (PlayWords > ColWords) ? PlayWords : ColWords;
  localparam int unsigned PlaySpanBits = $clog2(PlaySpanWords / ColWords);
  localparam int unsigned PlaySubBits = $clog2(PlaySpanWords / PlayWords);
  localparam int unsigned PlayPtrWidth = RowCountWidth + PlayBeatBits;

  localparam logic [2:0] ModeCapture = 3'd1;
  localparam logic [2:0] ModeDrain = 3'd2;
  localparam logic [2:0] ModeFill = 3'd3;
  localparam logic [2:0] ModePlayback = 3'd4;

  if (NumRows < 2 || NumRows > 256 || (NumRows & (NumRows - 1)) != 0) begin : g_rows_check
    $error("ndb_capture: CapRows must be a power of two from 2 to 256, got %0d", CapRows);
  end

  if (CapCols < 1 || CapCols > 16 || (CapCols & (CapCols - 1)) != 0) begin : g_cols_check
    $error("ndb_capture: CapCols must be a power of two from 1 to 16, got %0d", CapCols);
  end

  if (ChunkCols > CapCols || RecordWidth > RowWidth) begin : g_format_check
    $error("ndb_capture: %0d columns cannot hold a beat or a trajectory record", CapCols);
  end

  if ((PlayWords & (PlayWords - 1)) != 0 || PlayWords > RowWords) begin : g_elem_check
    $error(
        "ndb_capture: playback needs NumElem a power of two up to %0d, got %0d",
        RowWords / SamplesPerClk,
        NumElem
    );
  end

  typedef enum logic [3:0] {
    StIdle,
    StWinData,
    StCapture,
    StDrain,
    StFill,
    StPlayLoad,
    StPlayFirst,
    StPlay
  } state_e;

  state_e                     state_q;
  logic                       busy;
  logic                       start;
  logic                       ending;
  logic                       aborting_q;
  logic   [RowCountWidth-1:0] total_rows;
  logic   [RowCountWidth-1:0] total_q;
  logic   [  ColPtrWidth-1:0] total_cols;

  assign busy = !(state_q inside {StIdle, StWinData});
  assign start = cfg.start && !soft_rst && (state_q == StIdle)
      && (cfg.mode inside {ModeCapture, ModeDrain, ModeFill, ModePlayback});
  assign total_rows = (cfg.length == '0 || 32'(cfg.length) > NumRows) ? RowCountWidth'(NumRows)
                                                                     : RowCountWidth'(cfg.length);
  assign total_cols = ColPtrWidth'(total_q) << ColBits;

  // Buffer RAM
  logic [CapCols-1:0]                   ram_re;
  logic [CapCols-1:0]                   ram_we;
  logic [CapCols-1:0][RowAddrWidth-1:0] ram_addr;
  logic [CapCols-1:0][    ColWidth-1:0] ram_wdata;
  logic [CapCols-1:0][    ColWidth-1:0] ram_rdata;

  ndb_ram_cols #(
      .Depth(NumRows),
      .Cols (CapCols)
  ) u_buffer (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (ram_re),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Window access
  logic                     win_accept;
  logic                     win_in_range;
  logic                     win_ok;
  logic                     win_open;
  logic                     win_busy_q;
  logic                     win_done_q;
  logic                     win_error_q;
  logic                     win_write_q;
  logic [     WordBits-1:0] win_wdata_q;
  logic [ RowAddrWidth-1:0] win_row;
  logic [ColIndexWidth-1:0] win_col;
  logic [ RowAddrWidth-1:0] win_row_q;
  logic [ColIndexWidth-1:0] win_col_q;
  logic [  ColWordBits-1:0] win_word_q;
  logic [     WordBits-1:0] win_rdata_q;
  logic                     win_rows_ok;
  logic                     win_cols_ok;

  assign win_accept = mem.req && !win_busy_q && !win_done_q;
  assign win_ok = (state_q == StIdle) && !cfg.start && (!mem.write || mem.strb == 4'hF)
      && win_in_range;
  assign win_open = win_accept && win_ok;
  assign win_row = mem.addr[2+WinWordWidth+:RowAddrWidth];
  assign win_in_range = win_rows_ok && win_cols_ok;

  // Window rows past the build's own rows, and words past its row width, are unmapped
  if (RowAddrWidth < MaxRowAddrWidth) begin : g_win_rows
    assign win_rows_ok = (mem.addr[2+WinWordWidth+RowAddrWidth+:MaxRowAddrWidth-RowAddrWidth]
        == '0);
  end else begin : g_win_rows_full
    assign win_rows_ok = 1'b1;
  end

  if (CapCols > 1) begin : g_win_col
    assign win_col = mem.addr[2+ColWordBits+:ColIndexWidth];
  end else begin : g_win_one_col
    assign win_col = '0;
  end

  if (ColBits < WinColWidth) begin : g_win_cols
    assign win_cols_ok = (mem.addr[2+ColWordBits+ColBits+:WinColWidth-ColBits] == '0);
  end else begin : g_win_cols_full
    assign win_cols_ok = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_busy_q  <= 1'b0;
      win_done_q  <= 1'b0;
      win_error_q <= 1'b0;
    end else begin
      win_busy_q  <= win_open || (win_busy_q && state_q != StWinData);
      win_done_q  <= (win_accept && !win_ok) || (state_q == StWinData);
      win_error_q <= win_accept && !win_ok;
    end
  end

  always_ff @(posedge clk) begin
    if (win_open) begin
      win_write_q <= mem.write;
      win_wdata_q <= mem.wdata;
      win_row_q   <= win_row;
      win_col_q   <= win_col;
      win_word_q  <= mem.addr[2+:ColWordBits];
    end
    if (state_q == StWinData) begin
      win_rdata_q <= win_write_q ? '0 : ram_rdata[win_col_q][32'(win_word_q)*WordBits+:WordBits];
    end
  end

  assign mem.done  = win_done_q;
  assign mem.error = win_done_q && win_error_q;
  assign mem.rdata = win_error_q ? '0 : win_rdata_q;

  // Packer
  logic                                     pack_arm_q;
  logic                                     pack_valid;
  logic                                     pack_record_valid;
  logic [      ChunkCols-1:0]               pack_cols;
  logic [ChunkCountWidth-1:0]               pack_count;
  logic [      ChunkCols-1:0][ColWidth-1:0] pack_data;
  logic [    RecordWidth-1:0]               pack_record;
  logic [                1:0]               source_q;
  logic                                     on_event_q;

  always_ff @(posedge clk) begin
    if (start) begin
      source_q   <= cfg.source;
      on_event_q <= cfg.on_event;
    end
  end

  ndb_capture_pack #(
      .NumElem  (NumElem),
      .NumBeam  (NumBeam),
      .ChunkCols(ChunkCols)
  ) u_pack (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (state_q == StCapture),
      .arm             (pack_arm_q),
      .source          (source_q),
      .on_event        (on_event_q),
      .lanes           (cfg.lanes),
      .raw             (raw),
      .cal             (cal),
      .beams           (beams),
      .traj            (traj),
      .out_valid       (pack_valid),
      .out_record_valid(pack_record_valid),
      .out_cols        (pack_cols),
      .out_count       (pack_count),
      .out_data        (pack_data),
      .out_record      (pack_record)
  );

  // Capture columns. The packer's window place r goes to the macros r,
  // r + ChunkCols and so on, at the window of its column, which may already
  // be in the next row.
  logic [  ColPtrWidth-1:0]                   cap_ptr_q;
  logic [RowCountWidth-1:0]                   cap_row;
  logic                                       cap_write;
  logic                                       capture_last;
  logic [      CapCols-1:0]                   cap_we;
  logic [      CapCols-1:0][RowAddrWidth-1:0] cap_addr;
  logic [     RowWidth-1:0]                   record_row;

  assign cap_row = cap_ptr_q[ColBits+:RowCountWidth];
  assign cap_write = (state_q == StCapture) && !cfg.stop && !soft_rst;
  assign capture_last = (state_q == StCapture) && (cap_row >= total_q);
  assign record_row = RowWidth'(pack_record);

  always_comb begin
    for (int unsigned m = 0; m < CapCols; m++) begin
      int unsigned place;
      int unsigned open;
      int unsigned chunk;
      int unsigned row;
      place = m & (ChunkCols - 1);
      open  = 32'(cap_ptr_q) & (ChunkCols - 1);
      chunk = (32'(cap_ptr_q) >> ChunkBits) + ((place < open) ? 1 : 0);
      row   = chunk >> GroupBits;
      if (pack_record_valid) begin
        cap_we[m]   = cap_write && (cap_row < total_q);
        cap_addr[m] = cap_row[RowAddrWidth-1:0];
      end else begin
        cap_we[m] = cap_write && pack_cols[place] && ((chunk & (Groups - 1)) == (m >> ChunkBits))
            && (row < 32'(total_q));
        cap_addr[m] = RowAddrWidth'(row);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      cap_ptr_q <= '0;
    end else if (state_q == StCapture && pack_valid) begin
      cap_ptr_q <= pack_record_valid ? cap_ptr_q + ColPtrWidth'(CapCols)
                                     : cap_ptr_q + ColPtrWidth'(pack_count);
    end
  end

  // AXI4 master
  logic                 axi_start;
  logic                 axi_stop;
  logic                 axi_finish;
  logic                 axi_finished_q;
  logic                 axi_quiet;
  logic                 axi_error;
  logic [          1:0] axi_error_resp;
  logic [         63:0] axi_error_addr;
  logic [BeatWidth-1:0] wbeat_data;
  logic                 wbeat_valid;
  logic                 wbeat_ready;
  logic [BeatWidth-1:0] rbeat_data;
  logic                 rbeat_valid;

  assign axi_start = start && (cfg.mode inside {ModeDrain, ModeFill});
  assign axi_stop  = (state_q inside {StDrain, StFill}) && (cfg.stop || soft_rst);

  ndb_capture_axi #(
      .MaxBeats(MaxBeats)
  ) u_axi (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (axi_start),
      .write        (cfg.mode == ModeDrain),
      .base         (cfg.addr),
      .beats        (BeatsWidth'(32'(total_rows) * RowBeats)),
      .stop         (axi_stop),
      .finish       (axi_finish),
      .quiet        (axi_quiet),
      .error        (axi_error),
      .error_resp   (axi_error_resp),
      .error_addr   (axi_error_addr),
      .wbeat_data   (wbeat_data),
      .wbeat_valid  (wbeat_valid),
      .wbeat_ready  (wbeat_ready),
      .rbeat_data   (rbeat_data),
      .rbeat_valid  (rbeat_valid),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  assign soft_rst_ready = axi_quiet;

  // Fill, the low beat of a column waits for the high one
  logic [ BeatsWidth-1:0] fill_ptr_q;
  logic [  BeatWidth-1:0] fill_low_q;
  logic                   fill_write;
  logic [ColPtrWidth-1:0] fill_col;

  assign fill_write = (state_q == StFill) && rbeat_valid && fill_ptr_q[0];
  assign fill_col   = ColPtrWidth'(fill_ptr_q >> 1);

  always_ff @(posedge clk) begin
    if (start) begin
      fill_ptr_q <= '0;
    end else if (state_q == StFill && rbeat_valid) begin
      fill_ptr_q <= fill_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == StFill && rbeat_valid && !fill_ptr_q[0]) begin
      fill_low_q <= rbeat_data;
    end
  end

  // Drain
  logic                     drain_fetch;
  logic [  ColPtrWidth-1:0] drain_ptr;
  logic                     drain_arrived;
  logic                     drain_read_all;
  logic [ColIndexWidth-1:0] drain_arrival_col_q;

  ndb_capture_drain #(
      .PtrWidth(ColPtrWidth)
  ) u_drain (
      .clk       (clk),
      .rst_n     (rst_n),
      .run       (state_q == StDrain),
      .start     (start),
      .total     (total_cols),
      .fetch     (drain_fetch),
      .ptr       (drain_ptr),
      .arrived   (drain_arrived),
      .column    (ram_rdata[drain_arrival_col_q]),
      .read_all  (drain_read_all),
      .beat_data (wbeat_data),
      .beat_valid(wbeat_valid),
      .beat_ready(wbeat_ready)
  );

  always_ff @(posedge clk) begin
    drain_arrival_col_q <= ColIndexWidth'(32'(drain_ptr) & (CapCols - 1));
  end

  // Playback reads the columns of a beat in the clock before it is loaded
  logic                                                  play_read;
  logic [ PlayPtrWidth-1:0]                              play_ptr_q;
  logic [ PlayPtrWidth-1:0]                              play_next;
  logic [ PlayPtrWidth-1:0]                              play_total;
  logic [PlayBeatWidth-1:0]                              play_beat;
  logic [PlayBeatWidth-1:0]                              play_beat_q;
  logic                                                  play_load;
  logic                                                  play_active_q;
  logic [SamplesPerClk-1:0][NumElem-1:0][2*RawWidth-1:0] play_data_q;

  assign play_read = (state_q inside {StPlayLoad, StPlayFirst})
      || (state_q == StPlay && playback.take);
  assign play_load = (state_q == StPlayFirst) || (state_q == StPlay && playback.take);
  assign play_total = PlayPtrWidth'(total_q) << PlayBeatBits;
  assign play_next = (play_ptr_q + 1'b1 == play_total) ? '0 : play_ptr_q + 1'b1;
  assign play_beat = PlayBeatWidth'(32'(play_ptr_q) & (PlayBeats - 1));

  function automatic logic [SamplesPerClk-1:0][NumElem-1:0][2*RawWidth-1:0] play_slice(
      input logic [RowWidth-1:0] row, input int unsigned beat);
    logic [SamplesPerClk-1:0][NumElem-1:0][2*RawWidth-1:0] result;
    logic [PlayWords*WordBits-1:0] words;
    words = row[beat*PlayWords*WordBits+:PlayWords*WordBits];
    for (int unsigned s = 0; s < SamplesPerClk; s++) begin
      for (int unsigned l = 0; l < NumElem; l++) begin
        result[s][l] = {
          words[(s*NumElem+l)*WordBits+CalWidth+:RawWidth], words[(s*NumElem+l)*WordBits+:RawWidth]
        };
      end
    end
    return result;
  endfunction

  always_ff @(posedge clk) begin
    if (start) begin
      play_ptr_q <= '0;
    end else if (play_read) begin
      play_ptr_q <= play_next;
    end
  end

  always_ff @(posedge clk) begin
    play_beat_q <= play_beat;
    if (play_load) begin
      play_data_q <= play_slice(ram_rdata, 32'(play_beat_q));
    end
  end

  assign playback.active = play_active_q;
  assign playback.data   = play_data_q;

  // RAM ports, by state
  always_comb begin
    for (int unsigned m = 0; m < CapCols; m++) begin
      ram_re[m]    = 1'b0;
      ram_we[m]    = 1'b0;
      ram_addr[m]  = '0;
      ram_wdata[m] = '0;
      case (state_q)
        StIdle: begin
          ram_re[m]   = win_open && (32'(win_col) == m);
          ram_addr[m] = win_row;
        end
        StWinData: begin
          ram_we[m] = win_write_q && (32'(win_col_q) == m);
          ram_addr[m] = win_row_q;
          ram_wdata[m] = ram_rdata[m];
          ram_wdata[m][32'(win_word_q)*WordBits+:WordBits] = win_wdata_q;
        end
        StCapture: begin
          ram_we[m] = cap_we[m];
          ram_addr[m] = cap_addr[m];
          ram_wdata[m] = pack_record_valid ? record_row[m*ColWidth+:ColWidth]
                                           : pack_data[m&(ChunkCols-1)];
        end
        StFill: begin
          ram_we[m]    = fill_write && ((32'(fill_col) & (CapCols - 1)) == m);
          ram_addr[m]  = RowAddrWidth'(fill_col >> ColBits);
          ram_wdata[m] = {rbeat_data, fill_low_q};
        end
        StDrain: begin
          ram_re[m]   = drain_fetch && ((32'(drain_ptr) & (CapCols - 1)) == m);
          ram_addr[m] = RowAddrWidth'(drain_ptr >> ColBits);
        end
        StPlayLoad, StPlayFirst, StPlay: begin
          ram_re[m]   = play_read && ((m >> PlaySpanBits) == (32'(play_beat) >> PlaySubBits));
          ram_addr[m] = RowAddrWidth'(play_ptr_q >> PlayBeatBits);
        end
        default: ;
      endcase
    end
  end

  // Columns whose read data is taken in this clock
  logic [CapCols-1:0] ram_taken;

  always_comb begin
    for (int unsigned m = 0; m < CapCols; m++) begin
      ram_taken[m] = ((state_q == StWinData) && (32'(win_col_q) == m))
          || (drain_arrived && (32'(drain_arrival_col_q) == m))
          || (play_load && ((m >> PlaySpanBits) == (32'(play_beat_q) >> PlaySubBits)));
    end
  end

  // State machine
  assign ending = capture_last || ((state_q inside {StDrain, StFill}) && axi_finished_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q        <= StIdle;
      aborting_q     <= 1'b0;
      pack_arm_q     <= 1'b0;
      axi_finished_q <= 1'b0;
      play_active_q  <= 1'b0;
    end else begin
      pack_arm_q <= start && (cfg.mode == ModeCapture);

      if (axi_finish) begin
        axi_finished_q <= 1'b1;
      end else if (start) begin
        axi_finished_q <= 1'b0;
      end

      case (state_q)
        StIdle: begin
          aborting_q <= 1'b0;
          if (win_open) begin
            state_q <= StWinData;
          end else if (start) begin
            case (cfg.mode)
              ModeCapture: state_q <= StCapture;
              ModeDrain: state_q <= StDrain;
              ModeFill: state_q <= StFill;
              default: state_q <= StPlayLoad;
            endcase
          end
        end
        StWinData: state_q <= StIdle;
        StCapture: begin
          if (cfg.stop || soft_rst || capture_last) begin
            state_q <= StIdle;
          end
        end
        StDrain, StFill: begin
          if (soft_rst) begin
            aborting_q <= 1'b1;
          end
          if (ending) begin
            state_q <= StIdle;
          end
        end
        StPlayLoad: begin
          state_q <= (cfg.stop || soft_rst) ? StIdle : StPlayFirst;
        end
        StPlayFirst: begin
          if (cfg.stop || soft_rst) begin
            state_q <= StIdle;
          end else begin
            state_q       <= StPlay;
            play_active_q <= 1'b1;
          end
        end
        StPlay: begin
          if (cfg.stop || soft_rst) begin
            state_q       <= StIdle;
            play_active_q <= 1'b0;
          end
        end
        default:   state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      total_q <= total_rows;
    end
  end

  // Status
  logic        done_q;
  logic        error_q;
  logic [ 1:0] resp_q;
  logic [63:0] err_addr_q;
  logic        done_pulse_q;
  logic        error_pulse_q;
  logic        finished;

  // Stop and the end of an operation finish it, a soft reset does not
  assign finished = !soft_rst && (((state_q == StCapture) && (cfg.stop || capture_last))
      || ((state_q inside {StDrain, StFill}) && ending && !aborting_q)
      || ((state_q inside {StPlayLoad, StPlayFirst, StPlay}) && cfg.stop));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q        <= 1'b0;
      error_q       <= 1'b0;
      resp_q        <= '0;
      err_addr_q    <= '0;
      done_pulse_q  <= 1'b0;
      error_pulse_q <= 1'b0;
    end else begin
      done_pulse_q  <= finished;
      error_pulse_q <= axi_error;
      if (start) begin
        done_q  <= 1'b0;
        error_q <= 1'b0;
        resp_q  <= '0;
      end else begin
        if (finished) begin
          done_q <= 1'b1;
        end
        if (axi_error) begin
          error_q    <= 1'b1;
          resp_q     <= axi_error_resp;
          err_addr_q <= axi_error_addr;
        end
      end
    end
  end

  assign stat.busy = busy;
  assign stat.done = done_q;
  assign stat.error = error_q;
  assign stat.resp = resp_q;
  assign stat.err_addr = err_addr_q;
  assign stat.done_pulse = done_pulse_q;
  assign stat.error_pulse = error_pulse_q;

  // Fields with no use in this unit
  logic unused;
  assign unused = ^{mem.addr[1:0], mem.addr[ndb_regmap_pkg::AddrWidth-1:2+WinWordWidth+MaxRowAddrWidth]};

endmodule
