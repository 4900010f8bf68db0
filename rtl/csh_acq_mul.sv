`include "csh_assert.svh"

module csh_acq_mul #(
    parameter  int unsigned AW     = 32,
    parameter  int unsigned BW     = 32,
    localparam int unsigned ProdW  = AW + BW,
    localparam int unsigned DigitW = 16,
    localparam int unsigned ADigs  = (AW + DigitW - 1) / DigitW,
    localparam int unsigned BDigs  = (BW + DigitW - 1) / DigitW,
    localparam int unsigned Cols   = ADigs + BDigs,
    localparam int unsigned Chunks = (Cols + 1) / 2,
    localparam int unsigned Lat    = 2 + Chunks
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  logic [   AW-1:0] a_i,
    input  logic [   BW-1:0] b_i,
    output logic             valid_o,
    output logic [ProdW-1:0] prod_o
);

  localparam int unsigned ChunkW = 2 * DigitW;
  localparam int unsigned WideW = Chunks * ChunkW;
  localparam int unsigned ColW = DigitW + 3;

  typedef logic [DigitW-1:0] digit_t;
  typedef logic [2*DigitW-1:0] part_t;
  typedef logic [ColW-1:0] col_t;
  typedef logic [WideW-1:0] wide_t;

  digit_t [ADigs-1:0] a_digit;
  digit_t [BDigs-1:0] b_digit;

  assign a_digit = (ADigs * DigitW)'(a_i);
  assign b_digit = (BDigs * DigitW)'(b_i);

  // digit products
  part_t [ADigs-1:0][BDigs-1:0] part_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < ADigs; i++) begin
      for (int j = 0; j < BDigs; j++) begin
        part_q[i][j] <= a_digit[i] * b_digit[j];
      end
    end
  end

  // column sums, the low half of a product in its own column and the high half in the next
  col_t [Cols-1:0] col;
  col_t [Cols-1:0] col_q;

  always_comb begin
    col = '0;
    for (int i = 0; i < ADigs; i++) begin
      for (int j = 0; j < BDigs; j++) begin
        col[i+j]   = col[i+j] + col_t'(part_q[i][j][DigitW-1:0]);
        col[i+j+1] = col[i+j+1] + col_t'(part_q[i][j][2*DigitW-1:DigitW]);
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

  `CSH_ASSERT_STATIC(OperandsFit, ADigs <= 4 && BDigs <= 4)
  `CSH_ASSERT_KNOWN(ValidKnown, valid_o, clk_i, rst_ni)

endmodule
