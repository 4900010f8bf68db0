`include "csh_assert.svh"

module csh_acq_peak
  import csh_acq_pkg::*;
  import csh_acq_core_pkg::*;
#(
    parameter  int unsigned NumHyp = 32,
    parameter  int unsigned NumFft = 4,
    localparam int unsigned UnitW  = $clog2(NumHyp)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         flush_i,
    input  logic                         clear_i,
    input  logic                         finish_i,
    input  logic        [ ACQ_HYP_W-1:0] span_i,
    input  logic        [ACQ_SPMS_W-1:0] spms_i,
    input  logic                         boc_i,
    input  logic                         cell_valid_i[NumFft],
    input  logic        [ ACQ_MAG_W-1:0] cell_mag_i  [NumFft],
    input  logic        [     UnitW-1:0] cell_unit_i [NumFft],
    input  logic signed [ ACQ_BIN_W-1:0] cell_bin_i  [NumFft],
    input  logic                         block_end_i,
    input  acq_block_t                   block_i,
    output logic                         done_o,
    output acq_result_t                  result_o
);

  localparam int unsigned KeyW = ACQ_MAG_W + ACQ_HYP_W + ACQ_BIN_OFFSET_W;
  localparam int unsigned CountAddW = $clog2(NumFft + 1);

  typedef struct packed {
    logic                        valid;
    logic [ACQ_MAG_W-1:0]        mag;
    logic [ACQ_HYP_W-1:0]        pos;
    logic [ACQ_HYP_W-1:0]        hyp;
    logic signed [ACQ_BIN_W-1:0] bin;
  } entry_t;

  // larger value first, then the lower window position, then the lower bin
  function automatic logic [KeyW-1:0] key_of(logic [ACQ_MAG_W-1:0] mag, logic [ACQ_HYP_W-1:0] pos,
                                             logic signed [ACQ_BIN_W-1:0] bin);
    logic [ACQ_BIN_OFFSET_W-1:0] offset;
    offset = ACQ_BIN_OFFSET_W'(bin + ACQ_BIN_W'(ACQ_BIN_HALF));
    return {mag, ~pos, ~offset};
  endfunction

  // Wide compares are made in 16-bit digits, each digit's greater and equal found on its own and
  // then joined, so no compare runs as one chain over the whole word.
  localparam int unsigned DigitW = 16;

  function automatic logic greater_of(logic [KeyW-1:0] a, logic [KeyW-1:0] b, int unsigned width);
    logic greater;
    logic equal;
    logic [DigitW-1:0] a_digit;
    logic [DigitW-1:0] b_digit;
    greater = 1'b0;
    equal   = 1'b1;
    for (int d = (KeyW + DigitW - 1) / DigitW - 1; d >= 0; d--) begin
      if (d * DigitW < width) begin
        a_digit = DigitW'(a >> (d * DigitW));
        b_digit = DigitW'(b >> (d * DigitW));
        greater = greater || (equal && a_digit > b_digit);
        equal   = equal && a_digit == b_digit;
      end
    end
    return greater;
  endfunction

  // Alternate units of a pipeline compare against two registered copies of its cell, and keep
  // stops synthesis from joining the copies, because the bin would otherwise load every compare
  // of the profile.
  localparam int unsigned Copies = 2 * NumFft;
  localparam int unsigned RankW = ACQ_MAG_W + ACQ_BIN_OFFSET_W;

  typedef struct packed {
    logic [ACQ_MAG_W-1:0]        mag;
    logic [ACQ_BIN_OFFSET_W-1:0] rank;
  } profile_t;

  function automatic logic [ACQ_BIN_OFFSET_W-1:0] rank_of(logic signed [ACQ_BIN_W-1:0] bin);
    return ~ACQ_BIN_OFFSET_W'(bin + ACQ_BIN_W'(ACQ_BIN_HALF));
  endfunction

  function automatic logic signed [ACQ_BIN_W-1:0] bin_of(logic [ACQ_BIN_OFFSET_W-1:0] rank);
    return ACQ_BIN_W'(~rank) - ACQ_BIN_W'(ACQ_BIN_HALF);
  endfunction

  // cells registered, one hit flag per unit
  logic hit_q[NumHyp];
  (* keep *) profile_t cell_q[Copies];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int u = 0; u < NumHyp; u++) begin
        hit_q[u] <= 1'b0;
      end
    end else begin
      for (int u = 0; u < NumHyp; u++) begin
        hit_q[u] <= cell_valid_i[u%NumFft] && 32'(cell_unit_i[u%NumFft]) == u && !flush_i &&
            !clear_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < Copies; c++) begin
      cell_q[c] <= '{mag: cell_mag_i[c%NumFft], rank: rank_of(cell_bin_i[c%NumFft])};
    end
  end

  // The held copy is loaded two cycles after the block end, once the last cell is in the
  // profile, so no compare lies in front of it. Each unit has its own load and close flags.
  logic end_late_q;
  (* keep *) logic load_q[NumHyp];
  (* keep *) logic close_q[NumHyp];
  logic closed_q;
  acq_block_t block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_late_q <= 1'b0;
      closed_q <= 1'b0;
      block_q <= '0;
      for (int u = 0; u < NumHyp; u++) begin
        load_q[u]  <= 1'b0;
        close_q[u] <= 1'b0;
      end
    end else begin
      end_late_q <= block_end_i && !flush_i && !clear_i;
      closed_q   <= end_late_q && !flush_i && !clear_i;
      if (block_end_i) begin
        block_q <= block_i;
      end
      for (int u = 0; u < NumHyp; u++) begin
        load_q[u]  <= end_late_q && !flush_i && !clear_i;
        close_q[u] <= end_late_q || flush_i || clear_i;
      end
    end
  end

  // best bin of each hypothesis in the open block, ties to the lower bin
  logic profile_valid_q[NumHyp];
  profile_t profile_q[NumHyp];
  logic held_valid_q[NumHyp];
  profile_t held_q[NumHyp];
  logic take[NumHyp];

  always_comb begin
    for (int u = 0; u < NumHyp; u++) begin
      take[u] = hit_q[u] && (close_q[u] || !profile_valid_q[u] ||
                             greater_of(KeyW'(cell_q[u%Copies]), KeyW'(profile_q[u]), RankW));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int u = 0; u < NumHyp; u++) begin
        profile_valid_q[u] <= 1'b0;
      end
    end else begin
      for (int u = 0; u < NumHyp; u++) begin
        profile_valid_q[u] <= hit_q[u] || (profile_valid_q[u] && !close_q[u]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int u = 0; u < NumHyp; u++) begin
      if (take[u]) begin
        profile_q[u] <= cell_q[u%Copies];
      end
      if (load_q[u]) begin
        held_valid_q[u] <= profile_valid_q[u];
        held_q[u] <= profile_q[u];
      end
    end
  end

  // Sum and count of every reported cell. The sum is formed in 16-bit segments, and the carry of
  // a segment enters the next one a cycle later, so no add is wider than 19 bits.
  localparam int unsigned SegW = 16;
  localparam int unsigned Pairs = (NumFft + 1) / 2;
  localparam int unsigned PairW = SegW + 1;
  localparam int unsigned AddSegW = SegW + $clog2(NumFft) + 1;
  localparam int unsigned CarryW = 3;
  localparam int unsigned AccW = SegW + CarryW;

  (* keep *) logic [ACQ_MAG_W-1:0] sum_mag_q[NumFft];
  logic [PairW-1:0] pair_low_q[Pairs];
  logic [PairW-1:0] pair_high_q[Pairs];
  logic [AddSegW-1:0] add_low_d;
  logic [AddSegW-1:0] add_high_d;
  logic [AddSegW-1:0] add_low_q;
  logic [AddSegW-1:0] add_high_q;
  logic [AccW-1:0] sum_low_q;
  logic [AccW-1:0] sum_mid_q;
  logic [SegW-1:0] sum_high_q;
  logic [CountAddW-1:0] cells_d;
  logic [CountAddW-1:0] cells_q;
  logic [ACQ_CELLS_W-1:0] count_q;

  always_comb begin
    cells_d = '0;
    for (int q = 0; q < NumFft; q++) begin
      if (cell_valid_i[q]) begin
        cells_d = cells_d + 1'b1;
      end
    end
    add_low_d  = '0;
    add_high_d = '0;
    for (int k = 0; k < Pairs; k++) begin
      add_low_d  = add_low_d + AddSegW'(pair_low_q[k]);
      add_high_d = add_high_d + AddSegW'(pair_high_q[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NumFft; q++) begin
        sum_mag_q[q] <= '0;
      end
      for (int k = 0; k < Pairs; k++) begin
        pair_low_q[k]  <= '0;
        pair_high_q[k] <= '0;
      end
      add_low_q <= '0;
      add_high_q <= '0;
      sum_low_q <= '0;
      sum_mid_q <= '0;
      sum_high_q <= '0;
      cells_q <= '0;
      count_q <= '0;
    end else if (flush_i || clear_i) begin
      for (int q = 0; q < NumFft; q++) begin
        sum_mag_q[q] <= '0;
      end
      for (int k = 0; k < Pairs; k++) begin
        pair_low_q[k]  <= '0;
        pair_high_q[k] <= '0;
      end
      add_low_q <= '0;
      add_high_q <= '0;
      sum_low_q <= '0;
      sum_mid_q <= '0;
      sum_high_q <= '0;
      cells_q <= '0;
      count_q <= '0;
    end else begin
      for (int q = 0; q < NumFft; q++) begin
        sum_mag_q[q] <= cell_valid_i[q] ? cell_mag_i[q] : '0;
      end
      for (int k = 0; k < Pairs; k++) begin
        pair_low_q[k]  <= PairW'(sum_mag_q[2*k][SegW-1:0]);
        pair_high_q[k] <= PairW'(sum_mag_q[2*k][2*SegW-1:SegW]);
        if (2 * k + 1 < NumFft) begin
          pair_low_q[k]  <= PairW'(sum_mag_q[2*k][SegW-1:0]) +
              PairW'(sum_mag_q[(2*k+1)%NumFft][SegW-1:0]);
          pair_high_q[k] <= PairW'(sum_mag_q[2*k][2*SegW-1:SegW]) +
              PairW'(sum_mag_q[(2*k+1)%NumFft][2*SegW-1:SegW]);
        end
      end
      add_low_q <= add_low_d;
      add_high_q <= add_high_d;
      sum_low_q <= AccW'(sum_low_q[SegW-1:0]) + AccW'(add_low_q);
      sum_mid_q <= AccW'(sum_mid_q[SegW-1:0]) + AccW'(add_high_q) + AccW'(sum_low_q[AccW-1:SegW]);
      sum_high_q <= sum_high_q + SegW'(sum_mid_q[AccW-1:SegW]);
      cells_q <= cells_d;
      count_q <= count_q + ACQ_CELLS_W'(cells_q);
    end
  end

  // insertion of the held block, one hypothesis every three cycles
  typedef enum logic [1:0] {
    InsIdle,
    InsRead,
    InsCompare,
    InsShift
  } ins_state_e;

  ins_state_e ins_state_q;
  logic [UnitW:0] ins_unit_q;
  logic [UnitW:0] ins_stop_q;
  logic ins_last_block_q;
  logic [ACQ_HYP_W-1:0] ins_pos_q;
  logic [ACQ_HYP_W-1:0] ins_hyp_q;
  entry_t cand_q;
  entry_t list_q[ACQ_TOP];
  logic greater_q[ACQ_TOP];
  logic select_q;
  logic finishing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ins_state_q <= InsIdle;
      ins_unit_q <= '0;
      ins_stop_q <= '0;
      ins_last_block_q <= 1'b0;
      ins_pos_q <= '0;
      ins_hyp_q <= '0;
      cand_q <= '0;
      select_q <= 1'b0;
      for (int t = 0; t < ACQ_TOP; t++) begin
        list_q[t] <= '0;
        greater_q[t] <= 1'b0;
      end
    end else if (flush_i || clear_i) begin
      ins_state_q <= InsIdle;
      select_q <= 1'b0;
      for (int t = 0; t < ACQ_TOP; t++) begin
        list_q[t] <= '0;
      end
    end else begin
      select_q <= 1'b0;
      case (ins_state_q)
        InsIdle: begin
          if (closed_q) begin
            ins_state_q <= InsRead;
            ins_unit_q <= (UnitW + 1)'(span_i);
            ins_stop_q <= (UnitW + 1)'(span_i) + (UnitW + 1)'(block_q.cells);
            ins_last_block_q <= block_q.last_block;
            ins_pos_q <= block_q.first_pos;
            ins_hyp_q <= block_q.first_hyp;
          end
        end
        InsRead: begin
          cand_q <= '{
              valid: held_valid_q[ins_unit_q[UnitW-1:0]],
              mag: held_q[ins_unit_q[UnitW-1:0]].mag,
              pos: ins_pos_q,
              hyp: ins_hyp_q,
              bin: bin_of(held_q[ins_unit_q[UnitW-1:0]].rank)
          };
          ins_state_q <= InsCompare;
        end
        InsCompare: begin
          for (int t = 0; t < ACQ_TOP; t++) begin
            greater_q[t] <= cand_q.valid && (!list_q[t].valid || greater_of(
                key_of(
                    cand_q.mag, cand_q.pos, cand_q.bin
                ),
                key_of(
                    list_q[t].mag, list_q[t].pos, list_q[t].bin
                ),
                KeyW
            ));
          end
          ins_state_q <= InsShift;
        end
        default: begin
          if (greater_q[0]) begin
            list_q[0] <= cand_q;
          end
          for (int t = 1; t < ACQ_TOP; t++) begin
            if (greater_q[t]) begin
              list_q[t] <= greater_q[t-1] ? list_q[t-1] : cand_q;
            end
          end
          ins_unit_q <= ins_unit_q + 1'b1;
          ins_pos_q  <= ins_pos_q + 1'b1;
          ins_hyp_q  <= ins_hyp_q + 1'b1;
          if (ins_unit_q + 1'b1 == ins_stop_q) begin
            ins_state_q <= InsIdle;
            select_q <= ins_last_block_q;
          end else begin
            ins_state_q <= InsRead;
          end
        end
      endcase
    end
  end

  // second peak, first candidate more than one chip from the peak, cyclic over the code
  logic [ACQ_HYP_W-1:0] chip_samples;
  logic [ACQ_HYP_W:0] limit_q;
  logic [ACQ_HYP_W:0] distance_q[ACQ_TOP];
  logic far_q[ACQ_TOP];
  logic measure_q;
  logic pick_q;

  logic [ACQ_HYP_W-UnitW-2:0] unused_span;

  assign unused_span = span_i[ACQ_HYP_W-1:UnitW+1];
  assign chip_samples = boc_i ? ACQ_HYP_W'(4) : ACQ_HYP_W'(2);
  assign finishing = select_q || finish_i;

  // the wrapped distance spms - d exceeds a chip exactly when d is below spms less a chip
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
      measure_q <= 1'b0;
      pick_q <= 1'b0;
      for (int t = 0; t < ACQ_TOP; t++) begin
        distance_q[t] <= '0;
        far_q[t] <= 1'b0;
      end
    end else if (flush_i || clear_i) begin
      measure_q <= 1'b0;
      pick_q <= 1'b0;
    end else begin
      limit_q <= (ACQ_HYP_W + 1)'(spms_i) - (ACQ_HYP_W + 1)'(chip_samples);
      measure_q <= finishing;
      pick_q <= measure_q;
      for (int t = 0; t < ACQ_TOP; t++) begin
        distance_q[t] <= list_q[t].hyp >= list_q[0].hyp ?
            (ACQ_HYP_W + 1)'(list_q[t].hyp - list_q[0].hyp) :
            (ACQ_HYP_W + 1)'(list_q[0].hyp - list_q[t].hyp);
        far_q[t] <= list_q[t].valid && distance_q[t] > (ACQ_HYP_W + 1)'(chip_samples) &&
            distance_q[t] < limit_q;
      end
    end
  end

  acq_result_t result_q;
  logic done_q;
  entry_t second;
  logic unused_second;

  assign unused_second = second.valid ^ (^second.pos);

  always_comb begin
    second = '0;
    for (int t = ACQ_TOP - 1; t >= 1; t--) begin
      if (far_q[t]) begin
        second = list_q[t];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
      done_q   <= 1'b0;
    end else if (flush_i) begin
      done_q <= 1'b0;
    end else begin
      done_q <= pick_q && !clear_i;
      if (pick_q) begin
        result_q.peak_mag   <= list_q[0].mag;
        result_q.peak_hyp   <= list_q[0].hyp;
        result_q.peak_bin   <= list_q[0].bin;
        result_q.second_mag <= second.mag;
        result_q.second_hyp <= second.hyp;
        result_q.second_bin <= second.bin;
        result_q.cell_sum   <= {sum_high_q, sum_mid_q[SegW-1:0], sum_low_q[SegW-1:0]};
        result_q.cell_count <= count_q;
      end
    end
  end

  assign done_o   = done_q;
  assign result_o = result_q;

  `CSH_ASSERT_NEVER(BlockWhileInserting, closed_q && ins_state_q != InsIdle, clk_i, rst_ni)
  `CSH_ASSERT_NEVER(CarryPending,
                    pick_q && (sum_low_q[AccW-1:SegW] != '0 || sum_mid_q[AccW-1:SegW] != '0),
                    clk_i, rst_ni)
  `CSH_ASSERT_NEVER(FinishWhileInserting, finish_i && ins_state_q != InsIdle, clk_i, rst_ni)
  `CSH_ASSERT_STATIC(CopiesFill, NumHyp % (2 * NumFft) == 0)
  `CSH_ASSERT_STATIC(SumFits, 3 * SegW == ACQ_SUM_W && 2 * SegW == ACQ_MAG_W && NumFft <= 4)

endmodule
