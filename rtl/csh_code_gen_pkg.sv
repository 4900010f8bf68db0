package csh_code_gen_pkg;

  import csh_pkg::*;

  // two configuration banks for each slot
  localparam int unsigned CODE_BANKS = 2;
  localparam int unsigned CODE_CFG_DEPTH = SLOTS * CODE_BANKS;
  localparam int unsigned CODE_CFG_ADDR_W = $clog2(CODE_CFG_DEPTH);

  typedef struct packed {
    code_src_e            src;
    logic [CHIP_W-1:0]    len_m1;
    logic                 seg_en;
    logic [CHIP_W-1:0]    seg_chip;
    logic                 sec_en;
    logic [SEC_IDX_W-1:0] sec_len_m1;
  } seq_cfg_t;

  typedef struct packed {
    logic                           boc;
    logic [TAPS-1:0][TAP_OFF_W-1:0] tap_off;
  } tap_cfg_t;

endpackage
