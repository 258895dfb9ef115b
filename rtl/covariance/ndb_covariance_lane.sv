// One covariance MAC lane: product, accumulator update, rounding and readout
//
// Lane m handles entry (m, m + c) of row c, or its mirror when m + c wraps
// past the last element, in which case the product is conjugated so the
// accumulator always holds the upper-triangle entry. The update is
// A' + ((X) >>> sh), where X is P for block mode, P·2^16 - A' for exponential
// mode and zero for a latch pass. The readout copy has two banks, the front
// one answering window reads while passes write the back one.
module ndb_covariance_lane #(
    parameter  int unsigned NumElem  = 16,
    parameter  int unsigned Lane     = 0,
    parameter  int unsigned Rows     = 9,
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1
) (
    input logic clk,
    input logic rst_n,

    // Operands in the issue clock (stage 0), {im, re}
    input logic [31:0] a,
    input logic [31:0] b,

    // Stage 1, accumulator read
    input logic                read_acc,
    input logic [RowWidth-1:0] read_row,

    // Stages 2 and 3, operand select
    input logic zero_acc,
    input logic s2_exp,
    input logic s2_hold,
    input logic s3_exp,
    input logic s3_hold,

    // Stage 4, exponential shift
    input logic [3:0] exp_shift,

    // Stages 7 and 9, rounding of the result
    input logic [4:0] s7_round,
    input logic [4:0] s9_round,

    // Stage 10, accumulator write
    input logic                write_acc,
    input logic [RowWidth-1:0] write_row,

    // Stage 11, readout copy write into the back bank
    input logic                write_copy,
    input logic [RowWidth-1:0] copy_row,
    input logic                copy_bank,

    // Window read of the front bank, data in the next clock
    input  logic                read_copy,
    input  logic [RowWidth-1:0] read_copy_row,
    input  logic                front_bank,
    output logic [        63:0] copy_rdata
);

  localparam int unsigned ProdWidth = 32;
  localparam int unsigned SumWidth = 33;
  localparam int unsigned AccWidth = 49;
  localparam int unsigned DiffWidth = 50;
  localparam int unsigned LowWidth = 25;
  localparam int unsigned HighWidth = DiffWidth - LowWidth;
  localparam int unsigned AccHighWidth = AccWidth - LowWidth;
  localparam int unsigned ResultWidth = 32;
  localparam int unsigned ExpFrac = 16;
  localparam int unsigned UpperWidth = SumWidth - (LowWidth - ExpFrac);
  localparam int unsigned GuardWidth = AccWidth - ResultWidth + 1;

  localparam logic [ResultWidth-1:0] ResultMax = {1'b0, {(ResultWidth - 1) {1'b1}}};
  localparam logic [ResultWidth-1:0] ResultMin = {1'b1, {(ResultWidth - 1) {1'b0}}};

  logic signed [15:0] a_re;
  logic signed [15:0] a_im;
  logic signed [15:0] b_re;
  logic signed [15:0] b_im;

  assign a_re = $signed(a[15:0]);
  assign a_im = $signed(a[31:16]);
  assign b_re = $signed(b[15:0]);
  assign b_im = $signed(b[31:16]);

  // Stage 0, products
  logic signed [ProdWidth-1:0] prod_rr;
  logic signed [ProdWidth-1:0] prod_ii;
  logic signed [ProdWidth-1:0] prod_ir;
  logic signed [ProdWidth-1:0] prod_ri;

  always_ff @(posedge clk) begin
    prod_rr <= a_re * b_re;
    prod_ii <= a_im * b_im;
    prod_ir <= a_im * b_re;
    prod_ri <= a_re * b_im;
  end

  // Stage 1, P = a·conj(b), or b·conj(a) when the row wraps
  logic                       wrapped;
  logic signed [SumWidth-1:0] p_re;
  logic signed [SumWidth-1:0] p_im;

  assign wrapped = (32'(read_row) + Lane) >= NumElem;

  always_ff @(posedge clk) begin
    p_re <= SumWidth'(prod_rr) + SumWidth'(prod_ii);
    p_im <= wrapped ? SumWidth'(prod_ri) - SumWidth'(prod_ir)
                    : SumWidth'(prod_ir) - SumWidth'(prod_ri);
  end

  // Accumulators, {im, re}
  logic [2*AccWidth-1:0] acc_rdata;
  logic [2*AccWidth-1:0] acc_wdata;

  ndb_ram_sp #(
      .Depth(Rows),
      .Width(2 * AccWidth)
  ) u_acc (
      .clk  (clk),
      .rst_n (rst_n),
      .en   (read_acc || write_acc),
      .we   (write_acc),
      .addr (write_acc ? write_row : read_row),
      .wdata(acc_wdata),
      .rdata(acc_rdata)
  );

  // Stages 2 to 10 per part, real then imaginary. Values are two's complement
  // bit patterns, and the adds wrap, which is exact because every result fits.
  logic [1:0][ResultWidth-1:0] result;
  logic [1:0][   AccWidth-1:0] acc_next;

  for (genvar part = 0; part < 2; part++) begin : g_part
    logic [SumWidth-1:0] p;
    logic [AccWidth-1:0] acc_old;

    assign p = $unsigned((part == 0) ? p_re : p_im);
    assign acc_old = zero_acc ? '0 : acc_rdata[part*AccWidth+:AccWidth];

    // Stage 2, low half of X
    logic [  LowWidth-1:0] x_low;
    logic                  x_borrow;
    logic [UpperWidth-1:0] p_upper2;
    logic [  AccWidth-1:0] acc2;
    logic [    LowWidth:0] low_diff;

    assign low_diff = {1'b0, p[LowWidth-ExpFrac-1:0], {ExpFrac{1'b0}}}
        - {1'b0, acc_old[LowWidth-1:0]};

    always_ff @(posedge clk) begin
      if (s2_hold) begin
        x_low    <= '0;
        x_borrow <= 1'b0;
      end else if (s2_exp) begin
        x_low    <= low_diff[LowWidth-1:0];
        x_borrow <= low_diff[LowWidth];
      end else begin
        x_low    <= p[LowWidth-1:0];
        x_borrow <= 1'b0;
      end
      p_upper2 <= p[SumWidth-1:LowWidth-ExpFrac];
      acc2     <= acc_old;
    end

    // Stage 3, high half of X
    logic [HighWidth-1:0] exp_high;
    logic [DiffWidth-1:0] x3;
    logic [ AccWidth-1:0] acc3;

    assign exp_high = {p_upper2[UpperWidth-1], p_upper2}
        - {acc2[AccWidth-1], acc2[AccWidth-1:LowWidth]} - {{(HighWidth - 1) {1'b0}}, x_borrow};

    always_ff @(posedge clk) begin
      if (s3_hold) begin
        x3 <= '0;
      end else if (s3_exp) begin
        x3 <= {exp_high, x_low};
      end else begin
        x3 <= {
          {(HighWidth - UpperWidth + ExpFrac) {p_upper2[UpperWidth-1]}},
          p_upper2[UpperWidth-1:ExpFrac],
          x_low
        };
      end
      acc3 <= acc2;
    end

    // Stage 4, arithmetic shift by the exponential shift
    logic [AccWidth-1:0] x4;
    logic [AccWidth-1:0] acc4;

    always_ff @(posedge clk) begin
      x4   <= AccWidth'($unsigned($signed(x3) >>> exp_shift));
      acc4 <= acc3;
    end

    // Stages 5 and 6, A' + X, low half first
    logic [      LowWidth:0] sum_low;
    logic [    LowWidth-1:0] sum_low5;
    logic                    sum_carry5;
    logic [AccHighWidth-1:0] x_high5;
    logic [AccHighWidth-1:0] acc_high5;
    logic [    AccWidth-1:0] acc_new;

    assign sum_low = {1'b0, acc4[LowWidth-1:0]} + {1'b0, x4[LowWidth-1:0]};

    always_ff @(posedge clk) begin
      sum_low5   <= sum_low[LowWidth-1:0];
      sum_carry5 <= sum_low[LowWidth];
      x_high5    <= x4[AccWidth-1:LowWidth];
      acc_high5  <= acc4[AccWidth-1:LowWidth];
    end

    always_ff @(posedge clk) begin
      acc_new <= {acc_high5 + x_high5 + {{(AccHighWidth - 1) {1'b0}}, sum_carry5}, sum_low5};
    end

    // Stages 7 to 9, delay to the write-back slot
    logic [AccWidth-1:0] acc_delay[3];

    always_ff @(posedge clk) begin
      acc_delay[0] <= acc_new;
      acc_delay[1] <= acc_delay[0];
      acc_delay[2] <= acc_delay[1];
    end

    assign acc_next[part] = acc_delay[2];

    // Stages 7 and 8, add the rounding half, low half first
    logic [LowWidth-1:0] half;
    logic [  LowWidth:0] round_low;
    logic [LowWidth-1:0] round_low8;
    logic                round_carry8;
    logic [AccWidth-1:0] rounded;

    assign half = (s7_round == '0) ? '0 : LowWidth'(1'b1) << (s7_round - 1'b1);
    assign round_low = {1'b0, acc_new[LowWidth-1:0]} + {1'b0, half};

    always_ff @(posedge clk) begin
      round_low8   <= round_low[LowWidth-1:0];
      round_carry8 <= round_low[LowWidth];
    end

    always_ff @(posedge clk) begin
      rounded <= {
        acc_delay[0][AccWidth-1:LowWidth] + {{(AccHighWidth - 1) {1'b0}}, round_carry8}, round_low8
      };
    end

    // Stages 9 and 10, shift and saturate to 32 bits
    logic [  AccWidth-1:0] shifted;
    logic [GuardWidth-1:0] guard;

    always_ff @(posedge clk) begin
      shifted <= $unsigned($signed(rounded) >>> s9_round);
    end

    assign guard = shifted[AccWidth-1:ResultWidth-1];

    always_ff @(posedge clk) begin
      if (guard == '0 || guard == '1) begin
        result[part] <= shifted[ResultWidth-1:0];
      end else begin
        result[part] <= guard[GuardWidth-1] ? ResultMin : ResultMax;
      end
    end
  end

  assign acc_wdata = {acc_next[1], acc_next[0]};

  // Readout copy, two banks
  logic [1:0][63:0] bank_rdata;
  logic             front_q;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic bank_write;
    logic bank_read;

    localparam logic BankIndex = (bank == 1);

    assign bank_write = write_copy && (copy_bank == BankIndex);
    assign bank_read  = read_copy && (front_bank == BankIndex) && !bank_write;

    ndb_ram_sp #(
        .Depth(Rows),
        .Width(64)
    ) u_copy (
        .clk  (clk),
        .rst_n (rst_n),
        .en   (bank_write || bank_read),
        .we   (bank_write),
        .addr (bank_write ? copy_row : read_copy_row),
        .wdata({result[1], result[0]}),
        .rdata(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (read_copy) begin
      front_q <= front_bank;
    end
  end

  assign copy_rdata = bank_rdata[front_q];

endmodule
