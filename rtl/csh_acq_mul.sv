`include "csh_assert.svh"

module csh_acq_mul #(
    parameter  int unsigned AW         = 32,
    parameter  int unsigned BW         = 32,
    parameter  int unsigned ACopies    = 1,
    parameter  int unsigned BCopies    = 1,
    parameter  bit          SplitParts = 1'b0,
    localparam int unsigned ProdW      = AW + BW,
    localparam int unsigned DigitW     = 16,
    localparam int unsigned ADigs      = (AW + DigitW - 1) / DigitW,
    localparam int unsigned BDigs      = (BW + DigitW - 1) / DigitW,
    localparam int unsigned ByteW      = DigitW / 2,
    localparam int unsigned ABytes     = (AW + ByteW - 1) / ByteW,
    localparam int unsigned BBytes     = (BW + ByteW - 1) / ByteW,
    localparam int unsigned Cols       = ADigs + BDigs,
    localparam int unsigned Chunks     = (Cols + 1) / 2,
    localparam int unsigned Lat        = 2 + Chunks + int'(SplitParts)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  logic [ACopies-1:0][AW-1:0] a_i,
    input  logic [BCopies-1:0][BW-1:0] b_i,
    output logic                       valid_o,
    output logic [  ProdW-1:0]         prod_o
);

  localparam int unsigned ChunkW = 2 * DigitW;
  localparam int unsigned WideW = Chunks * ChunkW;
  localparam int unsigned PartW = 2 * ByteW;
  localparam int unsigned ColW = DigitW + $clog2(3 * ABytes + 1);

  typedef logic [ByteW-1:0] byte_t;
  typedef logic [PartW-1:0] part_t;
  typedef logic [ColW-1:0] col_t;
  typedef logic [WideW-1:0] wide_t;

  byte_t [ACopies-1:0][ABytes-1:0] a_byte;
  byte_t [BCopies-1:0][BBytes-1:0] b_byte;

  for (genvar c = 0; c < ACopies; c++) begin : g_a_copy
    assign a_byte[c] = (ABytes * ByteW)'(a_i[c]);
  end

  for (genvar c = 0; c < BCopies; c++) begin : g_b_copy
    assign b_byte[c] = (BBytes * ByteW)'(b_i[c]);
  end

  // 8 x 8 products, because synthesis closes every product with a ripple adder. The products of
  // one byte of b share a copy of a and the other way round, so a caller can split the load of an
  // operand over registered copies.
  part_t [ABytes-1:0][BBytes-1:0] part_q;

  if (SplitParts) begin : g_split
    // each byte product as two 8 x 4 products and their add, a stage each
    localparam int unsigned NibbleW = ByteW / 2;
    localparam int unsigned HalfW = ByteW + NibbleW;

    typedef logic [HalfW-1:0] half_t;

    half_t [ABytes-1:0][BBytes-1:0] low_q;
    half_t [ABytes-1:0][BBytes-1:0] high_q;

    always_ff @(posedge clk_i) begin
      for (int i = 0; i < ABytes; i++) begin
        for (int j = 0; j < BBytes; j++) begin
          low_q[i][j]  <= a_byte[j%ACopies][i] * b_byte[i%BCopies][j][NibbleW-1:0];
          high_q[i][j] <= a_byte[j%ACopies][i] * b_byte[i%BCopies][j][ByteW-1:NibbleW];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      for (int i = 0; i < ABytes; i++) begin
        for (int j = 0; j < BBytes; j++) begin
          part_q[i][j] <= PartW'(low_q[i][j]) + (PartW'(high_q[i][j]) << NibbleW);
        end
      end
    end
  end else begin : g_whole
    always_ff @(posedge clk_i) begin
      for (int i = 0; i < ABytes; i++) begin
        for (int j = 0; j < BBytes; j++) begin
          part_q[i][j] <= a_byte[j%ACopies][i] * b_byte[i%BCopies][j];
        end
      end
    end
  end

  // column sums of 16-bit columns, each product split at the column edges it crosses
  col_t [Cols-1:0] col;
  col_t [Cols-1:0] col_q;

  always_comb begin
    wide_t placed;
    col = '0;
    for (int i = 0; i < ABytes; i++) begin
      for (int j = 0; j < BBytes; j++) begin
        placed = WideW'(part_q[i][j]) << ((i + j) * ByteW);
        for (int k = 0; k < Cols; k++) begin
          if ((i + j) * ByteW < (k + 1) * DigitW && (i + j) * ByteW + PartW > k * DigitW) begin
            col[k] = col[k] + col_t'(placed[k*DigitW+:DigitW]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    col_q <= col;
  end

  // two addends, then one carry-propagating add per chunk and stage
  wide_t low_word;
  wide_t high_word;

  always_comb begin
    low_word  = '0;
    high_word = '0;
    for (int k = 0; k < Cols; k++) begin
      low_word[k*DigitW+:DigitW] = col_q[k][DigitW-1:0];
      if (k + 1 < Cols) begin
        high_word[(k+1)*DigitW+:DigitW] = DigitW'(col_q[k][ColW-1:DigitW]);
      end
    end
  end

  wide_t [Chunks-1:0] x_st;
  wide_t [Chunks-1:0] y_st;
  wide_t [  Chunks:0] r_st;
  logic  [  Chunks:0] c_st;

  assign x_st[0] = low_word;
  assign y_st[0] = high_word;
  assign r_st[0] = '0;
  assign c_st[0] = 1'b0;

  for (genvar c = 0; c < Chunks; c++) begin : g_chunk
    logic [ChunkW:0] sum;

    assign sum = {1'b0, x_st[c][c*ChunkW+:ChunkW]} + {1'b0, y_st[c][c*ChunkW+:ChunkW]} +
        (ChunkW + 1)'(c_st[c]);

    if (c + 1 < Chunks) begin : g_pass
      always_ff @(posedge clk_i) begin
        x_st[c+1] <= x_st[c];
        y_st[c+1] <= y_st[c];
      end
    end

    always_ff @(posedge clk_i) begin
      r_st[c+1] <= r_st[c];
      r_st[c+1][c*ChunkW+:ChunkW] <= sum[ChunkW-1:0];
      c_st[c+1] <= sum[ChunkW];
    end
  end

  assign prod_o = r_st[Chunks][ProdW-1:0];

  // valid follows the data
  logic [Lat-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Lat-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Lat-1];

  // the product fits, so the top carry, the top column's high part and any padding are zero
  logic unused_top;

  if (WideW > ProdW) begin : g_pad
    assign unused_top = ^{r_st[Chunks][WideW-1:ProdW], c_st[Chunks], col_q[Cols-1][ColW-1:DigitW]};
  end else begin : g_no_pad
    assign unused_top = ^{c_st[Chunks], col_q[Cols-1][ColW-1:DigitW]};
  end

  `CSH_ASSERT_STATIC(OperandsFit, ADigs <= 4 && BDigs <= 4 && ACopies >= 1 && BCopies >= 1)
  `CSH_ASSERT_KNOWN(ValidKnown, valid_o, clk_i, rst_ni)

endmodule
