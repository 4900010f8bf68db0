`include "csh_assert.svh"

module csh_mit_blanker
  import csh_pkg::*;
  import csh_band_if_pkg::*;
  import csh_mit_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  slot_t                     slot_i,
    input  sample8_t                  sample_i,
    input  detect_cfg_t               cfg_i,
    input  logic                      floor_wr_i,
    input  logic        [FLOOR_W-1:0] floor_wdata_i,
    input  logic                      seed_valid_i,
    input  logic        [FLOOR_W-1:0] seed_i,
    output logic        [FLOOR_W-1:0] floor_o,
    output line_out_t                 line_o
);

  localparam slot_t ProductSlot = slot_t'(0);
  localparam slot_t TakeSlot = slot_t'(1);
  localparam slot_t DetectSlot = slot_t'(2);
  localparam slot_t DiffSlot = slot_t'(4);
  localparam slot_t FloorSlot = slot_t'(5);
  localparam int unsigned ProdW = FLOOR_W + MULT_W;
  localparam int unsigned DigitW = 2;
  localparam int unsigned Digits = MULT_W / DigitW;
  localparam int unsigned DigitProdW = FLOOR_W + DigitW;
  localparam int unsigned DiffW = ENV_W + FLOOR_FRAC_W + 2;

  typedef struct packed {
    logic valid;
    iq_t  iq;
  } line_entry_t;

  function automatic slot_t slot_before(slot_t slot);
    return slot == '0 ? slot_t'(SLOTS - 1) : slot - slot_t'(1);
  endfunction

  // slot strobes, registered from the slot before to keep the slot input off the datapath;
  // the round restarts at slot 0 after a reset, which sets the reset values
  logic product_slot_q;
  logic take_slot_q;
  logic detect_slot_q;
  logic diff_slot_q;
  logic floor_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_slot_q <= ProductSlot == '0;
      take_slot_q    <= TakeSlot == '0;
      detect_slot_q  <= DetectSlot == '0;
      diff_slot_q    <= DiffSlot == '0;
      floor_slot_q   <= FloorSlot == '0;
    end else begin
      product_slot_q <= slot_i == slot_before(ProductSlot);
      take_slot_q    <= slot_i == slot_before(TakeSlot);
      detect_slot_q  <= slot_i == slot_before(DetectSlot);
      diff_slot_q    <= slot_i == slot_before(DiffSlot);
      floor_slot_q   <= slot_i == slot_before(FloorSlot);
    end
  end

  // input side: envelope, full scale and threshold of the new sample
  logic     [FLOOR_W-1:0]                 floor_q;
  sample8_t                               in_q;
  logic     [  ENV_W-1:0]                 env_q;
  logic                                   full_q;
  logic     [  ProdW-1:0]                 threshold_q;
  logic     [ Digits-1:0][DigitProdW-1:0] product_q;
  logic     [  ProdW-1:0]                 threshold;
  logic     [        7:0]                 full_level_q;

  // threshold as partial products of the floor with 2-bit digits of MULT at slot 0, added at
  // slot 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q    <= '0;
      full_level_q <= '0;
    end else if (product_slot_q) begin
      for (int d = 0; d < Digits; d++) begin
        product_q[d] <= DigitProdW'(floor_q) * DigitProdW'(cfg_i.mult[DigitW*d+:DigitW]);
      end
      full_level_q <= cfg_i.full;
    end
  end

  assign threshold = (ProdW'(product_q[3]) << (3 * DigitW)) +
                     (ProdW'(product_q[2]) << (2 * DigitW)) +
                     (ProdW'(product_q[1]) << DigitW) + ProdW'(product_q[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q        <= '0;
      env_q       <= '0;
      full_q      <= 1'b0;
      threshold_q <= '0;
    end else if (take_slot_q) begin
      in_q <= sample_i;
      env_q <= envelope(sample_i.iq);
      full_q <= sample_i.valid && (magnitude(
          sample_i.iq.i
      ) >= full_level_q || magnitude(
          sample_i.iq.q
      ) >= full_level_q);
      threshold_q <= threshold;
    end
  end

  // detection and guard stretch
  logic                   detect;
  logic                   stretch_any;
  logic                   stretch_full;
  logic [GUARD_CNT_W-1:0] count_any_q;
  logic [GUARD_CNT_W-1:0] count_full_q;
  logic [GUARD_CNT_W-1:0] reload;
  logic [  MIT_DELAY-1:0] hist_any_q;
  logic [  MIT_DELAY-1:0] hist_full_q;
  logic [      PRE_W-1:0] tap;

  assign detect = in_q.valid && ((ProdW'(env_q) << (FLOOR_FRAC_W + 4)) > threshold_q || full_q);
  assign stretch_any = detect || count_any_q != '0;
  assign stretch_full = full_q || count_full_q != '0;
  assign reload = GUARD_CNT_W'(cfg_i.pre) + GUARD_CNT_W'(cfg_i.post);
  assign tap = PRE_W'(MIT_DELAY - 1) - cfg_i.pre;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_any_q  <= '0;
      count_full_q <= '0;
      hist_any_q   <= '0;
      hist_full_q  <= '0;
    end else if (detect_slot_q) begin
      if (detect) begin
        count_any_q <= reload;
      end else if (count_any_q != '0) begin
        count_any_q <= count_any_q - GUARD_CNT_W'(1);
      end
      if (full_q) begin
        count_full_q <= reload;
      end else if (count_full_q != '0) begin
        count_full_q <= count_full_q - GUARD_CNT_W'(1);
      end
      hist_any_q  <= {hist_any_q[MIT_DELAY-2:0], stretch_any};
      hist_full_q <= {hist_full_q[MIT_DELAY-2:0], stretch_full};
    end
  end

  // pre-guard delay line, read before the write of the same slot
  line_entry_t [MIT_DELAY-1:0] line_q;
  logic        [    PRE_W-1:0] ptr_q;
  line_out_t                   out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
      ptr_q  <= '0;
      out_q  <= '0;
    end else if (detect_slot_q) begin
      out_q.valid   <= line_q[ptr_q].valid;
      out_q.iq      <= line_q[ptr_q].iq;
      out_q.pulse   <= hist_any_q[tap];
      out_q.full    <= hist_full_q[tap];
      line_q[ptr_q] <= '{valid: in_q.valid, iq: in_q.iq};
      ptr_q         <= ptr_q + PRE_W'(1);
    end
  end

  assign line_o = out_q;

  // floor from the delayed samples outside pulses
  logic                      update_q;
  logic signed [  DiffW-1:0] step_q;
  logic signed [  DiffW-1:0] diff;
  logic        [FLOOR_W-1:0] floor_now;

  // a floor write landing in the step's slot is the floor that the update adds to
  assign floor_now = floor_wr_i ? floor_wdata_i : floor_q;
  assign diff = $signed(DiffW'(envelope(out_q.iq)) << FLOOR_FRAC_W) - $signed(DiffW'(floor_now));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q <= 1'b0;
      step_q   <= '0;
    end else if (diff_slot_q) begin
      update_q <= out_q.valid && !out_q.pulse;
      step_q   <= diff >>> cfg_i.floor_shift;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_q <= FLOOR_W'(16 << FLOOR_FRAC_W);
    end else if (floor_wr_i) begin
      floor_q <= floor_wdata_i;
    end else if (seed_valid_i) begin
      floor_q <= seed_i;
    end else if (floor_slot_q && update_q) begin
      floor_q <= FLOOR_W'($signed(DiffW'(floor_q)) + step_q);
    end
  end

  assign floor_o = floor_q;

  `CSH_ASSERT_STATIC(FourDigits, Digits == 4)
  `CSH_ASSERT(
      StrobesMatchSlot,
      {product_slot_q, take_slot_q, detect_slot_q, diff_slot_q, floor_slot_q} == {slot_i == ProductSlot, slot_i == TakeSlot, slot_i == DetectSlot, slot_i == DiffSlot, slot_i == FloorSlot},
      clk_i, rst_ni)
  `CSH_ASSERT(SeedLeavesUpdateAlone, seed_valid_i |-> slot_i >= slot_t'(6), clk_i, rst_ni)
  `CSH_ASSERT(FullTakenWithMult, take_slot_q |-> full_level_q == $past(cfg_i.full), clk_i, rst_ni)
  `CSH_ASSERT(StepFromFloorInPlace, floor_slot_q |-> floor_q == $past(floor_now), clk_i, rst_ni)
  `CSH_ASSERT(PointerAdvancesOncePerRound, slot_i != DetectSlot |=> $stable(ptr_q), clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(LineKnown, line_o, clk_i, rst_ni)

endmodule
