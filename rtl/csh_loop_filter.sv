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
  localparam int unsigned AddsDone = 3 + 1 + 3 * ADD_LAT;
  localparam int unsigned CodeLat = AddsDone + AID_LAT;

  // term selection and integrator seeds
  logic                    run_carr;
  logic                    run_code;
  logic                    phase_on;
  logic                    freq_on;
  logic signed [ERR_W-1:0] phase_q;
  logic signed [ERR_W-1:0] freq_q;
  logic signed [ERR_W-1:0] code_q;
  logic                    run_carr_q[AddsDone];
  coef_set_t               coef_q;
  logic signed [INT_W-1:0] acc_a_q;
  logic signed [INT_W-1:0] acc_f_q;
  logic signed [INT_W-1:0] acc_c_q;

  assign run_carr = run_i && carr_mode_i != CarrOpen;
  assign run_code = run_i && code_en_i && !slew_i;
  assign phase_on = carr_mode_i == CarrPll || carr_mode_i == CarrFllPll;
  assign freq_on  = (carr_mode_i == CarrFllPll || carr_mode_i == CarrFll) && prev_valid_i;

  always_ff @(posedge clk_i) begin
    phase_q       <= run_carr && phase_on ? phase_err_i : '0;
    freq_q        <= run_carr && freq_on ? freq_err_i : '0;
    code_q        <= run_code ? code_err_i : '0;
    run_carr_q[0] <= run_carr;
    for (int i = 1; i < AddsDone; i++) begin
      run_carr_q[i] <= run_carr_q[i-1];
    end
    coef_q  <= coef_i;
    acc_a_q <= reseed_i ? '0 : acc_a_i;
    acc_f_q <= reseed_i ? {carr_freq_i, FracW'(0)} : acc_f_i;
    acc_c_q <= reseed_i ? {code_seed_i, FracW'(0)} : acc_c_i;
  end

  // products, one multiplier each
  logic signed [COEFS-1:0][      TERM_W-1:0] prod_q;
  logic        [COEFS-1:0][COEF_SHIFT_W-1:0] shift_q;
  logic signed [ERR_W-1:0]                   err_of  [COEFS];

  assign err_of[CoefK1]  = phase_q;
  assign err_of[CoefK2]  = phase_q;
  assign err_of[CoefK3]  = phase_q;
  assign err_of[CoefKf1] = freq_q;
  assign err_of[CoefKf2] = freq_q;
  assign err_of[CoefKc1] = code_q;
  assign err_of[CoefKc2] = code_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < COEFS; j++) begin
      prod_q[j]  <= $signed({1'b0, coef_q[j].mant}) * err_of[j];
      shift_q[j] <= coef_q[j].shift;
    end
  end

  // terms
  logic signed [COEFS-1:0][TERM_W-1:0] term_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < COEFS; j++) begin
      term_q[j] <= $signed(prod_q[j]) >>> shift_q[j];
    end
  end

  // sums into the integrators
  logic signed [INT_W-1:0] into_a_q;
  logic signed [INT_W-1:0] into_f_q;
  logic signed [INT_W-1:0] into_c_q;
  logic signed [TERM_W-1:0] prop_carr_q[1 + ADD_LAT * 2];
  logic signed [TERM_W-1:0] prop_code_q[1 + ADD_LAT];
  logic signed [INT_W-1:0] acc_a2_q;
  logic signed [INT_W-1:0] acc_f2_q;
  logic signed [INT_W-1:0] acc_c2_q;
  logic signed [INT_W-1:0] acc_a3_q;
  logic signed [INT_W-1:0] acc_f3_q;
  logic signed [INT_W-1:0] acc_c3_q;
  logic signed [INT_W-1:0] acc_a4_q;
  logic signed [INT_W-1:0] acc_f4_q;
  logic signed [INT_W-1:0] acc_c4_q;

  always_ff @(posedge clk_i) begin
    into_a_q <= INT_W'($signed(term_q[CoefK3])) + INT_W'($signed(term_q[CoefKf2]));
    into_f_q <= INT_W'($signed(term_q[CoefK2])) + INT_W'($signed(term_q[CoefKf1]));
    into_c_q <= INT_W'($signed(term_q[CoefKc2]));
    prop_carr_q[0] <= $signed(term_q[CoefK1]);
    prop_code_q[0] <= $signed(term_q[CoefKc1]);
    for (int i = 1; i < 1 + ADD_LAT * 2; i++) begin
      prop_carr_q[i] <= prop_carr_q[i-1];
    end
    for (int i = 1; i < 1 + ADD_LAT; i++) begin
      prop_code_q[i] <= prop_code_q[i-1];
    end
  end

  // integrators wait for their terms
  always_ff @(posedge clk_i) begin
    acc_a2_q <= acc_a_q;
    acc_f2_q <= acc_f_q;
    acc_c2_q <= acc_c_q;
    acc_a3_q <= acc_a2_q;
    acc_f3_q <= acc_f2_q;
    acc_c3_q <= acc_c2_q;
    acc_a4_q <= acc_a3_q;
    acc_f4_q <= acc_f3_q;
    acc_c4_q <= acc_c3_q;
  end

  logic signed [INT_W-1:0] acc_a_new;
  logic signed [INT_W-1:0] acc_f_part;
  logic signed [INT_W-1:0] acc_c_new;

  csh_loop_add48 u_add_a (
      .clk_i(clk_i),
      .a_i  (acc_a4_q),
      .b_i  (into_a_q),
      .sum_o(acc_a_new)
  );

  csh_loop_add48 u_add_f (
      .clk_i(clk_i),
      .a_i  (acc_f4_q),
      .b_i  (into_f_q),
      .sum_o(acc_f_part)
  );

  csh_loop_add48 u_add_c (
      .clk_i(clk_i),
      .a_i  (acc_c4_q),
      .b_i  (into_c_q),
      .sum_o(acc_c_new)
  );

  // the rate integrator feeds the frequency integrator only while the carrier loop runs
  logic signed [INT_W-1:0] acc_f_new;
  logic signed [INT_W-1:0] code_sum;
  logic signed [INT_W-1:0] acc_a_gated;

  assign acc_a_gated = run_carr_q[3+1+ADD_LAT-1] ? acc_a_new : '0;

  csh_loop_add48 u_add_f2 (
      .clk_i(clk_i),
      .a_i  (acc_f_part),
      .b_i  (acc_a_gated),
      .sum_o(acc_f_new)
  );

  csh_loop_add48 u_add_code (
      .clk_i(clk_i),
      .a_i  (acc_c_new),
      .b_i  (INT_W'(prop_code_q[ADD_LAT])),
      .sum_o(code_sum)
  );

  logic signed [INT_W-1:0] carr_sum;

  csh_loop_add48 u_add_carr (
      .clk_i(clk_i),
      .a_i  (acc_f_new),
      .b_i  (INT_W'(prop_carr_q[ADD_LAT*2])),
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

  // code word, clamped to 0 .. 2^31 - 1
  localparam int unsigned CorrDepth = AID_LAT + 3;

  logic signed [NCO_W-1:0] correction_q  [CorrDepth];
  logic signed [     33:0] nominal_aid_q;
  logic signed [     34:0] code_total_q;
  logic        [NCO_W-1:0] code_freq_q;

  always_ff @(posedge clk_i) begin
    correction_q[0] <= code_sum[INT_W-1-:NCO_W];
    for (int i = 1; i < CorrDepth; i++) begin
      correction_q[i] <= correction_q[i-1];
    end
    nominal_aid_q <= $signed({2'b00, nominal_q[CodeLat-1]}) + 34'(aid);
    code_total_q  <= 35'(nominal_aid_q) + 35'(correction_q[CorrDepth-1]);
    if (code_total_q < 0) begin
      code_freq_q <= '0;
    end else if (code_total_q > 35'sh7fff_ffff) begin
      code_freq_q <= 32'h7fff_ffff;
    end else begin
      code_freq_q <= NCO_W'(code_total_q);
    end
  end

  assign code_freq_o = code_freq_q;

  // integrator and carrier outputs, aligned to the code word
  localparam int unsigned TailCarr = FILTER_LAT - AddsDone;

  csh_loop_delay #(
      .Width(NCO_W),
      .Depth(TailCarr)
  ) u_carr_delay (
      .clk_i (clk_i),
      .data_i(carr_word),
      .data_o(carr_freq_o)
  );

  csh_loop_delay #(
      .Width(INT_W),
      .Depth(FILTER_LAT - (3 + 1 + ADD_LAT))
  ) u_acc_a_delay (
      .clk_i (clk_i),
      .data_i(acc_a_new),
      .data_o(acc_a_o)
  );

  csh_loop_delay #(
      .Width(INT_W),
      .Depth(FILTER_LAT - (3 + 1 + 2 * ADD_LAT))
  ) u_acc_f_delay (
      .clk_i (clk_i),
      .data_i(acc_f_new),
      .data_o(acc_f_o)
  );

  csh_loop_delay #(
      .Width(INT_W),
      .Depth(FILTER_LAT - (3 + 1 + ADD_LAT))
  ) u_acc_c_delay (
      .clk_i (clk_i),
      .data_i(acc_c_new),
      .data_o(acc_c_o)
  );

  logic unused_fraction;
  assign unused_fraction = ^{carr_sum[FracW-1:0], code_sum[FracW-1:0]};

  `CSH_ASSERT_STATIC(LatencyMatches, CodeLat + 3 == FILTER_LAT)

endmodule
