`include "csh_assert.svh"

module csh_lock_cn0
  import csh_pkg::*;
#(
    parameter int unsigned  NumLanes    = 6,
    localparam int unsigned NumChannels = NumLanes * SLOTS
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  round_t   round_i,
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,
    input  logic     dump_valid_i,
    input  dump_t    dump_i,
    output logic     dump_ready_o,
    output logic     upd_valid_o,
    output update_t  upd_o,
    input  logic     upd_ready_i,
    output logic     irq_lock_change_o
);

  // arithmetic widths
  localparam int unsigned NormW = 16;
  localparam int unsigned ByteW = 8;
  localparam int unsigned ProdW = 2 * NormW;
  localparam int unsigned HalfProdW = ProdW / 2;
  localparam int unsigned SquareW = 37;
  localparam int unsigned SamplesSumW = 27;
  localparam int unsigned CrossSumW = 39;
  localparam int unsigned DotSumW = 38;
  localparam int unsigned SumLowW = 20;
  localparam int unsigned CountW = 8;
  localparam int unsigned WindowLog2W = 3;
  localparam int unsigned ShiftW = 4;
  localparam int unsigned LogW = 22;
  localparam int unsigned DiffW = 25;
  localparam int unsigned ThreshW = 8;
  localparam int unsigned NibbleW = ThreshW / 2;
  localparam int unsigned LockCountW = 3;
  localparam int unsigned OrderDepth = 2 ** $clog2(NumLanes * SLOTS);

  // evaluation widths
  localparam int unsigned PowerW = SquareW + 1;
  localparam int unsigned PowerLowW = 19;
  localparam int unsigned PowerHighW = PowerW - PowerLowW;
  localparam int unsigned OperandSegW = 12;
  localparam int unsigned OperandSegs = 4;
  localparam int unsigned NibbleProdW = OperandSegW + NibbleW;

  // detector margins, summed in segments with a carry word between stages
  localparam int unsigned MarginW = 48;
  localparam int unsigned MarginSegW = 16;
  localparam int unsigned CarryW = 4;
  localparam int unsigned MarginRows = 2 * OperandSegs + 2;

  // scale to dB, summed in segments as well
  localparam int unsigned ScaleW = 40;
  localparam int unsigned ScaleSegW = 14;
  localparam int unsigned ScaleRows = 6;
  localparam int unsigned RoundShift = 20;
  localparam int unsigned CodeW = ScaleW - RoundShift;

  localparam logic signed [DiffW-1:0] LogSampleRate = DiffW'(1657163);
  localparam int unsigned DbScale = 12330;
  localparam logic signed [NormW-1:0] NormMax = 16'sd32767;

  typedef struct packed {
    logic [CountW-1:0]       count;
    logic [WindowLog2W-1:0]  window_log2;
    logic [ShiftW-1:0]       shift;
    logic signed [NormW-1:0] prev_i;
    logic signed [NormW-1:0] prev_q;
    logic                    prev_valid;
  } control_t;

  typedef struct packed {
    logic [SquareW-1:0]          sum_ii;
    logic [SquareW-1:0]          sum_qq;
    logic [SamplesSumW-1:0]      sum_samples;
    logic signed [CrossSumW-1:0] sum_cross;
    logic [DotSumW-1:0]          sum_dot;
  } sums_t;

  typedef struct packed {
    logic [CN0_W-1:0]      cn0;
    logic                  code_lock;
    logic                  freq_lock;
    logic                  carr_lock;
    logic [LockCountW-1:0] code_count;
    logic [LockCountW-1:0] freq_count;
    logic [LockCountW-1:0] carr_count;
  } report_t;

  typedef struct packed {
    chan_t            chan;
    gen_t             gen;
    index_t           apply_index;
    logic [CN0_W-1:0] cn0;
    lock_t            lock;
  } record_t;

  typedef struct packed {
    chan_t chan;
    gen_t gen;
    index_t apply_index;
    logic restart;
    logic skip;
    logic complete;
    logic [WindowLog2W-1:0] window_log2;
  } tag_t;

  // products, each formed from four byte partial products
  typedef enum logic [2:0] {
    ProdII,
    ProdQQ,
    ProdPrevII,
    ProdPrevQQ,
    ProdPrevIQ,
    ProdPrevQI
  } product_e;

  localparam int unsigned Products = 6;
  localparam int unsigned Parts = 4;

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

  localparam int unsigned ControlW = $bits(control_t);
  localparam int unsigned SumsW = $bits(sums_t);
  localparam int unsigned ReportW = $bits(report_t);
  localparam int unsigned RecordW = $bits(record_t);
  localparam int unsigned ChanAddrW = $clog2(NumChannels);

  function automatic logic [5:0] msb(logic [SquareW-1:0] value);
    logic [5:0] position;
    position = '0;
    for (int b = 0; b < SquareW; b++) begin
      if (value[b]) begin
        position = 6'(b);
      end
    end
    return position;
  endfunction

  function automatic logic signed [NormW-1:0] saturate(logic signed [ACC_W-1:0] value);
    if (value > ACC_W'(NormMax)) begin
      return NormMax;
    end else if (value < -ACC_W'(NormMax)) begin
      return -NormMax;
    end
    return value[NormW-1:0];
  endfunction

  // mantissa index: the eight bits below the leading one
  function automatic logic [7:0] mantissa(logic [SquareW-1:0] value, logic [5:0] position);
    return 8'((value << (6'(SquareW - 1) - position)) >> (SquareW - 9));
  endfunction

  // width of a nibble product, narrower for the top operand segment
  function automatic int unsigned part_width(int unsigned segment);
    return segment == OperandSegs - 1 ? PowerW - OperandSegW * segment + NibbleW : NibbleProdW;
  endfunction

  // A product of width w at shift s enters the carrier margin inverted, which is its negation
  // less 2^s and plus 2^(s + w), so the constant row adds 2^s and takes 2^(s + w) for each.
  function automatic logic [MarginW-1:0] margin_constant();
    logic [MarginW-1:0] sum;
    sum = '0;
    for (int unsigned j = 0; j < OperandSegs; j++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        sum = sum + (MarginW'(1) << (OperandSegW * j + NibbleW * h)) -
            (MarginW'(1) << (OperandSegW * j + NibbleW * h + part_width(j)));
      end
    end
    return sum;
  endfunction

  localparam logic [MarginW-1:0] CarrConstant = margin_constant();

  // D * G is summed from the offset value D + 2^24, so every row is positive, and the offset
  // comes back in the constant together with the rounding half
  localparam logic [ScaleW-1:0] ScaleConstant =
      (ScaleW'(1) << (RoundShift - 1)) - ScaleW'(DbScale) * (ScaleW'(1) << (DiffW - 1));

  // registers
  logic [WindowLog2W-1:0] window_log2_q;
  logic [LockCountW-1:0] lock_count_q;
  logic [CN0_W-1:0] cn0_thresh_q;
  logic [ThreshW-1:0] carr_thresh_q;
  logic [ThreshW-1:0] freq_thresh_q;
  logic [31:0] updates_q;
  logic [31:0] skipped_q;
  logic [31:0] lost_q;
  logic clear_stats;

  // Each operand segment of the threshold products reads its own copy of the threshold, and keep
  // stops synthesis from joining the copies, because one register would load 38 bits of products.
  (* keep *) logic [OperandSegs-1:0][ThreshW-1:0] carr_thresh_copy_q;
  (* keep *) logic [OperandSegs-1:0][ThreshW-1:0] freq_thresh_copy_q;

  // input stage
  logic [5:0] samples_msb;
  logic s1_valid_q;
  chan_t s1_chan_q;
  gen_t s1_gen_q;
  index_t s1_index_q;
  logic [DUMP_LEN_W-1:0] s1_samples_q;
  dump_flags_t s1_flags_q;
  acc_pair_t s1_prompt_q;
  logic [ShiftW-1:0] s1_shift_new_q;
  logic s1_known_q;
  logic [2**ChanAddrW-1:0] known_q;
  logic [ControlW-1:0] control_rdata;

  assign dump_ready_o = 1'b1;
  assign samples_msb  = msb(SquareW'(dump_i.samples));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= dump_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dump_valid_i) begin
      s1_chan_q <= dump_i.chan;
      s1_gen_q <= dump_i.gen;
      s1_index_q <= dump_i.index;
      s1_samples_q <= dump_i.samples;
      s1_flags_q <= dump_i.flags;
      s1_prompt_q <= dump_i.acc[TapP];
      s1_shift_new_q <= ShiftW'(samples_msb >> 1);
      s1_known_q <= known_q[ChanAddrW'(dump_i.chan)];
    end
  end

  // scale the prompt
  logic s1_restart;
  logic s1_skip;
  control_t s1_control;
  logic s1_fresh;
  logic s1_use_prev;
  logic [ShiftW-1:0] s1_shift;
  logic [WindowLog2W-1:0] s1_window_log2;
  logic signed [ACC_W-1:0] s1_i_shifted;
  logic signed [ACC_W-1:0] s1_q_shifted;
  logic signed [NormW-1:0] s1_i;
  logic signed [NormW-1:0] s1_q;

  assign s1_restart = s1_flags_q.first || s1_flags_q.reseed || !s1_known_q;
  assign s1_skip = s1_flags_q.truncated || s1_flags_q.invalid;
  assign s1_control = s1_restart ? '0 : control_t'(control_rdata);
  assign s1_fresh = s1_control.count == '0;
  assign s1_use_prev = !s1_skip && s1_control.prev_valid;
  assign s1_shift = s1_fresh ? s1_shift_new_q : s1_control.shift;
  assign s1_window_log2 = s1_fresh ? window_log2_q : s1_control.window_log2;
  assign s1_i_shifted = s1_prompt_q.i >>> s1_shift;
  assign s1_q_shifted = s1_prompt_q.q >>> s1_shift;
  assign s1_i = saturate(s1_i_shifted);
  assign s1_q = saturate(s1_q_shifted);

  // Operands of the products, zero where the dump adds nothing. Each partial product reads its
  // own copy of its two bytes, and keep stops synthesis from joining the copies, because one
  // register per operand would load some 65 gates.
  logic [Products-1:0][NormW-1:0] s1_operand_a;
  logic [Products-1:0][NormW-1:0] s1_operand_b;

  always_comb begin
    s1_operand_a[ProdII] = s1_skip ? '0 : s1_i;
    s1_operand_b[ProdII] = s1_skip ? '0 : s1_i;
    s1_operand_a[ProdQQ] = s1_skip ? '0 : s1_q;
    s1_operand_b[ProdQQ] = s1_skip ? '0 : s1_q;
    s1_operand_a[ProdPrevII] = s1_use_prev ? s1_control.prev_i : '0;
    s1_operand_b[ProdPrevII] = s1_i;
    s1_operand_a[ProdPrevQQ] = s1_use_prev ? s1_control.prev_q : '0;
    s1_operand_b[ProdPrevQQ] = s1_q;
    s1_operand_a[ProdPrevIQ] = s1_use_prev ? s1_control.prev_i : '0;
    s1_operand_b[ProdPrevIQ] = s1_q;
    s1_operand_a[ProdPrevQI] = s1_use_prev ? s1_control.prev_q : '0;
    s1_operand_b[ProdPrevQI] = s1_i;
  end

  logic s2_valid_q;
  tag_t s2_tag_q;
  control_t s2_control_q;
  logic [ShiftW-1:0] s2_shift_q;
  logic [DUMP_LEN_W-1:0] s2_samples_q;
  logic signed [NormW-1:0] s2_i_q;
  logic signed [NormW-1:0] s2_q_q;
  (* keep *) logic [Products-1:0][Parts-1:0][ByteW-1:0] s2_byte_a_q;
  (* keep *) logic [Products-1:0][Parts-1:0][ByteW-1:0] s2_byte_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  // part p takes byte p[1] of operand a and byte p[0] of operand b
  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_tag_q.chan <= s1_chan_q;
      s2_tag_q.gen <= s1_gen_q;
      s2_tag_q.apply_index <= s1_index_q;
      s2_tag_q.restart <= s1_restart;
      s2_tag_q.skip <= s1_skip;
      s2_tag_q.complete <= 1'b0;
      s2_tag_q.window_log2 <= s1_window_log2;
      s2_control_q <= s1_control;
      s2_shift_q <= s1_shift;
      s2_samples_q <= s1_samples_q;
      s2_i_q <= s1_i;
      s2_q_q <= s1_q;
      for (int unsigned k = 0; k < Products; k++) begin
        for (int unsigned p = 0; p < Parts; p++) begin
          s2_byte_a_q[k][p] <= s1_operand_a[k][ByteW*p[1]+:ByteW];
          s2_byte_b_q[k][p] <= s1_operand_b[k][ByteW*p[0]+:ByteW];
        end
      end
    end
  end

  // window control, read with the dump and written back two cycles later
  logic s2_complete;
  logic [CountW-1:0] s2_count;
  control_t s2_control_next;

  assign s2_count = s2_control_q.count + 1'b1;
  assign s2_complete = !s2_tag_q.skip && s2_count == (CountW'(1) << s2_tag_q.window_log2);

  always_comb begin
    s2_control_next = s2_control_q;
    s2_control_next.prev_valid = 1'b0;
    if (!s2_tag_q.skip) begin
      s2_control_next.count = s2_complete ? '0 : s2_count;
      s2_control_next.window_log2 = s2_tag_q.window_log2;
      s2_control_next.shift = s2_shift_q;
      s2_control_next.prev_i = s2_i_q;
      s2_control_next.prev_q = s2_q_q;
      s2_control_next.prev_valid = 1'b1;
    end
  end

  csh_ram_1r1w #(
      .Depth(NumChannels),
      .Width(ControlW)
  ) u_control_ram (
      .clk_i  (clk_i),
      .we_i   (s2_valid_q),
      .waddr_i(ChanAddrW'(s2_tag_q.chan)),
      .wdata_i(s2_control_next),
      .re_i   (dump_valid_i),
      .raddr_i(ChanAddrW'(dump_i.chan)),
      .rdata_o(control_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= '0;
    end else if (s2_valid_q) begin
      known_q[ChanAddrW'(s2_tag_q.chan)] <= 1'b1;
    end
  end

  // byte partial products
  logic s3_valid_q;
  tag_t s3_tag_q;
  logic [DUMP_LEN_W-1:0] s3_samples_q;
  parts_t [Products-1:0] s3_parts_q;
  logic s3_index_carry_q;

  // the apply index, dump index plus T_apply, is added in two halves
  localparam int unsigned IndexLowW = INDEX_W / 2;

  logic [IndexLowW:0] s2_index_low;

  assign s2_index_low = (IndexLowW + 1)'(s2_tag_q.apply_index[IndexLowW-1:0]) +
      (IndexLowW + 1)'(T_APPLY);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_tag_q <= s2_tag_q;
      s3_tag_q.complete <= s2_complete;
      s3_tag_q.apply_index[IndexLowW-1:0] <= s2_index_low[IndexLowW-1:0];
      s3_index_carry_q <= s2_index_low[IndexLowW];
      s3_samples_q <= s2_samples_q;
      for (int unsigned k = 0; k < Products; k++) begin
        s3_parts_q[k].low_low   <= s2_byte_a_q[k][0] * s2_byte_b_q[k][0];
        s3_parts_q[k].low_high  <= $signed({1'b0, s2_byte_a_q[k][1]}) * $signed(s2_byte_b_q[k][1]);
        s3_parts_q[k].high_low  <= $signed(s2_byte_a_q[k][2]) * $signed({1'b0, s2_byte_b_q[k][2]});
        s3_parts_q[k].high_high <= $signed(s2_byte_a_q[k][3]) * $signed(s2_byte_b_q[k][3]);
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
      .we_i   (s9_valid_q),
      .waddr_i(ChanAddrW'(s9_tag_q.chan)),
      .wdata_i(s9_next),
      .re_i   (s7_valid_q),
      .raddr_i(ChanAddrW'(s7_tag_q.chan)),
      .rdata_o(sums_rdata)
  );

  // window results, low halves of the signal and wideband power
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

  logic s11_valid_q;
  tag_t s11_tag_q;
  logic s11_noise_zero_q;
  logic s11_dot_zero_q;
  logic [PowerLowW:0] s11_diff_low_q;
  logic [PowerLowW:0] s11_wide_low_q;
  logic [SquareW-PowerLowW-1:0] s11_ii_high_q;
  logic [SquareW-PowerLowW-1:0] s11_qq_high_q;
  logic [SquareW-1:0] s11_noise_power_q;
  logic [SamplesSumW-1:0] s11_sum_samples_q;
  logic signed [CrossSumW-1:0] s11_sum_cross_q;
  logic [DotSumW-1:0] s11_sum_dot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s11_valid_q <= 1'b0;
    end else begin
      s11_valid_q <= s10_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s10_valid_q) begin
      s11_tag_q <= s10_tag_q;
      s11_noise_zero_q <= s10_sums_q.sum_qq == '0;
      s11_dot_zero_q <= s10_sums_q.sum_dot == '0;
      s11_diff_low_q <= (PowerLowW + 1)'(s10_sums_q.sum_ii[PowerLowW-1:0]) +
          {1'b0, ~s10_sums_q.sum_qq[PowerLowW-1:0]} + 1'b1;
      s11_wide_low_q <= (PowerLowW + 1)'(s10_sums_q.sum_ii[PowerLowW-1:0]) +
          (PowerLowW + 1)'(s10_sums_q.sum_qq[PowerLowW-1:0]);
      s11_ii_high_q <= s10_sums_q.sum_ii[SquareW-1:PowerLowW];
      s11_qq_high_q <= s10_sums_q.sum_qq[SquareW-1:PowerLowW];
      s11_noise_power_q <= s10_sums_q.sum_qq;
      s11_sum_samples_q <= s10_sums_q.sum_samples;
      s11_sum_cross_q <= s10_sums_q.sum_cross;
      s11_sum_dot_q <= s10_sums_q.sum_dot;
    end
  end

  // SI - SQ and SI + SQ
  logic s12_valid_q;
  tag_t s12_tag_q;
  logic s12_noise_zero_q;
  logic s12_dot_zero_q;
  logic signed [PowerW-1:0] s12_diff_q;
  logic [PowerW-1:0] s12_wide_power_q;
  logic [SquareW-1:0] s12_noise_power_q;
  logic [SamplesSumW-1:0] s12_sum_samples_q;
  logic signed [CrossSumW-1:0] s12_sum_cross_q;
  logic [DotSumW-1:0] s12_sum_dot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s12_valid_q <= 1'b0;
    end else begin
      s12_valid_q <= s11_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s11_valid_q) begin
      s12_tag_q <= s11_tag_q;
      s12_noise_zero_q <= s11_noise_zero_q;
      s12_dot_zero_q <= s11_dot_zero_q;
      s12_diff_q <= {
        PowerHighW'(s11_ii_high_q) + ~PowerHighW'(s11_qq_high_q) +
            PowerHighW'(s11_diff_low_q[PowerLowW]),
        s11_diff_low_q[PowerLowW-1:0]
      };
      s12_wide_power_q <= {
        PowerHighW'(s11_ii_high_q) + PowerHighW'(s11_qq_high_q) +
            PowerHighW'(s11_wide_low_q[PowerLowW]),
        s11_wide_low_q[PowerLowW-1:0]
      };
      s12_noise_power_q <= s11_noise_power_q;
      s12_sum_samples_q <= s11_sum_samples_q;
      s12_sum_cross_q <= s11_sum_cross_q;
      s12_sum_dot_q <= s11_sum_dot_q;
    end
  end

  // leading ones and the nibble products of the detector thresholds
  logic [SquareW-1:0] s12_signal_power;

  assign s12_signal_power = s12_diff_q[PowerW-1] ? '0 : s12_diff_q[SquareW-1:0];

  logic s13_valid_q;
  tag_t s13_tag_q;
  logic s13_signal_q;
  logic s13_noise_zero_q;
  logic s13_dot_zero_q;
  logic [SquareW-1:0] s13_signal_power_q;
  logic [SquareW-1:0] s13_noise_power_q;
  logic [SamplesSumW-1:0] s13_sum_samples_q;
  logic [5:0] s13_signal_msb_q;
  logic [5:0] s13_noise_msb_q;
  logic [5:0] s13_samples_msb_q;
  logic signed [PowerW-1:0] s13_diff_q;
  logic signed [CrossSumW-1:0] s13_sum_cross_q;
  logic [OperandSegs-1:0][1:0][NibbleProdW-1:0] s13_carr_parts_q;
  logic [OperandSegs-1:0][1:0][NibbleProdW-1:0] s13_freq_parts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s13_valid_q <= 1'b0;
    end else begin
      s13_valid_q <= s12_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s12_valid_q) begin
      s13_tag_q <= s12_tag_q;
      s13_signal_q <= s12_signal_power != '0;
      s13_noise_zero_q <= s12_noise_zero_q;
      s13_dot_zero_q <= s12_dot_zero_q;
      s13_signal_power_q <= s12_signal_power;
      s13_noise_power_q <= s12_noise_power_q;
      s13_sum_samples_q <= s12_sum_samples_q;
      s13_signal_msb_q <= msb(s12_signal_power);
      s13_noise_msb_q <= msb(s12_noise_power_q);
      s13_samples_msb_q <= msb(SquareW'(s12_sum_samples_q));
      s13_diff_q <= s12_diff_q;
      s13_sum_cross_q <= s12_sum_cross_q;
      for (int unsigned j = 0; j < OperandSegs; j++) begin
        for (int unsigned h = 0; h < 2; h++) begin
          s13_carr_parts_q[j][h] <=
              NibbleProdW'(OperandSegW'(s12_wide_power_q >> (OperandSegW * j))) *
              NibbleProdW'(carr_thresh_copy_q[j][NibbleW*h+:NibbleW]);
          s13_freq_parts_q[j][h] <=
              NibbleProdW'(OperandSegW'(s12_sum_dot_q >> (OperandSegW * j))) *
              NibbleProdW'(freq_thresh_copy_q[j][NibbleW*h+:NibbleW]);
        end
      end
    end
  end

  // Detector margins: carrier 256 (SI - SQ) - CARR_THRESH (SI + SQ), frequency
  // FREQ_THRESH FD - 256 |FC|, each passing when not negative. The rows are summed in 16-bit
  // segments, one a stage, and only the sign of the last is kept. Products enter the carrier
  // margin inverted, with their correction in a constant row.
  // rows of the two margins, from the registered nibble products
  function automatic logic [MarginRows-1:0][MarginW-1:0] carr_rows(
      logic [OperandSegs-1:0][1:0][NibbleProdW-1:0] parts, logic signed [PowerW-1:0] diff);
    logic [MarginRows-1:0][MarginW-1:0] rows;
    for (int unsigned j = 0; j < OperandSegs; j++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        rows[2*j+h] = (MarginW'(~parts[j][h]) & ((MarginW'(1) << part_width(j)) - 1'b1)) <<
            (OperandSegW * j + NibbleW * h);
      end
    end
    rows[2*OperandSegs]   = MarginW'(diff) << 8;
    rows[2*OperandSegs+1] = CarrConstant;
    return rows;
  endfunction

  function automatic logic [MarginRows-1:0][MarginW-1:0] freq_rows(
      logic [OperandSegs-1:0][1:0][NibbleProdW-1:0] parts, logic signed [CrossSumW-1:0] cross_sum);
    logic [MarginRows-1:0][MarginW-1:0] rows;
    logic positive;
    positive = !cross_sum[CrossSumW-1];
    for (int unsigned j = 0; j < OperandSegs; j++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        rows[2*j+h] = MarginW'(parts[j][h]) << (OperandSegW * j + NibbleW * h);
      end
    end
    rows[2*OperandSegs]   = MarginW'($signed(cross_sum ^ {CrossSumW{positive}})) << 8;
    rows[2*OperandSegs+1] = MarginW'(positive) << 8;
    return rows;
  endfunction

  // one segment of a margin, with the carry word of the segment below
  function automatic logic [MarginSegW+CarryW-1:0] margin_segment(
      logic [MarginRows-1:0][MarginW-1:0] rows, int unsigned segment, logic [CarryW-1:0] carry);
    logic [MarginSegW+CarryW-1:0] sum;
    sum = (MarginSegW + CarryW)'(carry);
    for (int unsigned r = 0; r < MarginRows; r++) begin
      sum = sum + (MarginSegW + CarryW)'(rows[r][MarginSegW*segment+:MarginSegW]);
    end
    return sum;
  endfunction

  logic [MarginSegW+CarryW-1:0] s13_carr_segment;
  logic [MarginSegW+CarryW-1:0] s13_freq_segment;
  logic [7:0] s13_signal_index;
  logic [7:0] s13_noise_index;
  logic [7:0] s13_samples_index;

  assign s13_carr_segment  = margin_segment(carr_rows(s13_carr_parts_q, s13_diff_q), 0, '0);
  assign s13_freq_segment  = margin_segment(freq_rows(s13_freq_parts_q, s13_sum_cross_q), 0, '0);
  assign s13_signal_index  = mantissa(s13_signal_power_q, s13_signal_msb_q);
  assign s13_noise_index   = mantissa(s13_noise_power_q, s13_noise_msb_q);
  assign s13_samples_index = mantissa(SquareW'(s13_sum_samples_q), s13_samples_msb_q);

  // mantissa indices and the first margin segments
  logic s14_valid_q;
  tag_t s14_tag_q;
  logic s14_signal_q;
  logic s14_noise_zero_q;
  logic s14_dot_zero_q;
  logic [5:0] s14_signal_msb_q;
  logic [5:0] s14_noise_msb_q;
  logic [5:0] s14_samples_msb_q;
  logic [7:0] s14_signal_index_q;
  logic [7:0] s14_noise_index_q;
  logic [7:0] s14_samples_index_q;
  logic signed [PowerW-1:0] s14_diff_q;
  logic signed [CrossSumW-1:0] s14_sum_cross_q;
  logic [OperandSegs-1:0][1:0][NibbleProdW-1:0] s14_carr_parts_q;
  logic [OperandSegs-1:0][1:0][NibbleProdW-1:0] s14_freq_parts_q;
  logic [CarryW-1:0] s14_carr_carry_q;
  logic [CarryW-1:0] s14_freq_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s14_valid_q <= 1'b0;
    end else begin
      s14_valid_q <= s13_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s13_valid_q) begin
      s14_tag_q <= s13_tag_q;
      s14_signal_q <= s13_signal_q;
      s14_noise_zero_q <= s13_noise_zero_q;
      s14_dot_zero_q <= s13_dot_zero_q;
      s14_signal_msb_q <= s13_signal_msb_q;
      s14_noise_msb_q <= s13_noise_msb_q;
      s14_samples_msb_q <= s13_samples_msb_q;
      s14_signal_index_q <= s13_signal_index;
      s14_noise_index_q <= s13_noise_index;
      s14_samples_index_q <= s13_samples_index;
      s14_diff_q <= s13_diff_q;
      s14_sum_cross_q <= s13_sum_cross_q;
      s14_carr_parts_q <= s13_carr_parts_q;
      s14_freq_parts_q <= s13_freq_parts_q;
      s14_carr_carry_q <= s13_carr_segment[MarginSegW+:CarryW];
      s14_freq_carry_q <= s13_freq_segment[MarginSegW+:CarryW];
    end
  end

  // logarithms and the second margin segments
  logic [15:0] signal_fraction;
  logic [15:0] noise_fraction;
  logic [15:0] samples_fraction;
  logic [MarginSegW+CarryW-1:0] s14_carr_segment;
  logic [MarginSegW+CarryW-1:0] s14_freq_segment;

  csh_lock_log2_rom u_signal_rom (
      .index_i(s14_signal_index_q),
      .value_o(signal_fraction)
  );

  csh_lock_log2_rom u_noise_rom (
      .index_i(s14_noise_index_q),
      .value_o(noise_fraction)
  );

  csh_lock_log2_rom u_samples_rom (
      .index_i(s14_samples_index_q),
      .value_o(samples_fraction)
  );

  assign s14_carr_segment = margin_segment(
      carr_rows(s14_carr_parts_q, s14_diff_q), 1, s14_carr_carry_q
  );
  assign s14_freq_segment = margin_segment(
      freq_rows(s14_freq_parts_q, s14_sum_cross_q), 1, s14_freq_carry_q
  );

  logic s15_valid_q;
  tag_t s15_tag_q;
  logic s15_signal_q;
  logic s15_noise_zero_q;
  logic s15_dot_zero_q;
  logic [LogW-1:0] s15_signal_log_q;
  logic [LogW-1:0] s15_noise_log_q;
  logic [LogW-1:0] s15_samples_log_q;
  logic signed [PowerW-1:0] s15_diff_q;
  logic signed [CrossSumW-1:0] s15_sum_cross_q;
  logic [OperandSegs-1:0][1:0][NibbleProdW-1:0] s15_carr_parts_q;
  logic [OperandSegs-1:0][1:0][NibbleProdW-1:0] s15_freq_parts_q;
  logic [CarryW-1:0] s15_carr_carry_q;
  logic [CarryW-1:0] s15_freq_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s15_valid_q <= 1'b0;
    end else begin
      s15_valid_q <= s14_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s14_valid_q) begin
      s15_tag_q <= s14_tag_q;
      s15_signal_q <= s14_signal_q;
      s15_noise_zero_q <= s14_noise_zero_q;
      s15_dot_zero_q <= s14_dot_zero_q;
      s15_signal_log_q <= {s14_signal_msb_q, signal_fraction};
      s15_noise_log_q <= {s14_noise_msb_q, noise_fraction};
      s15_samples_log_q <= {s14_samples_msb_q, samples_fraction};
      s15_diff_q <= s14_diff_q;
      s15_sum_cross_q <= s14_sum_cross_q;
      s15_carr_parts_q <= s14_carr_parts_q;
      s15_freq_parts_q <= s14_freq_parts_q;
      s15_carr_carry_q <= s14_carr_segment[MarginSegW+:CarryW];
      s15_freq_carry_q <= s14_freq_segment[MarginSegW+:CarryW];
    end
  end

  // log of C/N0 in units of 2^-16, and the signs of the margins
  logic signed [DiffW-1:0] s15_log_cn0;
  logic [MarginSegW+CarryW-1:0] s15_carr_segment;
  logic [MarginSegW+CarryW-1:0] s15_freq_segment;

  assign s15_log_cn0 = DiffW'(s15_signal_log_q) - DiffW'(s15_noise_log_q) -
      DiffW'(s15_samples_log_q) + (DiffW'(s15_tag_q.window_log2) <<< 16) - (DiffW'(1) <<< 16) +
      LogSampleRate;
  assign s15_carr_segment = margin_segment(
      carr_rows(s15_carr_parts_q, s15_diff_q), 2, s15_carr_carry_q
  );
  assign s15_freq_segment = margin_segment(
      freq_rows(s15_freq_parts_q, s15_sum_cross_q), 2, s15_freq_carry_q
  );

  logic s16_valid_q;
  tag_t s16_tag_q;
  logic s16_signal_q;
  logic s16_noise_zero_q;
  logic s16_carr_pass_q;
  logic s16_freq_pass_q;
  logic [DiffW-1:0] s16_log_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s16_valid_q <= 1'b0;
    end else begin
      s16_valid_q <= s15_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s15_valid_q) begin
      s16_tag_q <= s15_tag_q;
      s16_signal_q <= s15_signal_q;
      s16_noise_zero_q <= s15_noise_zero_q;
      s16_carr_pass_q <= !s15_carr_segment[MarginSegW-1];
      s16_freq_pass_q <= !s15_dot_zero_q && !s15_freq_segment[MarginSegW-1];
      s16_log_offset_q <= {!s15_log_cn0[DiffW-1], s15_log_cn0[DiffW-2:0]};
    end
  end

  // scale to dB: D * G + 2^19 summed in 14-bit segments from the offset D + 2^24
  function automatic logic [ScaleRows-1:0][ScaleW-1:0] scale_rows(logic [DiffW-1:0] offset);
    logic [ScaleRows-1:0][ScaleW-1:0] rows;
    int unsigned r;
    rows = '0;
    r = 0;
    for (int unsigned b = 0; b < 16; b++) begin
      if (DbScale[b]) begin
        rows[r] = ScaleW'(offset) << b;
        r++;
      end
    end
    rows[ScaleRows-1] = ScaleConstant;
    return rows;
  endfunction

  function automatic logic [ScaleSegW+CarryW-1:0] scale_segment(
      logic [ScaleRows-1:0][ScaleW-1:0] rows, int unsigned segment, logic [CarryW-1:0] carry);
    logic [ScaleSegW+CarryW-1:0] sum;
    sum = (ScaleSegW + CarryW)'(carry);
    for (int unsigned r = 0; r < ScaleRows; r++) begin
      sum = sum + (ScaleSegW + CarryW)'(ScaleSegW'(rows[r] >> (ScaleSegW * segment)));
    end
    return sum;
  endfunction

  logic [ScaleSegW+CarryW-1:0] s16_scale_segment;

  assign s16_scale_segment = scale_segment(scale_rows(s16_log_offset_q), 0, '0);

  logic s17_valid_q;
  tag_t s17_tag_q;
  logic s17_signal_q;
  logic s17_noise_zero_q;
  logic s17_carr_pass_q;
  logic s17_freq_pass_q;
  logic [DiffW-1:0] s17_log_offset_q;
  logic [CarryW-1:0] s17_scale_carry_q;
  logic [ScaleSegW+CarryW-1:0] s17_scale_segment;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s17_valid_q <= 1'b0;
    end else begin
      s17_valid_q <= s16_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s16_valid_q) begin
      s17_tag_q <= s16_tag_q;
      s17_signal_q <= s16_signal_q;
      s17_noise_zero_q <= s16_noise_zero_q;
      s17_carr_pass_q <= s16_carr_pass_q;
      s17_freq_pass_q <= s16_freq_pass_q;
      s17_log_offset_q <= s16_log_offset_q;
      s17_scale_carry_q <= s16_scale_segment[ScaleSegW+:CarryW];
    end
  end

  assign s17_scale_segment = scale_segment(scale_rows(s17_log_offset_q), 1, s17_scale_carry_q);

  // the result starts at bit 20, six bits into the middle segment
  localparam int unsigned CodeLowW = 2 * ScaleSegW - RoundShift;

  logic s18_valid_q;
  tag_t s18_tag_q;
  logic s18_signal_q;
  logic s18_noise_zero_q;
  logic s18_carr_pass_q;
  logic s18_freq_pass_q;
  logic [DiffW-1:0] s18_log_offset_q;
  logic [CarryW-1:0] s18_scale_carry_q;
  logic [CodeLowW-1:0] s18_code_low_q;
  logic [ScaleSegW+CarryW-1:0] s18_scale_segment;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s18_valid_q <= 1'b0;
    end else begin
      s18_valid_q <= s17_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s17_valid_q) begin
      s18_tag_q <= s17_tag_q;
      s18_signal_q <= s17_signal_q;
      s18_noise_zero_q <= s17_noise_zero_q;
      s18_carr_pass_q <= s17_carr_pass_q;
      s18_freq_pass_q <= s17_freq_pass_q;
      s18_log_offset_q <= s17_log_offset_q;
      s18_scale_carry_q <= s17_scale_segment[ScaleSegW+:CarryW];
      s18_code_low_q <= s17_scale_segment[ScaleSegW-1-:CodeLowW];
    end
  end

  assign s18_scale_segment = scale_segment(scale_rows(s18_log_offset_q), 2, s18_scale_carry_q);

  logic s19_valid_q;
  tag_t s19_tag_q;
  logic s19_signal_q;
  logic s19_noise_zero_q;
  logic s19_carr_pass_q;
  logic s19_freq_pass_q;
  logic signed [CodeW-1:0] s19_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s19_valid_q <= 1'b0;
    end else begin
      s19_valid_q <= s18_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s18_valid_q) begin
      s19_tag_q <= s18_tag_q;
      s19_signal_q <= s18_signal_q;
      s19_noise_zero_q <= s18_noise_zero_q;
      s19_carr_pass_q <= s18_carr_pass_q;
      s19_freq_pass_q <= s18_freq_pass_q;
      s19_code_q <= {s18_scale_segment[CodeW-CodeLowW-1:0], s18_code_low_q};
    end
  end

  // the channel's counters and flags, read a stage ahead of their use
  logic [1:0][ReportW-1:0] report_rdata;
  report_t s19_old_q;

  always_ff @(posedge clk_i) begin
    if (s18_valid_q) begin
      s19_old_q <= report_t'(report_rdata[0]);
    end
  end

  // clamp and evaluate the flags
  logic [CN0_W-1:0] s19_cn0;
  logic s19_code_pass;
  report_t s19_start;
  report_t s19_new;
  report_t status_read;
  logic [ChanAddrW-1:0] status_addr;

  always_comb begin
    if (!s19_signal_q) begin
      s19_cn0 = '0;
    end else if (s19_noise_zero_q) begin
      s19_cn0 = '1;
    end else if (s19_code_q < 0) begin
      s19_cn0 = '0;
    end else if (s19_code_q > $signed(CodeW'(16'hffff))) begin
      s19_cn0 = '1;
    end else begin
      s19_cn0 = s19_code_q[CN0_W-1:0];
    end
  end

  assign s19_code_pass = s19_cn0 >= cn0_thresh_q;

  function automatic logic [LockCountW-1:0] step_count(logic [LockCountW-1:0] count,
                                                       logic [LockCountW-1:0] limit, logic pass);
    logic [LockCountW-1:0] held;
    held = count > limit ? limit : count;
    if (pass) begin
      return held == limit ? limit : held + 1'b1;
    end
    return held == '0 ? '0 : held - 1'b1;
  endfunction

  function automatic logic step_flag(logic [LockCountW-1:0] count, logic [LockCountW-1:0] limit,
                                     logic flag);
    if (count == limit) begin
      return 1'b1;
    end else if (count == '0) begin
      return 1'b0;
    end
    return flag;
  endfunction

  always_comb begin
    s19_start = s19_tag_q.restart ? '0 : s19_old_q;
    s19_new   = s19_start;
    if (s19_tag_q.complete) begin
      s19_new.cn0 = s19_cn0;
      s19_new.code_count = step_count(s19_start.code_count, lock_count_q, s19_code_pass);
      s19_new.freq_count =
          step_count(s19_start.freq_count, lock_count_q, s19_freq_pass_q && s19_code_pass);
      s19_new.carr_count =
          step_count(s19_start.carr_count, lock_count_q, s19_carr_pass_q && s19_code_pass);
      s19_new.code_lock = step_flag(s19_new.code_count, lock_count_q, s19_start.code_lock);
      s19_new.freq_lock = step_flag(s19_new.freq_count, lock_count_q, s19_start.freq_lock);
      s19_new.carr_lock = step_flag(s19_new.carr_count, lock_count_q, s19_start.carr_lock);
    end
  end

  // write-back of the counters and flags, and the record
  logic s20_act_q;
  chan_t s20_chan_q;

  // The channel of the write-back loads the write decodes of two files of 84 words, so the queue
  // compares read their own copies, which keep stops synthesis from joining.
  (* keep *) chan_t s20_chan_order_q;
  (* keep *) chan_t s20_chan_waiting_q;
  report_t s20_new_q;
  record_t s20_record_q;
  logic s20_waiting_q;
  logic [NumChannels-1:0] waiting_q;
  logic issue;
  logic [ChanAddrW-1:0] order_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s20_act_q <= 1'b0;
      irq_lock_change_o <= 1'b0;
    end else begin
      s20_act_q <= s19_valid_q && (s19_tag_q.restart || s19_tag_q.complete);
      irq_lock_change_o <= s19_valid_q && (s19_tag_q.restart || s19_tag_q.complete) &&
          {s19_new.code_lock, s19_new.freq_lock, s19_new.carr_lock} !=
          {s19_old_q.code_lock, s19_old_q.freq_lock, s19_old_q.carr_lock};
    end
  end

  // The waiting bit is read a stage early, with the issue of this cycle applied. A record of the
  // same channel cannot be written meanwhile, because dumps of one channel are three cycles apart.
  always_ff @(posedge clk_i) begin
    if (s19_valid_q) begin
      s20_chan_q <= s19_tag_q.chan;
      s20_chan_order_q <= s19_tag_q.chan;
      s20_chan_waiting_q <= s19_tag_q.chan;
      s20_new_q <= s19_new;
      s20_record_q.chan <= s19_tag_q.chan;
      s20_record_q.gen <= s19_tag_q.gen;
      s20_record_q.apply_index <= s19_tag_q.apply_index;
      s20_record_q.cn0 <= s19_new.cn0;
      s20_record_q.lock.sync <= 1'b0;
      s20_record_q.lock.code_lock <= s19_new.code_lock;
      s20_record_q.lock.freq_lock <= s19_new.freq_lock;
      s20_record_q.lock.carr_lock <= s19_new.carr_lock;
      s20_waiting_q <= waiting_q[ChanAddrW'(s19_tag_q.chan)] &&
          !(issue && order_head == ChanAddrW'(s19_tag_q.chan));
    end
  end

  csh_regfile #(
      .Depth        (NumChannels),
      .Width        (ReportW),
      .ReadPorts    (2),
      .ResetContents(1'b1)
  ) u_report (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (s20_act_q),
      .waddr_i(ChanAddrW'(s20_chan_q)),
      .wdata_i(s20_new_q),
      .raddr_i({status_addr, ChanAddrW'(s18_tag_q.chan)}),
      .rdata_o({report_rdata[1], report_rdata[0]})
  );

  assign status_read = report_t'(report_rdata[1]);

  // update queue, at most one waiting record per channel
  logic enqueue;
  logic replace;
  logic order_ready;
  logic order_valid;
  logic [$clog2(OrderDepth+3):0] order_level;
  logic upd_valid_q;
  record_t head_record;

  assign enqueue = s20_act_q && !s20_waiting_q;
  assign replace = s20_act_q && s20_waiting_q;

  // A record is read out only when no new record of its channel is written in the same cycle,
  // because the RAM gives the old word on such a read and the newer record would be lost.
  assign issue = order_valid && (!upd_valid_q || upd_ready_i) &&
      !(s20_act_q && ChanAddrW'(s20_chan_order_q) == order_head);

  csh_rec_fifo #(
      .Depth(OrderDepth),
      .Width(ChanAddrW)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (enqueue),
      .in_ready_o (order_ready),
      .in_data_i  (ChanAddrW'(s20_chan_order_q)),
      .out_valid_o(order_valid),
      .out_ready_i(issue),
      .out_data_o (order_head),
      .level_o    (order_level)
  );

  csh_ram_1r1w #(
      .Depth(NumChannels),
      .Width(RecordW)
  ) u_record_ram (
      .clk_i  (clk_i),
      .we_i   (s20_act_q),
      .waddr_i(ChanAddrW'(s20_chan_q)),
      .wdata_i(s20_record_q),
      .re_i   (issue),
      .raddr_i(order_head),
      .rdata_o(head_record)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q   <= '0;
      upd_valid_q <= 1'b0;
    end else begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if (s20_act_q && ChanAddrW'(s20_chan_waiting_q) == ChanAddrW'(c)) begin
          waiting_q[c] <= 1'b1;
        end else if (issue && order_head == ChanAddrW'(c)) begin
          waiting_q[c] <= 1'b0;
        end
      end
      if (issue) begin
        upd_valid_q <= 1'b1;
      end else if (upd_ready_i) begin
        upd_valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    upd_o = '0;
    upd_o.chan = head_record.chan;
    upd_o.gen = head_record.gen;
    upd_o.apply_index = head_record.apply_index;
    upd_o.host = 1'b0;
    upd_o.cn0_vld = 1'b1;
    upd_o.cn0 = head_record.cn0;
    upd_o.lock_vld = 1'b1;
    upd_o.lock = head_record.lock;
  end

  assign upd_valid_o = upd_valid_q;

  // register access
  localparam logic [11:0] OffCtrl = 12'h000;
  localparam logic [11:0] OffCn0Thresh = 12'h004;
  localparam logic [11:0] OffCarrThresh = 12'h008;
  localparam logic [11:0] OffFreqThresh = 12'h00C;
  localparam logic [11:0] OffUpdates = 12'h010;
  localparam logic [11:0] OffSkipped = 12'h014;
  localparam logic [11:0] OffLost = 12'h018;
  localparam logic [11:0] OffStatus = 12'h100;

  logic [11:0] offset;
  logic [31:0] write_mask;
  logic [31:0] ctrl_value;
  logic [31:0] ctrl_written;
  logic [31:0] cn0_thresh_written;
  logic [31:0] carr_thresh_written;
  logic [31:0] freq_thresh_written;
  logic access;
  logic status_hit;
  logic [11:0] status_offset;
  reg_rsp_t rsp_d;
  reg_rsp_t rsp_q;
  logic write_ctrl;
  logic write_cn0;
  logic write_carr;
  logic write_freq;

  assign offset = reg_req_i.addr[11:0];
  assign access = reg_req_i.valid && !rsp_q.ready;
  assign status_offset = offset - OffStatus;
  assign status_hit = offset >= OffStatus && offset < OffStatus + 12'(4 * NumChannels);
  assign status_addr = ChanAddrW'(status_offset[11:2]);

  for (genvar b = 0; b < 4; b++) begin : g_mask
    assign write_mask[8*b+:8] = {8{reg_req_i.wstrb[b]}};
  end

  assign ctrl_value = {21'b0, lock_count_q, 5'b0, window_log2_q};
  assign ctrl_written = (ctrl_value & ~write_mask) | (reg_req_i.wdata & write_mask);
  assign cn0_thresh_written = ({16'b0, cn0_thresh_q} & ~write_mask) |
      (reg_req_i.wdata & write_mask);
  assign carr_thresh_written = ({24'b0, carr_thresh_q} & ~write_mask) |
      (reg_req_i.wdata & write_mask);
  assign freq_thresh_written = ({24'b0, freq_thresh_q} & ~write_mask) |
      (reg_req_i.wdata & write_mask);

  always_comb begin
    rsp_d = '0;
    write_ctrl = 1'b0;
    write_cn0 = 1'b0;
    write_carr = 1'b0;
    write_freq = 1'b0;
    if (access) begin
      rsp_d.ready = 1'b1;
      if (offset[1:0] != 2'b00) begin
        rsp_d.err = 1'b1;
      end else if (status_hit) begin
        rsp_d.err = reg_req_i.write;
        rsp_d.rdata = reg_req_i.write ? '0 :
            {12'b0, 1'b0, status_read.code_lock, status_read.freq_lock, status_read.carr_lock,
             status_read.cn0};
      end else begin
        unique case (offset)
          OffCtrl: begin
            if (reg_req_i.write) begin
              rsp_d.err  = ctrl_written[10:8] == '0;
              write_ctrl = !rsp_d.err;
            end else begin
              rsp_d.rdata = ctrl_value;
            end
          end
          OffCn0Thresh: begin
            write_cn0   = reg_req_i.write;
            rsp_d.rdata = reg_req_i.write ? '0 : {16'b0, cn0_thresh_q};
          end
          OffCarrThresh: begin
            write_carr  = reg_req_i.write;
            rsp_d.rdata = reg_req_i.write ? '0 : {24'b0, carr_thresh_q};
          end
          OffFreqThresh: begin
            write_freq  = reg_req_i.write;
            rsp_d.rdata = reg_req_i.write ? '0 : {24'b0, freq_thresh_q};
          end
          OffUpdates: begin
            rsp_d.err   = reg_req_i.write;
            rsp_d.rdata = reg_req_i.write ? '0 : updates_q;
          end
          OffSkipped: begin
            rsp_d.err   = reg_req_i.write;
            rsp_d.rdata = reg_req_i.write ? '0 : skipped_q;
          end
          OffLost: begin
            rsp_d.err   = reg_req_i.write;
            rsp_d.rdata = reg_req_i.write ? '0 : lost_q;
          end
          default: rsp_d.err = 1'b1;
        endcase
      end
    end
  end

  // the clear is registered, because the decode of a unit input would otherwise reach 96 counter
  // bits in the same cycle
  logic clear_stats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_stats_q <= 1'b0;
    end else begin
      clear_stats_q <= write_ctrl && ctrl_written[31];
    end
  end

  assign clear_stats = clear_stats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
      window_log2_q <= WindowLog2W'(5);
      lock_count_q <= LockCountW'(3);
      cn0_thresh_q <= 16'h1C00;
      carr_thresh_q <= ThreshW'(64);
      freq_thresh_q <= ThreshW'(64);
      carr_thresh_copy_q <= {OperandSegs{ThreshW'(64)}};
      freq_thresh_copy_q <= {OperandSegs{ThreshW'(64)}};
    end else begin
      rsp_q <= rsp_d;
      if (write_ctrl) begin
        window_log2_q <= ctrl_written[2:0];
        lock_count_q  <= ctrl_written[10:8];
      end
      if (write_cn0) begin
        cn0_thresh_q <= cn0_thresh_written[15:0];
      end
      if (write_carr) begin
        carr_thresh_q <= carr_thresh_written[7:0];
        carr_thresh_copy_q <= {OperandSegs{carr_thresh_written[7:0]}};
      end
      if (write_freq) begin
        freq_thresh_q <= freq_thresh_written[7:0];
        freq_thresh_copy_q <= {OperandSegs{freq_thresh_written[7:0]}};
      end
    end
  end

  assign reg_rsp_o = rsp_q;

  // statistics
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      updates_q <= '0;
      skipped_q <= '0;
      lost_q <= '0;
    end else if (clear_stats) begin
      updates_q <= '0;
      skipped_q <= '0;
      lost_q <= '0;
    end else begin
      if (s20_act_q) begin
        updates_q <= updates_q + 1'b1;
      end
      if (replace) begin
        lost_q <= lost_q + 1'b1;
      end
      if (s2_valid_q && s2_tag_q.skip) begin
        skipped_q <= skipped_q + 1'b1;
      end
    end
  end

  logic unused;
  assign unused = ^{round_i, order_level, dump_i.period_count, dump_i.carr_freq, dump_i.code_freq,
                    dump_i.acc[TapVe], dump_i.acc[TapE], dump_i.acc[TapL], dump_i.acc[TapVl],
                    dump_i.flags.slew, s1_flags_q.slew, status_offset[1:0],
                    status_offset[11:ChanAddrW+2], status_read.code_count, status_read.freq_count,
                    status_read.carr_count, ctrl_written[30:11], ctrl_written[7:3],
                    cn0_thresh_written[31:16], carr_thresh_written[31:8], freq_thresh_written[31:8],
                    s13_carr_segment[MarginSegW-1:0], s13_freq_segment[MarginSegW-1:0],
                    s14_carr_segment[MarginSegW-1:0], s14_freq_segment[MarginSegW-1:0],
                    s15_carr_segment, s15_freq_segment, s16_scale_segment[ScaleSegW-1:0],
                    s17_scale_segment, s18_scale_segment, s19_tag_q.skip, s19_tag_q.window_log2};

  `CSH_ASSERT_STATIC(ChannelsFitWidth, NumChannels <= 2 ** CHAN_W)
  `CSH_ASSERT_KNOWN(DumpValidKnown, dump_valid_i, clk_i, rst_ni)
  `CSH_ASSERT(DumpChannelInRange, dump_valid_i |-> 32'(dump_i.chan) < NumChannels, clk_i, rst_ni)
  // both window words are written back two cycles after they are read
  `CSH_ASSERT_NEVER(
      ChannelTwiceInFlight,
      dump_valid_i && ((s1_valid_q && s1_chan_q == dump_i.chan) || (s2_valid_q && s2_tag_q.chan == dump_i.chan)),
      clk_i, rst_ni)
  `CSH_ASSERT_NEVER(OrderQueueOverflow, enqueue && !order_ready, clk_i, rst_ni)
  `CSH_ASSERT(ChannelCopiesEqual,
              s20_act_q |-> s20_chan_order_q == s20_chan_q && s20_chan_waiting_q == s20_chan_q,
              clk_i, rst_ni)
  `CSH_ASSERT(WaitingReadEarly, s20_act_q |-> s20_waiting_q == waiting_q[ChanAddrW'(s20_chan_q)],
              clk_i, rst_ni)
  `CSH_ASSERT(IssueWaiting, issue |-> waiting_q[order_head], clk_i, rst_ni)
  `CSH_ASSERT(IssuedChannelMatches, issue |=> upd_o.chan == chan_t'($past(order_head)), clk_i,
              rst_ni)
  `CSH_ASSERT(OrderHoldsWaiting, 32'(order_level) == 32'($countones(waiting_q)), clk_i, rst_ni)
  `CSH_ASSERT(UpdateHeld, upd_valid_o && !upd_ready_i |=> upd_valid_o && $stable(upd_o), clk_i,
              rst_ni)
  `CSH_ASSERT(CountBelowWindow,
              s2_valid_q && !s2_tag_q.skip |-> s2_count <= (CountW'(1) << s2_tag_q.window_log2),
              clk_i, rst_ni)
  `CSH_ASSERT(
      ThresholdCopiesEqual,
      carr_thresh_copy_q == {OperandSegs{carr_thresh_q}} && freq_thresh_copy_q == {OperandSegs{freq_thresh_q}},
      clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(UpdateValidKnown, upd_valid_o, clk_i, rst_ni)
  `CSH_ASSERT(RegisterAnswerOneCycle, rsp_q.ready |=> !rsp_q.ready, clk_i, rst_ni)

endmodule
