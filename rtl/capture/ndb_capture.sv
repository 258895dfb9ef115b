// Capture buffer with capture, drain, fill, playback and window access
//
// The buffer is CapRows rows of 4,096 bits in one RAM, and one row register
// serves every mode: it collects packed quarters or fill beats before a row
// write, holds the row being drained or played back, and holds the row of a
// window write while one word is replaced. One state machine runs one mode at
// a time, and a window access while it is busy completes at once with an error.
module ndb_capture #(
    parameter int unsigned NumElem = 16,
    parameter int unsigned NumBeam = 4,
    parameter int unsigned CapRows = 256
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

  localparam int unsigned RowWidth = 4096;
  localparam int unsigned NumRows = CapRows;
  localparam int unsigned RowAddrWidth = $clog2(NumRows);
  localparam int unsigned MaxRowAddrWidth = 8;
  localparam int unsigned RowCountWidth = RowAddrWidth + 1;
  localparam int unsigned WordBits = 32;
  localparam int unsigned RowWords = RowWidth / WordBits;
  localparam int unsigned ColWidth = $clog2(RowWords);
  localparam int unsigned BeatWidth = 128;
  localparam int unsigned RowBeats = RowWidth / BeatWidth;
  localparam int unsigned BeatIndexWidth = $clog2(RowBeats);
  localparam int unsigned MaxBeats = NumRows * RowBeats;
  localparam int unsigned BeatsWidth = $clog2(MaxBeats + 1);

  // Playback beats in the raw all-lane format
  localparam int unsigned PlayWords = SamplesPerClk * NumElem;
  localparam int unsigned PlayBeats = RowWords / PlayWords;
  localparam int unsigned PlayIndexWidth = (PlayBeats > 1) ? $clog2(PlayBeats) : 1;

  localparam logic [2:0] ModeCapture = 3'd1;
  localparam logic [2:0] ModeDrain = 3'd2;
  localparam logic [2:0] ModeFill = 3'd3;
  localparam logic [2:0] ModePlayback = 3'd4;

  if (PlayWords * PlayBeats != RowWords || PlayBeats < 2) begin : g_elem_check
    $error("ndb_capture: playback needs NumElem a power of two up to 32, got %0d", NumElem);
  end

  if (NumRows < 2 || NumRows > 256 || (NumRows & (NumRows - 1)) != 0) begin : g_rows_check
    $error("ndb_capture: CapRows must be a power of two from 2 to 256, got %0d", CapRows);
  end

  typedef enum logic [3:0] {
    StIdle,
    StWinData,
    StWinWrite,
    StCapture,
    StDrain,
    StFill,
    StPlayLoad,
    StPlayFirst,
    StPlay
  } state_e;

  state_e                      state_q;
  logic                        busy;
  logic                        start;
  logic                        ending;
  logic                        aborting_q;
  logic   [ RowCountWidth-1:0] total_rows;
  logic   [ RowCountWidth-1:0] total_q;
  logic   [ RowCountWidth-1:0] row_ptr_q;
  logic   [BeatIndexWidth-1:0] beat_ptr_q;
  logic                        write_pending_q;
  logic   [      RowWidth-1:0] row_q;

  assign busy = !(state_q inside {StIdle, StWinData, StWinWrite});
  assign start = cfg.start && !soft_rst && (state_q == StIdle)
      && (cfg.mode inside {ModeCapture, ModeDrain, ModeFill, ModePlayback});
  assign total_rows = (cfg.length == '0 || 32'(cfg.length) > NumRows) ? RowCountWidth'(NumRows)
                                                                     : RowCountWidth'(cfg.length);

  // Buffer RAM
  logic                    ram_read;
  logic [RowAddrWidth-1:0] ram_read_row;
  logic                    ram_write;
  logic [RowAddrWidth-1:0] ram_write_row;
  logic [    RowWidth-1:0] ram_rdata;

  ndb_ram_sp #(
      .Depth(NumRows),
      .Width(RowWidth)
  ) u_buffer (
      .clk  (clk),
      .rst_n (rst_n),
      .en   (ram_read || ram_write),
      .we   (ram_write),
      .addr (ram_write ? ram_write_row : ram_read_row),
      .wdata(row_q),
      .rdata(ram_rdata)
  );

  // Window access
  logic                    win_accept;
  logic                    win_in_range;
  logic                    win_ok;
  logic                    win_open;
  logic                    win_busy_q;
  logic                    win_done_q;
  logic                    win_error_q;
  logic                    win_write_q;
  logic [    WordBits-1:0] win_wdata_q;
  logic [RowAddrWidth-1:0] win_row_q;
  logic [    ColWidth-1:0] win_col_q;
  logic [    WordBits-1:0] win_rdata_q;

  assign win_accept = mem.req && !win_busy_q && !win_done_q && !write_pending_q;
  assign win_ok = (state_q == StIdle) && !cfg.start && (!mem.write || mem.strb == 4'hF)
      && win_in_range;
  assign win_open = win_accept && win_ok;

  // Window rows past the build's own rows are unmapped
  if (RowAddrWidth < MaxRowAddrWidth) begin : g_win_range
    assign win_in_range = (mem.addr[2+ColWidth+RowAddrWidth+:MaxRowAddrWidth-RowAddrWidth] == '0);
  end else begin : g_win_full
    assign win_in_range = 1'b1;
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
      win_row_q   <= mem.addr[2+ColWidth+:RowAddrWidth];
      win_col_q   <= mem.addr[2+:ColWidth];
    end
    if (state_q == StWinData) begin
      win_rdata_q <= win_write_q ? '0 : ram_rdata[32'(win_col_q)*WordBits+:WordBits];
    end
  end

  assign mem.done  = win_done_q;
  assign mem.error = win_done_q && win_error_q;
  assign mem.rdata = win_error_q ? '0 : win_rdata_q;

  // Packer
  logic                pack_arm_q;
  logic                pack_valid;
  logic [         3:0] pack_quarter;
  logic                pack_row_done;
  logic [RowWidth-1:0] pack_data;
  logic                capture_last;
  logic [         1:0] source_q;
  logic                on_event_q;

  always_ff @(posedge clk) begin
    if (start) begin
      source_q   <= cfg.source;
      on_event_q <= cfg.on_event;
    end
  end

  ndb_capture_pack #(
      .NumElem(NumElem),
      .NumBeam(NumBeam)
  ) u_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (state_q == StCapture),
      .arm         (pack_arm_q),
      .source      (source_q),
      .on_event    (on_event_q),
      .lanes       (cfg.lanes),
      .raw         (raw),
      .cal         (cal),
      .beams       (beams),
      .traj        (traj),
      .out_valid   (pack_valid),
      .out_quarter (pack_quarter),
      .out_row_done(pack_row_done),
      .out_data    (pack_data)
  );

  assign capture_last = write_pending_q && (row_ptr_q + 1'b1 == total_q);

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

  // Drain row supply, the next row is read as the last beat of a row leaves
  logic                     drain_loaded_q;
  logic                     drain_fetch_q;
  logic                     drain_fetch;
  logic [RowCountWidth-1:0] drain_row_q;
  logic                     drain_last_beat;

  assign drain_last_beat = wbeat_ready && (beat_ptr_q == BeatIndexWidth'(RowBeats - 1));
  assign drain_fetch = (state_q == StDrain) && (drain_row_q != total_q) && !drain_fetch_q
      && (!drain_loaded_q || drain_last_beat);
  assign wbeat_valid = (state_q == StDrain) && drain_loaded_q;
  assign wbeat_data = row_q[32'(beat_ptr_q)*BeatWidth+:BeatWidth];

  // Playback, the next row is read one beat before the row switch
  logic [PlayIndexWidth-1:0]                              play_beat_q;
  logic [ RowCountWidth-1:0]                              play_row_q;
  logic [ RowCountWidth-1:0]                              play_next_row;
  logic                                                   play_active_q;
  logic [ SamplesPerClk-1:0][NumElem-1:0][2*RawWidth-1:0] play_data_q;
  logic                                                   play_switch;
  logic                                                   play_fetch;
  logic [ SamplesPerClk-1:0][NumElem-1:0][2*RawWidth-1:0] play_from_row;
  logic [ SamplesPerClk-1:0][NumElem-1:0][2*RawWidth-1:0] play_from_ram;

  assign play_next_row = (play_row_q + 1'b1 == total_q) ? '0 : play_row_q + 1'b1;
  assign play_switch = (state_q == StPlay) && playback.take
      && (play_beat_q == PlayIndexWidth'(PlayBeats - 1));
  assign play_fetch = (state_q == StPlay) && playback.take
      && (play_beat_q == PlayIndexWidth'(PlayBeats - 2));

  function automatic logic [SamplesPerClk-1:0][NumElem-1:0][2*RawWidth-1:0] play_slice(
      input logic [RowWidth-1:0] row, input logic [PlayIndexWidth-1:0] beat);
    logic [SamplesPerClk-1:0][NumElem-1:0][2*RawWidth-1:0] result;
    logic [PlayWords*WordBits-1:0] words;
    words = row[32'(beat)*PlayWords*WordBits+:PlayWords*WordBits];
    for (int unsigned s = 0; s < SamplesPerClk; s++) begin
      for (int unsigned l = 0; l < NumElem; l++) begin
        result[s][l] = {
          words[(s*NumElem+l)*WordBits+CalWidth+:RawWidth], words[(s*NumElem+l)*WordBits+:RawWidth]
        };
      end
    end
    return result;
  endfunction

  assign play_from_row = play_slice(row_q, play_beat_q + 1'b1);
  assign play_from_ram = play_slice(ram_rdata, '0);

  // RAM port
  always_comb begin
    ram_read     = 1'b0;
    ram_read_row = '0;
    if (win_open) begin
      ram_read     = 1'b1;
      ram_read_row = mem.addr[2+ColWidth+:RowAddrWidth];
    end else if (drain_fetch) begin
      ram_read     = 1'b1;
      ram_read_row = drain_row_q[RowAddrWidth-1:0];
    end else if (state_q == StPlayLoad) begin
      ram_read = 1'b1;
    end else if (play_fetch) begin
      ram_read     = 1'b1;
      ram_read_row = play_next_row[RowAddrWidth-1:0];
    end
  end

  assign ram_write = write_pending_q || (state_q == StWinWrite);
  assign ram_write_row = (state_q == StWinWrite) ? win_row_q : row_ptr_q[RowAddrWidth-1:0];

  // State machine
  assign ending = ((state_q == StCapture) && capture_last)
      || ((state_q inside {StDrain, StFill}) && axi_finished_q && !write_pending_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q         <= StIdle;
      aborting_q      <= 1'b0;
      pack_arm_q      <= 1'b0;
      write_pending_q <= 1'b0;
      axi_finished_q  <= 1'b0;
      drain_loaded_q  <= 1'b0;
      drain_fetch_q   <= 1'b0;
      play_active_q   <= 1'b0;
    end else begin
      pack_arm_q    <= start && (cfg.mode == ModeCapture);
      drain_fetch_q <= drain_fetch;

      if (axi_finish) begin
        axi_finished_q <= 1'b1;
      end else if (start) begin
        axi_finished_q <= 1'b0;
      end

      if (write_pending_q) begin
        write_pending_q <= 1'b0;
      end
      if (state_q == StCapture && pack_valid && pack_row_done
          && !(cfg.stop || soft_rst || capture_last)) begin
        write_pending_q <= 1'b1;
      end
      if (state_q == StFill && rbeat_valid && beat_ptr_q == BeatIndexWidth'(RowBeats - 1)) begin
        write_pending_q <= 1'b1;
      end

      if (drain_fetch_q) begin
        drain_loaded_q <= 1'b1;
      end else if (drain_last_beat) begin
        drain_loaded_q <= 1'b0;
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
        StWinData:  state_q <= win_write_q ? StWinWrite : StIdle;
        StWinWrite: state_q <= StIdle;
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
            state_q        <= StIdle;
            drain_loaded_q <= 1'b0;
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
        default:    state_q <= StIdle;
      endcase
    end
  end

  // Row pointers
  always_ff @(posedge clk) begin
    if (start) begin
      total_q     <= total_rows;
      row_ptr_q   <= '0;
      beat_ptr_q  <= '0;
      drain_row_q <= '0;
    end else begin
      if (write_pending_q && state_q != StWinWrite) begin
        row_ptr_q <= row_ptr_q + 1'b1;
      end
      if (drain_fetch) begin
        drain_row_q <= drain_row_q + 1'b1;
      end
      if ((state_q == StDrain && wbeat_ready) || (state_q == StFill && rbeat_valid)) begin
        beat_ptr_q <= beat_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == StPlayFirst) begin
      play_beat_q <= '0;
      play_row_q  <= '0;
    end else if (play_switch) begin
      play_beat_q <= '0;
      play_row_q  <= play_next_row;
    end else if (state_q == StPlay && playback.take) begin
      play_beat_q <= play_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == StPlayFirst || play_switch) begin
      play_data_q <= play_from_ram;
    end else if (state_q == StPlay && playback.take) begin
      play_data_q <= play_from_row;
    end
  end

  assign playback.active = play_active_q;
  assign playback.data   = play_data_q;

  // Row register
  always_ff @(posedge clk) begin
    if (state_q == StWinData) begin
      row_q <= ram_rdata;
      row_q[32'(win_col_q)*WordBits+:WordBits] <= win_wdata_q;
    end else if (state_q == StCapture && pack_valid) begin
      for (int unsigned q = 0; q < 4; q++) begin
        if (pack_quarter[q]) begin
          row_q[q*RowWidth/4+:RowWidth/4] <= pack_data[q*RowWidth/4+:RowWidth/4];
        end
      end
    end else if (state_q == StDrain && drain_fetch_q) begin
      row_q <= ram_rdata;
    end else if (state_q == StFill && rbeat_valid) begin
      row_q[32'(beat_ptr_q)*BeatWidth+:BeatWidth] <= rbeat_data;
    end else if (state_q == StPlayFirst || play_switch) begin
      row_q <= ram_rdata;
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
  assign unused = ^{mem.addr[1:0], mem.addr[ndb_regmap_pkg::AddrWidth-1:2+ColWidth+MaxRowAddrWidth]};

endmodule
