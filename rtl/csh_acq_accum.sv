`include "csh_assert.svh"

module csh_acq_accum
  import csh_acq_pkg::*;
  import csh_acq_core_pkg::*;
#(
    parameter  int unsigned NumHyp = 32,
    parameter  int unsigned NumFft = 4,
    localparam int unsigned UnitW  = $clog2(NumHyp)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               flush_i,
    input  logic           [    ACQ_HYP_W-1:0] span_i,
    input  logic                               tag_push_i,
    input  acq_frame_tag_t                     tag_i,
    input  logic           [    ACQ_MAG_W-1:0] power_i     [NumFft],
    input  logic           [ACQ_FFT_POS_W-1:0] pos_i,
    input  logic                               start_i,
    output logic                               cell_valid_o[NumFft],
    output logic           [    ACQ_MAG_W-1:0] cell_mag_o  [NumFft],
    output logic           [        UnitW-1:0] cell_unit_o [NumFft],
    output logic signed    [    ACQ_BIN_W-1:0] cell_bin_o  [NumFft],
    output logic                               block_end_o,
    output acq_block_t                         block_o
);

  localparam int unsigned Frames = NumHyp / NumFft;
  localparam int unsigned FftW = NumFft > 1 ? $clog2(NumFft) : 1;
  localparam int unsigned Depth = Frames * ACQ_FFT_N;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned TagDepth = 4;
  localparam int unsigned ProductW = ACQ_MD_W + ACQ_BIN_W;
  localparam int unsigned UnitSW = ACQ_HYP_W + 2;
  localparam logic signed [ProductW-1:0] Half = ProductW'(1) <<< 15;

  // frame tags, pushed by the feeder and taken at each frame start
  acq_frame_tag_t tag_q[TagDepth];
  logic [1:0] tag_wr_q;
  logic [1:0] tag_rd_q;
  logic [2:0] tag_level_q;
  logic tag_pop;

  assign tag_pop = start_i && tag_level_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_wr_q <= '0;
      tag_rd_q <= '0;
      tag_level_q <= '0;
    end else if (flush_i) begin
      tag_wr_q <= '0;
      tag_rd_q <= '0;
      tag_level_q <= '0;
    end else begin
      if (tag_push_i) begin
        tag_wr_q <= tag_wr_q + 1'b1;
      end
      if (tag_pop) begin
        tag_rd_q <= tag_rd_q + 1'b1;
      end
      tag_level_q <= tag_level_q + 3'(tag_push_i) - 3'(tag_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_push_i) begin
      tag_q[tag_wr_q] <= tag_i;
    end
  end

  // stage 1, frame and bin of each output
  logic live_q;
  acq_frame_tag_t frame_tag_q;
  logic live;
  acq_frame_tag_t frame_tag;
  logic [ACQ_FFT_POS_W-1:0] index;

  assign live = start_i ? 1'b1 : pos_i == '0 ? 1'b0 : live_q;
  assign frame_tag = start_i ? tag_q[tag_rd_q] : frame_tag_q;

  always_comb begin
    for (int k = 0; k < ACQ_FFT_POS_W; k++) begin
      index[k] = pos_i[ACQ_FFT_POS_W-1-k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      frame_tag_q <= '0;
    end else if (flush_i) begin
      live_q <= 1'b0;
    end else begin
      live_q <= live;
      frame_tag_q <= frame_tag;
    end
  end

  logic s1_valid_q;
  logic s1_keep_q;
  logic s1_end_q;
  logic [ACQ_FFT_POS_W-1:0] s1_index_q;
  logic signed [ACQ_BIN_W-1:0] s1_bin_q;
  (* keep *) logic signed [ACQ_BIN_W-1:0] s1_factor_q[2];
  acq_frame_tag_t s1_tag_q;
  logic [ACQ_MAG_W-1:0] s1_power_q[NumFft];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_keep_q  <= 1'b0;
      s1_end_q   <= 1'b0;
      s1_index_q <= '0;
      s1_bin_q   <= '0;
      s1_tag_q   <= '0;
      for (int k = 0; k < 2; k++) begin
        s1_factor_q[k] <= '0;
      end
    end else begin
      s1_valid_q <= live && !flush_i;
      s1_keep_q <= index <= ACQ_FFT_POS_W'(ACQ_BIN_HALF) ||
          index >= ACQ_FFT_POS_W'(ACQ_FFT_N - ACQ_BIN_HALF);
      s1_end_q <= live && !flush_i && pos_i == '1 && frame_tag.item.last_ms &&
          32'(frame_tag.frame) == Frames - 1;
      s1_index_q <= index;
      s1_bin_q <= ACQ_BIN_W'(index);
      for (int k = 0; k < 2; k++) begin
        s1_factor_q[k] <= ACQ_BIN_W'(index);
      end
      s1_tag_q <= frame_tag;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumFft; p++) begin
      s1_power_q[p] <= power_i[p];
    end
  end

  // stages 2 to 4, drift shift of the bin in this millisecond, the product from two halves of
  // the drift
  localparam int unsigned DriftLowW = ACQ_MD_W / 2;
  localparam int unsigned PartW = ACQ_BIN_W + DriftLowW + 1;

  logic s2_valid_q;
  logic s2_keep_q;
  logic s2_end_q;
  logic [ACQ_FFT_POS_W-1:0] s2_index_q;
  logic signed [ACQ_BIN_W-1:0] s2_bin_q;
  acq_frame_tag_t s2_tag_q;
  logic [ACQ_MAG_W-1:0] s2_power_q[NumFft];
  logic signed [PartW-1:0] s2_low_q;
  logic signed [PartW-1:0] s2_high_q;

  logic s3_valid_q;
  logic s3_keep_q;
  logic s3_end_q;
  logic [ACQ_FFT_POS_W-1:0] s3_index_q;
  logic signed [ACQ_BIN_W-1:0] s3_bin_q;
  acq_frame_tag_t s3_tag_q;
  logic [ACQ_MAG_W-1:0] s3_power_q[NumFft];
  logic signed [ProductW-1:0] s3_product_q;
  logic signed [ProductW-1:0] rounded;

  logic s4_valid_q;
  logic s4_keep_q;
  logic s4_end_q;
  logic [ACQ_FFT_POS_W-1:0] s4_index_q;
  logic signed [ACQ_BIN_W-1:0] s4_bin_q;
  acq_frame_tag_t s4_tag_q;
  logic [ACQ_MAG_W-1:0] s4_power_q[NumFft];
  logic signed [ACQ_SHIFT_W-1:0] s4_shift_q;

  assign rounded = s3_product_q + Half;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_keep_q  <= 1'b0;
      s2_end_q   <= 1'b0;
      s2_index_q <= '0;
      s2_bin_q   <= '0;
      s2_tag_q   <= '0;
      s3_valid_q <= 1'b0;
      s3_keep_q  <= 1'b0;
      s3_end_q   <= 1'b0;
      s3_index_q <= '0;
      s3_bin_q   <= '0;
      s3_tag_q   <= '0;
      s4_valid_q <= 1'b0;
      s4_keep_q  <= 1'b0;
      s4_end_q   <= 1'b0;
      s4_index_q <= '0;
      s4_bin_q   <= '0;
      s4_tag_q   <= '0;
    end else begin
      s2_valid_q <= s1_valid_q && !flush_i;
      s2_keep_q  <= s1_keep_q;
      s2_end_q   <= s1_end_q && !flush_i;
      s2_index_q <= s1_index_q;
      s2_bin_q   <= s1_bin_q;
      s2_tag_q   <= s1_tag_q;
      s3_valid_q <= s2_valid_q && !flush_i;
      s3_keep_q  <= s2_keep_q;
      s3_end_q   <= s2_end_q && !flush_i;
      s3_index_q <= s2_index_q;
      s3_bin_q   <= s2_bin_q;
      s3_tag_q   <= s2_tag_q;
      s4_valid_q <= s3_valid_q && !flush_i;
      s4_keep_q  <= s3_keep_q;
      s4_end_q   <= s3_end_q && !flush_i;
      s4_index_q <= s3_index_q;
      s4_bin_q   <= s3_bin_q;
      s4_tag_q   <= s3_tag_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_low_q <= PartW'(s1_factor_q[0]) * $signed({1'b0, s1_tag_q.item.drift_ms[DriftLowW-1:0]});
    s2_high_q <= PartW'(s1_factor_q[1]) * PartW'($signed(
        s1_tag_q.item.drift_ms[ACQ_MD_W-1:DriftLowW]
    ));
    s3_product_q <= (ProductW'(s2_high_q) <<< DriftLowW) + ProductW'(s2_low_q);
    s4_shift_q <= ACQ_SHIFT_W'(rounded >>> 16);
    for (int p = 0; p < NumFft; p++) begin
      s2_power_q[p] <= s1_power_q[p];
      s3_power_q[p] <= s2_power_q[p];
      s4_power_q[p] <= s3_power_q[p];
    end
  end

  // stage 5, each bank takes the pipeline whose cell falls in it and reads the old sum
  logic signed [UnitSW-1:0] unit[NumFft];
  logic [FftW-1:0] source[NumFft];
  logic in_range[NumFft];
  logic report[NumFft];
  logic signed [UnitSW-1:0] span_low;
  logic signed [UnitSW-1:0] span_high;
  logic [AddrW-1:0] read_addr[NumFft];
  logic read_en[NumFft];

  assign span_low  = UnitSW'(span_i);
  assign span_high = UnitSW'(span_i) + UnitSW'(s4_tag_q.item.cells);

  always_comb begin
    for (int q = 0; q < NumFft; q++) begin
      if (NumFft > 1) begin
        source[q] = FftW'(q) + FftW'(s4_shift_q);
      end else begin
        source[q] = '0;
      end
      unit[q] = UnitSW'(s4_tag_q.frame) * UnitSW'(NumFft) + UnitSW'(source[q]) -
          UnitSW'(s4_shift_q);
      in_range[q] = unit[q] >= 0 && unit[q] < UnitSW'(NumHyp);
      report[q] = unit[q] >= span_low && unit[q] < span_high;
      read_addr[q] = AddrW'({unit[q][UnitW-1:0] >> FftW, s4_index_q});
      if (NumFft == 1) begin
        read_addr[q] = AddrW'({unit[q][UnitW-1:0], s4_index_q});
      end
      read_en[q] = s4_valid_q && s4_keep_q && in_range[q] && s4_tag_q.item.ms != '0;
    end
  end

  logic r_valid_q[NumFft];
  logic r_init_q[NumFft];
  logic r_final_q[NumFft];
  logic [AddrW-1:0] r_addr_q[NumFft];
  logic [ACQ_MAG_W-1:0] r_power_q[NumFft];
  logic [UnitW-1:0] r_unit_q[NumFft];
  logic signed [ACQ_BIN_W-1:0] r_bin_q;
  logic r_end_q;
  acq_block_t r_block_q;
  logic [ACQ_MAG_W-1:0] rdata[NumFft];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NumFft; q++) begin
        r_valid_q[q] <= 1'b0;
        r_init_q[q]  <= 1'b0;
        r_final_q[q] <= 1'b0;
      end
      r_end_q <= 1'b0;
    end else begin
      for (int q = 0; q < NumFft; q++) begin
        r_valid_q[q] <= s4_valid_q && s4_keep_q && in_range[q] && !flush_i;
        r_init_q[q]  <= s4_tag_q.item.ms == '0;
        r_final_q[q] <= s4_tag_q.item.last_ms && report[q];
      end
      r_end_q <= s4_end_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < NumFft; q++) begin
      r_addr_q[q]  <= read_addr[q];
      r_power_q[q] <= s4_power_q[NumFft>1?source[q] : 0];
      r_unit_q[q]  <= unit[q][UnitW-1:0];
    end
    r_bin_q <= s4_bin_q;
    r_block_q <= '{
        first_pos: s4_tag_q.item.first_pos,
        first_hyp: s4_tag_q.item.first_hyp,
        cells: s4_tag_q.item.cells,
        last_block: s4_tag_q.item.last_block
    };
  end

  // stage 6, read data registered ahead of the add, because the macro's output row select
  // loads every bit of it
  logic h_valid_q[NumFft];
  (* keep *) logic h_init_q[NumFft];
  logic h_final_q[NumFft];
  logic [AddrW-1:0] h_addr_q[NumFft];
  logic [ACQ_MAG_W-1:0] h_power_q[NumFft];
  logic [ACQ_MAG_W-1:0] h_rdata_q[NumFft];
  logic [UnitW-1:0] h_unit_q[NumFft];
  logic signed [ACQ_BIN_W-1:0] h_bin_q;
  logic h_end_q;
  acq_block_t h_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NumFft; q++) begin
        h_valid_q[q] <= 1'b0;
        h_init_q[q]  <= 1'b0;
        h_final_q[q] <= 1'b0;
      end
      h_end_q <= 1'b0;
    end else begin
      for (int q = 0; q < NumFft; q++) begin
        h_valid_q[q] <= r_valid_q[q] && !flush_i;
        h_init_q[q]  <= r_init_q[q];
        h_final_q[q] <= r_final_q[q];
      end
      h_end_q <= r_end_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < NumFft; q++) begin
      h_addr_q[q]  <= r_addr_q[q];
      h_power_q[q] <= r_power_q[q];
      h_rdata_q[q] <= rdata[q];
      h_unit_q[q]  <= r_unit_q[q];
    end
    h_bin_q   <= r_bin_q;
    h_block_q <= r_block_q;
  end

  // stage 7, new sum, written back in stage 8
  logic w_valid_q[NumFft];
  logic w_final_q[NumFft];
  logic [AddrW-1:0] w_addr_q[NumFft];
  logic [ACQ_MAG_W-1:0] w_sum_q[NumFft];
  logic [UnitW-1:0] w_unit_q[NumFft];
  // one copy of the bin per pipeline, kept apart, for the profile compares of the peak search
  (* keep *) logic signed [ACQ_BIN_W-1:0] w_bin_q[NumFft];
  logic w_end_q;
  acq_block_t w_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NumFft; q++) begin
        w_valid_q[q] <= 1'b0;
        w_final_q[q] <= 1'b0;
      end
      w_end_q <= 1'b0;
    end else begin
      for (int q = 0; q < NumFft; q++) begin
        w_valid_q[q] <= h_valid_q[q] && !flush_i;
        w_final_q[q] <= h_valid_q[q] && h_final_q[q] && !flush_i;
      end
      w_end_q <= h_end_q && !flush_i;
    end
  end

  // the upper half of the sum is formed for both carries of the lower half
  localparam int unsigned HalfMagW = ACQ_MAG_W / 2;

  logic [HalfMagW:0] sum_low[NumFft];
  logic [HalfMagW-1:0] sum_high[NumFft];
  logic [HalfMagW-1:0] sum_high_carry[NumFft];

  always_comb begin
    for (int q = 0; q < NumFft; q++) begin
      sum_low[q] = (HalfMagW + 1)'(h_rdata_q[q][HalfMagW-1:0]) +
          (HalfMagW + 1)'(h_power_q[q][HalfMagW-1:0]);
      sum_high[q] = h_rdata_q[q][ACQ_MAG_W-1:HalfMagW] + h_power_q[q][ACQ_MAG_W-1:HalfMagW];
      sum_high_carry[q] = h_rdata_q[q][ACQ_MAG_W-1:HalfMagW] +
          h_power_q[q][ACQ_MAG_W-1:HalfMagW] + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < NumFft; q++) begin
      w_addr_q[q] <= h_addr_q[q];
      w_sum_q[q]  <= h_init_q[q] ? h_power_q[q] : {
        sum_low[q][HalfMagW] ? sum_high_carry[q] : sum_high[q], sum_low[q][HalfMagW-1:0]
      };
      w_unit_q[q] <= h_unit_q[q];
    end
    for (int q = 0; q < NumFft; q++) begin
      w_bin_q[q] <= h_bin_q;
    end
    w_block_q <= h_block_q;
  end

  for (genvar q = 0; q < NumFft; q++) begin : g_bank
    csh_ram_1r1w #(
        .Depth(Depth),
        .Width(ACQ_MAG_W)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (w_valid_q[q]),
        .waddr_i(w_addr_q[q]),
        .wdata_i(w_sum_q[q]),
        .re_i   (read_en[q]),
        .raddr_i(read_addr[q]),
        .rdata_o(rdata[q])
    );
  end

  always_comb begin
    for (int q = 0; q < NumFft; q++) begin
      cell_valid_o[q] = w_final_q[q];
      cell_mag_o[q]   = w_sum_q[q];
      cell_unit_o[q]  = w_unit_q[q];
      cell_bin_o[q]   = w_bin_q[q];
    end
  end

  assign block_end_o = w_end_q;
  assign block_o     = w_block_q;

  `CSH_ASSERT_NEVER(TagOverflow, tag_push_i && tag_level_q == 3'(TagDepth) && !tag_pop, clk_i,
                    rst_ni)
  `CSH_ASSERT_NEVER(TagMissing, start_i && tag_level_q == '0, clk_i, rst_ni)
  `CSH_ASSERT_STATIC(BanksDivide, NumHyp % NumFft == 0 && (NumFft & (NumFft - 1)) == 0)

endmodule
