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
  localparam int unsigned Reserve = RecBytes + 8;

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

  // free space, two stages from the pointers, in 8-byte words because every offset is aligned
  localparam int unsigned WordW = 29;
  localparam int unsigned LowW = 10;
  localparam int unsigned MidW = 10;
  localparam int unsigned HighW = WordW - LowW - MidW;
  localparam logic [WordW:0] RecWords = (WordW + 1)'(RecBytes / 8);
  localparam logic [WordW+1:0] ReserveWords = (WordW + 2)'(Reserve / 8);

  // each upper segment is formed with and without a borrow and picked by the borrow below,
  // to keep the carry chain short
  function automatic logic [WordW:0] subtract(logic [WordW-1:0] a, logic [WordW-1:0] b);
    logic [ LowW:0] low;
    logic [ MidW:0] mid;
    logic [ MidW:0] mid_borrow;
    logic [HighW:0] high;
    logic [HighW:0] high_borrow;
    logic           mid_out;
    low         = {1'b0, a[LowW-1:0]} - {1'b0, b[LowW-1:0]};
    mid         = {1'b0, a[LowW+:MidW]} - {1'b0, b[LowW+:MidW]};
    mid_borrow  = {1'b0, a[LowW+:MidW]} + {1'b1, ~b[LowW+:MidW]};
    high        = {1'b0, a[WordW-1:LowW+MidW]} - {1'b0, b[WordW-1:LowW+MidW]};
    high_borrow = {1'b0, a[WordW-1:LowW+MidW]} + {1'b1, ~b[WordW-1:LowW+MidW]};
    mid_out     = low[LowW] ? mid_borrow[MidW] : mid[MidW];
    return {
      mid_out ? high_borrow : high,
      low[LowW] ? mid_borrow[MidW-1:0] : mid[MidW-1:0],
      low[LowW-1:0]
    };
  endfunction

  logic signed [  WordW:0] diff_q;
  logic signed [WordW+1:0] limit_q;
  logic        [  WordW:0] sum_q;
  logic                    fits_q;
  logic        [     31:0] next_resv_q;
  logic        [  WordW:0] wrapped;
  logic                    changed;
  logic        [      1:0] changed_q;

  assign changed = admit_i || rd_we_i || size_we_i || restart;
  assign wrapped = subtract(sum_q[WordW-1:0], size_q[31:3]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_q      <= '0;
      limit_q     <= '0;
      sum_q       <= '0;
      fits_q      <= 1'b0;
      next_resv_q <= '0;
      changed_q   <= 2'b11;
    end else begin
      diff_q  <= $signed(subtract(resv_q[31:3], rd_q[31:3]));
      limit_q <= $signed({2'b00, size_q[31:3]} - ReserveWords);
      sum_q   <= {1'b0, resv_q[31:3]} + RecWords;
      if (diff_q < 0) begin
        fits_q <= diff_q <= -$signed(ReserveWords[WordW:0]);
      end else begin
        fits_q <= (WordW + 2)'(diff_q) <= limit_q;
      end
      next_resv_q <= {
        wrapped[WordW] && !sum_q[WordW] ? sum_q[WordW-1:0] : wrapped[WordW-1:0], 3'b000
      };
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
