`include "csh_assert.svh"

module csh_mit_notch
  import csh_pkg::*;
  import csh_band_if_pkg::*;
  import csh_mit_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  slot_t                                 slot_i,
    input  line_out_t                             line_i,
    input  logic                                  swap_i,
    input  mit_bank_t                             bank_i,
    output mit_mode_e                             mode_o,
    output logic        [NOTCHES-1:0][COEF_W-1:0] k_o,
    output line_out_t                             held_o,
    output mit_mode_e                             held_mode_o,
    output logic signed [ DATA_W-1:0]             y_i_o,
    output logic signed [ DATA_W-1:0]             y_q_o
);

  localparam int unsigned Items = 2 * NOTCHES;
  localparam int unsigned ItemW = $clog2(Items);
  localparam int unsigned NotchW = $clog2(NOTCHES);
  localparam int unsigned WideW = DATA_W + 4;
  localparam int unsigned HistW = DATA_W + 2;
  localparam int unsigned NibbleW = 4;
  localparam int unsigned Nibbles = DATA_W / NibbleW;
  localparam int unsigned PartW = COEF_W + NibbleW + 1;
  localparam int unsigned MultipleW = COEF_W + 3;
  localparam int unsigned PairShift = 2 * NibbleW;
  localparam int unsigned PairW = COEF_W + PairShift + 1;
  localparam int unsigned SumW = PairW + 2;
  localparam int unsigned RoundW = 15;
  localparam int unsigned SplitW = RoundW + 3;
  localparam int unsigned TopW = WideW - (SplitW - RoundW);
  localparam slot_t StartSlot = slot_t'(3);
  localparam slot_t LastYiSlot = slot_t'(11);
  localparam slot_t LastYqSlot = slot_t'(12);
  // a slot before the load cycles 3, 8, 13 and 19 (slot 5 of the next round)
  localparam slot_t [NOTCHES-1:0] LoadBefore = {slot_t'(4), slot_t'(12), slot_t'(7), slot_t'(2)};
  localparam logic [NOTCHES-1:0] LoadNextRound = 4'b1000;

  typedef logic signed [DATA_W-1:0] data_t;
  typedef logic signed [PartW-1:0] part_t;
  typedef logic signed [MultipleW-1:0] multiple_t;
  typedef logic signed [PairW-1:0] pair_t;
  typedef logic signed [SumW-1:0] sum_t;

  typedef struct packed {
    logic              valid;
    logic [NotchW-1:0] notch;
    logic              comp;
  } item_t;

  // a coefficient's multiples for the radix-4 digits of a nibble
  typedef struct packed {
    multiple_t one;
    multiple_t three;
    multiple_t minus;
  } multiples_t;

  // per-sample record that follows the cascade
  typedef struct packed {
    line_out_t line;
    mit_mode_e mode;
    logic      gate;
    data_t     x0_i;
    data_t     x0_q;
  } held_t;

  function automatic data_t saturate(logic signed [WideW-1:0] value);
    if (value > $signed(WideW'(2 ** (DATA_W - 1) - 1))) begin
      return data_t'(2 ** (DATA_W - 1) - 1);
    end
    if (value < -$signed(WideW'(2 ** (DATA_W - 1)))) begin
      return data_t'(-(2 ** (DATA_W - 1)));
    end
    return data_t'(value);
  endfunction

  function automatic logic signed [1:0] sign_of(data_t value);
    if (value == '0) begin
      return 2'sd0;
    end
    return value[DATA_W-1] ? -2'sd1 : 2'sd1;
  endfunction

  function automatic multiples_t multiples_of(logic signed [COEF_W:0] coef);
    multiples_t m;
    m.one   = MultipleW'(coef);
    m.three = MultipleW'(coef) + (MultipleW'(coef) <<< 1);
    m.minus = -MultipleW'(coef);
    return m;
  endfunction

  // a radix-4 digit times the coefficient; the top digit of a sample is signed
  function automatic multiple_t digit_product(multiples_t m, logic [1:0] digit, logic top);
    multiple_t product;
    unique case ({
      top, digit
    })
      3'b001, 3'b101: product = m.one;
      3'b010:         product = m.one <<< 1;
      3'b011:         product = m.three;
      3'b110:         product = m.minus <<< 1;
      3'b111:         product = m.minus;
      default:        product = '0;
    endcase
    return product;
  endfunction

  // products of a coefficient with the four nibbles of a sample, the top nibble signed
  function automatic part_t [Nibbles-1:0] nibble_products(multiples_t m, data_t value);
    part_t [Nibbles-1:0] parts;
    for (int n = 0; n < Nibbles; n++) begin
      parts[n] = (PartW'(digit_product(m, value[NibbleW*n+2+:2], n == Nibbles - 1)) <<< 2) +
          PartW'(digit_product(m, value[NibbleW*n+:2], 1'b0));
    end
    return parts;
  endfunction

  // item schedule: notches 0 to 3 take I in slots 4, 9, 14 and 20 and Q a cycle later,
  // modulo the round; decoded two cycles ahead so that the state is read a cycle early
  item_t             decode;
  item_t             read_item_q;
  logic  [Items-1:0] read_hot_q;
  item_t             issue_q;
  logic              at_start_q;

  always_comb begin
    decode = '0;
    unique case (slot_i)
      slot_t'(2):  decode = '{valid: 1'b1, notch: NotchW'(0), comp: 1'b0};
      slot_t'(3):  decode = '{valid: 1'b1, notch: NotchW'(0), comp: 1'b1};
      slot_t'(7):  decode = '{valid: 1'b1, notch: NotchW'(1), comp: 1'b0};
      slot_t'(8):  decode = '{valid: 1'b1, notch: NotchW'(1), comp: 1'b1};
      slot_t'(12): decode = '{valid: 1'b1, notch: NotchW'(2), comp: 1'b0};
      slot_t'(13): decode = '{valid: 1'b1, notch: NotchW'(2), comp: 1'b1};
      slot_t'(4):  decode = '{valid: 1'b1, notch: NotchW'(3), comp: 1'b0};
      slot_t'(5):  decode = '{valid: 1'b1, notch: NotchW'(3), comp: 1'b1};
      default:     decode = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_item_q <= '0;
      read_hot_q  <= '0;
      issue_q     <= '0;
      at_start_q  <= 1'b0;
    end else begin
      read_item_q <= decode;
      for (int i = 0; i < Items; i++) begin
        read_hot_q[i] <= decode.valid && {decode.notch, decode.comp} == ItemW'(i);
      end
      issue_q    <= read_item_q;
      at_start_q <= slot_i == StartSlot - slot_t'(1);
    end
  end

  // live set: mode, per-notch controls and coefficients
  mit_mode_e                           mode_q;
  logic      [NOTCHES-1:0]             en_q;
  logic      [NOTCHES-1:0]             adapt_q;
  logic      [NOTCHES-1:0][STEP_W-1:0] step_q;
  logic      [NOTCHES-1:0][COEF_W-1:0] g_q;
  logic      [NOTCHES-1:0][COEF_W-1:0] k_q;
  logic      [NOTCHES-1:0]             load_d;
  logic      [NOTCHES-1:0]             load_q;
  logic      [NOTCHES-1:0]             load_now;
  logic                                swap_carried_q;
  mit_mode_e                           mode_now;

  assign mode_now = swap_i && at_start_q ? bank_i.ctrl.mode : mode_q;

  // sample record: held from slot 4 for notches 0 to 2, held2 from slot 4 of the next round
  // for notch 3 and the output
  held_t held_q;
  held_t held2_q;
  data_t x0_i;
  data_t x0_q;
  logic  zero_in;
  logic  gate;

  assign zero_in = !line_i.valid || (mode_now == MitHybrid && line_i.full);
  assign x0_i = zero_in ? '0 : data_t'($signed(line_i.iq.i)) <<< DATA_FRAC_W;
  assign x0_q = zero_in ? '0 : data_t'($signed(line_i.iq.q)) <<< DATA_FRAC_W;
  assign gate = line_i.valid && (mode_now == MitNotch ||
                                 (mode_now == MitHybrid && line_i.pulse && !line_i.full));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= '0;
      held2_q <= '0;
    end else if (at_start_q) begin
      held_q  <= '{line: line_i, mode: mode_now, gate: gate, x0_i: x0_i, x0_q: x0_q};
      held2_q <= held_q;
    end
  end

  // section state of each item
  data_t [ Items-1:0] x1_q;
  data_t [ Items-1:0] x2_q;
  data_t [ Items-1:0] y1_q;
  data_t [ Items-1:0] y2_q;

  // stage 0: the item's state and centre coefficient, a cycle before its input. The I item
  // reads K in the cycle of its swap load, so the loaded value is taken from the standby bank,
  // picked a cycle earlier still; the bank never changes while a swap is pending.
  logic  [COEF_W-1:0] standby_k_q;
  logic               standby_load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      standby_k_q    <= '0;
      standby_load_q <= 1'b0;
    end else begin
      standby_k_q    <= bank_i.notch[decode.notch].k;
      standby_load_q <= bank_i.ctrl.load[decode.notch] && |load_d;
    end
  end

  logic                     k_loading;
  logic        [COEF_W-1:0] read_k;
  multiples_t               s0_centre_q;
  logic signed [ HistW-1:0] s0_hist_q;
  data_t                    s0_diff_q;
  data_t                    s0_y2_q;

  data_t                    read_x1;
  data_t                    read_x2;
  data_t                    read_y1;
  data_t                    read_y2;

  always_comb begin
    read_x1 = '0;
    read_x2 = '0;
    read_y1 = '0;
    read_y2 = '0;
    for (int i = 0; i < Items; i++) begin
      read_x1 = read_x1 | (x1_q[i] & {DATA_W{read_hot_q[i]}});
      read_x2 = read_x2 | (x2_q[i] & {DATA_W{read_hot_q[i]}});
      read_y1 = read_y1 | (y1_q[i] & {DATA_W{read_hot_q[i]}});
      read_y2 = read_y2 | (y2_q[i] & {DATA_W{read_hot_q[i]}});
    end
  end

  assign k_loading = swap_i && standby_load_q;
  assign read_k = k_loading ? standby_k_q : k_q[read_item_q.notch];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_centre_q <= '0;
      s0_hist_q <= '0;
      s0_diff_q <= '0;
      s0_y2_q <= '0;
    end else begin
      s0_centre_q <= multiples_of($signed({read_k[COEF_W-1], read_k}));
      s0_hist_q <= HistW'(read_x2) - (HistW'(read_y2) <<< 1);
      s0_diff_q <= saturate(WideW'(read_x1) - WideW'(read_y1));
      s0_y2_q <= read_y2;
    end
  end

  // stage 1: input sum of the section and the centre partial products
  data_t                     s5_y_q;
  data_t                     xin_q;

  item_t                     s1_item_q;
  data_t                     s1_sum_q;
  data_t                     s1_x_q;
  multiples_t                s1_gain_q;
  logic signed [        1:0] s1_sign_q;
  part_t       [Nibbles-1:0] s1_centre_q;
  data_t                     s1_y2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_item_q   <= '0;
      s1_sum_q    <= '0;
      s1_x_q      <= '0;
      s1_gain_q   <= '0;
      s1_sign_q   <= '0;
      s1_centre_q <= '0;
      s1_y2_q     <= '0;
    end else begin
      s1_item_q   <= issue_q;
      s1_sum_q    <= saturate(WideW'(xin_q) + WideW'(s0_hist_q));
      s1_x_q      <= xin_q;
      s1_gain_q   <= multiples_of($signed({1'b0, g_q[issue_q.notch]}));
      s1_sign_q   <= sign_of(s0_diff_q);
      s1_centre_q <= nibble_products(s0_centre_q, s0_diff_q);
      s1_y2_q     <= s0_y2_q;
    end
  end

  // stage 2: gain partial products; centre pairs, the high one with y2 folded in
  item_t                     s2_item_q;
  part_t       [Nibbles-1:0] s2_gain_q;
  pair_t                     s2_centre_low_q;
  pair_t                     s2_centre_high_q;
  data_t                     s2_x_q;
  logic signed [        1:0] s2_sign_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_item_q        <= '0;
      s2_gain_q        <= '0;
      s2_centre_low_q  <= '0;
      s2_centre_high_q <= '0;
      s2_x_q           <= '0;
      s2_sign_q        <= '0;
    end else begin
      s2_item_q <= s1_item_q;
      s2_gain_q <= nibble_products(s1_gain_q, s1_sum_q);
      s2_centre_low_q <= PairW'(s1_centre_q[0]) + (PairW'(s1_centre_q[1]) <<< NibbleW);
      s2_centre_high_q <= PairW'(s1_centre_q[2]) + (PairW'(s1_centre_q[3]) <<< NibbleW) +
                          (PairW'(s1_y2_q) <<< (RoundW - 1 - PairShift));
      s2_x_q <= s1_x_q;
      s2_sign_q <= s1_sign_q;
    end
  end

  // stage 3: the byte-aligned halves of G*s1 + 2*K*s2 + y2*2^15, with the rounding bit
  item_t             s3_item_q;
  sum_t              s3_low_q;
  sum_t              s3_high_q;
  data_t             s3_x_q;
  logic signed [1:0] s3_sign_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_item_q <= '0;
      s3_low_q  <= '0;
      s3_high_q <= '0;
      s3_x_q    <= '0;
      s3_sign_q <= '0;
    end else begin
      s3_item_q <= s2_item_q;
      s3_low_q <= SumW'(s2_gain_q[0]) + (SumW'(s2_gain_q[1]) <<< NibbleW) +
                  (SumW'(s2_centre_low_q) <<< 1) + SumW'(2 ** (RoundW - 1));
      s3_high_q <= SumW'(s2_gain_q[2]) + (SumW'(s2_gain_q[3]) <<< NibbleW) +
                   (SumW'(s2_centre_high_q) <<< 1);
      s3_x_q <= s2_x_q;
      s3_sign_q <= s2_sign_q;
    end
  end

  // stage 4: the low bits of the sum and their carry; the enable and the state write of the
  // item are decoded here to keep them off the last stage
  logic        [         SplitW:0] split_low;
  item_t                           s4_item_q;
  logic                            s4_carry_q;
  logic        [SplitW-RoundW-1:0] s4_low_q;
  logic signed [         TopW-1:0] s4_top_high_q;
  logic signed [  SumW-SplitW-1:0] s4_top_low_q;
  data_t                           s4_x_q;
  logic signed [              1:0] s4_sign_q;
  logic                            s4_en_q;
  logic        [        Items-1:0] s4_write_q;

  assign split_low = {1'b0, s3_low_q[SplitW-1:0]} +
                     {1'b0, s3_high_q[SplitW-PairShift-1:0], PairShift'(0)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_item_q     <= '0;
      s4_carry_q    <= 1'b0;
      s4_low_q      <= '0;
      s4_top_high_q <= '0;
      s4_top_low_q  <= '0;
      s4_x_q        <= '0;
      s4_sign_q     <= '0;
      s4_en_q       <= 1'b0;
      s4_write_q    <= '0;
    end else begin
      s4_item_q     <= s3_item_q;
      s4_carry_q    <= split_low[SplitW];
      s4_low_q      <= split_low[SplitW-1:RoundW];
      s4_top_high_q <= s3_high_q[SumW-1:SplitW-PairShift];
      s4_top_low_q  <= s3_low_q[SumW-1:SplitW];
      s4_x_q        <= s3_x_q;
      s4_sign_q     <= s3_sign_q;
      s4_en_q       <= en_q[s3_item_q.notch];
      for (int i = 0; i < Items; i++) begin
        s4_write_q[i] <= s3_item_q.valid && {s3_item_q.notch, s3_item_q.comp} == ItemW'(i);
      end
    end
  end

  // stage 5: the high bits, saturation and the section's state
  logic signed [TopW-1:0] top;
  data_t                  y;
  data_t                  out;
  item_t                  s5_item_q;
  logic signed [     1:0] s5_product_q;

  assign top = s4_top_high_q + TopW'(s4_top_low_q) + TopW'(s4_carry_q);
  assign y   = saturate({top, s4_low_q});
  assign out = s4_en_q ? y : s4_x_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x1_q         <= '0;
      x2_q         <= '0;
      y1_q         <= '0;
      y2_q         <= '0;
      s5_y_q       <= '0;
      s5_item_q    <= '0;
      s5_product_q <= '0;
    end else begin
      s5_item_q <= s4_item_q;
      if (s4_item_q.valid) begin
        s5_y_q       <= out;
        s5_product_q <= 2'(sign_of(y) * s4_sign_q);
      end
      for (int i = 0; i < Items; i++) begin
        if (s4_write_q[i]) begin
          x1_q[i] <= s4_x_q;
          x2_q[i] <= x1_q[i];
          y1_q[i] <= out;
          y2_q[i] <= y1_q[i];
        end
      end
    end
  end

  // input of the next item, registered with its state: the held sample for notch 0, else the
  // cascade output as it will stand when the item issues. Notch 3 starts its I item a cycle
  // after notch 2's Q output, so it takes notch 2's I output, which s5_y_q still holds.
  data_t y_next;

  assign y_next = s4_item_q.valid ? out : s5_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xin_q <= '0;
    end else if (read_item_q.notch == NotchW'(0)) begin
      xin_q <= read_item_q.comp ? held_q.x0_q : x0_i;
    end else if (read_item_q.notch == NotchW'(NOTCHES - 1) && !read_item_q.comp) begin
      xin_q <= s5_y_q;
    end else begin
      xin_q <= y_next;
    end
  end

  // cascade output of the sample that left notch 3
  data_t y_i_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      y_i_q <= '0;
    end else if (slot_i == LastYiSlot) begin
      y_i_q <= s5_y_q;
    end
  end

  // gradient step after both components of a notch, sign of y times sign of x1 - y1; the
  // step and the notch's K are taken in one cycle and the sum applied in the next
  logic signed [       1:0] product_i_q;
  logic signed [       2:0] increment;
  logic                     adapt_now;
  logic        [NotchW-1:0] adapt_notch;
  logic                     step_valid_q;
  logic        [NotchW-1:0] step_notch_q;
  logic signed [COEF_W+2:0] step_value_q;
  logic signed [COEF_W-1:0] step_k_q;
  logic signed [COEF_W+2:0] k_next;

  assign adapt_notch = s5_item_q.notch;
  assign increment = 3'(product_i_q) + 3'(s5_product_q);
  assign adapt_now = s5_item_q.valid && s5_item_q.comp && en_q[adapt_notch] &&
                     adapt_q[adapt_notch] &&
                     (adapt_notch >= NotchW'(2) ? held2_q.gate : held_q.gate);
  assign k_next = (COEF_W + 3)'(step_k_q) - step_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_i_q  <= '0;
      step_valid_q <= 1'b0;
      step_notch_q <= '0;
      step_value_q <= '0;
      step_k_q     <= '0;
    end else begin
      if (s5_item_q.valid && !s5_item_q.comp) begin
        product_i_q <= s5_product_q;
      end
      step_valid_q <= adapt_now;
      step_notch_q <= adapt_notch;
      step_value_q <= (COEF_W + 3)'(increment) <<< step_q[adapt_notch];
      step_k_q     <= k_q[adapt_notch];
    end
  end

  // swap loads: each notch takes the new set in the cycle before its I item. The swap is high
  // from slot 3 of the round of its decision to slot 6 of the next, which covers the load slots
  // of notches 0 and 3 in both rounds, so swap_carried_q picks the round for each notch. It
  // changes only at the end of slot 13, so it can be taken a cycle ahead of the load.
  always_comb begin
    for (int j = 0; j < NOTCHES; j++) begin
      load_d[j] = slot_i == LoadBefore[j] && LoadNextRound[j] == swap_carried_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q         <= '0;
      swap_carried_q <= 1'b0;
    end else begin
      load_q <= load_d;
      if (slot_i == slot_t'(SLOTS - 1)) begin
        swap_carried_q <= swap_i;
      end
    end
  end

  assign load_now = swap_i ? load_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q  <= MitBypass;
      en_q    <= BANK_CTRL_RESET.en;
      adapt_q <= BANK_CTRL_RESET.adapt;
      step_q  <= {NOTCHES{BANK_CTRL_RESET.step}};
      g_q     <= {NOTCHES{NOTCH_G_RESET}};
      k_q     <= '0;
    end else begin
      if (swap_i && at_start_q) begin
        mode_q <= bank_i.ctrl.mode;
      end
      for (int j = 0; j < NOTCHES; j++) begin
        if (load_now[j]) begin
          en_q[j]    <= bank_i.ctrl.en[j];
          adapt_q[j] <= bank_i.ctrl.adapt[j];
          step_q[j]  <= bank_i.ctrl.step;
          g_q[j]     <= bank_i.notch[j].g;
          if (bank_i.ctrl.load[j]) begin
            k_q[j] <= bank_i.notch[j].k;
          end
        end else if (step_valid_q && step_notch_q == NotchW'(j)) begin
          if (k_next > (COEF_W + 3)'(2 ** (COEF_W - 1) - 1)) begin
            k_q[j] <= COEF_W'(2 ** (COEF_W - 1) - 1);
          end else if (k_next < -(COEF_W + 3)'(2 ** (COEF_W - 1))) begin
            k_q[j] <= COEF_W'(2 ** (COEF_W - 1));
          end else begin
            k_q[j] <= COEF_W'(k_next);
          end
        end
      end
    end
  end

  // the second record is read for its line, mode and gate only; the low bits of the split
  // sum only carry into the rounding
  logic unused_bits;
  assign unused_bits = ^{held2_q.x0_i, held2_q.x0_q, split_low[RoundW-1:0]};

  assign mode_o      = mode_q;
  assign k_o         = k_q;
  assign held_o      = held2_q.line;
  assign held_mode_o = held2_q.mode;
  assign y_i_o       = y_i_q;
  assign y_q_o       = s5_y_q;

  `CSH_ASSERT(
      LastItemAtSlot12,
      slot_i == LastYqSlot |-> s5_item_q.valid && s5_item_q.comp && s5_item_q.notch == NotchW'(NOTCHES - 1),
      clk_i, rst_ni)
  `CSH_ASSERT(LoadNeverMeetsAdapt, step_valid_q |-> !load_now[step_notch_q], clk_i, rst_ni)
  `CSH_ASSERT(StandbyKOnLoad,
              k_loading |-> read_item_q.valid && !read_item_q.comp && load_now[read_item_q.notch],
              clk_i, rst_ni)
  `CSH_ASSERT(SwapHeldThroughLoads, swap_i && slot_i == StartSlot |=> swap_i, clk_i, rst_ni)
  `CSH_ASSERT(
      HeldWithFirstInput,
      read_item_q.valid && read_item_q.notch == NotchW'(0) && !read_item_q.comp |-> at_start_q,
      clk_i, rst_ni)
  `CSH_ASSERT(IssueSeesLoadedK, issue_q.valid |-> s0_centre_q.one == MultipleW'($signed
                                (k_q[issue_q.notch])), clk_i, rst_ni)
  `CSH_ASSERT(StandbyHeldForLoad, swap_i |-> $stable(bank_i), clk_i, rst_ni)
  `CSH_ASSERT(ReadOneHot, $onehot0(read_hot_q), clk_i, rst_ni)
  `CSH_ASSERT(StepSeesSettledK, step_valid_q |-> step_k_q == k_q[step_notch_q], clk_i, rst_ni)

`ifdef CSH_SVA_ON
  // every swap loads each notch once, in cascade order
  logic [NOTCHES-1:0] sva_loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_loaded_q <= '0;
    end else begin
      sva_loaded_q <= swap_i ? sva_loaded_q | load_now : '0;
    end
  end

  `CSH_ASSERT(LoadsInCascadeOrder,
              load_now == '0 || load_now == (((sva_loaded_q << 1) | NOTCHES'(1)) & ~sva_loaded_q),
              clk_i, rst_ni)
  `CSH_ASSERT(SwapLoadsEveryNotch, $fell(swap_i) |-> &sva_loaded_q, clk_i, rst_ni)
`endif

endmodule
