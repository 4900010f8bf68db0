`include "csh_assert.svh"

module csh_ring_ptr
  import csh_pkg::*;
#(
    parameter int unsigned RecBytes = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // register writes, values already merged and checked
    input logic        base_lo_we_i,
    input logic        base_hi_we_i,
    input logic        size_we_i,
    input logic        rd_we_i,
    input logic        ctrl_we_i,
    input logic [31:0] wdata_i,

    // admission
    output logic        admit_ok_o,
    output logic        writable_o,
    output logic [31:0] start_o,
    input  logic        admit_i,
    input  logic [ 1:0] drop_i,
    input  logic        abandon_i,

    // burst responses of this ring
    input logic        resp_valid_i,
    input logic [ 1:0] resp_i,
    input logic        resp_last_i,
    input logic [31:0] resp_end_i,

    // state
    output logic [AXI_ADDR_W-1:0] base_o,
    output logic [          31:0] size_o,
    output logic [          31:0] wr_o,
    output logic [          31:0] rd_o,
    output logic                  enable_o,
    output logic                  stopped_o,
    output logic [           1:0] stop_resp_o,
    output logic                  clear_pending_o,
    output logic                  busy_o,
    output logic [          31:0] drops_o,
    output logic                  written_o,
    output logic                  error_o
);

  localparam int unsigned InflightW = 6;

  logic [AXI_ADDR_W-1:0] base_q;
  logic [          31:0] size_q;
  logic [          31:0] wr_q;
  logic [          31:0] rd_q;
  logic [          31:0] resv_q;
  logic                  enable_q;
  logic                  stopped_q;
  logic [           1:0] stop_resp_q;
  logic                  clear_pending_q;
  logic [ InflightW-1:0] inflight_q;
  logic [          31:0] drops_q;

  logic                  restart;
  logic                  resp_ok;
  logic                  resp_bad;
  logic                  retire;

  assign resp_ok  = resp_valid_i && resp_i == 2'b00;
  assign resp_bad = resp_valid_i && resp_i != 2'b00;
  assign retire   = resp_ok && resp_last_i && !stopped_q;
  assign restart  = clear_pending_q && inflight_q == '0;

  // free space and the next reservation, two stages from the pointers, in 8-byte words
  // because every offset is aligned
  localparam int unsigned WordW = 29;
  localparam int unsigned LowW = 15;
  localparam int unsigned HighW = WordW - LowW;
  localparam int unsigned LowSumW = LowW + 2;
  localparam int unsigned HighSumW = HighW + 2;
  localparam int unsigned CarryW = LowSumW - LowW;
  localparam logic [WordW-1:0] RecWords = WordW'(RecBytes / 8);

  // with the record added (s = resv + RecWords), the ring takes the record where
  //   resv < rd:  s < rd
  //   otherwise:  s < rd + size
  // and the next reservation is s - size where s >= size, else s.
  // every sum is split in a low and a high part; the first stage adds the parts apart and
  // keeps the carry of the low part, and the second stage resolves that carry, to keep each
  // stage's carry chain short
  logic [ LowW-1:0] resv_low;
  logic [ LowW-1:0] rd_low;
  logic [ LowW-1:0] size_low;
  logic [ LowW-1:0] rec_low;
  logic [HighW-1:0] resv_high;
  logic [HighW-1:0] rd_high;
  logic [HighW-1:0] size_high;
  logic [HighW-1:0] rec_high;

  assign {resv_high, resv_low} = resv_q[31:3];
  assign {rd_high, rd_low}     = rd_q[31:3];
  assign {size_high, size_low} = size_q[31:3];
  assign {rec_high, rec_low}   = RecWords;

  function automatic logic signed [LowSumW-1:0] low_sum(
      logic [LowW-1:0] plus_a, logic [LowW-1:0] plus_b, logic [LowW-1:0] minus_a,
      logic [LowW-1:0] minus_b);
    return $signed({2'b00, plus_a}) + $signed({2'b00, plus_b}) - $signed({2'b00, minus_a}) -
        $signed({2'b00, minus_b});
  endfunction

  function automatic logic signed [HighSumW-1:0] high_sum(
      logic [HighW-1:0] plus_a, logic [HighW-1:0] plus_b, logic [HighW-1:0] minus_a,
      logic [HighW-1:0] minus_b);
    return $signed({2'b00, plus_a}) + $signed({2'b00, plus_b}) - $signed({2'b00, minus_a}) -
        $signed({2'b00, minus_b});
  endfunction

  // stage 1, low parts
  logic signed [LowSumW-1:0] behind_low;
  logic signed [LowSumW-1:0] room_wrapped_low;
  logic signed [LowSumW-1:0] room_linear_low;
  logic signed [LowSumW-1:0] over_low;
  logic signed [LowSumW-1:0] ahead_low;

  assign behind_low       = low_sum(resv_low, '0, rd_low, '0);
  assign room_wrapped_low = low_sum(resv_low, rec_low, rd_low, '0);
  assign room_linear_low  = low_sum(resv_low, rec_low, rd_low, size_low);
  assign over_low         = low_sum(resv_low, rec_low, size_low, '0);
  assign ahead_low        = low_sum(resv_low, rec_low, '0, '0);

  logic signed [  CarryW-1:0] behind_carry_q;
  logic signed [  CarryW-1:0] room_wrapped_carry_q;
  logic signed [  CarryW-1:0] room_linear_carry_q;
  logic signed [  CarryW-1:0] over_carry_q;
  logic signed [  CarryW-1:0] ahead_carry_q;
  logic signed [HighSumW-1:0] behind_high_q;
  logic signed [HighSumW-1:0] room_wrapped_high_q;
  logic signed [HighSumW-1:0] room_linear_high_q;
  logic signed [HighSumW-1:0] over_high_q;
  logic        [   HighW-1:0] over_down_q;
  logic        [   HighW-1:0] over_even_q;
  logic        [   HighW-1:0] over_up_q;
  logic        [   HighW-1:0] ahead_even_q;
  logic        [   HighW-1:0] ahead_up_q;
  logic        [    LowW-1:0] over_rest_q;
  logic        [    LowW-1:0] ahead_rest_q;

  // stage 2, carries into the high parts; a sign is found by comparing the high part with
  // the few values that the carry can turn over, so it does not wait for the carry chain
  function automatic logic below_zero(logic signed [HighSumW-1:0] high,
                                      logic signed [CarryW-1:0] carry);
    unique case (carry)
      -2'sd2:  return high < 0 || high == 0 || high == 1;
      -2'sd1:  return high < 0 || high == 0;
      2'sd0:   return high < 0;
      default: return high < 0 && high != -1;
    endcase
  endfunction

  logic [HighW-1:0] over_value;
  logic [HighW-1:0] ahead_value;
  logic             behind;
  logic             wraps;
  logic             fits_wrapped;
  logic             fits_linear;

  assign behind       = below_zero(behind_high_q, behind_carry_q);
  assign wraps        = !below_zero(over_high_q, over_carry_q);
  assign fits_wrapped = below_zero(room_wrapped_high_q, room_wrapped_carry_q);
  assign fits_linear  = below_zero(room_linear_high_q, room_linear_carry_q);

  // the high part of a value is formed for every carry in the first stage and picked by
  // the carry here; an add after the carry would be merged with the pick of the result
  always_comb begin
    unique case (over_carry_q)
      -2'sd1:  over_value = over_down_q;
      2'sd0:   over_value = over_even_q;
      default: over_value = over_up_q;
    endcase
  end

  assign ahead_value = ahead_carry_q == 2'sd1 ? ahead_up_q : ahead_even_q;

  // the sign sums keep only their carries
  logic unused_bits;
  assign unused_bits = ^{behind_low[LowW-1:0], room_wrapped_low[LowW-1:0],
                         room_linear_low[LowW-1:0]};

  logic        fits_q;
  logic [31:0] next_resv_q;
  logic        changed;
  logic [ 1:0] changed_q;

  assign changed = admit_i || rd_we_i || size_we_i || restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      behind_carry_q       <= '0;
      room_wrapped_carry_q <= '0;
      room_linear_carry_q  <= '0;
      over_carry_q         <= '0;
      ahead_carry_q        <= '0;
      behind_high_q        <= '0;
      room_wrapped_high_q  <= '0;
      room_linear_high_q   <= '0;
      over_high_q          <= '0;
      over_down_q          <= '0;
      over_even_q          <= '0;
      over_up_q            <= '0;
      ahead_even_q         <= '0;
      ahead_up_q           <= '0;
      over_rest_q          <= '0;
      ahead_rest_q         <= '0;
      fits_q               <= 1'b0;
      next_resv_q          <= '0;
      changed_q            <= 2'b11;
    end else begin
      behind_carry_q <= behind_low[LowSumW-1:LowW];
      room_wrapped_carry_q <= room_wrapped_low[LowSumW-1:LowW];
      room_linear_carry_q <= room_linear_low[LowSumW-1:LowW];
      over_carry_q <= over_low[LowSumW-1:LowW];
      ahead_carry_q <= ahead_low[LowSumW-1:LowW];
      behind_high_q <= high_sum(resv_high, '0, rd_high, '0);
      room_wrapped_high_q <= high_sum(resv_high, rec_high, rd_high, '0);
      room_linear_high_q <= high_sum(resv_high, rec_high, rd_high, size_high);
      over_high_q <= high_sum(resv_high, rec_high, size_high, '0);
      over_down_q <= resv_high + rec_high - size_high - HighW'(1);
      over_even_q <= resv_high + rec_high - size_high;
      over_up_q <= resv_high + rec_high - size_high + HighW'(1);
      ahead_even_q <= resv_high + rec_high;
      ahead_up_q <= resv_high + rec_high + HighW'(1);
      over_rest_q <= over_low[LowW-1:0];
      ahead_rest_q <= ahead_low[LowW-1:0];
      fits_q <= behind ? fits_wrapped : fits_linear;
      next_resv_q <= {wraps ? over_value : ahead_value, wraps ? over_rest_q : ahead_rest_q, 3'b000};
      changed_q <= {changed_q[0], changed};
    end
  end

  // results of the stages trail any pointer change by two cycles
  assign admit_ok_o = changed_q == 2'b00;
  assign writable_o = enable_q && !stopped_q && fits_q;
  assign start_o    = resv_q;

  // pointers and configuration
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q          <= '0;
      size_q          <= '0;
      wr_q            <= '0;
      rd_q            <= '0;
      resv_q          <= '0;
      enable_q        <= 1'b0;
      stopped_q       <= 1'b0;
      stop_resp_q     <= 2'b00;
      clear_pending_q <= 1'b0;
    end else begin
      if (base_lo_we_i) begin
        base_q[31:0] <= {wdata_i[31:3], 3'b000};
      end
      if (base_hi_we_i) begin
        base_q[AXI_ADDR_W-1:32] <= wdata_i[AXI_ADDR_W-33:0];
      end
      if (size_we_i) begin
        size_q <= {wdata_i[31:3], 3'b000};
        wr_q   <= '0;
        rd_q   <= '0;
        resv_q <= '0;
      end
      if (rd_we_i) begin
        rd_q <= {wdata_i[31:3], 3'b000};
      end
      if (ctrl_we_i) begin
        enable_q <= wdata_i[0];
        if (wdata_i[1] && stopped_q) begin
          clear_pending_q <= 1'b1;
        end
      end
      if (admit_i) begin
        resv_q <= next_resv_q;
      end
      if (retire) begin
        wr_q <= resp_end_i;
      end
      if (resp_bad && !stopped_q) begin
        stopped_q   <= 1'b1;
        stop_resp_q <= resp_i;
      end
      if (restart) begin
        stopped_q       <= 1'b0;
        stop_resp_q     <= 2'b00;
        clear_pending_q <= 1'b0;
        resv_q          <= wr_q;
      end
    end
  end

  // records admitted and not yet answered or abandoned
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + InflightW'(admit_i) - InflightW'(abandon_i) -
          InflightW'(resp_valid_i && resp_last_i);
    end
  end

  // drop count, saturating
  logic [ 1:0] drop_step_q;
  logic [31:0] drops_sum;
  logic        drops_near_full_q;
  logic        drops_saturate;

  // a record in flight when its ring stops is lost too, so it counts as a drop
  logic        lost;

  assign lost = resp_valid_i && resp_last_i && (stopped_q || resp_bad);

  // the count takes its step a cycle late, so the response decode and the add are apart, and
  // the saturation is decided from a flag of the previous cycle rather than the carry out
  assign drops_sum = drops_q + 32'(drop_step_q);
  assign drops_saturate = drops_near_full_q && drops_q[1:0] > ~drop_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_step_q       <= '0;
      drops_near_full_q <= 1'b0;
      drops_q           <= '0;
    end else begin
      drop_step_q       <= drop_i + 2'(lost);
      drops_near_full_q <= drops_saturate || &drops_sum[31:2];
      drops_q           <= drops_saturate ? '1 : drops_sum;
    end
  end

  assign base_o          = base_q;
  assign size_o          = size_q;
  assign wr_o            = wr_q;
  assign rd_o            = rd_q;
  assign enable_o        = enable_q;
  assign stopped_o       = stopped_q;
  assign stop_resp_o     = stop_resp_q;
  assign clear_pending_o = clear_pending_q;
  assign busy_o          = inflight_q != '0;
  assign drops_o         = drops_q;
  assign written_o       = retire;
  assign error_o         = resp_bad && !stopped_q;

  // modulo by the ring size is fine in a check that is never built
`ifdef CSH_SVA_ON
  function automatic logic [32:0] used_after_admit(logic [31:0] resv, logic [31:0] rd,
                                                   logic [31:0] size);
    logic [33:0] total;
    total = 34'(resv) + 34'(size) - 34'(rd);
    return 33'(total % 34'(size)) + 33'(RecBytes);
  endfunction

  function automatic logic [32:0] distance(logic [31:0] from, logic [31:0] to, logic [31:0] size);
    logic [33:0] total;
    total = 34'(to) + 34'(size) - 34'(from);
    return 33'(total % 34'(size));
  endfunction
`endif

  `CSH_ASSERT(BehindCarry, behind_carry_q != 2'sd1, clk_i, rst_ni)
  `CSH_ASSERT(RoomCarry, room_wrapped_carry_q != -2'sd2, clk_i, rst_ni)
  `CSH_ASSERT(ValueCarries, over_carry_q != -2'sd2 && ahead_carry_q >= 0, clk_i, rst_ni)
  `CSH_ASSERT(AdmitOnlyWhenWritable, admit_i |-> admit_ok_o && writable_o, clk_i, rst_ni)
  `CSH_ASSERT(NoOverwriteOfUnread, admit_i |-> used_after_admit(resv_q, rd_q, size_q
                                   ) + 33'd8 <= 33'(size_q), clk_i, rst_ni)
  `CSH_ASSERT(RetireKeepsGap, retire |-> distance(rd_q, resp_end_i, size_q
                              ) + 33'd8 <= 33'(size_q) && distance(rd_q, resp_end_i, size_q
                              ) > distance(rd_q, wr_q, size_q), clk_i, rst_ni)
  `CSH_ASSERT(DropsNearFull, drops_near_full_q == &drops_q[31:2], clk_i, rst_ni)
  `CSH_ASSERT(AlignedOffsets, resv_q[2:0] == '0 && rd_q[2:0] == '0 && size_q[2:0] == '0, clk_i,
              rst_ni)
  `CSH_ASSERT(PointersInRing, size_q != '0 |-> wr_q < size_q && rd_q < size_q && resv_q < size_q,
              clk_i, rst_ni)
  `CSH_ASSERT_NEVER(InflightUnderflow,
                    inflight_q == '0 && !admit_i && (abandon_i || (resp_valid_i && resp_last_i)),
                    clk_i, rst_ni)
  `CSH_ASSERT_NEVER(InflightOverflow, inflight_q == '1 && admit_i, clk_i, rst_ni)
  `CSH_ASSERT_NEVER(ConfigWhileBusy,
                    (base_lo_we_i || base_hi_we_i || size_we_i) && (busy_o || enable_q), clk_i,
                    rst_ni)
  `CSH_ASSERT_NEVER(AdmitWhileStopped, admit_i && stopped_q, clk_i, rst_ni)

endmodule
