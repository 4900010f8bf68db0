`include "csh_assert.svh"

module csh_ring_burst
  import csh_pkg::*;
#(
    parameter int unsigned WordsW = 12
) (
    input logic clk_i,
    input logic rst_ni,

    // record to split into bursts
    input  logic                  start_i,
    input  logic [           1:0] start_ring_i,
    input  logic [          31:0] start_offset_i,
    input  logic [    WordsW-1:0] start_words_i,
    input  logic [AXI_ADDR_W-1:0] base_i,
    input  logic [          31:0] size_i,
    output logic                  busy_o,

    // burst bookkeeping, pushed on the address handshake
    input  logic        track_full_i,
    output logic        track_push_o,
    output logic [ 1:0] track_ring_o,
    output logic        track_last_o,
    output logic [31:0] track_end_o,
    output logic [ 4:0] track_beats_o,

    // address channel
    output logic                  awvalid_o,
    input  logic                  awready_i,
    output logic [AXI_ADDR_W-1:0] awaddr_o,
    output logic [           7:0] awlen_o
);

  localparam int unsigned MaxBeats = 16;
  localparam int unsigned BeatBytes = AXI_DATA_W / 8;
  localparam int unsigned PageBeats = 4096 / BeatBytes;

  typedef enum logic [2:0] {
    BurstIdle,
    BurstSetup,
    BurstSetupHigh,
    BurstLength,
    BurstIssue
  } burst_state_e;

  // the record's first address and ring space are added in two halves over two cycles
  localparam int unsigned AddrSplit = 20;
  localparam int unsigned LeftSplit = 16;

  burst_state_e                  state_q;
  logic         [           1:0] ring_q;
  logic         [AXI_ADDR_W-1:0] base_q;
  logic         [          31:0] size_q;
  logic         [          31:0] offset_q;
  logic         [AXI_ADDR_W-1:0] addr_q;
  logic         [          28:0] ring_left_q;
  logic         [    WordsW-1:0] words_left_q;
  logic         [           4:0] beats_q;
  logic                          wrap_q;
  logic                          last_q;
  logic                          setup_carry_q;
  logic                          setup_borrow_q;

  // burst length: record, ring end, 4 KiB page and burst limit, whichever is first
  logic         [           9:0] page_left;
  logic         [           4:0] beats;

  assign page_left = 10'(PageBeats) - 10'(addr_q[11:3]);

  always_comb begin
    beats = 5'(MaxBeats);
    if (words_left_q < WordsW'(MaxBeats)) begin
      beats = 5'(words_left_q);
    end
    if (ring_left_q < 29'(beats)) begin
      beats = 5'(ring_left_q);
    end
    if (page_left < 10'(beats)) begin
      beats = 5'(page_left);
    end
  end

  // next address, ring space and offset, from the low bits and a carried upper part
  localparam int unsigned PageW = 12;
  localparam int unsigned LeftLowW = 5;
  localparam int unsigned OffsetLowW = 8;

  logic [AXI_ADDR_W-PageW-1:0] addr_high_inc_q;
  logic [28-LeftLowW:0] left_high_dec_q;
  logic [31-OffsetLowW:0] offset_high_inc_q;

  // these follow their pointers every cycle, and a pointer never changes in the cycle before issue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_high_inc_q   <= '0;
      left_high_dec_q   <= '0;
      offset_high_inc_q <= '0;
    end else begin
      addr_high_inc_q   <= addr_q[AXI_ADDR_W-1:PageW] + 1'b1;
      left_high_dec_q   <= ring_left_q[28:LeftLowW] - 1'b1;
      offset_high_inc_q <= offset_q[31:OffsetLowW] + 1'b1;
    end
  end

  logic [PageW-3:0] addr_low_sum;
  logic [LeftLowW:0] left_low_diff;
  logic [OffsetLowW-3:0] offset_low_sum;
  logic [AXI_ADDR_W-1:0] addr_step;
  logic [28:0] left_step;
  logic [31:0] offset_step;

  assign addr_low_sum = {1'b0, addr_q[PageW-1:3]} + (PageW - 2)'(beats_q);
  assign left_low_diff = {1'b0, ring_left_q[LeftLowW-1:0]} - (LeftLowW + 1)'(beats_q);
  assign offset_low_sum = {1'b0, offset_q[OffsetLowW-1:3]} + (OffsetLowW - 2)'(beats_q);

  assign addr_step = {
    addr_low_sum[PageW-3] ? addr_high_inc_q : addr_q[AXI_ADDR_W-1:PageW],
    addr_low_sum[PageW-4:0],
    3'b000
  };
  assign left_step = {
    left_low_diff[LeftLowW] ? left_high_dec_q : ring_left_q[28:LeftLowW],
    left_low_diff[LeftLowW-1:0]
  };
  assign offset_step = {
    offset_low_sum[OffsetLowW-3] ? offset_high_inc_q : offset_q[31:OffsetLowW],
    offset_low_sum[OffsetLowW-4:0],
    3'b000
  };

  logic handshake;
  logic [31:0] next_offset;

  assign handshake   = awvalid_o && awready_i;
  assign next_offset = wrap_q ? '0 : offset_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= BurstIdle;
      ring_q         <= '0;
      base_q         <= '0;
      size_q         <= '0;
      offset_q       <= '0;
      addr_q         <= '0;
      ring_left_q    <= '0;
      words_left_q   <= '0;
      beats_q        <= '0;
      wrap_q         <= 1'b0;
      last_q         <= 1'b0;
      setup_carry_q  <= 1'b0;
      setup_borrow_q <= 1'b0;
    end else begin
      unique case (state_q)
        BurstIdle: begin
          if (start_i) begin
            state_q      <= BurstSetup;
            ring_q       <= start_ring_i;
            base_q       <= base_i;
            size_q       <= size_i;
            offset_q     <= start_offset_i;
            words_left_q <= start_words_i;
          end
        end
        BurstSetup: begin
          state_q <= BurstSetupHigh;
          {setup_carry_q, addr_q[AddrSplit-1:0]} <=
              {1'b0, base_q[AddrSplit-1:0]} + {1'b0, offset_q[AddrSplit-1:0]};
          addr_q[AXI_ADDR_W-1:AddrSplit] <= base_q[AXI_ADDR_W-1:AddrSplit];
          {setup_borrow_q, ring_left_q[LeftSplit-4:0]} <=
              {1'b0, size_q[LeftSplit-1:3]} - {1'b0, offset_q[LeftSplit-1:3]};
        end
        BurstSetupHigh: begin
          state_q <= BurstLength;
          addr_q[AXI_ADDR_W-1:AddrSplit] <= addr_q[AXI_ADDR_W-1:AddrSplit] +
              (AXI_ADDR_W - AddrSplit)'(offset_q[31:AddrSplit]) +
              (AXI_ADDR_W - AddrSplit)'(setup_carry_q);
          ring_left_q[28:LeftSplit-3] <= size_q[31:LeftSplit] - offset_q[31:LeftSplit] -
              (32 - LeftSplit)'(setup_borrow_q);
        end
        BurstLength: begin
          if (!track_full_i) begin
            state_q <= BurstIssue;
            beats_q <= beats;
            wrap_q  <= 29'(beats) == ring_left_q;
            last_q  <= WordsW'(beats) == words_left_q;
          end
        end
        BurstIssue: begin
          if (handshake) begin
            state_q      <= last_q ? BurstIdle : BurstLength;
            offset_q     <= next_offset;
            words_left_q <= words_left_q - WordsW'(beats_q);
            if (wrap_q) begin
              addr_q      <= base_q;
              ring_left_q <= size_q[31:3];
            end else begin
              addr_q      <= addr_step;
              ring_left_q <= left_step;
            end
          end
        end
        default: state_q <= BurstIdle;
      endcase
    end
  end

  assign busy_o        = state_q != BurstIdle;
  assign awvalid_o     = state_q == BurstIssue;
  assign awaddr_o      = addr_q;
  assign awlen_o       = 8'(beats_q - 1'b1);
  assign track_push_o  = handshake;
  assign track_ring_o  = ring_q;
  assign track_last_o  = last_q;
  assign track_end_o   = next_offset;
  assign track_beats_o = beats_q;

  `CSH_ASSERT(AwHeld, awvalid_o && !awready_i |=> awvalid_o && $stable(awaddr_o) && $stable(awlen_o
                                                                                               ),
              clk_i, rst_ni)
  `CSH_ASSERT(BurstLimit, awvalid_o |-> awlen_o < 8'(MaxBeats), clk_i, rst_ni)
  `CSH_ASSERT(NoPageCross, awvalid_o |-> 13'(awaddr_o[11:0]) + 13'({beats_q, 3'b000}) <= 13'd4096,
              clk_i, rst_ni)
  `CSH_ASSERT(NoRingEndCross, awvalid_o |-> 33'(offset_q) + 33'({beats_q, 3'b000}) <= 33'(size_q),
              clk_i, rst_ni)
  `CSH_ASSERT(AddressMatchesOffset, awvalid_o |-> awaddr_o == base_q + AXI_ADDR_W'(offset_q),
              clk_i, rst_ni)
  `CSH_ASSERT(AddressStep, awvalid_o |-> addr_step == awaddr_o + AXI_ADDR_W'({beats_q, 3'b000}),
              clk_i, rst_ni)
  `CSH_ASSERT(RingLeftStep, awvalid_o |-> left_step == ring_left_q - 29'(beats_q), clk_i, rst_ni)
  `CSH_ASSERT(OffsetStep, awvalid_o |-> offset_step == offset_q + {24'd0, beats_q, 3'b000}, clk_i,
              rst_ni)
  `CSH_ASSERT(BeatsNonZero, awvalid_o |-> beats_q != '0, clk_i, rst_ni)
  `CSH_ASSERT(AlignedAddress, awvalid_o |-> awaddr_o[2:0] == 3'b000, clk_i, rst_ni)
  `CSH_ASSERT(StartOnlyWhenIdle, start_i |-> state_q == BurstIdle, clk_i, rst_ni)
  `CSH_ASSERT(StartHasWords, start_i |-> start_words_i != '0, clk_i, rst_ni)
  `CSH_ASSERT_NEVER(PushWhenFull, track_push_o && track_full_i, clk_i, rst_ni)
  `CSH_COVER(
      CoverPageCut,
      state_q == BurstLength && !track_full_i && 10'(beats) == page_left && page_left < 10'(MaxBeats),
      clk_i, rst_ni)
  `CSH_COVER(CoverRingWrap, track_push_o && wrap_q && !last_q, clk_i, rst_ni)

endmodule
