// code sequences of a bank, for the reference model
package corr_lane_code_pkg;

  import csh_pkg::*;

  localparam int unsigned MAX_CHIPS = 1 << CHIP_W;

  typedef bit code_seq_t[];

  function automatic bit parity(logic [LFSR_W-1:0] value);
    return ^value;
  endfunction

  function automatic logic [LFSR_W-1:0] lfsr_step(lfsr_cfg_t cfg, logic [LFSR_W-1:0] state);
    int unsigned n;
    logic [LFSR_W-1:0] mask;
    logic [LFSR_W-1:0] next;
    n = int'(cfg.len_m1) + 1;
    mask = (n >= LFSR_W) ? '1 : ((LFSR_W'(1) << n) - 1);
    state = state & mask;
    if (!cfg.galois) begin
      next = {state[LFSR_W-2:0], parity(state & cfg.taps)};
    end else begin
      next = {state[LFSR_W-2:0], 1'b0} ^ (state[n-1] ? cfg.taps : '0);
    end
    return next & mask;
  endfunction

  // chip k of the primary code, before the secondary code
  function automatic code_seq_t primary(code_cfg_t cfg);
    code_seq_t seq;
    int unsigned len;
    logic [LFSR_W-1:0] a;
    logic [LFSR_W-1:0] b;
    len = int'(cfg.len_m1) + 1;
    seq = new[len];
    a = cfg.lfsr[0].init0;
    b = cfg.lfsr[1].init0;
    for (int unsigned k = 0; k < len; k++) begin
      // chip 0 always takes the first initial states, even when seg_chip is 0
      if (cfg.seg_en && k == cfg.seg_chip && k != 0) begin
        a = cfg.lfsr[0].init1;
        b = cfg.lfsr[1].init1;
      end
      seq[k] = parity(a & cfg.lfsr[0].out_mask) ^ parity(b & cfg.lfsr[1].out_mask);
      a = lfsr_step(cfg.lfsr[0], a);
      b = lfsr_step(cfg.lfsr[1], b);
    end
    return seq;
  endfunction

  function automatic bit secondary(code_cfg_t cfg, int unsigned period);
    if (!cfg.sec_en) begin
      return 1'b0;
    end
    return cfg.sec_code[period % (int'(cfg.sec_len_m1) + 1)];
  endfunction

  function automatic int tap_offset(code_cfg_t cfg, int unsigned tap);
    int offset;
    offset = int'($signed(cfg.tap_off[tap]));
    if (offset < -256) offset = -256;
    if (offset > 256) offset = 256;
    return offset;
  endfunction

endpackage
