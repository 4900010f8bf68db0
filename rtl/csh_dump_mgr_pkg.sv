package csh_dump_mgr_pkg;

  import csh_pkg::*;

  // longest integration that INTCFG accepts, in code periods
  localparam int unsigned MAX_PERIODS = 20;

  typedef struct packed {
    logic                 enable;
    logic [PERIODS_W-1:0] periods_m1;
    logic [PERIODS_W-1:0] phase;
  } intcfg_t;

endpackage
