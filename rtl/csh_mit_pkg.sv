package csh_mit_pkg;

  localparam int unsigned NOTCHES = 4;
  localparam int unsigned COEF_W = 16;
  localparam int unsigned STEP_W = 4;
  // pre-guard delay in rounds; PRE may be 0 to MIT_DELAY - 1
  localparam int unsigned MIT_DELAY = 32;
  localparam int unsigned PRE_W = 5;
  localparam int unsigned POST_W = 8;
  localparam int unsigned GUARD_CNT_W = 9;
  localparam int unsigned MULT_W = 8;
  localparam int unsigned SHIFT_W = 4;
  // notch samples are Q10.5
  localparam int unsigned DATA_W = 16;
  localparam int unsigned DATA_FRAC_W = 5;

  typedef enum logic [1:0] {
    MitBypass = 2'd0,
    MitBlank  = 2'd1,
    MitNotch  = 2'd2,
    MitHybrid = 2'd3
  } mit_mode_e;

  typedef struct packed {
    logic [NOTCHES-1:0] load;
    logic [NOTCHES-1:0] adapt;
    logic [NOTCHES-1:0] en;
    logic [STEP_W-1:0]  step;
    logic [1:0]         reserved;
    mit_mode_e          mode;
  } bank_ctrl_t;

  typedef struct packed {
    logic signed [COEF_W-1:0] k;
    logic [COEF_W-1:0]        g;
  } notch_coef_t;

  typedef struct packed {
    bank_ctrl_t                ctrl;
    notch_coef_t [NOTCHES-1:0] notch;
  } mit_bank_t;

  typedef struct packed {
    logic [MULT_W-1:0]  mult;
    logic [7:0]         full;
    logic [SHIFT_W-1:0] floor_shift;
    logic [PRE_W-1:0]   pre;
    logic [POST_W-1:0]  post;
  } detect_cfg_t;

  // delayed sample with its guard flags, one per round
  typedef struct packed {
    logic                 valid;
    logic                 pulse;
    logic                 full;
    csh_band_if_pkg::iq_t iq;
  } line_out_t;

  localparam bank_ctrl_t BANK_CTRL_RESET = '{
      load: '1,
      adapt: '0,
      en: '0,
      step: STEP_W'(4),
      reserved: '0,
      mode: MitBypass
  };
  localparam logic [COEF_W-1:0] NOTCH_G_RESET = 16'h7E00;

endpackage
