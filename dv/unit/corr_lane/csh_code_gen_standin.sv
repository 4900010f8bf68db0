// behavioural stand-in for the code generator, used by this testbench only
module csh_code_gen
  import csh_pkg::*;
  import corr_lane_code_pkg::*;
#(
  parameter int unsigned LaneIndex = 0
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         wr_valid_i,
  input  codegen_wr_t  wr_i,
  input  codegen_req_t req_i,
  output codegen_rsp_t rsp_o
);

  typedef struct {
    bit known;
    bit bank;
    bit value;
  } chip_t;

  code_cfg_t cfg[SLOTS][2];
  code_seq_t seq[SLOTS][2];

  // window around the prompt, and where the lookahead generator stands
  chip_t       window[SLOTS][3];
  int unsigned next_chip[SLOTS];
  int unsigned next_period[SLOTS];
  bit          gen_bank[SLOTS];

  codegen_rsp_t delay_q[CODEGEN_LAT];

  function automatic chip_t make_chip(int unsigned slot, bit bank, int unsigned chip,
                                      int unsigned period);
    chip_t c;
    c.known = 1'b1;
    c.bank = bank;
    c.value = seq[slot][bank][chip] ^ secondary(cfg[slot][bank], period);
    return c;
  endfunction

  function automatic codegen_rsp_t serve(codegen_req_t req);
    codegen_rsp_t rsp;
    int unsigned s;
    int unsigned len;
    s = req.slot;
    rsp = '0;
    rsp.slot = req.slot;

    if (req.epoch && (req.start || req.reseed)) begin
      len = int'(cfg[s][req.bank].len_m1) + 1;
      window[s][0] = window[s][1];
      if (req.start) begin
        window[s][0].known = 1'b0;
      end
      gen_bank[s] = req.bank;
      window[s][1] = make_chip(s, req.bank, 0, 0);
      window[s][2] = make_chip(s, req.bank, 1 % len, 1 / len);
      next_chip[s] = (2 % len);
      next_period[s] = 2 / len;
    end else if (req.advance) begin
      len = int'(cfg[s][gen_bank[s]].len_m1) + 1;
      window[s][0] = window[s][1];
      window[s][1] = window[s][2];
      window[s][2] = make_chip(s, gen_bank[s], next_chip[s], next_period[s]);
      next_chip[s]++;
      if (next_chip[s] == len) begin
        next_chip[s] = 0;
        next_period[s]++;
      end
    end

    for (int unsigned k = 0; k < TAPS; k++) begin
      int    x;
      int    pick;
      chip_t c;
      x = int'(req.frac) + tap_offset(cfg[s][window[s][1].bank], k);
      pick = x < 0 ? 0 : (x < 256 ? 1 : 2);
      c = window[s][pick];
      rsp.taps[k].on = c.known && window[s][1].known && c.bank == window[s][1].bank;
      rsp.taps[k].neg = c.value ^ (cfg[s][window[s][1].bank].boc && x[7]);
    end
    return rsp;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < CODEGEN_LAT; i++) begin
        delay_q[i] <= '0;
      end
      for (int s = 0; s < SLOTS; s++) begin
        for (int w = 0; w < 3; w++) begin
          window[s][w] = '{known: 1'b0, bank: 1'b0, value: 1'b0};
        end
        for (int b = 0; b < 2; b++) begin
          cfg[s][b] = '0;
          seq[s][b] = primary('0);
        end
      end
    end else begin
      delay_q[0] <= serve(req_i);
      for (int i = 1; i < CODEGEN_LAT; i++) begin
        delay_q[i] <= delay_q[i-1];
      end
      if (wr_valid_i) begin
        cfg[wr_i.slot][wr_i.bank] = wr_i.cfg;
        seq[wr_i.slot][wr_i.bank] = primary(wr_i.cfg);
      end
    end
  end

  assign rsp_o = delay_q[CODEGEN_LAT-1];

endmodule
