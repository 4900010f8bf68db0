`include "csh_assert.svh"

module csh_dump_prompt
  import csh_pkg::*;
#(
    parameter  int unsigned NumChannels = 84,
    parameter  int unsigned Depth       = 32,
    localparam int unsigned LevelW      = $clog2(Depth + 3) + 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          load_valid_i,
    input  dump_t                         dump_i,
    input  logic                          enable_i,
    input  logic        [NumChannels-1:0] mask_i,
    output logic                          prompt_valid_o,
    output prompt_rec_t                   prompt_o,
    input  logic                          prompt_ready_i,
    output logic        [     LevelW-1:0] level_o,
    output logic                          drop_o,
    output logic                          irq_prompt_dropped_o
);

  typedef struct packed {
    index_t                index;
    gen_t                  gen;
    logic [DUMP_LEN_W-1:0] samples;
    dump_flags_t           flags;
    chan_t                 chan;
    acc_pair_t             prompt;
    logic [31:0]           period_count;
  } prompt_entry_t;

  logic [2**CHAN_W-1:0] mask_wide;

  assign mask_wide = (2 ** CHAN_W)'(mask_i);

  logic prompt_pending_q;
  prompt_entry_t prompt_pending_entry_q;
  logic prompt_fifo_ready;
  logic prompt_fifo_valid;
  prompt_entry_t prompt_head;
  logic prompt_drop;

  // The record is formed from the output register in the cycle after the take, because the
  // mask lookup behind the lane arbitration does not fit in the take cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prompt_pending_q <= 1'b0;
    end else begin
      prompt_pending_q <= load_valid_i && enable_i && mask_wide[dump_i.chan];
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_valid_i) begin
      prompt_pending_entry_q.index <= dump_i.index;
      prompt_pending_entry_q.gen <= dump_i.gen;
      prompt_pending_entry_q.samples <= dump_i.samples;
      prompt_pending_entry_q.flags <= dump_i.flags;
      prompt_pending_entry_q.chan <= dump_i.chan;
      prompt_pending_entry_q.prompt <= dump_i.acc[TapP];
      prompt_pending_entry_q.period_count <= dump_i.period_count;
    end
  end

  assign prompt_drop = prompt_pending_q && !prompt_fifo_ready;

  csh_rec_fifo #(
      .Depth(Depth),
      .Width($bits(prompt_entry_t))
  ) u_prompt_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (prompt_pending_q),
      .in_ready_o (prompt_fifo_ready),
      .in_data_i  (prompt_pending_entry_q),
      .out_valid_o(prompt_fifo_valid),
      .out_ready_i(prompt_ready_i),
      .out_data_o (prompt_head),
      .level_o    (level_o)
  );

  always_comb begin
    prompt_o = '0;
    prompt_o.index = prompt_head.index;
    prompt_o.gen = prompt_head.gen;
    prompt_o.rtype = RecPrompt;
    prompt_o.samples = prompt_head.samples;
    prompt_o.flags = prompt_head.flags;
    prompt_o.chan = prompt_head.chan;
    prompt_o.p_i = prompt_head.prompt.i;
    prompt_o.p_q = prompt_head.prompt.q;
    prompt_o.period_count = prompt_head.period_count;
  end

  assign prompt_valid_o = prompt_fifo_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_prompt_dropped_o <= 1'b0;
    end else begin
      irq_prompt_dropped_o <= prompt_drop;
    end
  end

  assign drop_o = prompt_drop;

  // a record holds the prompt tap alone
  logic unused;
  assign unused = ^{dump_i.carr_freq, dump_i.code_freq, dump_i.acc};

  `CSH_ASSERT(PromptHeld, prompt_valid_o && !prompt_ready_i |=> prompt_valid_o && $stable(prompt_o),
              clk_i, rst_ni)
  `CSH_ASSERT(DropRaisesInterrupt, prompt_drop |=> irq_prompt_dropped_o, clk_i, rst_ni)
  `CSH_COVER(PromptDropped, prompt_drop, clk_i, rst_ni)

endmodule
