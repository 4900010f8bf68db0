`include "csh_assert.svh"

module csh_lock_sums
  import csh_pkg::*;
  import csh_lock_pkg::*;
#(
    parameter  int unsigned NumChannels = 84,
    localparam int unsigned ChanAddrW   = $clog2(NumChannels)
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      operands_valid_i,
    input  operands_t operands_i,
    output logic      sums_valid_o,
    output tag_t      sums_tag_o,
    output sums_t     sums_o
);

  localparam int unsigned ProdW = 2 * NormW;
  localparam int unsigned HalfProdW = ProdW / 2;
  localparam int unsigned SumLowW = 20;
  localparam int unsigned SumsW = $bits(sums_t);

  typedef struct packed {
    logic [2*ByteW-1:0]        low_low;
    logic signed [2*ByteW:0]   low_high;
    logic signed [2*ByteW:0]   high_low;
    logic signed [2*ByteW-1:0] high_high;
  } parts_t;

  typedef struct packed {
    logic [HalfProdW+1:0]    low;
    logic signed [ByteW:0]   low_high;
    logic signed [ByteW:0]   high_low;
    logic signed [NormW-1:0] high_high;
  } joined_t;

  // byte partial products
  logic s3_valid_q;
  tag_t s3_tag_q;
  logic [DUMP_LEN_W-1:0] s3_samples_q;
  parts_t [Products-1:0] s3_parts_q;
  logic s3_index_carry_q;

  // the apply index, dump index plus T_apply, is added in two halves
  localparam int unsigned IndexLowW = INDEX_W / 2;

  logic [IndexLowW:0] s2_index_low;
  logic [Products-1:0][Parts-1:0][ByteW-1:0] s2_byte_a;
  logic [Products-1:0][Parts-1:0][ByteW-1:0] s2_byte_b;

  assign s2_index_low = (IndexLowW + 1)'(operands_i.tag.apply_index[IndexLowW-1:0]) +
      (IndexLowW + 1)'(T_APPLY);
  assign s2_byte_a = operands_i.byte_a;
  assign s2_byte_b = operands_i.byte_b;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= operands_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (operands_valid_i) begin
      s3_tag_q <= operands_i.tag;
      s3_tag_q.apply_index[IndexLowW-1:0] <= s2_index_low[IndexLowW-1:0];
      s3_index_carry_q <= s2_index_low[IndexLowW];
      s3_samples_q <= operands_i.samples;
      for (int unsigned k = 0; k < Products; k++) begin
        s3_parts_q[k].low_low   <= s2_byte_a[k][0] * s2_byte_b[k][0];
        s3_parts_q[k].low_high  <= $signed({1'b0, s2_byte_a[k][1]}) * $signed(s2_byte_b[k][1]);
        s3_parts_q[k].high_low  <= $signed(s2_byte_a[k][2]) * $signed({1'b0, s2_byte_b[k][2]});
        s3_parts_q[k].high_high <= $signed(s2_byte_a[k][3]) * $signed(s2_byte_b[k][3]);
      end
    end
  end

  // low half of each product, the upper bytes of the cross parts kept apart
  logic s4_valid_q;
  tag_t s4_tag_q;
  logic [DUMP_LEN_W-1:0] s4_samples_q;
  joined_t [Products-1:0] s4_joined_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_tag_q <= s3_tag_q;
      s4_tag_q.apply_index[INDEX_W-1:IndexLowW] <=
          s3_tag_q.apply_index[INDEX_W-1:IndexLowW] + (INDEX_W - IndexLowW)'(s3_index_carry_q);
      s4_samples_q <= s3_samples_q;
      for (int unsigned k = 0; k < Products; k++) begin
        s4_joined_q[k].low <= (HalfProdW + 2)'(s3_parts_q[k].low_low) +
            ((HalfProdW + 2)'(s3_parts_q[k].low_high[ByteW-1:0]) << ByteW) +
            ((HalfProdW + 2)'(s3_parts_q[k].high_low[ByteW-1:0]) << ByteW);
        s4_joined_q[k].low_high <= s3_parts_q[k].low_high[2*ByteW:ByteW];
        s4_joined_q[k].high_low <= s3_parts_q[k].high_low[2*ByteW:ByteW];
        s4_joined_q[k].high_high <= s3_parts_q[k].high_high;
      end
    end
  end

  // full products
  logic s5_valid_q;
  tag_t s5_tag_q;
  logic [DUMP_LEN_W-1:0] s5_samples_q;
  logic [Products-1:0][ProdW-1:0] s5_product_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      s5_tag_q <= s4_tag_q;
      s5_samples_q <= s4_samples_q;
      for (int unsigned k = 0; k < Products; k++) begin
        s5_product_q[k] <= {
          s4_joined_q[k].high_high + HalfProdW'(s4_joined_q[k].low_high) +
              HalfProdW'(s4_joined_q[k].high_low) +
              HalfProdW'(s4_joined_q[k].low[HalfProdW+1:HalfProdW]),
          s4_joined_q[k].low[HalfProdW-1:0]
        };
      end
    end
  end

  // dot and cross products, low halves
  logic s6_valid_q;
  tag_t s6_tag_q;
  logic [DUMP_LEN_W-1:0] s6_samples_q;
  logic [ProdW-1:0] s6_ii_q;
  logic [ProdW-1:0] s6_qq_q;
  logic [HalfProdW:0] s6_dot_low_q;
  logic [HalfProdW:0] s6_cross_low_q;
  logic [1:0][HalfProdW-1:0] s6_dot_high_q;
  logic [1:0][HalfProdW-1:0] s6_cross_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s5_valid_q) begin
      s6_tag_q <= s5_tag_q;
      s6_samples_q <= s5_samples_q;
      s6_ii_q <= s5_product_q[ProdII];
      s6_qq_q <= s5_product_q[ProdQQ];
      s6_dot_low_q <= (HalfProdW + 1)'(s5_product_q[ProdPrevII][HalfProdW-1:0]) +
          (HalfProdW + 1)'(s5_product_q[ProdPrevQQ][HalfProdW-1:0]);
      s6_cross_low_q <= (HalfProdW + 1)'(s5_product_q[ProdPrevIQ][HalfProdW-1:0]) +
          {1'b0, ~s5_product_q[ProdPrevQI][HalfProdW-1:0]} + 1'b1;
      s6_dot_high_q[0] <= s5_product_q[ProdPrevII][ProdW-1:HalfProdW];
      s6_dot_high_q[1] <= s5_product_q[ProdPrevQQ][ProdW-1:HalfProdW];
      s6_cross_high_q[0] <= s5_product_q[ProdPrevIQ][ProdW-1:HalfProdW];
      s6_cross_high_q[1] <= ~s5_product_q[ProdPrevQI][ProdW-1:HalfProdW];
    end
  end

  // dot and cross products; the sign of dot corrects both in the sums
  localparam int unsigned SignCopies = 4;

  logic s7_valid_q;
  tag_t s7_tag_q;
  logic [DUMP_LEN_W-1:0] s7_samples_q;
  logic [ProdW-1:0] s7_ii_q;
  logic [ProdW-1:0] s7_qq_q;
  logic signed [ProdW-1:0] s7_dot_q;
  logic signed [ProdW-1:0] s7_cross_q;
  logic [HalfProdW-1:0] s6_dot_high;

  // The sign of dot flips 64 bits of the next stage, so it is registered in four copies, which
  // keep stops synthesis from joining.
  (* keep *) logic [SignCopies-1:0] s7_dot_negative_q;

  assign s6_dot_high = s6_dot_high_q[0] + s6_dot_high_q[1] + HalfProdW'(s6_dot_low_q[HalfProdW]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_valid_q <= 1'b0;
    end else begin
      s7_valid_q <= s6_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s6_valid_q) begin
      s7_tag_q <= s6_tag_q;
      s7_samples_q <= s6_samples_q;
      s7_ii_q <= s6_ii_q;
      s7_qq_q <= s6_qq_q;
      s7_dot_q <= {s6_dot_high, s6_dot_low_q[HalfProdW-1:0]};
      s7_cross_q <= {
        s6_cross_high_q[0] + s6_cross_high_q[1] + HalfProdW'(s6_cross_low_q[HalfProdW]),
        s6_cross_low_q[HalfProdW-1:0]
      };
      s7_dot_negative_q <= {SignCopies{s6_dot_high[HalfProdW-1]}};
    end
  end

  // window sums, read two stages before they are written back
  logic [SumsW-1:0] sums_rdata;

  // low halves of the sums
  localparam int unsigned SquareHighW = SquareW - SumLowW;
  localparam int unsigned SamplesHighW = SamplesSumW - SumLowW;
  localparam int unsigned CrossHighW = CrossSumW - SumLowW;
  localparam int unsigned DotHighW = DotSumW - SumLowW;

  logic s8_valid_q;
  tag_t s8_tag_q;
  logic [DUMP_LEN_W-1:0] s8_samples_q;
  logic [ProdW-1:0] s8_ii_q;
  logic [ProdW-1:0] s8_qq_q;
  logic [ProdW-1:0] s8_dot_q;
  logic [ProdW-1:0] s8_cross_q;
  (* keep *) logic [SignCopies-1:0] s8_dot_negative_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s8_valid_q <= 1'b0;
    end else begin
      s8_valid_q <= s7_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s7_valid_q) begin
      s8_tag_q <= s7_tag_q;
      s8_samples_q <= s7_samples_q;
      s8_ii_q <= s7_ii_q;
      s8_qq_q <= s7_qq_q;
      s8_dot_q <= s7_dot_q;
      s8_cross_q <= s7_cross_q;
      s8_dot_negative_q <= s7_dot_negative_q;
    end
  end

  sums_t s8_base;
  logic [ProdW-1:0] s8_cross_flipped;
  logic [ProdW-1:0] s8_dot_flipped;
  logic [DUMP_LEN_W-1:0] s8_samples;

  assign s8_base = s8_tag_q.restart ? '0 : sums_t'(sums_rdata);
  assign s8_samples = s8_tag_q.skip ? '0 : s8_samples_q;

  always_comb begin
    for (int unsigned b = 0; b < ProdW; b++) begin
      s8_cross_flipped[b] = s8_cross_q[b] ^ s8_dot_negative_q[b<SumLowW?0 : 1];
      s8_dot_flipped[b]   = s8_dot_q[b] ^ s8_dot_negative_q[b<SumLowW?2 : 3];
    end
  end

  logic s9_valid_q;
  tag_t s9_tag_q;
  logic [SumLowW:0] s9_ii_low_q;
  logic [SumLowW:0] s9_qq_low_q;
  logic [SumLowW:0] s9_samples_low_q;
  logic [SumLowW:0] s9_cross_low_q;
  logic [SumLowW:0] s9_dot_low_q;
  logic [SquareHighW-1:0] s9_ii_base_q;
  logic [SquareHighW-1:0] s9_qq_base_q;
  logic [SamplesHighW-1:0] s9_samples_base_q;
  logic [CrossHighW-1:0] s9_cross_base_q;
  logic [DotHighW-1:0] s9_dot_base_q;
  logic [ProdW-SumLowW-1:0] s9_ii_high_q;
  logic [ProdW-SumLowW-1:0] s9_qq_high_q;
  logic [ProdW-SumLowW-1:0] s9_cross_high_q;
  logic [ProdW-SumLowW-1:0] s9_dot_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s9_valid_q <= 1'b0;
    end else begin
      s9_valid_q <= s8_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s8_valid_q) begin
      s9_tag_q <= s8_tag_q;
      s9_ii_low_q <= (SumLowW + 1)'(s8_base.sum_ii[SumLowW-1:0]) +
          (SumLowW + 1)'(s8_ii_q[SumLowW-1:0]);
      s9_qq_low_q <= (SumLowW + 1)'(s8_base.sum_qq[SumLowW-1:0]) +
          (SumLowW + 1)'(s8_qq_q[SumLowW-1:0]);
      s9_samples_low_q <= (SumLowW + 1)'(s8_base.sum_samples[SumLowW-1:0]) +
          (SumLowW + 1)'(s8_samples);
      s9_cross_low_q <= (SumLowW + 1)'(s8_base.sum_cross[SumLowW-1:0]) +
          (SumLowW + 1)'(s8_cross_flipped[SumLowW-1:0]) + (SumLowW + 1)'(s8_dot_negative_q[0]);
      s9_dot_low_q <= (SumLowW + 1)'(s8_base.sum_dot[SumLowW-1:0]) +
          (SumLowW + 1)'(s8_dot_flipped[SumLowW-1:0]) + (SumLowW + 1)'(s8_dot_negative_q[2]);
      s9_ii_base_q <= s8_base.sum_ii[SquareW-1:SumLowW];
      s9_qq_base_q <= s8_base.sum_qq[SquareW-1:SumLowW];
      s9_samples_base_q <= s8_base.sum_samples[SamplesSumW-1:SumLowW];
      s9_cross_base_q <= s8_base.sum_cross[CrossSumW-1:SumLowW];
      s9_dot_base_q <= s8_base.sum_dot[DotSumW-1:SumLowW];
      s9_ii_high_q <= s8_ii_q[ProdW-1:SumLowW];
      s9_qq_high_q <= s8_qq_q[ProdW-1:SumLowW];
      s9_cross_high_q <= s8_cross_flipped[ProdW-1:SumLowW];
      s9_dot_high_q <= s8_dot_flipped[ProdW-1:SumLowW];
    end
  end

  // high halves and write-back
  sums_t s9_sums;
  sums_t s9_next;

  always_comb begin
    s9_sums.sum_ii = {
      s9_ii_base_q + SquareHighW'(s9_ii_high_q) + SquareHighW'(s9_ii_low_q[SumLowW]),
      s9_ii_low_q[SumLowW-1:0]
    };
    s9_sums.sum_qq = {
      s9_qq_base_q + SquareHighW'(s9_qq_high_q) + SquareHighW'(s9_qq_low_q[SumLowW]),
      s9_qq_low_q[SumLowW-1:0]
    };
    s9_sums.sum_samples = {
      s9_samples_base_q + SamplesHighW'(s9_samples_low_q[SumLowW]), s9_samples_low_q[SumLowW-1:0]
    };
    s9_sums.sum_cross = {
      s9_cross_base_q + CrossHighW'($signed(
          s9_cross_high_q
      )) + CrossHighW'(s9_cross_low_q[SumLowW]),
      s9_cross_low_q[SumLowW-1:0]
    };
    s9_sums.sum_dot = {
      s9_dot_base_q + DotHighW'(s9_dot_high_q) + DotHighW'(s9_dot_low_q[SumLowW]),
      s9_dot_low_q[SumLowW-1:0]
    };
  end

  assign s9_next = s9_tag_q.complete ? '0 : s9_sums;

  csh_ram_1r1w #(
      .Depth(NumChannels),
      .Width(SumsW)
  ) u_sums_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (s9_valid_q && 32'(s9_tag_q.chan) < NumChannels),
      .waddr_i(ChanAddrW'(s9_tag_q.chan)),
      .wdata_i(s9_next),
      .re_i   (s7_valid_q),
      .raddr_i(ChanAddrW'(s7_tag_q.chan)),
      .rdata_o(sums_rdata)
  );

  // window results, to the evaluation
  logic  s10_valid_q;
  tag_t  s10_tag_q;
  sums_t s10_sums_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s10_valid_q <= 1'b0;
    end else begin
      s10_valid_q <= s9_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s9_valid_q) begin
      s10_tag_q  <= s9_tag_q;
      s10_sums_q <= s9_sums;
    end
  end

  assign sums_valid_o = s10_valid_q;
  assign sums_tag_o = s10_tag_q;
  assign sums_o = s10_sums_q;

  // the sums word of a channel is read only after its previous write-back
  `CSH_ASSERT_NEVER(
      SumsReadBeforeWriteBack,
      s7_valid_q && ((s8_valid_q && s8_tag_q.chan == s7_tag_q.chan) || (s9_valid_q && s9_tag_q.chan == s7_tag_q.chan)),
      clk_i, rst_ni)
  `CSH_ASSERT(SignCopiesEqual,
              s8_valid_q |-> s8_dot_negative_q == {SignCopies{s8_dot_negative_q[0]}}, clk_i, rst_ni)

endmodule
