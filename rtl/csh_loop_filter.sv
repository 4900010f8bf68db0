`include "csh_assert.svh"

module csh_loop_filter
  import csh_pkg::*;
  import csh_loop_pkg::*;
(
    input  logic                    clk_i,
    input  logic signed [ERR_W-1:0] phase_err_i,
    input  logic signed [ERR_W-1:0] freq_err_i,
    input  logic signed [ERR_W-1:0] code_err_i,
    input  logic                    run_i,
    input  carr_mode_e              carr_mode_i,
    input  logic                    code_en_i,
    input  logic                    prev_valid_i,
    input  logic                    slew_i,
    input  logic                    reseed_i,
    input  coef_set_t               coef_i,
    input  logic signed [INT_W-1:0] acc_a_i,
    input  logic signed [INT_W-1:0] acc_f_i,
    input  logic signed [INT_W-1:0] acc_c_i,
    input  logic        [NCO_W-1:0] carr_freq_i,
    input  logic signed [     31:0] code_seed_i,
    input  logic        [NCO_W-1:0] nominal_i,
    input  logic        [AID_W-1:0] aid_scale_i,
    output logic signed [INT_W-1:0] acc_a_o,
    output logic signed [INT_W-1:0] acc_f_o,
    output logic signed [INT_W-1:0] acc_c_o,
    output logic        [NCO_W-1:0] carr_freq_o,
    output logic        [NCO_W-1:0] code_freq_o
);

  localparam int unsigned FracW = INT_W - NCO_W;
  localparam int unsigned AddsDone = TERM_LAT + 3 * ADD_LAT;
  localparam int unsigned CodeLat = AddsDone + AID_LAT;
  localparam int unsigned CodeW = NCO_W + 3;

  // term selection and integrator seeds
  logic                                      run_carr;
  logic                                      run_code;
  logic                                      phase_on;
  logic                                      freq_on;
  logic                                      run_carr_q   [AddsDone];
  logic        [COEFS-1:0][COEF_SHIFT_W-1:0] coef_shift_q;
  logic signed [INT_W-1:0]                   acc_a_q;
  logic signed [INT_W-1:0]                   acc_f_q;
  logic signed [INT_W-1:0]                   acc_c_q;

  assign run_carr = run_i && carr_mode_i != CarrOpen;
  assign run_code = run_i && code_en_i && !slew_i;
  assign phase_on = carr_mode_i == CarrPll || carr_mode_i == CarrFllPll;
  assign freq_on  = (carr_mode_i == CarrFllPll || carr_mode_i == CarrFll) && prev_valid_i;

  // Each product takes two copies of its error and of its mantissa, one per half of the other
  // operand, kept apart in synthesis, so that every bit loads a single partial product.
  (* keep *) logic [1:0][ERR_W-1:0] err_q[COEFS];
  (* keep *) logic [1:0][COEF_MANT_W-1:0] mant_q[COEFS];

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < COEFS; j++) begin
      for (int c = 0; c < 2; c++) begin
        if (j == CoefKf1 || j == CoefKf2) begin
          err_q[j][c] <= run_carr && freq_on ? freq_err_i : '0;
        end else if (j == CoefKc1 || j == CoefKc2) begin
          err_q[j][c] <= run_code ? code_err_i : '0;
        end else begin
          err_q[j][c] <= run_carr && phase_on ? phase_err_i : '0;
        end
        mant_q[j][c] <= coef_i[j].mant;
      end
    end
    run_carr_q[0] <= run_carr;
    for (int i = 1; i < AddsDone; i++) begin
      run_carr_q[i] <= run_carr_q[i-1];
    end
    for (int k = 0; k < COEFS; k++) begin
      coef_shift_q[k] <= coef_i[k].shift;
    end
    acc_a_q <= reseed_i ? '0 : acc_a_i;
    acc_f_q <= reseed_i ? {carr_freq_i, FracW'(0)} : acc_f_i;
    acc_c_q <= reseed_i ? {code_seed_i, FracW'(0)} : acc_c_i;
  end

  // products, each from partial products over two cycles
  logic [COEFS-1:0][      TERM_W-1:0] prod;
  logic [COEFS-1:0][COEF_SHIFT_W-1:0] shift_q[MUL_LAT];

  for (genvar j = 0; j < COEFS; j++) begin : g_prod
    csh_loop_mul #(
        .AW     (ERR_W),
        .BW     (COEF_MANT_W),
        .ASigned(1'b1),
        .BSigned(1'b0),
        .Copies (2)
    ) u_mul (
        .clk_i (clk_i),
        .a_i   (err_q[j]),
        .b_i   (mant_q[j]),
        .prod_o(prod[j])
    );
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < COEFS; j++) begin
      shift_q[0][j] <= coef_shift_q[j];
    end
    for (int i = 1; i < MUL_LAT; i++) begin
      shift_q[i] <= shift_q[i-1];
    end
  end

  // terms
  logic signed [COEFS-1:0][TERM_W-1:0] term_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < COEFS; j++) begin
      term_q[j] <= $signed(prod[j]) >>> shift_q[MUL_LAT-1][j];
    end
  end

  // integrators wait for their terms
  logic signed [INT_W-1:0] acc_a_wait;
  logic signed [INT_W-1:0] acc_f_wait;
  logic signed [INT_W-1:0] acc_c_wait;

  csh_loop_delay #(
      .Width(3 * INT_W),
      .Depth(TERM_LAT - 1)
  ) u_acc_wait (
      .clk_i (clk_i),
      .data_i({acc_a_q, acc_f_q, acc_c_q}),
      .data_o({acc_a_wait, acc_f_wait, acc_c_wait})
  );

  // both terms of an integrator go in with it, in one three-input add
  logic signed [INT_W-1:0] acc_a_new;
  logic signed [INT_W-1:0] acc_f_part;
  logic signed [INT_W-1:0] acc_c_new;

  csh_loop_add48 u_add_a (
      .clk_i(clk_i),
      .a_i  (acc_a_wait),
      .b_i  (INT_W'($signed(term_q[CoefK3]))),
      .c_i  (INT_W'($signed(term_q[CoefKf2]))),
      .sum_o(acc_a_new)
  );

  csh_loop_add48 u_add_f (
      .clk_i(clk_i),
      .a_i  (acc_f_wait),
      .b_i  (INT_W'($signed(term_q[CoefK2]))),
      .c_i  (INT_W'($signed(term_q[CoefKf1]))),
      .sum_o(acc_f_part)
  );

  csh_loop_add48 u_add_c (
      .clk_i(clk_i),
      .a_i  (acc_c_wait),
      .b_i  (INT_W'($signed(term_q[CoefKc2]))),
      .c_i  ('0),
      .sum_o(acc_c_new)
  );

  // proportional terms wait for the integrators
  logic signed [TERM_W-1:0] prop_carr;
  logic signed [TERM_W-1:0] prop_code;

  csh_loop_delay #(
      .Width(TERM_W),
      .Depth(2 * ADD_LAT)
  ) u_prop_carr (
      .clk_i (clk_i),
      .data_i(term_q[CoefK1]),
      .data_o(prop_carr)
  );

  csh_loop_delay #(
      .Width(TERM_W),
      .Depth(ADD_LAT)
  ) u_prop_code (
      .clk_i (clk_i),
      .data_i(term_q[CoefKc1]),
      .data_o(prop_code)
  );

  // the rate integrator feeds the frequency integrator only while the carrier loop runs
  logic signed [INT_W-1:0] acc_f_new;
  logic signed [INT_W-1:0] code_sum;
  logic signed [INT_W-1:0] acc_a_gated;

  assign acc_a_gated = run_carr_q[TERM_LAT+ADD_LAT-1] ? acc_a_new : '0;

  csh_loop_add48 u_add_f2 (
      .clk_i(clk_i),
      .a_i  (acc_f_part),
      .b_i  (acc_a_gated),
      .c_i  ('0),
      .sum_o(acc_f_new)
  );

  csh_loop_add48 u_add_code (
      .clk_i(clk_i),
      .a_i  (acc_c_new),
      .b_i  (INT_W'(prop_code)),
      .c_i  ('0),
      .sum_o(code_sum)
  );

  logic signed [INT_W-1:0] carr_sum;

  csh_loop_add48 u_add_carr (
      .clk_i(clk_i),
      .a_i  (acc_f_new),
      .b_i  (INT_W'(prop_carr)),
      .c_i  ('0),
      .sum_o(carr_sum)
  );

  // carrier aiding of the code loop
  logic [NCO_W-1:0] carr_freq_seen[AddsDone];
  logic [NCO_W-1:0] carr_word;
  logic [NCO_W-1:0] aided_freq;
  logic signed [31:0] aid;

  always_ff @(posedge clk_i) begin
    carr_freq_seen[0] <= carr_freq_i;
    for (int i = 1; i < AddsDone; i++) begin
      carr_freq_seen[i] <= carr_freq_seen[i-1];
    end
  end

  assign carr_word  = carr_sum[INT_W-1-:NCO_W];
  assign aided_freq = run_carr_q[AddsDone-1] ? carr_word : carr_freq_seen[AddsDone-1];

  logic [AID_W-1:0] aid_scale_q[AddsDone];
  logic [NCO_W-1:0] nominal_q  [ CodeLat];

  always_ff @(posedge clk_i) begin
    aid_scale_q[0] <= aid_scale_i;
    nominal_q[0]   <= nominal_i;
    for (int i = 1; i < AddsDone; i++) begin
      aid_scale_q[i] <= aid_scale_q[i-1];
    end
    for (int i = 1; i < CodeLat; i++) begin
      nominal_q[i] <= nominal_q[i-1];
    end
  end

  csh_loop_aid u_aid (
      .clk_i  (clk_i),
      .freq_i ($signed(aided_freq)),
      .scale_i(aid_scale_q[AddsDone-1]),
      .aid_o  (aid)
  );

  // code word, nominal + aid + correction clamped to 0 .. 2^31 - 1
  logic signed [NCO_W-1:0] correction;
  logic signed [CodeW-1:0] code_total;

  csh_loop_delay #(
      .Width(NCO_W),
      .Depth(ADD_LAT + AID_LAT)
  ) u_correction (
      .clk_i (clk_i),
      .data_i(code_sum[INT_W-1-:NCO_W]),
      .data_o(correction)
  );

  csh_loop_add48 #(
      .Width   (CodeW),
      .MinValue(CodeW'(0)),
      .MaxValue(CodeW'(32'h7fff_ffff))
  ) u_add_word (
      .clk_i(clk_i),
      .a_i  ($signed({3'b000, nominal_q[CodeLat-1]})),
      .b_i  (CodeW'(aid)),
      .c_i  (CodeW'(correction)),
      .sum_o(code_total)
  );

  assign code_freq_o = NCO_W'(code_total);

  // integrator and carrier outputs, aligned to the code word
  csh_loop_delay #(
      .Width(NCO_W),
      .Depth(FILTER_LAT - AddsDone)
  ) u_carr_delay (
      .clk_i (clk_i),
      .data_i(carr_word),
      .data_o(carr_freq_o)
  );

  csh_loop_delay #(
      .Width(INT_W),
      .Depth(FILTER_LAT - (TERM_LAT + ADD_LAT))
  ) u_acc_a_delay (
      .clk_i (clk_i),
      .data_i(acc_a_new),
      .data_o(acc_a_o)
  );

  csh_loop_delay #(
      .Width(INT_W),
      .Depth(FILTER_LAT - (TERM_LAT + 2 * ADD_LAT))
  ) u_acc_f_delay (
      .clk_i (clk_i),
      .data_i(acc_f_new),
      .data_o(acc_f_o)
  );

  csh_loop_delay #(
      .Width(INT_W),
      .Depth(FILTER_LAT - (TERM_LAT + ADD_LAT))
  ) u_acc_c_delay (
      .clk_i (clk_i),
      .data_i(acc_c_new),
      .data_o(acc_c_o)
  );

  logic unused_bits;
  assign unused_bits = ^{carr_sum[FracW-1:0], code_sum[FracW-1:0], code_total[CodeW-1:NCO_W]};

  `CSH_ASSERT_STATIC(LatencyMatches, CodeLat + ADD_LAT == FILTER_LAT)

endmodule
