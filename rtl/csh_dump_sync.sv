`include "csh_assert.svh"

module csh_dump_sync
  import csh_pkg::*;
  import csh_dump_mgr_pkg::*;
#(
    parameter  int unsigned NumChannels = 84,
    localparam int unsigned ChanAddrW   = $clog2(NumChannels)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 accept_i,
    input  dump_t                                taken_i,
    input  logic                                 cfg_we_i,
    input  logic         [        ChanAddrW-1:0] cfg_waddr_i,
    input  synccfg_t                             cfg_wdata_i,
    input  logic         [        ChanAddrW-1:0] cfg_raddr_i,
    output synccfg_t                             cfg_rdata_o,
    input  logic                                 code_we_i,
    input  logic         [        ChanAddrW-1:0] code_waddr_i,
    input  logic         [$clog2(SEC_WORDS)-1:0] code_word_i,
    input  logic         [                 31:0] code_wdata_i,
    output logic                                 result_valid_o,
    output sync_result_t                         result_o,
    output logic         [      NumChannels-1:0] synced_o,
    output logic         [      NumChannels-1:0] pol_o,
    output logic                                 gained_o,
    output logic                                 lost_o
);

  localparam int unsigned PaddedChannels = 2 ** ChanAddrW;
  localparam int unsigned CountW = 8;
  localparam int unsigned SumW = 8;
  localparam int unsigned HistBins = MAX_BIT_PERIODS;
  localparam int unsigned BinW = $clog2(HistBins);

  typedef logic [HistBins-1:0][HIST_W-1:0] hist_t;

  // what travels with a dump between the state read and the write-back
  typedef struct packed {
    chan_t             chan;
    gen_t              gen;
    logic [CountW-1:0] period;
    logic              first;
    logic              invalid;
    logic              truncated;
    logic              sign;
  } dump_info_t;

  typedef struct packed {
    dump_info_t           info;
    synccfg_t             cfg;
    sync_state_t          state;
    logic                 restart;
    logic                 in_sync;
    logic                 in_search;
    logic                 usable;
    logic                 align;
    logic                 gidx_known;
    logic [SEC_IDX_W-1:0] gidx;
    logic [CountW-1:0]    periods;
    logic                 periods_known;
    logic                 raw;
    logic                 relative;
    logic [SumW-1:0]      gen_sum;
    logic [SumW-1:0]      pos_sum;
  } ctx_t;

  // conditional subtraction of multiples of the cycle length, from 2^top down to 2^bottom times
  function automatic logic [SumW-1:0] reduce_steps(logic [SumW-1:0] value,
                                                   logic [SEC_IDX_W-1:0] len_m1, int unsigned top,
                                                   int unsigned bottom);
    logic [SumW+4:0] remainder;
    logic [SumW+4:0] multiple;
    remainder = (SumW + 5)'(value);
    for (int k = top; k >= int'(bottom); k--) begin
      multiple = ((SumW + 5)'(len_m1) + 1'b1) << k;
      if (remainder >= multiple) begin
        remainder = remainder - multiple;
      end
    end
    return remainder[SumW-1:0];
  endfunction

  function automatic logic [SEC_W-1:0] length_mask(logic [SEC_IDX_W-1:0] len_m1);
    logic [SEC_W-1:0] mask;
    for (int unsigned i = 0; i < SEC_W; i++) begin
      mask[i] = SEC_IDX_W'(i) <= len_m1;
    end
    return mask;
  endfunction

  // host settings and secondary codes
  logic [SEC_WORDS-1:0][31:0] code_rdata;
  logic [1:0][$bits(synccfg_t)-1:0] cfg_rdata;
  logic [1:0][ChanAddrW-1:0] cfg_raddr;

  csh_regfile #(
      .Depth        (NumChannels),
      .Width        ($bits(synccfg_t)),
      .ReadPorts    (2),
      .ResetContents(1'b1)
  ) u_cfg (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (cfg_we_i),
      .waddr_i(cfg_waddr_i),
      .wdata_i(cfg_wdata_i),
      .raddr_i(cfg_raddr),
      .rdata_o(cfg_rdata)
  );

  assign cfg_rdata_o  = synccfg_t'(cfg_rdata[1]);
  assign cfg_raddr[1] = cfg_raddr_i;

  // stage 0, the dump as taken
  logic s0_valid_q;
  dump_info_t s0_info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= accept_i;
    end
  end

  // Taken in every cycle and qualified by s0_valid_q. An enable would load the take signal,
  // which decides the lane grant late in its cycle.
  always_ff @(posedge clk_i) begin
    s0_info_q.chan <= taken_i.chan;
    s0_info_q.gen <= taken_i.gen;
    s0_info_q.period <= taken_i.period_count[CountW-1:0];
    s0_info_q.first <= taken_i.flags.first;
    s0_info_q.invalid <= taken_i.flags.invalid;
    s0_info_q.truncated <= taken_i.flags.truncated;
    s0_info_q.sign <= taken_i.acc[TapP].i[ACC_W-1];
  end

  assign cfg_raddr[0] = ChanAddrW'(s0_info_q.chan);

  for (genvar w = 0; w < SEC_WORDS; w++) begin : g_code
    csh_ram_1r1w #(
        .Depth(NumChannels),
        .Width(32)
    ) u_code (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (code_we_i && code_word_i == w),
        .waddr_i(code_waddr_i),
        .wdata_i(code_wdata_i),
        .re_i   (s0_valid_q),
        .raddr_i(ChanAddrW'(s0_info_q.chan)),
        .rdata_o(code_rdata[w])
    );
  end

  // A settings or code write marks its channel, and the channel's next dump starts over. The
  // mark is read and cleared with the settings, so a write in that same cycle keeps it set.
  logic [PaddedChannels-1:0] restart_q;
  logic [PaddedChannels-1:0] row_valid_q;
  logic [ChanAddrW-1:0] host_chan;
  logic host_write;

  assign host_write = cfg_we_i || code_we_i;
  assign host_chan  = cfg_we_i ? cfg_waddr_i : code_waddr_i;

  // state row, read in stage 0 and written back from stage 5
  sync_state_t state_rdata;
  logic s5_valid_q;
  chan_t s5_chan_q;
  sync_state_t s5_state_q;
  logic state_write;

  // the stage registers start unknown until the first reset, so the write is kept in range
  assign state_write = s5_valid_q && 32'(s5_chan_q) < NumChannels;

  csh_ram_1r1w #(
      .Depth(NumChannels),
      .Width($bits(sync_state_t))
  ) u_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (state_write),
      .waddr_i(ChanAddrW'(s5_chan_q)),
      .wdata_i(s5_state_q),
      .re_i   (s0_valid_q),
      .raddr_i(ChanAddrW'(s0_info_q.chan)),
      .rdata_o(state_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q   <= '0;
      row_valid_q <= '0;
    end else begin
      for (int unsigned c = 0; c < PaddedChannels; c++) begin
        if (c < NumChannels && host_write && host_chan == ChanAddrW'(c)) begin
          restart_q[c] <= 1'b1;
        end else if (s0_valid_q && ChanAddrW'(s0_info_q.chan) == ChanAddrW'(c)) begin
          restart_q[c] <= 1'b0;
        end
        if (c < NumChannels && s5_valid_q && ChanAddrW'(s5_chan_q) == ChanAddrW'(c)) begin
          row_valid_q[c] <= 1'b1;
        end
      end
    end
  end

  // stage 1, settings, code and state
  logic s1_valid_q;
  dump_info_t s1_info_q;
  synccfg_t s1_cfg_q;
  logic s1_restart_q;
  logic s1_row_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_valid_q) begin
      s1_info_q <= s0_info_q;
      s1_cfg_q <= synccfg_t'(cfg_rdata[0]);
      s1_restart_q <= restart_q[ChanAddrW'(s0_info_q.chan)];
      s1_row_valid_q <= row_valid_q[ChanAddrW'(s0_info_q.chan)];
    end
  end

  logic [SEC_W-1:0] s1_code;
  ctx_t s1_ctx;
  logic s1_gen_change;
  logic s1_settings_on;

  assign s1_code = code_rdata;
  assign s1_settings_on = s1_cfg_q.mode != SyncOff;

  always_comb begin
    s1_ctx = '0;
    s1_ctx.info = s1_info_q;
    s1_ctx.cfg = s1_cfg_q;
    s1_ctx.state = state_rdata;

    s1_gen_change = s1_row_valid_q && state_rdata.gen != s1_info_q.gen;
    s1_ctx.restart = !s1_row_valid_q || s1_restart_q || s1_info_q.first || s1_gen_change;
    s1_ctx.in_sync = s1_settings_on && !s1_ctx.restart && state_rdata.synced;
    s1_ctx.in_search = s1_settings_on && !s1_ctx.in_sync;

    // periods in the dump and the generator's secondary index of its first period
    s1_ctx.periods_known = s1_info_q.first || s1_row_valid_q;
    s1_ctx.periods = s1_info_q.first ? CountW'(1) : s1_info_q.period - state_rdata.prev_period;
    s1_ctx.gidx_known = s1_info_q.first || s1_gen_change ||
        (s1_row_valid_q && !s1_restart_q && state_rdata.known);
    s1_ctx.gidx = (s1_info_q.first || s1_gen_change) ? '0 : state_rdata.gen_next;
    s1_ctx.align = s1_row_valid_q && !s1_restart_q && !s1_info_q.first && !s1_gen_change &&
        state_rdata.align_pending;
    s1_ctx.usable = s1_ctx.periods_known && s1_ctx.periods == CountW'(1) && !s1_info_q.invalid &&
        !s1_info_q.truncated;

    // sign without the secondary bit that the generator applied, and relative to the synced code
    s1_ctx.raw = s1_info_q.sign ^
        (s1_cfg_q.mode == SyncSecondary && s1_code[s1_ctx.gidx]);
    s1_ctx.relative = s1_ctx.raw ^
        (s1_cfg_q.mode == SyncSecondary && s1_code[state_rdata.pos_next]);

    // an alignment that applies inside this dump moves the index to the posted value
    if (s1_ctx.align) begin
      s1_ctx.gen_sum = SumW'(state_rdata.align_index) +
          (s1_ctx.periods == '0 ? '0 : s1_ctx.periods - 1'b1);
    end else begin
      s1_ctx.gen_sum = SumW'(s1_ctx.gidx) + s1_ctx.periods;
    end
    s1_ctx.pos_sum = SumW'(state_rdata.pos_next) + s1_ctx.periods;
  end

  // stage 2, candidate masks, histogram and the synced check
  logic s2_valid_q;
  ctx_t s2_ctx_q;
  logic [SEC_W-1:0] s2_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_ctx_q  <= s1_ctx;
      s2_code_q <= s1_code;
    end
  end

  logic [SEC_W-1:0] s2_full;
  logic [SEC_W-1:0] s2_pos_kept;
  logic [SEC_W-1:0] s2_neg_kept;
  logic [SEC_W-1:0] s2_pos_mask;
  logic [SEC_W-1:0] s2_neg_mask;
  logic s2_pos_wrap;
  logic s2_neg_wrap;
  hist_t s2_hist;
  logic [BITS_W-1:0] s2_rounds;
  logic s2_bit_restart;
  logic s2_round_done;
  logic s2_mismatch;
  logic s2_bit_start;
  logic s2_checked;
  logic s2_compared;
  logic [VERIFY_W-1:0] s2_unchecked;
  logic s2_verify_start;
  logic s2_pol;
  logic [CONFIRM_W-1:0] s2_loss_count;
  logic s2_lost;

  assign s2_full = length_mask(s2_ctx_q.cfg.len_m1);

  // secondary code candidates: position k with either polarity, eliminated by each raw sign
  always_comb begin
    logic [SEC_W-1:0] pos_base;
    logic [SEC_W-1:0] neg_base;
    logic [SEC_W-1:0] agree;
    pos_base = s2_ctx_q.restart ? s2_full : s2_ctx_q.state.pos_mask;
    neg_base = s2_ctx_q.restart ? s2_full : s2_ctx_q.state.neg_mask;
    agree = ~(s2_code_q ^{SEC_W{s2_ctx_q.raw}});
    s2_pos_kept = pos_base & agree & s2_full;
    s2_neg_kept = neg_base & ~agree & s2_full;
    s2_pos_wrap = s2_pos_kept[s2_ctx_q.cfg.len_m1];
    s2_neg_wrap = s2_neg_kept[s2_ctx_q.cfg.len_m1];
    if (s2_ctx_q.usable && s2_ctx_q.gidx_known) begin
      s2_pos_mask = {s2_pos_kept[SEC_W-2:0], s2_pos_wrap || (s2_ctx_q.cfg.data && s2_neg_wrap)} &
          s2_full;
      s2_neg_mask = {s2_neg_kept[SEC_W-2:0], s2_neg_wrap || (s2_ctx_q.cfg.data && s2_pos_wrap)} &
          s2_full;
    end else begin
      s2_pos_mask = s2_full;
      s2_neg_mask = s2_full;
    end
  end

  // bit edges: sign changes counted at each period position of the bit
  always_comb begin
    hist_t stored;
    stored = hist_t'(s2_ctx_q.state.pos_mask[$bits(hist_t)-1:0]);
    s2_bit_restart = s2_ctx_q.restart || !s2_ctx_q.usable;
    s2_hist = s2_bit_restart ? '0 : stored;
    s2_rounds = s2_bit_restart ? '0 : s2_ctx_q.state.rounds;
    s2_round_done = 1'b0;
    if (!s2_bit_restart) begin
      for (int unsigned j = 0; j < HistBins; j++) begin
        if (SEC_IDX_W'(j) == s2_ctx_q.state.pos_next && s2_ctx_q.state.prev_valid &&
            s2_ctx_q.info.sign != s2_ctx_q.state.prev_sign && stored[j] != '1) begin
          s2_hist[j] = stored[j] + 1'b1;
        end
      end
      s2_round_done = s2_ctx_q.state.pos_next == s2_ctx_q.cfg.len_m1;
      if (s2_round_done) begin
        s2_rounds = s2_ctx_q.state.rounds + 1'b1;
      end
    end
  end

  // once synced, the sign may only change where a data bit can start
  always_comb begin
    s2_bit_start = (s2_ctx_q.cfg.mode == SyncBit || s2_ctx_q.cfg.data) &&
        s2_ctx_q.state.pos_next == '0;
    s2_checked = s2_ctx_q.periods_known && !s2_ctx_q.info.invalid && !s2_ctx_q.info.truncated &&
        !s2_ctx_q.align;
    s2_compared = s2_checked && !s2_bit_start;

    // A truncated dump of whole periods still carries the sign of its bit, and the one-period
    // dumps of a verification start with one, so it sets the polarity without being checked.
    s2_pol = s2_ctx_q.state.pol;
    if (s2_bit_start && s2_ctx_q.periods_known && !s2_ctx_q.info.invalid && !s2_ctx_q.align) begin
      s2_pol = s2_ctx_q.relative;
    end
    s2_mismatch = s2_compared && s2_ctx_q.relative != s2_ctx_q.state.pol;

    s2_loss_count = s2_ctx_q.state.count;
    if (s2_mismatch) begin
      s2_loss_count = s2_ctx_q.state.count + 1'b1;
    end else if (s2_checked && s2_ctx_q.state.count != '0) begin
      s2_loss_count = s2_ctx_q.state.count - 1'b1;
    end
    s2_lost = s2_ctx_q.in_sync && s2_mismatch && s2_loss_count >= s2_ctx_q.cfg.loss;

    // checked dumps that only set the polarity, counted up to a verification
    s2_unchecked = s2_ctx_q.state.unchecked;
    s2_verify_start = 1'b0;
    if (s2_compared) begin
      s2_unchecked = '0;
    end else if (s2_checked) begin
      if (s2_ctx_q.state.unchecked == VERIFY_W'(VERIFY_DUMPS - 1)) begin
        s2_unchecked = '0;
        s2_verify_start = 1'b1;
      end else begin
        s2_unchecked = s2_ctx_q.state.unchecked + 1'b1;
      end
    end
  end

  // stage 3, unique candidate, largest bin and the index reductions
  logic s3_valid_q;
  ctx_t s3_ctx_q;
  logic [SEC_W-1:0] s3_pos_mask_q;
  logic [SEC_W-1:0] s3_neg_mask_q;
  hist_t s3_hist_q;
  logic [BITS_W-1:0] s3_rounds_q;
  logic s3_bit_restart_q;
  logic s3_round_done_q;
  logic s3_pol_q;
  logic [CONFIRM_W-1:0] s3_loss_count_q;
  logic s3_lost_q;
  logic [VERIFY_W-1:0] s3_unchecked_q;
  logic s3_verify_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_ctx_q <= s2_ctx_q;
      s3_ctx_q.gen_sum <= reduce_steps(s2_ctx_q.gen_sum, s2_ctx_q.cfg.len_m1, 4, 2);
      s3_ctx_q.pos_sum <= reduce_steps(s2_ctx_q.pos_sum, s2_ctx_q.cfg.len_m1, 4, 2);
      s3_pos_mask_q <= s2_pos_mask;
      s3_neg_mask_q <= s2_neg_mask;
      s3_hist_q <= s2_hist;
      s3_rounds_q <= s2_rounds;
      s3_bit_restart_q <= s2_bit_restart;
      s3_round_done_q <= s2_round_done;
      s3_pol_q <= s2_pol;
      s3_loss_count_q <= s2_loss_count;
      s3_lost_q <= s2_lost;
      s3_unchecked_q <= s2_unchecked;
      s3_verify_start_q <= s2_verify_start;
    end
  end

  // one-hot test and position of the surviving candidates, as a tree of pairs
  logic [SEC_W-1:0] s3_alive;
  logic s3_any;
  logic s3_many;
  logic [SEC_IDX_W-1:0] s3_position;

  assign s3_alive = s3_pos_mask_q | s3_neg_mask_q;

  always_comb begin
    logic [SEC_W-1:0] any;
    logic [SEC_W-1:0] many;
    logic [SEC_W-1:0][SEC_IDX_W-1:0] where;
    for (int unsigned i = 0; i < SEC_W; i++) begin
      any[i]   = s3_alive[i];
      many[i]  = 1'b0;
      where[i] = SEC_IDX_W'(i);
    end
    for (int unsigned width = SEC_W / 2; width >= 1; width = width / 2) begin
      for (int unsigned k = 0; k < width; k++) begin
        many[k]  = many[2*k] || many[2*k+1] || (any[2*k] && any[2*k+1]);
        where[k] = any[2*k] ? where[2*k] : where[2*k+1];
        any[k]   = any[2*k] || any[2*k+1];
      end
    end
    s3_any = any[0];
    s3_many = many[0];
    s3_position = where[0];
  end

  // largest bin and its lowest index
  logic [HIST_W-1:0] s3_peak;
  logic [  BinW-1:0] s3_peak_bin;

  // a tree of pairs, the lower position winning a tie
  localparam int unsigned PeakLeaves = 2 ** BinW;

  always_comb begin
    logic [PeakLeaves-1:0][HIST_W-1:0] value;
    logic [PeakLeaves-1:0][  BinW-1:0] bin;
    for (int unsigned j = 0; j < PeakLeaves; j++) begin
      value[j] = '0;
      bin[j]   = BinW'(j);
      if (j < HistBins && SEC_IDX_W'(j) <= s3_ctx_q.cfg.len_m1) begin
        value[j] = s3_hist_q[j];
      end
    end
    for (int unsigned width = PeakLeaves / 2; width >= 1; width = width / 2) begin
      for (int unsigned k = 0; k < width; k++) begin
        if (value[2*k+1] > value[2*k]) begin
          value[k] = value[2*k+1];
          bin[k]   = bin[2*k+1];
        end else begin
          value[k] = value[2*k];
          bin[k]   = bin[2*k];
        end
      end
    end
    s3_peak = value[0];
    s3_peak_bin = bin[0];
  end

  // stage 4, decisions
  logic s4_valid_q;
  ctx_t s4_ctx_q;
  logic [SEC_W-1:0] s4_pos_mask_q;
  logic [SEC_W-1:0] s4_neg_mask_q;
  hist_t s4_hist_q;
  logic [BITS_W-1:0] s4_rounds_q;
  logic s4_bit_restart_q;
  logic s4_round_done_q;
  logic s4_pol_q;
  logic [CONFIRM_W-1:0] s4_loss_count_q;
  logic s4_lost_q;
  logic [VERIFY_W-1:0] s4_unchecked_q;
  logic s4_verify_start_q;
  logic s4_any_q;
  logic s4_many_q;
  logic [SEC_IDX_W-1:0] s4_position_q;
  logic [HIST_W-1:0] s4_peak_q;
  logic [BinW-1:0] s4_peak_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_ctx_q <= s3_ctx_q;
      s4_ctx_q.gen_sum <= reduce_steps(s3_ctx_q.gen_sum, s3_ctx_q.cfg.len_m1, 1, 0);
      s4_ctx_q.pos_sum <= reduce_steps(s3_ctx_q.pos_sum, s3_ctx_q.cfg.len_m1, 1, 0);
      s4_pos_mask_q <= s3_pos_mask_q;
      s4_neg_mask_q <= s3_neg_mask_q;
      s4_hist_q <= s3_hist_q;
      s4_rounds_q <= s3_rounds_q;
      s4_bit_restart_q <= s3_bit_restart_q;
      s4_round_done_q <= s3_round_done_q;
      s4_pol_q <= s3_pol_q;
      s4_loss_count_q <= s3_loss_count_q;
      s4_lost_q <= s3_lost_q;
      s4_unchecked_q <= s3_unchecked_q;
      s4_verify_start_q <= s3_verify_start_q;
      s4_any_q <= s3_any;
      s4_many_q <= s3_many;
      s4_position_q <= s3_position;
      s4_peak_q <= s3_peak;
      s4_peak_bin_q <= s3_peak_bin;
    end
  end

  logic s4_margin;
  logic s4_evaluate;
  logic s4_declare;
  sync_state_t s4_state;
  sync_result_t s4_result;
  logic s4_gained;
  logic s4_lost;

  // every other bin must be at most half the largest
  always_comb begin
    s4_margin = s4_peak_q >= s4_ctx_q.cfg.thresh;
    for (int unsigned j = 0; j < HistBins; j++) begin
      if (SEC_IDX_W'(j) <= s4_ctx_q.cfg.len_m1 && BinW'(j) != s4_peak_bin_q &&
          {1'b0, s4_hist_q[j]} << 1 > {1'b0, s4_peak_q}) begin
        s4_margin = 1'b0;
      end
    end
  end

  assign s4_evaluate = s4_round_done_q && s4_rounds_q == s4_ctx_q.cfg.bits;

  always_comb begin
    logic [SEC_IDX_W-1:0] next_index;
    logic [CONFIRM_W-1:0] confirmed;
    s4_state = '0;
    s4_result = '0;
    s4_declare = 1'b0;
    s4_gained = 1'b0;
    s4_lost = 1'b0;
    confirmed = '0;
    next_index = '0;

    s4_state.gen = s4_ctx_q.info.gen;
    s4_state.prev_period = s4_ctx_q.info.period;
    s4_state.known = s4_ctx_q.gidx_known && s4_ctx_q.periods_known &&
        s4_ctx_q.periods <= CountW'(MAX_PERIODS);
    s4_state.gen_next = s4_ctx_q.gen_sum[SEC_IDX_W-1:0];
    s4_state.prev_sign = s4_ctx_q.info.sign;
    s4_state.prev_valid = s4_ctx_q.usable;

    if (s4_ctx_q.in_sync) begin
      s4_state.synced = 1'b1;
      s4_state.pol = s4_pol_q;
      s4_state.count = s4_loss_count_q;
      s4_state.pos_next = s4_ctx_q.pos_sum[SEC_IDX_W-1:0];
      s4_state.unchecked = s4_unchecked_q;
      s4_state.verify = s4_verify_start_q ||
          (s4_ctx_q.state.verify && s4_state.pos_next != s4_ctx_q.cfg.len_m1);
      if (s4_lost_q) begin
        // back to the search, which starts from no candidates removed
        s4_lost = 1'b1;
        s4_state.synced = 1'b0;
        s4_state.pol = 1'b0;
        s4_state.count = '0;
        s4_state.pos_next = '0;
        s4_state.unchecked = '0;
        s4_state.verify = 1'b0;
        if (s4_ctx_q.cfg.mode == SyncSecondary) begin
          s4_state.pos_mask = length_mask(s4_ctx_q.cfg.len_m1);
          s4_state.neg_mask = length_mask(s4_ctx_q.cfg.len_m1);
        end
      end
    end else if (s4_ctx_q.in_search && s4_ctx_q.cfg.mode == SyncSecondary) begin
      if (!s4_any_q) begin
        s4_state.pos_mask = length_mask(s4_ctx_q.cfg.len_m1);
        s4_state.neg_mask = length_mask(s4_ctx_q.cfg.len_m1);
      end else begin
        s4_state.pos_mask = s4_pos_mask_q;
        s4_state.neg_mask = s4_neg_mask_q;
        if (!s4_many_q && s4_ctx_q.usable && s4_ctx_q.gidx_known) begin
          if (s4_ctx_q.restart) begin
            confirmed = CONFIRM_W'(1);
          end else if (s4_ctx_q.state.count == '1) begin
            confirmed = '1;
          end else begin
            confirmed = s4_ctx_q.state.count + 1'b1;
          end
        end
      end
      s4_state.count = confirmed;
      if (confirmed != '0 && confirmed >= s4_ctx_q.cfg.confirm && s4_state.known) begin
        s4_declare = 1'b1;
        next_index = s4_position_q == s4_ctx_q.cfg.len_m1 ? '0 : s4_position_q + 1'b1;
        s4_state.synced = 1'b1;
        s4_state.pol = !s4_pos_mask_q[s4_position_q];
        s4_state.count = '0;
        s4_state.pos_next = s4_position_q;
        s4_state.align_pending = 1'b1;
        s4_state.align_index = next_index;
        s4_result.sec_post = 1'b1;
        s4_result.sec_index = next_index;
      end
    end else if (s4_ctx_q.in_search && s4_ctx_q.cfg.mode == SyncBit) begin
      s4_state.pos_mask[$bits(hist_t)-1:0] = s4_hist_q;
      s4_state.rounds = s4_rounds_q;
      if (s4_bit_restart_q) begin
        s4_state.pos_next = '0;
      end else begin
        s4_state.pos_next = s4_round_done_q ? '0 : s4_ctx_q.state.pos_next + 1'b1;
      end
      if (s4_evaluate) begin
        s4_state.pos_mask = '0;
        s4_state.rounds   = '0;
        if (s4_margin) begin
          s4_declare = 1'b1;
          s4_state.synced = 1'b1;
          s4_state.pol = s4_ctx_q.info.sign;
          s4_state.count = '0;
          s4_state.pos_next = s4_peak_bin_q == '0 ? '0 :
              SEC_IDX_W'(s4_ctx_q.cfg.len_m1) + 1'b1 - SEC_IDX_W'(s4_peak_bin_q);
        end
      end
    end

    s4_gained = s4_declare;

    s4_result.on = s4_ctx_q.cfg.mode != SyncOff;
    s4_result.synced = s4_state.synced;
    s4_result.verify = s4_state.verify;
    s4_result.cycle_end = s4_state.synced && s4_state.pos_next == s4_ctx_q.cfg.len_m1;
  end

  // stage 5, write-back and results
  sync_result_t s5_result_q;
  logic s5_gained_q;
  logic s5_lost_q;
  logic [NumChannels-1:0] synced_q;
  logic [NumChannels-1:0] pol_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q  <= 1'b0;
      s5_gained_q <= 1'b0;
      s5_lost_q   <= 1'b0;
    end else begin
      s5_valid_q  <= s4_valid_q;
      s5_gained_q <= s4_valid_q && s4_gained;
      s5_lost_q   <= s4_valid_q && s4_lost;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      s5_chan_q   <= s4_ctx_q.info.chan;
      s5_state_q  <= s4_state;
      s5_result_q <= s4_result;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      synced_q <= '0;
      pol_q <= '0;
    end else if (s5_valid_q) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if (ChanAddrW'(s5_chan_q) == ChanAddrW'(c)) begin
          synced_q[c] <= s5_state_q.synced;
          pol_q[c] <= s5_state_q.pol;
        end
      end
    end
  end

  assign result_valid_o = s5_valid_q;
  assign result_o = s5_result_q;
  assign synced_o = synced_q;
  assign pol_o = pol_q;
  assign gained_o = s5_gained_q;
  assign lost_o = s5_lost_q;

  logic unused;
  assign unused = ^{taken_i, s4_ctx_q};

  `CSH_ASSERT_STATIC(ChannelsFit, NumChannels <= PaddedChannels)
  `CSH_ASSERT_NEVER(
      ChannelTwiceInFlight,
      s0_valid_q && ((s1_valid_q && s1_info_q.chan == s0_info_q.chan) || (s2_valid_q && s2_ctx_q.info.chan == s0_info_q.chan) || (s3_valid_q && s3_ctx_q.info.chan == s0_info_q.chan) || (s4_valid_q && s4_ctx_q.info.chan == s0_info_q.chan) || (s5_valid_q && s5_chan_q == s0_info_q.chan)),
      clk_i, rst_ni)
  `CSH_ASSERT(SyncedChannelInRange, s5_valid_q |-> 32'(s5_chan_q) < NumChannels, clk_i, rst_ni)
  `CSH_ASSERT(DeclareOnlyWhenSearching, s4_valid_q && s4_declare |-> s4_ctx_q.in_search, clk_i,
              rst_ni)
  `CSH_ASSERT(MasksWithinLength,
              s5_valid_q && s5_state_q.synced |-> 32'(s5_state_q.pos_next) < SEC_W, clk_i, rst_ni)

endmodule
