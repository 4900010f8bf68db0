package csh_band_if_pkg;

  localparam int unsigned AGC_W = 6;
  localparam int unsigned LIMIT_W = 8;
  localparam int unsigned SLIP_W = 16;
  localparam int unsigned WINDOW_W = 16;
  localparam int unsigned MAG_SUM_W = 25;
  localparam int unsigned POW_SUM_W = 32;
  localparam int unsigned FULL_SUM_W = 17;

  typedef struct packed {
    logic [7:0] i;
    logic [7:0] q;
  } iq_t;

  function automatic logic [7:0] magnitude(logic [7:0] x);
    return x[7] ? 8'(-x) : x;
  endfunction

endpackage
