`include "csh_assert.svh"

module csh_mitigation
  import csh_pkg::*;
  import csh_band_if_pkg::*;
  import csh_mit_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  round_t                    round_i,
    input  reg_req_t                  reg_req_i,
    output reg_rsp_t                  reg_rsp_o,
    input  sample8_t                  sample_i,
    input  logic        [       23:0] requant_i,
    input  logic                      seed_valid_i,
    input  logic        [FLOOR_W-1:0] seed_i,
    output agc_sample_t               agc_o,
    output sample3_t                  sample_o
);

  localparam slot_t CountSlot = slot_t'(3);
  localparam slot_t MuxSlot = slot_t'(12);
  localparam slot_t LastSlot = slot_t'(SLOTS - 1);

  typedef logic signed [DATA_W-1:0] data_t;

  // {sign, count of thresholds at or below |x|} of a Q10.5 value
  function automatic logic [2:0] requantize(data_t x, logic [23:0] thresholds);
    logic [DATA_W:0] mag;
    logic [     1:0] level;
    mag = x[DATA_W-1] ? (DATA_W + 1)'(-$signed({x[DATA_W-1], x})) : (DATA_W + 1)'(x);
    level = 2'(mag >= ((DATA_W + 1)'(thresholds[7:0]) << DATA_FRAC_W)) +
            2'(mag >= ((DATA_W + 1)'(thresholds[15:8]) << DATA_FRAC_W)) +
            2'(mag >= ((DATA_W + 1)'(thresholds[23:16]) << DATA_FRAC_W));
    return {x[DATA_W-1], level};
  endfunction

  // registers
  detect_cfg_t                           detect;
  logic                                  floor_wr;
  logic        [FLOOR_W-1:0]             floor_wdata;
  logic        [FLOOR_W-1:0]             floor_value;
  logic                                  swap;
  mit_bank_t                             standby;
  mit_mode_e                             mode;
  logic        [NOTCHES-1:0][COEF_W-1:0] k_live;
  logic                                  pulse_event;
  logic                                  blank_event;

  csh_mit_regs u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .round_i      (round_i),
      .reg_req_i    (reg_req_i),
      .reg_rsp_o    (reg_rsp_o),
      .detect_o     (detect),
      .floor_wr_o   (floor_wr),
      .floor_wdata_o(floor_wdata),
      .floor_i      (floor_value),
      .swap_o       (swap),
      .standby_o    (standby),
      .mode_i       (mode),
      .k_i          (k_live),
      .pulse_i      (pulse_event),
      .blanked_i    (blank_event)
  );

  // blanker, floor and pre-guard delay
  line_out_t line;

  csh_mit_blanker u_blanker (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slot_i       (round_i.slot),
      .sample_i     (sample_i),
      .cfg_i        (detect),
      .floor_wr_i   (floor_wr),
      .floor_wdata_i(floor_wdata),
      .seed_valid_i (seed_valid_i),
      .seed_i       (seed_i),
      .floor_o      (floor_value),
      .line_o       (line)
  );

  assign agc_o = '{valid: line.valid, pulse: line.pulse, iq: line.iq};

  // notch cascade
  line_out_t held;
  mit_mode_e held_mode;
  data_t     y_i;
  data_t     y_q;

  csh_mit_notch u_notch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .slot_i     (round_i.slot),
      .line_i     (line),
      .swap_i     (swap),
      .bank_i     (standby),
      .mode_o     (mode),
      .k_o        (k_live),
      .held_o     (held),
      .held_mode_o(held_mode),
      .y_i_o      (y_i),
      .y_q_o      (y_q)
  );

  // output select, blanking and requantizer
  data_t    raw_i;
  data_t    raw_q;
  logic     use_notch;
  logic     blank;
  sample3_t out_q;
  sample3_t sample_q;

  assign raw_i = data_t'($signed(held.iq.i)) <<< DATA_FRAC_W;
  assign raw_q = data_t'($signed(held.iq.q)) <<< DATA_FRAC_W;

  always_comb begin
    use_notch = 1'b0;
    blank     = 1'b0;
    unique case (held_mode)
      MitBypass: ;
      MitBlank:  blank = held.pulse;
      MitNotch:  use_notch = 1'b1;
      MitHybrid: begin
        use_notch = held.pulse;
        blank     = held.full;
      end
      default:   ;
    endcase
  end

  // events counted a cycle late, to keep the slot input off the counters
  logic pulse_q;
  logic blank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_q <= 1'b0;
      blank_q <= 1'b0;
    end else begin
      pulse_q <= round_i.slot == CountSlot && line.valid && line.pulse;
      blank_q <= round_i.slot == MuxSlot && held.valid && blank;
    end
  end

  assign pulse_event = pulse_q;
  assign blank_event = blank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else if (round_i.slot == MuxSlot) begin
      out_q <= '0;
      if (held.valid && blank) begin
        out_q.valid   <= 1'b1;
        out_q.blanked <= 1'b1;
      end else if (held.valid) begin
        out_q.valid <= 1'b1;
        out_q.i     <= requantize(use_notch ? y_i : raw_i, requant_i);
        out_q.q     <= requantize(use_notch ? y_q : raw_q, requant_i);
      end
    end
  end

  // round output, changes only into slot 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
    end else if (round_i.slot == LastSlot) begin
      sample_q <= out_q;
    end
  end

  assign sample_o = sample_q;

  `CSH_ASSERT(SampleChangesAtStart, !round_i.start |-> $stable(sample_o), clk_i, rst_ni)
  `CSH_ASSERT(BlankedIsValid, sample_o.blanked |-> sample_o.valid, clk_i, rst_ni)
  `CSH_ASSERT(BlankedIsZero, sample_o.blanked |-> sample_o.i == '0 && sample_o.q == '0, clk_i,
              rst_ni)
  `CSH_ASSERT(InvalidIsZero, !sample_o.valid |-> sample_o == '0, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(SampleKnown, sample_o, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(AgcSampleKnown, agc_o, clk_i, rst_ni)

endmodule
