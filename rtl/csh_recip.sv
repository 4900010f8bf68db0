`include "csh_assert.svh"

module csh_recip
  import csh_loop_pkg::*;
(
    input  logic                    clk_i,
    input  logic        [MAG_W-1:0] early_i,
    input  logic        [MAG_W-1:0] late_i,
    output logic signed [ERR_W-1:0] ratio_o
);

  localparam int unsigned SumW = MAG_W;
  localparam int unsigned PosW = $clog2(SumW);
  localparam int unsigned MantW = 16;
  localparam int unsigned SeedBits = 6;
  localparam int unsigned ZeroDepth = RECIP_LAT - 2;

  // round(2^16 / (1 + (2k + 1) / 128))
  localparam logic [63:0][MantW-1:0] SeedTable = {
    16'd32897,
    16'd33157,
    16'd33421,
    16'd33689,
    16'd33962,
    16'd34239,
    16'd34521,
    16'd34808,
    16'd35099,
    16'd35395,
    16'd35696,
    16'd36003,
    16'd36314,
    16'd36631,
    16'd36954,
    16'd37283,
    16'd37617,
    16'd37958,
    16'd38304,
    16'd38657,
    16'd39017,
    16'd39383,
    16'd39756,
    16'd40137,
    16'd40525,
    16'd40920,
    16'd41323,
    16'd41734,
    16'd42154,
    16'd42582,
    16'd43019,
    16'd43464,
    16'd43919,
    16'd44384,
    16'd44859,
    16'd45344,
    16'd45839,
    16'd46346,
    16'd46864,
    16'd47393,
    16'd47935,
    16'd48489,
    16'd49056,
    16'd49637,
    16'd50231,
    16'd50840,
    16'd51464,
    16'd52103,
    16'd52759,
    16'd53431,
    16'd54120,
    16'd54828,
    16'd55554,
    16'd56299,
    16'd57065,
    16'd57852,
    16'd58662,
    16'd59494,
    16'd60350,
    16'd61231,
    16'd62138,
    16'd63072,
    16'd64035,
    16'd65028
  };

  // sum and difference
  logic        [SumW-1:0] sum_q;
  logic signed [SumW-1:0] diff_q;

  always_ff @(posedge clk_i) begin
    sum_q  <= early_i + late_i;
    diff_q <= $signed(early_i) - $signed(late_i);
  end

  // leading one of the sum
  logic        [PosW-1:0] lead;
  logic        [PosW-1:0] lead_q;
  logic                   zero_q  [ZeroDepth];
  logic        [SumW-1:0] sum2_q;
  logic signed [SumW-1:0] diff2_q;

  always_comb begin
    lead = '0;
    for (int b = 0; b < SumW; b++) begin
      if (sum_q[b]) begin
        lead = PosW'(b);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    lead_q    <= lead;
    zero_q[0] <= sum_q == '0;
    sum2_q    <= sum_q;
    diff2_q   <= diff_q;
    for (int i = 1; i < ZeroDepth; i++) begin
      zero_q[i] <= zero_q[i-1];
    end
  end

  // normalize both by the same shift
  logic        [PosW-1:0] shift;
  logic        [SumW-1:0] sum_norm_q;
  logic signed [  SumW:0] diff_norm_q;

  assign shift = PosW'(SumW - 1) - lead_q;

  always_ff @(posedge clk_i) begin
    sum_norm_q  <= sum2_q << shift;
    diff_norm_q <= (SumW + 1)'(diff2_q) <<< shift;
  end

  // seed, each operand of the products below registered twice and kept apart in synthesis, one
  // copy for each half of the other operand, to halve the load on every bit
  localparam int unsigned DiffWait = 2 * MUL_LAT + 1;

  logic        [MantW-1:0] mant;
  logic        [MantW-1:0] seed;
  logic signed [MantW-1:0] diff16;
  (* keep *)logic        [MantW-1:0] mant_q       [       2];
  (* keep *)logic        [MantW-1:0] seed_q       [       2];
  logic        [MantW-1:0] seed_wait_q;
  logic signed [MantW-1:0] diff16_q     [DiffWait];
  (* keep *)logic        [MantW-1:0] diff16_last_q[       2];

  assign mant   = sum_norm_q[SumW-1-:MantW];
  assign seed   = SeedTable[mant[MantW-2-:SeedBits]];
  assign diff16 = MantW'(diff_norm_q >>> (SumW + 1 - MantW));

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < 2; c++) begin
      mant_q[c]        <= mant;
      seed_q[c]        <= seed;
      diff16_last_q[c] <= diff16_q[DiffWait-1];
    end
    seed_wait_q <= seed;
    diff16_q[0] <= diff16;
    for (int i = 1; i < DiffWait; i++) begin
      diff16_q[i] <= diff16_q[i-1];
    end
  end

  // one newton step, y1 = y0 * (2 - m * y0)
  logic [2*MantW-1:0] prod;
  logic [  MantW-1:0] seed_wait;
  (* keep *)logic [  MantW-1:0] err16_q    [2];
  (* keep *)logic [  MantW-1:0] seed2_q    [2];
  logic [2*MantW-1:0] recip_full;
  logic [  MantW-1:0] recip;

  csh_loop_mul #(
      .AW    (MantW),
      .BW    (MantW),
      .Copies(2)
  ) u_prod (
      .clk_i (clk_i),
      .a_i   ({mant_q[1], mant_q[0]}),
      .b_i   ({seed_q[1], seed_q[0]}),
      .prod_o(prod)
  );

  csh_loop_delay #(
      .Width(MantW),
      .Depth(MUL_LAT)
  ) u_seed_wait (
      .clk_i (clk_i),
      .data_i(seed_wait_q),
      .data_o(seed_wait)
  );

  // top half of 2^32 - prod, which carries in from the low half only when that is zero
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < 2; c++) begin
      err16_q[c] <= ~prod[2*MantW-1-:MantW] + MantW'(prod[MantW-1:0] == '0);
      seed2_q[c] <= seed_wait;
    end
  end

  csh_loop_mul #(
      .AW    (MantW),
      .BW    (MantW),
      .Copies(2)
  ) u_recip (
      .clk_i (clk_i),
      .a_i   ({seed2_q[1], seed2_q[0]}),
      .b_i   ({err16_q[1], err16_q[0]}),
      .prod_o(recip_full)
  );

  assign recip = recip_full[15+:MantW];

  // quotient
  logic        [     31:0] quot;
  logic signed [     31:0] quot_shift;
  logic signed [ERR_W-1:0] ratio_q;

  csh_loop_mul #(
      .AW     (MantW),
      .BW     (MantW),
      .ASigned(1'b1),
      .BSigned(1'b0),
      .Copies (2)
  ) u_quot (
      .clk_i (clk_i),
      .a_i   ({diff16_last_q[1], diff16_last_q[0]}),
      .b_i   ({recip, recip}),
      .prod_o(quot)
  );

  assign quot_shift = $signed(quot) >>> 15;

  always_ff @(posedge clk_i) begin
    if (zero_q[ZeroDepth-1]) begin
      ratio_q <= '0;
    end else if (quot_shift > 32'sd32767) begin
      ratio_q <= 16'sh7fff;
    end else if (quot_shift < -32'sd32768) begin
      ratio_q <= 16'sh8000;
    end else begin
      ratio_q <= ERR_W'(quot_shift);
    end
  end

  assign ratio_o = ratio_q;

  logic unused_bits;
  assign unused_bits = ^{sum_norm_q[SumW-MantW-1:0], recip_full[31], recip_full[14:0]};

  `CSH_ASSERT_STATIC(SumWidth, SumW == 20)

endmodule
