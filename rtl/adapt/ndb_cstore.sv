// Constraint store: two pages of 64 words per beam, staging register and PAGE_CMD
//
// The pages live in one single-port RAM with a word of 64 complex coefficients.
// Firmware fills the staging register word by word and moves it to or from a
// page word with PAGE_CMD, which waits for a clock in which the engine does
// not read. The engine leaves one such clock between passes, so a command
// completes within one pass. A write to a locked page completes with an error.
module ndb_cstore
  import ndb_pkg::*;
#(
    parameter  int unsigned NumElem = 16,
    parameter  int unsigned NumBeam = 4,
    localparam int unsigned Entries = NumElem * StTaps
) (
    input logic clk,
    input logic rst_n,

    ndb_mem_if.unit mem,

    // Engine read port, data in the clock after rd_en
    input  logic                                rd_en,
    input  logic [        1:0]                  rd_beam,
    input  logic                                rd_page,
    input  logic [        5:0]                  rd_word,
    output logic [Entries-1:0][2*CoefWidth-1:0] rd_data,

    // Pages that firmware may not write, per beam and page
    input logic [NumBeam-1:0][1:0] page_lock
);

  import ndb_regmap_pkg::WinStagingBase;
  import ndb_regmap_pkg::WinStagingWords;
  import ndb_regmap_pkg::AddrPageCmd;
  import ndb_regmap_pkg::PageCmdWordLsb;
  import ndb_regmap_pkg::PageCmdPageLsb;
  import ndb_regmap_pkg::PageCmdBeamLsb;
  import ndb_regmap_pkg::PageCmdReadLsb;

  localparam int unsigned Depth = NumBeam * PagesPerBeam * PageWords;
  localparam int unsigned WordWidth = Entries * 2 * CoefWidth;
  localparam int unsigned RamAddrWidth = $clog2(Depth);
  localparam int unsigned BusAddrWidth = ndb_regmap_pkg::AddrWidth;
  localparam int unsigned BeamIndexWidth = (NumBeam > 1) ? $clog2(NumBeam) : 1;
  localparam logic [3:0] FullStrobe = 4'b1111;

  function automatic logic [RamAddrWidth-1:0] ram_address(input logic [1:0] beam, input logic page,
                                                          input logic [5:0] word);
    return RamAddrWidth'((32'(beam) * PagesPerBeam + 32'(page)) * PageWords + 32'(word));
  endfunction

  typedef enum logic [2:0] {
    CsIdle,
    CsLock,
    CsWait,
    CsReadData,
    CsResp
  } cs_state_e;

  cs_state_e state;
  logic [Entries-1:0][2*CoefWidth-1:0] staging;
  logic done_q;
  logic error_q;
  logic [31:0] rdata_q;

  logic cmd_read;
  logic [1:0] cmd_beam;
  logic cmd_page;
  logic [5:0] cmd_word;
  logic cmd_locked;

  // Request decode
  logic [BusAddrWidth-1:0] staging_offset;
  logic in_staging;
  logic [5:0] staging_word;
  logic staging_word_ok;
  logic is_page_cmd;
  logic strobe_ok;
  logic [1:0] req_beam;

  assign staging_offset = mem.addr - WinStagingBase;
  assign in_staging = (mem.addr >= WinStagingBase) && (32'(staging_offset) < 4 * WinStagingWords);
  assign staging_word = staging_offset[7:2];
  assign staging_word_ok = 32'(staging_word) < Entries;
  assign is_page_cmd = mem.addr == AddrPageCmd;
  assign strobe_ok = mem.strb == FullStrobe;
  assign req_beam = mem.wdata[PageCmdBeamLsb+:2];

  // RAM port, the engine first
  logic cmd_go;
  logic ram_en;
  logic ram_we;
  logic [RamAddrWidth-1:0] ram_addr;
  logic [WordWidth-1:0] ram_rdata;

  assign cmd_go = (state == CsWait) && !rd_en && (cmd_read || !cmd_locked);
  assign ram_en = rd_en || cmd_go;
  assign ram_we = !rd_en && cmd_go && !cmd_read;
  assign ram_addr = rd_en ? ram_address(
      rd_beam, rd_page, rd_word
  ) : ram_address(
      cmd_beam, cmd_page, cmd_word
  );

  ndb_ram_sp #(
      .Depth(Depth),
      .Width(WordWidth)
  ) u_ram (
      .clk  (clk),
      .rst_n (rst_n),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(staging),
      .rdata(ram_rdata)
  );

  assign rd_data = ram_rdata;

  // Lock of the commanded page, sampled every clock while the command waits
  always_ff @(posedge clk) begin
    cmd_locked <= page_lock[BeamIndexWidth'(cmd_beam)][cmd_page];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state   <= CsIdle;
      done_q  <= 1'b0;
      error_q <= 1'b0;
    end else begin
      done_q  <= 1'b0;
      error_q <= 1'b0;
      unique case (state)
        CsIdle: begin
          if (mem.req) begin
            if (in_staging && staging_word_ok && (!mem.write || strobe_ok)) begin
              done_q <= 1'b1;
              state  <= CsResp;
            end else if (is_page_cmd && mem.write && strobe_ok && 32'(req_beam) < NumBeam) begin
              state <= CsLock;
            end else if (is_page_cmd && !mem.write) begin
              done_q <= 1'b1;
              state  <= CsResp;
            end else begin
              done_q  <= 1'b1;
              error_q <= 1'b1;
              state   <= CsResp;
            end
          end
        end
        CsLock: begin
          state <= CsWait;
        end
        CsWait: begin
          if (!rd_en) begin
            if (cmd_read) begin
              state <= CsReadData;
            end else begin
              done_q  <= 1'b1;
              error_q <= cmd_locked;
              state   <= CsResp;
            end
          end
        end
        CsReadData: begin
          done_q <= 1'b1;
          state  <= CsResp;
        end
        CsResp: begin
          state <= CsIdle;
        end
        default: state <= CsIdle;
      endcase
    end
  end

  // Staging register, command fields and read data
  always_ff @(posedge clk) begin
    rdata_q <= '0;
    if (state == CsIdle && mem.req) begin
      if (in_staging && staging_word_ok) begin
        if (mem.write && strobe_ok) begin
          staging[staging_word[$clog2(Entries)-1:0]] <= mem.wdata;
        end else if (!mem.write) begin
          rdata_q <= staging[staging_word[$clog2(Entries)-1:0]];
        end
      end
      cmd_read <= mem.wdata[PageCmdReadLsb];
      cmd_beam <= req_beam;
      cmd_page <= mem.wdata[PageCmdPageLsb];
      cmd_word <= mem.wdata[PageCmdWordLsb+:6];
    end
    if (state == CsReadData) begin
      staging <= ram_rdata;
    end
  end

  assign mem.done  = done_q;
  assign mem.error = error_q;
  assign mem.rdata = rdata_q;

endmodule
