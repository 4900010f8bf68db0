package csh_lane_update_pkg;

  import csh_pkg::*;
  import csh_corr_lane_pkg::*;

  // slew sums, one of each kind
  localparam int unsigned UPD_SLEW_KINDS = 2;
  localparam int unsigned UPD_SLEW_CODE = 0;
  localparam int unsigned UPD_SLEW_CARR = 1;

  typedef logic [UPD_TAG_W-1:0] upd_tag_t;

  typedef struct packed {
    logic [SLEW_W-1:0] partial;
    logic [SLEW_W-1:0] carry;
  } carry_save_t;

  function automatic carry_save_t add3(logic [SLEW_W-1:0] a, logic [SLEW_W-1:0] b,
                                       logic [SLEW_W-1:0] c, logic carry_in);
    logic [SLEW_W-2:0] majority;
    majority = (a[SLEW_W-2:0] & b[SLEW_W-2:0]) | (a[SLEW_W-2:0] & c[SLEW_W-2:0])
             | (b[SLEW_W-2:0] & c[SLEW_W-2:0]);
    return '{partial: a ^ b ^ c, carry: {majority, carry_in}};
  endfunction

  // four addends as one carry-save pair
  function automatic carry_save_t add4(logic [SLEW_W-1:0] a, logic [SLEW_W-1:0] b,
                                       logic [SLEW_W-1:0] c, logic [SLEW_W-1:0] d);
    carry_save_t step;
    step = add3(a, b, c, 1'b0);
    return add3(step.partial, step.carry, d, 1'b0);
  endfunction

  function automatic logic gen_older(gen_t a, gen_t b);
    gen_t diff;
    diff = a - b;
    return diff[GEN_W-1];
  endfunction

endpackage
