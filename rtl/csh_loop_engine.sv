`include "csh_assert.svh"

module csh_loop_engine
  import csh_pkg::*;
  import csh_loop_pkg::*;
#(
    parameter int unsigned  NumLanes    = 6,
    localparam int unsigned NumChannels = NumLanes * SLOTS
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  round_t   round_i,
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,
    input  logic     dump_valid_i,
    input  dump_t    dump_i,
    output logic     dump_ready_o,
    output logic     upd_valid_o,
    output update_t  upd_o,
    input  logic     upd_ready_i,
    output logic     irq_loop_late_o
);

  localparam int unsigned QueueDepth = 96;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned OutDepth = 16;
  localparam int unsigned OutPtrW = $clog2(OutDepth);
  localparam int unsigned ChanAddrW = $clog2(NumChannels);
  localparam int unsigned CoefAddrW = $clog2(NumChannels * SETS);
  localparam int unsigned PipeDepth = ISSUE_TO_DONE;
  localparam int unsigned ReadLate = ISSUE_TO_FILTER - 1;

  // fields carried from the state read to the loop filter
  typedef struct packed {
    chan_t                    chan;
    gen_t                     gen;
    index_t                   index;
    logic                     run;
    logic                     reseed;
    logic                     write_state;
    logic                     truncated;
    logic                     slew;
    carr_mode_e               carr_mode;
    logic                     code_en;
    logic [SET_W-1:0]         set;
    logic [BUMP_COUNT_W-1:0]  bump_count;
    logic                     prev_valid;
    logic signed [BUMP_W-1:0] bump;
    sum16_t                   prompt;
    logic [NCO_W-1:0]         carr_freq;
    logic [NCO_W-1:0]         nominal;
    logic [AID_W-1:0]         aid;
  } head_t;

  // fields carried from the loop filter to the write-back
  typedef struct packed {
    chan_t                    chan;
    gen_t                     gen;
    logic                     run;
    logic                     write_state;
    logic                     truncated;
    logic                     carr_vld;
    logic                     code_vld;
    sum16_t                   prompt;
    logic signed [BUMP_W-1:0] bump;
    logic                     jump;
    logic                     jump_neg;
  } tail_t;

  // reset release
  logic running_q;
  logic phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      phase_q   <= 1'b0;
    end else begin
      running_q <= 1'b1;
      phase_q   <= !phase_q;
    end
  end

  // input normalization, one dump per cycle
  logic                                  dump_fire;
  logic        [NORM_LAT-1:0]            in_valid_q;
  loop_job_t                             in_side_q  [NORM_LAT];
  logic signed [  2*TAPS-1:0][SUM_W-1:0] in_norm;
  loop_job_t                             in_job;

  assign dump_fire = dump_valid_i && dump_ready_o;

  csh_loop_norm #(
      .Count(2 * TAPS),
      .InW  (ACC_W)
  ) u_in_norm (
      .clk_i (clk_i),
      .data_i(dump_i.acc),
      .data_o(in_norm)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= '0;
    end else begin
      in_valid_q <= {in_valid_q[NORM_LAT-2:0], dump_fire};
    end
  end

  always_ff @(posedge clk_i) begin
    in_side_q[0].chan       <= dump_i.chan;
    in_side_q[0].gen        <= dump_i.gen;
    in_side_q[0].index      <= dump_i.index;
    in_side_q[0].flags      <= dump_i.flags;
    in_side_q[0].period_low <= dump_i.period_count[PERIOD_LOW_W-1:0];
    in_side_q[0].carr_freq  <= dump_i.carr_freq;
    in_side_q[0].code_freq  <= dump_i.code_freq;
    in_side_q[0].sums       <= '0;
    for (int i = 1; i < NORM_LAT; i++) begin
      in_side_q[i] <= in_side_q[i-1];
    end
  end

  always_comb begin
    in_job      = in_side_q[NORM_LAT-1];
    in_job.sums = sums_t'(in_norm);
  end

  // input queue
  typedef struct packed {
    logic  truncated;
    chan_t chan;
  } queue_tag_t;

  logic       [QueuePtrW-1:0] wr_ptr_q;
  logic       [QueuePtrW-1:0] rd_ptr_q;
  logic       [  QueuePtrW:0] count_q;
  logic                       queue_push;
  logic                       issue;
  chan_t                      head_chan;
  logic                       head_truncated;
  queue_tag_t                 in_tag;
  queue_tag_t                 queue_tag;
  loop_job_t                  job_rdata;

  assign queue_push = in_valid_q[NORM_LAT-1];
  assign dump_ready_o = running_q &&
      (32'(count_q) + 32'(in_valid_q[0]) + 32'(in_valid_q[1])) < QueueDepth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (queue_push) begin
        wr_ptr_q <= wr_ptr_q == QueuePtrW'(QueueDepth - 1) ? '0 : wr_ptr_q + 1'b1;
      end
      if (issue) begin
        rd_ptr_q <= rd_ptr_q == QueuePtrW'(QueueDepth - 1) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + (QueuePtrW + 1)'(queue_push) - (QueuePtrW + 1)'(issue);
    end
  end

  csh_ram_1r1w #(
      .Depth(QueueDepth),
      .Width($bits(loop_job_t))
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (queue_push),
      .waddr_i(wr_ptr_q),
      .wdata_i(in_job),
      .re_i   (issue),
      .raddr_i(rd_ptr_q),
      .rdata_o(job_rdata)
  );

  assign in_tag.truncated = in_job.flags.truncated;
  assign in_tag.chan      = in_job.chan;

  csh_regfile #(
      .Depth        (QueueDepth),
      .Width        ($bits(queue_tag_t)),
      .ReadPorts    (1),
      .ResetContents(1'b0)
  ) u_queue_tag (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (queue_push),
      .waddr_i(wr_ptr_q),
      .wdata_i(in_tag),
      .raddr_i(rd_ptr_q),
      .rdata_o(queue_tag)
  );

  // Head channel, looked up in the cycle before each issue slot. With the queue empty, the head
  // is the dump written in that cycle, whose entry cannot be read yet.
  logic [NumChannels-1:0] head_select;
  logic [NumChannels-1:0] head_select_q;
  logic                   head_truncated_q;

  always_comb begin
    head_chan      = count_q == '0 ? in_tag.chan : queue_tag.chan;
    head_truncated = count_q == '0 ? in_tag.truncated : queue_tag.truncated;
    for (int c = 0; c < NumChannels; c++) begin
      head_select[c] = head_chan == chan_t'(c);
    end
  end

  always_ff @(posedge clk_i) begin
    head_select_q    <= head_select;
    head_truncated_q <= head_truncated;
  end

  // Issue, one dump every second cycle when the output has room. A truncated dump writes no
  // state row and does not wait for its channel. Otherwise a disable-now dump right behind its
  // channel's epoch dump would hold the whole queue for 48 cycles.
  logic  [NumChannels-1:0] busy_q;
  logic  [NumChannels-1:0] seeded_q;
  logic  [            4:0] inflight_q;
  logic  [      OutPtrW:0] out_count_q;
  logic                    issue_slot;
  logic                    done_valid;
  tail_t                   tail_done;
  chan_t                   head_chan_q;

  always_ff @(posedge clk_i) begin
    head_chan_q <= head_chan;
  end

  assign issue_slot = running_q && !phase_q;
  assign issue = issue_slot && count_q != '0 &&
      ((busy_q & head_select_q) == '0 || head_truncated_q) &&
      (32'(out_count_q) + 32'(inflight_q)) < OutDepth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + 5'(issue) - 5'(done_valid);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (issue && head_select_q[c] && !head_truncated_q) begin
          busy_q[c] <= 1'b1;
        end else if (done_valid && !tail_done.truncated && tail_done.chan == chan_t'(c)) begin
          busy_q[c] <= 1'b0;
        end
      end
    end
  end

  // pipeline valid bits, bit k is the cycle k + 1 after issue
  logic [  PipeDepth-1:0] pipe_valid_q;
  logic [NumChannels-1:0] issue_select_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[PipeDepth-2:0], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    issue_select_q <= head_select_q;
  end

  assign done_valid = pipe_valid_q[PipeDepth-1];

  // per-channel registers and the tracking state, read at issue
  loop_ctrl_t                  ctrl_read;
  logic        [    AID_W-1:0] aid_read;
  logic        [    NCO_W-1:0] nominal_read;
  loop_ctrl_t                  ctrl;
  logic        [    AID_W-1:0] aid_scale;
  logic        [    NCO_W-1:0] nominal;
  coef_set_t                   coef;
  loop_track_t                 track_rdata;
  logic                        track_we;
  loop_track_t                 track_wdata;
  logic                        coef_re;
  logic        [CoefAddrW-1:0] coef_raddr;
  logic                        ev_update;
  logic                        ev_skip;
  logic                        ev_late;
  logic                        ev_jump;
  logic                        ev_slack_valid;
  logic signed [         15:0] ev_slack;

  csh_loop_regs #(
      .NumChannels(NumChannels)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .reg_req_i       (reg_req_i),
      .reg_rsp_o       (reg_rsp_o),
      .host_slot_i     (issue_slot),
      .dp_chan_i       (head_chan_q),
      .dp_ctrl_o       (ctrl_read),
      .dp_aid_o        (aid_read),
      .dp_nominal_o    (nominal_read),
      .dp_coef_re_i    (coef_re),
      .dp_coef_addr_i  (coef_raddr),
      .dp_coef_o       (coef),
      .queue_count_i   (7'(count_q)),
      .pipe_count_i    (inflight_q),
      .out_count_i     (5'(out_count_q)),
      .ev_update_i     (ev_update),
      .ev_skip_i       (ev_skip),
      .ev_late_i       (ev_late),
      .ev_jump_i       (ev_jump),
      .ev_slack_valid_i(ev_slack_valid),
      .ev_slack_i      (ev_slack)
  );

  always_ff @(posedge clk_i) begin
    ctrl      <= ctrl_read;
    aid_scale <= aid_read;
    nominal   <= nominal_read;
  end

  csh_ram_1r1w #(
      .Depth(NumChannels),
      .Width($bits(loop_track_t))
  ) u_track (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (track_we),
      .waddr_i(ChanAddrW'(tail_done.chan)),
      .wdata_i(track_wdata),
      .re_i   (issue),
      .raddr_i(ChanAddrW'(head_chan_q)),
      .rdata_o(track_rdata)
  );

  // dump handling
  logic                    d0_valid;
  logic                    seeded;
  logic                    enabled;
  logic                    run;
  logic                    reseed;
  logic                    prompt_stale;
  logic  [NumChannels-1:0] prompt_stale_q;
  head_t                   head_d0;
  head_t                   head_e0_q;

  assign d0_valid = pipe_valid_q[0];
  assign seeded = (seeded_q & issue_select_q) != '0;
  assign prompt_stale = (prompt_stale_q & issue_select_q) != '0;
  assign enabled = ctrl.enable;
  assign run = enabled && !job_rdata.flags.truncated && !job_rdata.flags.invalid;
  assign reseed = enabled && !job_rdata.flags.truncated && (job_rdata.flags.reseed || !seeded);

  always_comb begin
    head_d0.chan        = job_rdata.chan;
    head_d0.gen         = job_rdata.gen;
    head_d0.index       = job_rdata.index;
    head_d0.run         = run;
    head_d0.reseed      = reseed;
    head_d0.write_state = enabled;
    head_d0.truncated   = job_rdata.flags.truncated;
    head_d0.slew        = job_rdata.flags.slew;
    head_d0.carr_mode   = ctrl.carr_mode;
    head_d0.code_en     = ctrl.code_en;
    head_d0.set         = ctrl.set;
    head_d0.bump_count  = ctrl.bump_count;
    head_d0.prev_valid  = seeded && !reseed && track_rdata.prev_valid && !prompt_stale;
    head_d0.bump        = reseed ? '0 : track_rdata.bump;
    head_d0.prompt      = job_rdata.sums[TapP];
    head_d0.carr_freq   = job_rdata.carr_freq;
    head_d0.nominal     = nominal;
    head_d0.aid         = aid_scale;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seeded_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (d0_valid && issue_select_q[c] && !enabled) begin
          seeded_q[c] <= 1'b0;
        end else if (d0_valid && issue_select_q[c] && reseed) begin
          seeded_q[c] <= 1'b1;
        end
      end
    end
  end

  // A truncated dump can overtake the write-back of its channel's previous dump, whose state row
  // marks the prompt valid. The flag keeps the prompt stale from the truncated dump's first
  // cycle until the channel's next dump that is not truncated.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prompt_stale_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (d0_valid && issue_select_q[c]) begin
          prompt_stale_q[c] <= job_rdata.flags.truncated;
        end
      end
    end
  end

  // period count of the channel's last dump, read at issue and written for every dump
  loop_period_t period_read;
  loop_period_t period_last_q;
  loop_period_t period_wdata;

  assign period_wdata.valid = enabled;
  assign period_wdata.count = job_rdata.period_low;

  csh_regfile #(
      .Depth        (NumChannels),
      .Width        ($bits(loop_period_t)),
      .ReadPorts    (1),
      .ResetContents(1'b1)
  ) u_period (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (d0_valid),
      .waddr_i(ChanAddrW'(job_rdata.chan)),
      .wdata_i(period_wdata),
      .raddr_i(ChanAddrW'(head_chan_q)),
      .rdata_o(period_read)
  );

  always_ff @(posedge clk_i) begin
    period_last_q <= period_read;
  end

  sum16_t [        TAPS-1:0] sums_e0_q;
  sum16_t                    prev_e0_q;
  logic                      costas_e0_q;
  logic   [       NCO_W-1:0] code_freq_e0_q;
  logic                      long_known_e0_q;
  logic   [       SET_W-1:0] long_set_e0_q;
  logic   [PERIOD_LOW_W-1:0] period_now_e0_q;
  logic   [PERIOD_LOW_W-1:0] period_last_e0_q;

  always_ff @(posedge clk_i) begin
    head_e0_q        <= head_d0;
    sums_e0_q        <= job_rdata.sums;
    prev_e0_q        <= track_rdata.prev;
    costas_e0_q      <= ctrl.costas;
    code_freq_e0_q   <= job_rdata.code_freq;
    long_known_e0_q  <= ctrl.long_en && period_last_q.valid && !job_rdata.flags.first;
    long_set_e0_q    <= ctrl.long_set;
    period_now_e0_q  <= job_rdata.period_low;
    period_last_e0_q <= period_last_q.count;
  end

  // a dump over more than one code period takes the long-integration set
  logic  [PERIOD_LOW_W-1:0] periods_covered;
  logic                     long_dump;
  head_t                    head_e0;

  assign periods_covered = period_now_e0_q - period_last_e0_q;
  assign long_dump       = long_known_e0_q && periods_covered > PERIOD_LOW_W'(1);

  always_comb begin
    head_e0     = head_e0_q;
    head_e0.set = long_dump ? long_set_e0_q : head_e0_q.set;
  end

  // discriminators
  logic signed [ERR_W-1:0] phase_err;
  logic signed [ERR_W-1:0] freq_err;
  logic signed [ERR_W-1:0] code_err;
  logic                    bump_up;
  logic                    bump_down;

  csh_loop_disc u_disc (
      .clk_i      (clk_i),
      .sums_i     (sums_e0_q),
      .prev_i     (prev_e0_q),
      .costas_i   (costas_e0_q),
      .phase_err_o(phase_err),
      .freq_err_o (freq_err),
      .code_err_o (code_err),
      .bump_up_o  (bump_up),
      .bump_down_o(bump_down)
  );

  // code integrator seed, sat32(code_freq - nominal - aid(carr_freq))
  localparam int unsigned SeedW = NCO_W + 3;
  localparam int unsigned SeedLat = AID_LAT + ADD_LAT;

  logic signed [     31:0] seed_aid;
  logic        [NCO_W-1:0] seed_code_freq;
  logic        [NCO_W-1:0] seed_nominal;
  logic signed [SeedW-1:0] seed_sum;
  logic signed [     31:0] code_seed;

  csh_loop_aid u_seed_aid (
      .clk_i  (clk_i),
      .freq_i ($signed(head_e0_q.carr_freq)),
      .scale_i(head_e0_q.aid),
      .aid_o  (seed_aid)
  );

  csh_loop_delay #(
      .Width(2 * NCO_W),
      .Depth(AID_LAT)
  ) u_seed_wait (
      .clk_i (clk_i),
      .data_i({code_freq_e0_q, head_e0_q.nominal}),
      .data_o({seed_code_freq, seed_nominal})
  );

  // both subtrahends inverted, and the two ones that complete them carried in
  csh_loop_add48 #(
      .Width   (SeedW),
      .CarryIn (2),
      .MinValue(SeedW'(32'sh8000_0000)),
      .MaxValue(SeedW'(32'sh7fff_ffff))
  ) u_seed_add (
      .clk_i(clk_i),
      .a_i  ($signed({3'b000, seed_code_freq})),
      .b_i  (~$signed({3'b000, seed_nominal})),
      .c_i  (~SeedW'(seed_aid)),
      .sum_o(seed_sum)
  );

  csh_loop_delay #(
      .Width(32),
      .Depth(DISC_LAT - SeedLat)
  ) u_seed_delay (
      .clk_i (clk_i),
      .data_i(32'(seed_sum)),
      .data_o(code_seed)
  );

  // fields to the loop filter; integrators and coefficients are read one cycle before it
  head_t head_late;
  head_t head_filter_q;

  csh_loop_delay #(
      .Width($bits(head_t)),
      .Depth(DISC_LAT - 1)
  ) u_head_delay (
      .clk_i (clk_i),
      .data_i(head_e0),
      .data_o(head_late)
  );

  always_ff @(posedge clk_i) begin
    head_filter_q <= head_late;
  end

  loop_int_t int_rdata;
  logic      int_we;
  loop_int_t int_wdata;

  assign coef_re    = pipe_valid_q[ReadLate-1];
  assign coef_raddr = CoefAddrW'({head_late.chan, head_late.set});

  csh_ram_1r1w #(
      .Depth(NumChannels),
      .Width($bits(loop_int_t))
  ) u_int (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (int_we),
      .waddr_i(ChanAddrW'(tail_done.chan)),
      .wdata_i(int_wdata),
      .re_i   (coef_re),
      .raddr_i(ChanAddrW'(head_late.chan)),
      .rdata_o(int_rdata)
  );

  // loop filters
  loop_int_t             int_new;
  logic      [NCO_W-1:0] carr_new;
  logic      [NCO_W-1:0] code_new;

  csh_loop_filter u_filter (
      .clk_i       (clk_i),
      .phase_err_i (phase_err),
      .freq_err_i  (freq_err),
      .code_err_i  (code_err),
      .run_i       (head_filter_q.run),
      .carr_mode_i (head_filter_q.carr_mode),
      .code_en_i   (head_filter_q.code_en),
      .prev_valid_i(head_filter_q.prev_valid),
      .slew_i      (head_filter_q.slew),
      .reseed_i    (head_filter_q.reseed),
      .coef_i      (coef),
      .acc_a_i     (int_rdata.acc_a),
      .acc_f_i     (int_rdata.acc_f),
      .acc_c_i     (int_rdata.acc_c),
      .carr_freq_i (head_filter_q.carr_freq),
      .code_seed_i (code_seed),
      .nominal_i   (head_filter_q.nominal),
      .aid_scale_i (head_filter_q.aid),
      .acc_a_o     (int_new.acc_a),
      .acc_f_o     (int_new.acc_f),
      .acc_c_o     (int_new.acc_c),
      .carr_freq_o (carr_new),
      .code_freq_o (code_new)
  );

  // bump-jump counter
  logic signed [BUMP_W:0] bump_step;
  logic signed [BUMP_W:0] bump_limit;
  logic signed [BUMP_W:0] bump_next;
  logic                   jump;
  logic                   jump_neg;
  tail_t                  tail_filter;
  tail_t                  tail_q;

  localparam logic signed [BUMP_W:0] BumpOne = 1;

  assign bump_limit = $signed({2'b00, head_filter_q.bump_count});

  always_comb begin
    bump_step = (BUMP_W + 1)'(head_filter_q.bump);
    if (bump_up) begin
      bump_step = bump_step + BumpOne;
    end else if (bump_down) begin
      bump_step = bump_step - BumpOne;
    end else if (bump_step > 0) begin
      bump_step = bump_step - BumpOne;
    end else if (bump_step < 0) begin
      bump_step = bump_step + BumpOne;
    end
    jump      = 1'b0;
    jump_neg  = 1'b0;
    bump_next = (BUMP_W + 1)'(head_filter_q.bump);
    if (head_filter_q.run && !head_filter_q.slew) begin
      if (head_filter_q.bump_count == '0) begin
        bump_next = '0;
      end else if (bump_step >= bump_limit) begin
        jump      = 1'b1;
        bump_next = '0;
      end else if (bump_step <= -bump_limit) begin
        jump      = 1'b1;
        jump_neg  = 1'b1;
        bump_next = '0;
      end else begin
        bump_next = bump_step;
      end
    end
  end

  always_comb begin
    tail_filter.chan        = head_filter_q.chan;
    tail_filter.gen         = head_filter_q.gen;
    tail_filter.run         = head_filter_q.run;
    tail_filter.write_state = head_filter_q.write_state;
    tail_filter.truncated   = head_filter_q.truncated;
    tail_filter.carr_vld    = head_filter_q.carr_mode != CarrOpen;
    tail_filter.code_vld    = head_filter_q.code_en;
    tail_filter.prompt      = head_filter_q.prompt;
    tail_filter.bump        = BUMP_W'(bump_next);
    tail_filter.jump        = jump;
    tail_filter.jump_neg    = jump_neg;
  end

  always_ff @(posedge clk_i) begin
    tail_q <= tail_filter;
  end

  csh_loop_delay #(
      .Width($bits(tail_t)),
      .Depth(FILTER_LAT - 1)
  ) u_tail_delay (
      .clk_i (clk_i),
      .data_i(tail_q),
      .data_o(tail_done)
  );

  // apply and late indexes
  index_t apply_index;
  index_t late_index;
  index_t apply_done;
  index_t late_done;

  csh_loop_add48 #(
      .Width   (INDEX_W),
      .Saturate(1'b0)
  ) u_apply_add (
      .clk_i(clk_i),
      .a_i  (head_filter_q.index),
      .b_i  (INDEX_W'(T_APPLY)),
      .c_i  ('0),
      .sum_o(apply_index)
  );

  csh_loop_add48 #(
      .Width   (INDEX_W),
      .Saturate(1'b0)
  ) u_late_add (
      .clk_i(clk_i),
      .a_i  (head_filter_q.index),
      .b_i  (INDEX_W'(T_APPLY - LATE_MARGIN)),
      .c_i  ('0),
      .sum_o(late_index)
  );

  csh_loop_delay #(
      .Width(2 * INDEX_W),
      .Depth(FILTER_LAT - ADD_LAT)
  ) u_index_delay (
      .clk_i (clk_i),
      .data_i({apply_index, late_index}),
      .data_o({apply_done, late_done})
  );

  // write-back and the update record
  logic      send;
  loop_upd_t upd_entry;

  assign send = done_valid && tail_done.run && (tail_done.carr_vld || tail_done.code_vld ||
      tail_done.jump);
  assign int_we = done_valid && tail_done.write_state && !tail_done.truncated;
  assign int_wdata = int_new;
  assign track_we = int_we;

  always_comb begin
    track_wdata.prev       = tail_done.prompt;
    track_wdata.prev_valid = tail_done.run;
    track_wdata.bump       = tail_done.bump;
  end

  always_comb begin
    upd_entry.chan        = tail_done.chan;
    upd_entry.gen         = tail_done.gen;
    upd_entry.apply_index = apply_done;
    upd_entry.late_index  = late_done;
    upd_entry.carr_vld    = tail_done.carr_vld;
    upd_entry.carr_freq   = tail_done.carr_vld ? carr_new : '0;
    upd_entry.code_vld    = tail_done.code_vld;
    upd_entry.code_freq   = tail_done.code_vld ? code_new : '0;
    upd_entry.slew_vld    = tail_done.jump;
    upd_entry.slew_neg    = tail_done.jump_neg;
  end

  // output queue and the late check
  csh_loop_out u_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .round_index_i(round_i.index),
      .push_i       (send),
      .entry_i      (upd_entry),
      .upd_valid_o  (upd_valid_o),
      .upd_o        (upd_o),
      .upd_ready_i  (upd_ready_i),
      .count_o      (out_count_q),
      .ev_update_o  (ev_update),
      .ev_late_o    (ev_late),
      .ev_jump_o    (ev_jump),
      .ev_slack_o   (ev_slack)
  );

  assign ev_slack_valid  = ev_update;
  assign irq_loop_late_o = ev_late;

  logic skip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q <= 1'b0;
    end else begin
      skip_q <= done_valid && !send;
    end
  end

  assign ev_skip = skip_q;

  logic unused_fields;
  assign unused_fields = ^{round_i.slot, round_i.start, round_i.meas_epoch, dump_i.samples,
                           dump_i.period_count[31:PERIOD_LOW_W], ctrl.rsvd, head_filter_q.set, bump_next[BUMP_W],
                           seed_sum[SeedW-1:32]};

  // queues and handshakes
  `CSH_ASSERT_NEVER(QueueOverflow, queue_push && count_q == (QueuePtrW + 1)'(QueueDepth), clk_i,
                    rst_ni)

  // with every code period at least 255 samples the queue never fills, so no dump waits
  `CSH_ASSERT(ForwardNeverHeld, running_q && dump_valid_i |-> dump_ready_o, clk_i, rst_ni)
  `CSH_ASSERT(OutCredit, 32'(out_count_q) + 32'(inflight_q) <= OutDepth, clk_i, rst_ni)
  `CSH_ASSERT(DumpKnown, dump_valid_i |-> !$isunknown(dump_i.chan), clk_i, rst_ni)
  `CSH_ASSERT(DumpChannelInRange, dump_valid_i |-> 32'(dump_i.chan) < NumChannels, clk_i, rst_ni)
  `CSH_ASSERT(NoReadyInReset, !running_q |-> !dump_ready_o, clk_i, 1'b1)

  // a channel never has two full dumps in the pipeline, and a full dump's write-back matches
  // its issue
  `CSH_ASSERT(WriteBackWasBusy,
              done_valid && !tail_done.truncated |-> busy_q[ChanAddrW'(tail_done.chan)], clk_i,
              rst_ni)
  `CSH_ASSERT(IssueAlternates, issue |=> !issue, clk_i, rst_ni)
  `CSH_COVER(ChannelBlocked,
             issue_slot && count_q != '0 && (busy_q & head_select_q) != '0 && !head_truncated_q,
             clk_i, rst_ni)
  `CSH_COVER(TruncatedOvertakes, issue && head_truncated_q && (busy_q & head_select_q) != '0,
             clk_i, rst_ni)

  // the head channel looked up a cycle early is still the one at the read pointer
  `CSH_ASSERT(HeadChannelCurrent, issue_slot && count_q != '0 |-> head_chan_q == queue_tag.chan,
              clk_i, rst_ni)
  `CSH_COVER(CreditBlocked,
             issue_slot && count_q != '0 && 32'(out_count_q) + 32'(inflight_q) >= OutDepth, clk_i,
             rst_ni)

  `CSH_ASSERT_STATIC(LatencyFits, PipeDepth == 48)

  // the integrator and coefficient reads one cycle before the filter must miss the issue slots
  `CSH_ASSERT_STATIC(ReadsOffIssueSlot, ISSUE_TO_FILTER % 2 == 0)

endmodule
