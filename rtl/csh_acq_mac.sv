`include "csh_assert.svh"

module csh_acq_mac
  import csh_acq_pkg::*;
  import csh_acq_core_pkg::*;
#(
    parameter  int unsigned NumHyp = 32,
    localparam int unsigned RowW   = NumHyp * 2 * ACQ_PART_W
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                flush_i,
    input  logic                                narrow_i,
    input  logic        [       ACQ_SPMS_W-1:0] spms_i,
    input  logic        [ ACQ_SEG_CHUNKS_W-1:0] seg_chunks_i,
    input  logic        [        ACQ_CAP_W-1:0] cap_count_i,
    input  logic                                start_i,
    input  logic signed [        ACQ_POS_W-1:0] base_i,
    input  logic                                half_i,
    output logic                                busy_o,
    output logic                                snap_rd_en_o,
    output logic        [  ACQ_SNAP_ADDR_W-1:0] snap_rd_word_o,
    input  logic        [2*ACQ_SNAP_WORD_W-1:0] snap_rd_data_i,
    output logic                                code_rd_en_o,
    output logic        [      ACQ_CHUNK_W-1:0] code_rd_chunk_o,
    input  logic        [        ACQ_CHUNK-1:0] replica_i,
    output logic                                row_we_o,
    output logic        [                  5:0] row_addr_o,
    output logic        [             RowW-1:0] row_data_o,
    output logic                                done_o,
    output logic                                done_half_o
);

  localparam int unsigned Window = NumHyp + ACQ_CHUNK - 1;
  localparam int unsigned LimitW = 8;
  localparam int unsigned Groups = ACQ_CHUNK / 4;
  localparam int unsigned GroupSumW = ACQ_TERM_W + 2;
  localparam int unsigned OffsetW = 7;
  localparam logic signed [ACQ_POS_W:0] WindowEdge = (ACQ_POS_W + 1)'(Window);
  localparam logic signed [ACQ_POS_W:0] ChunkEdge = (ACQ_POS_W + 1)'(ACQ_CHUNK);

  typedef logic signed [ACQ_SAMP_W-1:0] sample_t;
  typedef logic signed [GroupSumW-1:0] group_sum_t;
  typedef logic signed [ACQ_CHUNK_SUM_W-1:0] chunk_sum_t;
  typedef logic signed [ACQ_PART_W-1:0] part_t;

  // chunk issue
  logic active_q;
  logic prime_q;
  logic signed [ACQ_POS_W-1:0] pos_q;
  logic [ACQ_CHUNK_W-1:0] chunk_q;
  logic [ACQ_SEG_CHUNKS_W-1:0] in_seg_q;
  logic [4:0] seg_q;
  logic half_q;
  logic first_chunk;
  logic last_chunk;
  logic last_of_item;
  logic signed [ACQ_POS_W-1:0] word_pos;
  logic signed [ACQ_POS_W:0] below;
  logic signed [ACQ_POS_W:0] above;
  logic signed [ACQ_POS_W:0] code_left;
  logic [LimitW-1:0] lo_limit;
  logic [LimitW-1:0] hi_limit;
  logic [5:0] replica_limit;

  assign first_chunk = in_seg_q == '0;
  assign last_chunk = in_seg_q == seg_chunks_i - 1'b1;
  assign last_of_item = last_chunk && seg_q == 5'd31;
  assign busy_o = active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      prime_q  <= 1'b0;
      pos_q    <= '0;
      chunk_q  <= '0;
      in_seg_q <= '0;
      seg_q    <= '0;
      half_q   <= 1'b0;
    end else if (flush_i) begin
      active_q <= 1'b0;
      prime_q  <= 1'b0;
    end else if (start_i && !active_q) begin
      active_q <= 1'b1;
      prime_q  <= 1'b1;
      pos_q    <= base_i;
      chunk_q  <= '0;
      in_seg_q <= '0;
      seg_q    <= '0;
      half_q   <= half_i;
    end else if (prime_q) begin
      prime_q <= 1'b0;
    end else if (active_q) begin
      pos_q   <= pos_q + ACQ_POS_W'(ACQ_CHUNK);
      chunk_q <= chunk_q + 1'b1;
      if (last_chunk) begin
        in_seg_q <= '0;
        seg_q    <= seg_q + 1'b1;
      end else begin
        in_seg_q <= in_seg_q + 1'b1;
      end
      if (last_of_item) begin
        active_q <= 1'b0;
      end
    end
  end

  assign word_pos = narrow_i ? pos_q >>> $clog2(
      ACQ_NARROW_PER_WORD
  ) : pos_q >>> $clog2(
      ACQ_WIDE_PER_WORD
  );
  // a wide window spans three words, the first from the read of the chunk before
  logic [ACQ_POS_W-ACQ_SNAP_ADDR_W-1:0] unused_word_pos;

  assign unused_word_pos = word_pos[ACQ_POS_W-1:ACQ_SNAP_ADDR_W];
  assign snap_rd_en_o = active_q;
  assign snap_rd_word_o = word_pos[ACQ_SNAP_ADDR_W-1:0] + ACQ_SNAP_ADDR_W'(!narrow_i && !prime_q);
  assign code_rd_en_o = active_q && !prime_q;
  assign code_rd_chunk_o = chunk_q;

  // samples before the snapshot or past the captured count read as zero
  assign below = -(ACQ_POS_W + 1)'(pos_q);
  assign above = (ACQ_POS_W + 1)'($signed({1'b0, cap_count_i})) - (ACQ_POS_W + 1)'(pos_q);
  assign code_left = (ACQ_POS_W + 1)'($signed(
      {1'b0, spms_i}
  )) - (ACQ_POS_W + 1)'($signed(
      {1'b0, chunk_q, 5'd0}
  ));
  assign lo_limit = below <= 0 ? '0 : below >= WindowEdge ? LimitW'(Window) : LimitW'(below);
  assign hi_limit = above <= 0 ? '0 : above >= WindowEdge ? LimitW'(Window) : LimitW'(above);
  assign replica_limit = code_left <= 0 ? '0 : code_left >= ChunkEdge ? 6'(ACQ_CHUNK) :
      6'(code_left);

  // stage 1, read issued
  logic s1_valid_q;
  logic [OffsetW-1:0] s1_offset_q;
  logic [LimitW-1:0] s1_lo_q;
  logic [LimitW-1:0] s1_hi_q;
  logic [5:0] s1_replica_limit_q;
  logic s1_first_q;
  logic s1_last_q;
  logic s1_end_q;
  logic [4:0] s1_seg_q;
  logic s1_half_q;
  logic s1_narrow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_offset_q <= '0;
      s1_lo_q <= '0;
      s1_hi_q <= '0;
      s1_replica_limit_q <= '0;
      s1_first_q <= 1'b0;
      s1_last_q <= 1'b0;
      s1_end_q <= 1'b0;
      s1_seg_q <= '0;
      s1_half_q <= 1'b0;
      s1_narrow_q <= 1'b0;
    end else begin
      s1_valid_q <= active_q && !prime_q && !flush_i;
      s1_offset_q <= narrow_i ? pos_q[OffsetW-1:0] : OffsetW'(pos_q[4:0]);
      s1_lo_q <= lo_limit;
      s1_hi_q <= hi_limit;
      s1_replica_limit_q <= replica_limit;
      s1_first_q <= first_chunk;
      s1_last_q <= last_chunk;
      s1_end_q <= last_of_item;
      s1_seg_q <= seg_q;
      s1_half_q <= half_q;
      s1_narrow_q <= narrow_i;
    end
  end

  // stage 2, window of samples
  logic [3*ACQ_SNAP_WORD_W-1:0] wide_source;
  logic [3*ACQ_SNAP_WORD_W-1:0] shifted;
  logic [ACQ_SNAP_WORD_W-1:0] previous_q;
  logic read_q;
  sample_t window_i[Window];
  sample_t window_q[Window];
  sample_t s2_i_q[Window];
  sample_t s2_q_q[Window];
  logic [ACQ_CHUNK-1:0] s2_replica_q;
  logic [ACQ_CHUNK-1:0] s2_used_q;
  logic s2_valid_q;
  logic s2_first_q;
  logic s2_last_q;
  logic s2_end_q;
  logic [4:0] s2_seg_q;
  logic s2_half_q;

  assign wide_source = {snap_rd_data_i, previous_q};
  assign shifted = s1_narrow_q ? (3 * ACQ_SNAP_WORD_W)'(snap_rd_data_i >> (2 * s1_offset_q)) :
      wide_source >> (2 * ACQ_SAMP_W * s1_offset_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= active_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      previous_q <= snap_rd_data_i[ACQ_SNAP_WORD_W-1:0];
    end
  end

  always_comb begin
    for (int e = 0; e < Window; e++) begin
      if (s1_narrow_q) begin
        window_i[e] = shifted[2*e+1] ? -ACQ_SAMP_W'(1) : ACQ_SAMP_W'(1);
        window_q[e] = shifted[2*e] ? -ACQ_SAMP_W'(1) : ACQ_SAMP_W'(1);
      end else begin
        window_i[e] = shifted[2*ACQ_SAMP_W*e+ACQ_SAMP_W+:ACQ_SAMP_W];
        window_q[e] = shifted[2*ACQ_SAMP_W*e+:ACQ_SAMP_W];
      end
      if (LimitW'(e) < s1_lo_q || LimitW'(e) >= s1_hi_q) begin
        window_i[e] = '0;
        window_q[e] = '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Window; e++) begin
      s2_i_q[e] <= window_i[e];
      s2_q_q[e] <= window_q[e];
    end
    s2_replica_q <= replica_i;
    for (int k = 0; k < ACQ_CHUNK; k++) begin
      s2_used_q[k] <= 6'(k) < s1_replica_limit_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_first_q <= 1'b0;
      s2_last_q  <= 1'b0;
      s2_end_q   <= 1'b0;
      s2_seg_q   <= '0;
      s2_half_q  <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && !flush_i;
      s2_first_q <= s1_first_q;
      s2_last_q  <= s1_last_q;
      s2_end_q   <= s1_end_q;
      s2_seg_q   <= s1_seg_q;
      s2_half_q  <= s1_half_q;
    end
  end

  // stage 3, products in groups of four
  group_sum_t group_i[NumHyp][Groups];
  group_sum_t group_q[NumHyp][Groups];
  group_sum_t s3_i_q[NumHyp][Groups];
  group_sum_t s3_q_q[NumHyp][Groups];
  logic s3_valid_q;
  logic s3_first_q;
  logic s3_last_q;
  logic s3_end_q;
  logic [4:0] s3_seg_q;
  logic s3_half_q;

  function automatic group_sum_t term(sample_t x, logic negate, logic used);
    if (!used) begin
      return '0;
    end
    return negate ? -GroupSumW'(x) : GroupSumW'(x);
  endfunction

  always_comb begin
    for (int h = 0; h < NumHyp; h++) begin
      for (int g = 0; g < Groups; g++) begin
        group_i[h][g] = '0;
        group_q[h][g] = '0;
        for (int k = 4 * g; k < 4 * g + 4; k++) begin
          group_i[h][g] += term(s2_i_q[h+k], s2_replica_q[k], s2_used_q[k]);
          group_q[h][g] += term(s2_q_q[h+k], s2_replica_q[k], s2_used_q[k]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int h = 0; h < NumHyp; h++) begin
      for (int g = 0; g < Groups; g++) begin
        s3_i_q[h][g] <= group_i[h][g];
        s3_q_q[h][g] <= group_q[h][g];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_first_q <= 1'b0;
      s3_last_q  <= 1'b0;
      s3_end_q   <= 1'b0;
      s3_seg_q   <= '0;
      s3_half_q  <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q && !flush_i;
      s3_first_q <= s2_first_q;
      s3_last_q  <= s2_last_q;
      s3_end_q   <= s2_end_q;
      s3_seg_q   <= s2_seg_q;
      s3_half_q  <= s2_half_q;
    end
  end

  // stage 4, chunk sums
  chunk_sum_t chunk_sum_i[NumHyp];
  chunk_sum_t chunk_sum_q[NumHyp];
  chunk_sum_t s4_i_q[NumHyp];
  chunk_sum_t s4_q_q[NumHyp];
  logic s4_valid_q;
  logic s4_first_q;
  logic s4_last_q;
  logic s4_end_q;
  logic [4:0] s4_seg_q;
  logic s4_half_q;

  always_comb begin
    for (int h = 0; h < NumHyp; h++) begin
      chunk_sum_i[h] = '0;
      chunk_sum_q[h] = '0;
      for (int g = 0; g < Groups; g++) begin
        chunk_sum_i[h] += ACQ_CHUNK_SUM_W'(s3_i_q[h][g]);
        chunk_sum_q[h] += ACQ_CHUNK_SUM_W'(s3_q_q[h][g]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int h = 0; h < NumHyp; h++) begin
      s4_i_q[h] <= chunk_sum_i[h];
      s4_q_q[h] <= chunk_sum_q[h];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s4_first_q <= 1'b0;
      s4_last_q  <= 1'b0;
      s4_end_q   <= 1'b0;
      s4_seg_q   <= '0;
      s4_half_q  <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q && !flush_i;
      s4_first_q <= s3_first_q;
      s4_last_q  <= s3_last_q;
      s4_end_q   <= s3_end_q;
      s4_seg_q   <= s3_seg_q;
      s4_half_q  <= s3_half_q;
    end
  end

  // stage 5, segment partials
  part_t acc_i_q[NumHyp];
  part_t acc_q_q[NumHyp];
  logic row_we_q;
  logic [5:0] row_addr_q;
  logic done_q;

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      for (int h = 0; h < NumHyp; h++) begin
        acc_i_q[h] <= s4_first_q ? ACQ_PART_W'(s4_i_q[h]) : acc_i_q[h] + ACQ_PART_W'(s4_i_q[h]);
        acc_q_q[h] <= s4_first_q ? ACQ_PART_W'(s4_q_q[h]) : acc_q_q[h] + ACQ_PART_W'(s4_q_q[h]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_we_q <= 1'b0;
      row_addr_q <= '0;
      done_q <= 1'b0;
      done_half_o <= 1'b0;
    end else begin
      row_we_q <= s4_valid_q && s4_last_q && !flush_i;
      row_addr_q <= {s4_half_q, s4_seg_q};
      done_q <= s4_valid_q && s4_end_q && !flush_i;
      done_half_o <= s4_half_q;
    end
  end

  always_comb begin
    for (int h = 0; h < NumHyp; h++) begin
      row_data_o[2*h*ACQ_PART_W+:ACQ_PART_W] = acc_i_q[h];
      row_data_o[(2*h+1)*ACQ_PART_W+:ACQ_PART_W] = acc_q_q[h];
    end
  end

  assign row_we_o = row_we_q;
  assign row_addr_o = row_addr_q;
  assign done_o = done_q;

  `CSH_ASSERT_NEVER(StartWhileBusy, start_i && active_q, clk_i, rst_ni)
  `CSH_ASSERT(ChunksInRange, active_q |-> seg_chunks_i != '0, clk_i, rst_ni)

endmodule
