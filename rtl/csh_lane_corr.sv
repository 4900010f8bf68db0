`include "csh_assert.svh"

module csh_lane_corr
  import csh_pkg::*;
  import csh_corr_lane_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // stage 1 of the pass
    input logic     [TRIG_ADDR_W-1:0] phase_i,
    input sample3_t                   sample_i,

    // stage 3
    input logic acc_en_i,

    // stage 9, from the code generator
    input tap_val_t [TAPS-1:0] taps_i,

    // stage 9
    input slot_t acc_slot_i,

    // stage 11, write-back
    input  logic                 wb_valid_i,
    input  slot_t                wb_slot_i,
    input  logic                 wb_keep_i,
    output acc_pair_t [TAPS-1:0] sum_o
);

  typedef logic signed [WIPE_W-1:0] wipe_t;
  typedef logic signed [3:0] level_t;

  function automatic level_t level(logic [2:0] code);
    level_t magnitude;
    magnitude = level_t'({code[1:0], 1'b1});
    return code[2] ? -magnitude : magnitude;
  endfunction

  // The addend is a 9-bit product, so the upper half of a sum can only step by one. It is formed
  // beside the lower half and picked by that half's carry and the product's sign, which keeps
  // the add at 16 bits.
  localparam int unsigned AccHalf = ACC_W / 2;

  function automatic logic [ACC_W-1:0] add_product(logic [ACC_W-1:0] acc, wipe_t product);
    logic [  AccHalf:0] low;
    logic [AccHalf-1:0] high;
    logic               negative;
    negative = product[WIPE_W-1];
    low = {1'b0, acc[AccHalf-1:0]} + {1'b0, {(AccHalf - WIPE_W) {negative}}, product};
    high = acc[ACC_W-1:AccHalf];
    if (low[AccHalf] && !negative) begin
      high = high + AccHalf'(1);
    end else if (!low[AccHalf] && negative) begin
      high = high - AccHalf'(1);
    end
    return {high, low[AccHalf-1:0]};
  endfunction

  // table and sample levels
  logic signed [TRIG_W-1:0] cos_value;
  logic signed [TRIG_W-1:0] sin_value;

  csh_lane_carrier_table u_table (
      .phase_i(phase_i),
      .cos_o  (cos_value),
      .sin_o  (sin_value)
  );

  logic signed [TRIG_W-1:0] s2_cos_q;
  logic signed [TRIG_W-1:0] s2_sin_q;
  level_t                   s2_i_q;
  level_t                   s2_q_q;
  logic                     s2_use_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_cos_q <= '0;
      s2_sin_q <= '0;
      s2_i_q   <= '0;
      s2_q_q   <= '0;
      s2_use_q <= 1'b0;
    end else begin
      s2_cos_q <= cos_value;
      s2_sin_q <= sin_value;
      s2_i_q   <= level(sample_i.i);
      s2_q_q   <= level(sample_i.q);
      s2_use_q <= sample_i.valid && !sample_i.blanked;
    end
  end

  // products
  wipe_t s3_ic_q;
  wipe_t s3_qs_q;
  wipe_t s3_qc_q;
  wipe_t s3_is_q;
  logic  s3_use_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_ic_q  <= '0;
      s3_qs_q  <= '0;
      s3_qc_q  <= '0;
      s3_is_q  <= '0;
      s3_use_q <= 1'b0;
    end else begin
      s3_ic_q  <= wipe_t'(s2_i_q) * wipe_t'(s2_cos_q);
      s3_qs_q  <= wipe_t'(s2_q_q) * wipe_t'(s2_sin_q);
      s3_qc_q  <= wipe_t'(s2_q_q) * wipe_t'(s2_cos_q);
      s3_is_q  <= wipe_t'(s2_i_q) * wipe_t'(s2_sin_q);
      s3_use_q <= s2_use_q;
    end
  end

  // wipeoff
  wipe_t s4_iw_q;
  wipe_t s4_qw_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_iw_q <= '0;
      s4_qw_q <= '0;
    end else if (s3_use_q && acc_en_i) begin
      s4_iw_q <= s3_ic_q + s3_qs_q;
      s4_qw_q <= s3_qc_q - s3_is_q;
    end else begin
      s4_iw_q <= '0;
      s4_qw_q <= '0;
    end
  end

  // wiped-off sample, held until the taps arrive
  localparam int unsigned WipeStages = 5;

  typedef struct packed {
    wipe_t i;
    wipe_t q;
  } prod_t;

  prod_t [WipeStages-1:0] wipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wipe_q <= '0;
    end else begin
      wipe_q[0] <= '{i: s4_iw_q, q: s4_qw_q};
      for (int s = 1; s < WipeStages; s++) begin
        wipe_q[s] <= wipe_q[s-1];
      end
    end
  end

  // tap products
  prod_t            wipe;
  prod_t [TAPS-1:0] prod;
  prod_t [TAPS-1:0] prod_q;

  assign wipe = wipe_q[WipeStages-1];

  // taps of a pass that does not accumulate are never looked at
  logic [WipeStages:0] use_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_q <= '0;
    end else begin
      use_q <= {use_q[WipeStages-1:0], acc_en_i};
    end
  end

  for (genvar k = 0; k < TAPS; k++) begin : g_tap
    always_comb begin
      if (!use_q[WipeStages] || !taps_i[k].on) begin
        prod[k] = '0;
      end else if (taps_i[k].neg) begin
        prod[k] = '{i: -wipe.i, q: -wipe.q};
      end else begin
        prod[k] = wipe;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_q <= '0;
    end else begin
      prod_q <= prod;
    end
  end

  // accumulators
  logic [TAPS-1:0][ACC_W-1:0] acc_i_rd;
  logic [TAPS-1:0][ACC_W-1:0] acc_q_rd;
  logic [TAPS-1:0][ACC_W-1:0] acc_i_wr;
  logic [TAPS-1:0][ACC_W-1:0] acc_q_wr;

  for (genvar k = 0; k < TAPS; k++) begin : g_acc_wr
    assign acc_i_wr[k] = wb_keep_i ? sum_o[k].i : '0;
    assign acc_q_wr[k] = wb_keep_i ? sum_o[k].q : '0;
  end

  // The sums are read a stage ahead of the add, so that the read and the add each have a
  // cycle. The slot's last write-back was 12 cycles before the read.
  csh_regfile #(
      .Depth        (SLOTS),
      .Width        (TAPS * ACC_W),
      .ResetContents(1'b1)
  ) u_acc_i (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wb_valid_i),
      .waddr_i(wb_slot_i),
      .wdata_i(acc_i_wr),
      .raddr_i(acc_slot_i),
      .rdata_o(acc_i_rd)
  );

  csh_regfile #(
      .Depth        (SLOTS),
      .Width        (TAPS * ACC_W),
      .ResetContents(1'b1)
  ) u_acc_q (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wb_valid_i),
      .waddr_i(wb_slot_i),
      .wdata_i(acc_q_wr),
      .raddr_i(acc_slot_i),
      .rdata_o(acc_q_rd)
  );

  logic [TAPS-1:0][ACC_W-1:0] acc_i_rd_q;
  logic [TAPS-1:0][ACC_W-1:0] acc_q_rd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_i_rd_q <= '0;
      acc_q_rd_q <= '0;
    end else begin
      acc_i_rd_q <= acc_i_rd;
      acc_q_rd_q <= acc_q_rd;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_o <= '0;
    end else begin
      for (int k = 0; k < TAPS; k++) begin
        sum_o[k].i <= add_product(acc_i_rd_q[k], prod_q[k].i);
        sum_o[k].q <= add_product(acc_q_rd_q[k], prod_q[k].q);
      end
    end
  end

  `CSH_ASSERT(TapsKnown, use_q[WipeStages] |-> !$isunknown(taps_i), clk_i, rst_ni)
  `CSH_ASSERT(WipeoffInRange,
              s4_iw_q >= -210 && s4_iw_q <= 210 && s4_qw_q >= -210 && s4_qw_q <= 210, clk_i, rst_ni)

endmodule
