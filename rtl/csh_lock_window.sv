`include "csh_assert.svh"

module csh_lock_window
  import csh_pkg::*;
  import csh_lock_pkg::*;
#(
    parameter  int unsigned NumChannels = 84,
    localparam int unsigned ChanAddrW   = $clog2(NumChannels)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        dump_valid_i,
    input  dump_t                       dump_i,
    input  logic                        dump_sync_i,
    input  logic      [WindowLog2W-1:0] window_log2_i,
    output logic                        operands_valid_o,
    output operands_t                   operands_o,
    output logic                        skip_o
);

  localparam int unsigned CountW = 8;
  localparam int unsigned ShiftW = 4;
  localparam logic signed [NormW-1:0] NormMax = 16'sd32767;

  typedef struct packed {
    logic [CountW-1:0]       count;
    logic [WindowLog2W-1:0]  window_log2;
    logic [ShiftW-1:0]       shift;
    logic signed [NormW-1:0] prev_i;
    logic signed [NormW-1:0] prev_q;
    logic                    prev_valid;
  } control_t;

  localparam int unsigned ControlW = $bits(control_t);

  function automatic logic signed [NormW-1:0] saturate(logic signed [ACC_W-1:0] value);
    if (value > ACC_W'(NormMax)) begin
      return NormMax;
    end else if (value < -ACC_W'(NormMax)) begin
      return -NormMax;
    end
    return value[NormW-1:0];
  endfunction

  // input stage
  logic [5:0] samples_msb;
  logic s1_valid_q;
  chan_t s1_chan_q;
  gen_t s1_gen_q;
  index_t s1_index_q;
  logic [DUMP_LEN_W-1:0] s1_samples_q;
  dump_flags_t s1_flags_q;
  acc_pair_t s1_prompt_q;
  logic s1_sync_q;
  logic [ShiftW-1:0] s1_shift_new_q;
  logic s1_known_q;
  logic [2**ChanAddrW-1:0] known_q;
  logic [ControlW-1:0] control_rdata;

  assign samples_msb = msb(SquareW'(dump_i.samples));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= dump_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dump_valid_i) begin
      s1_sync_q <= dump_sync_i;
      s1_chan_q <= dump_i.chan;
      s1_gen_q <= dump_i.gen;
      s1_index_q <= dump_i.index;
      s1_samples_q <= dump_i.samples;
      s1_flags_q <= dump_i.flags;
      s1_prompt_q <= dump_i.acc[TapP];
      s1_shift_new_q <= ShiftW'(samples_msb >> 1);
      s1_known_q <= known_q[ChanAddrW'(dump_i.chan)];
    end
  end

  // scale the prompt
  logic s1_restart;
  logic s1_skip;
  control_t s1_control;
  logic s1_fresh;
  logic s1_use_prev;
  logic [ShiftW-1:0] s1_shift;
  logic [WindowLog2W-1:0] s1_window_log2;
  logic signed [ACC_W-1:0] s1_i_shifted;
  logic signed [ACC_W-1:0] s1_q_shifted;
  logic signed [NormW-1:0] s1_i;
  logic signed [NormW-1:0] s1_q;

  assign s1_restart = s1_flags_q.first || s1_flags_q.reseed || !s1_known_q;
  assign s1_skip = s1_flags_q.truncated || s1_flags_q.invalid;
  assign s1_control = s1_restart ? '0 : control_t'(control_rdata);
  assign s1_fresh = s1_control.count == '0;
  assign s1_use_prev = !s1_skip && s1_control.prev_valid;
  assign s1_shift = s1_fresh ? s1_shift_new_q : s1_control.shift;
  assign s1_window_log2 = s1_fresh ? window_log2_i : s1_control.window_log2;
  assign s1_i_shifted = s1_prompt_q.i >>> s1_shift;
  assign s1_q_shifted = s1_prompt_q.q >>> s1_shift;
  assign s1_i = saturate(s1_i_shifted);
  assign s1_q = saturate(s1_q_shifted);

  // Operands of the products, zero where the dump adds nothing. Each partial product reads its
  // own copy of its two bytes, and keep stops synthesis from joining the copies, because one
  // register per operand would load some 65 gates.
  logic [Products-1:0][NormW-1:0] s1_operand_a;
  logic [Products-1:0][NormW-1:0] s1_operand_b;

  always_comb begin
    s1_operand_a[ProdII] = s1_skip ? '0 : s1_i;
    s1_operand_b[ProdII] = s1_skip ? '0 : s1_i;
    s1_operand_a[ProdQQ] = s1_skip ? '0 : s1_q;
    s1_operand_b[ProdQQ] = s1_skip ? '0 : s1_q;
    s1_operand_a[ProdPrevII] = s1_use_prev ? s1_control.prev_i : '0;
    s1_operand_b[ProdPrevII] = s1_i;
    s1_operand_a[ProdPrevQQ] = s1_use_prev ? s1_control.prev_q : '0;
    s1_operand_b[ProdPrevQQ] = s1_q;
    s1_operand_a[ProdPrevIQ] = s1_use_prev ? s1_control.prev_i : '0;
    s1_operand_b[ProdPrevIQ] = s1_q;
    s1_operand_a[ProdPrevQI] = s1_use_prev ? s1_control.prev_q : '0;
    s1_operand_b[ProdPrevQI] = s1_i;
  end

  logic s2_valid_q;
  tag_t s2_tag_q;
  control_t s2_control_q;
  logic [ShiftW-1:0] s2_shift_q;
  logic [DUMP_LEN_W-1:0] s2_samples_q;
  logic signed [NormW-1:0] s2_i_q;
  logic signed [NormW-1:0] s2_q_q;
  (* keep *) logic [Products-1:0][Parts-1:0][ByteW-1:0] s2_byte_a_q;
  (* keep *) logic [Products-1:0][Parts-1:0][ByteW-1:0] s2_byte_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  // part p takes byte p[1] of operand a and byte p[0] of operand b
  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_tag_q.chan <= s1_chan_q;
      s2_tag_q.gen <= s1_gen_q;
      s2_tag_q.apply_index <= s1_index_q;
      s2_tag_q.restart <= s1_restart;
      s2_tag_q.skip <= s1_skip;
      s2_tag_q.complete <= 1'b0;
      s2_tag_q.sync <= s1_sync_q;
      s2_tag_q.window_log2 <= s1_window_log2;
      s2_control_q <= s1_control;
      s2_shift_q <= s1_shift;
      s2_samples_q <= s1_samples_q;
      s2_i_q <= s1_i;
      s2_q_q <= s1_q;
      for (int unsigned k = 0; k < Products; k++) begin
        for (int unsigned p = 0; p < Parts; p++) begin
          s2_byte_a_q[k][p] <= s1_operand_a[k][ByteW*p[1]+:ByteW];
          s2_byte_b_q[k][p] <= s1_operand_b[k][ByteW*p[0]+:ByteW];
        end
      end
    end
  end

  // window control, read with the dump and written back two cycles later
  logic s2_complete;
  logic [CountW-1:0] s2_count;
  control_t s2_control_next;

  assign s2_count = s2_control_q.count + 1'b1;
  assign s2_complete = !s2_tag_q.skip && s2_count == (CountW'(1) << s2_tag_q.window_log2);

  always_comb begin
    s2_control_next = s2_control_q;
    s2_control_next.prev_valid = 1'b0;
    if (!s2_tag_q.skip) begin
      s2_control_next.count = s2_complete ? '0 : s2_count;
      s2_control_next.window_log2 = s2_tag_q.window_log2;
      s2_control_next.shift = s2_shift_q;
      s2_control_next.prev_i = s2_i_q;
      s2_control_next.prev_q = s2_q_q;
      s2_control_next.prev_valid = 1'b1;
    end
  end

  csh_ram_1r1w #(
      .Depth(NumChannels),
      .Width(ControlW)
  ) u_control_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (s2_valid_q),
      .waddr_i(ChanAddrW'(s2_tag_q.chan)),
      .wdata_i(s2_control_next),
      .re_i   (dump_valid_i),
      .raddr_i(ChanAddrW'(dump_i.chan)),
      .rdata_o(control_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= '0;
    end else if (s2_valid_q) begin
      known_q[ChanAddrW'(s2_tag_q.chan)] <= 1'b1;
    end
  end

  // to the products, with the completion of the window in the tag
  always_comb begin
    operands_o.tag = s2_tag_q;
    operands_o.tag.complete = s2_complete;
    operands_o.samples = s2_samples_q;
    operands_o.byte_a = s2_byte_a_q;
    operands_o.byte_b = s2_byte_b_q;
  end

  assign operands_valid_o = s2_valid_q;
  assign skip_o = s2_valid_q && s2_tag_q.skip;

  logic unused;
  assign unused = ^{dump_i.period_count, dump_i.carr_freq, dump_i.code_freq, dump_i.acc[TapVe],
                    dump_i.acc[TapE], dump_i.acc[TapL], dump_i.acc[TapVl], dump_i.flags.slew,
                    s1_flags_q.slew};

  `CSH_ASSERT_KNOWN(DumpValidKnown, dump_valid_i, clk_i, rst_ni)
  `CSH_ASSERT(DumpChannelInRange, dump_valid_i |-> 32'(dump_i.chan) < NumChannels, clk_i, rst_ni)
  // both window words are written back two cycles after they are read
  `CSH_ASSERT_NEVER(
      ChannelTwiceInFlight,
      dump_valid_i && ((s1_valid_q && s1_chan_q == dump_i.chan) || (s2_valid_q && s2_tag_q.chan == dump_i.chan)),
      clk_i, rst_ni)
  `CSH_ASSERT(CountBelowWindow,
              s2_valid_q && !s2_tag_q.skip |-> s2_count <= (CountW'(1) << s2_tag_q.window_log2),
              clk_i, rst_ni)

endmodule
