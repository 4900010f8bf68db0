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

  typedef enum logic [1:0] {
    BurstIdle,
    BurstSetup,
    BurstLength,
    BurstIssue
  } burst_state_e;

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

  logic handshake;
  logic [31:0] next_offset;

  assign handshake   = awvalid_o && awready_i;
  assign next_offset = wrap_q ? '0 : offset_q + {24'd0, beats_q, 3'b000};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= BurstIdle;
      ring_q       <= '0;
      base_q       <= '0;
      size_q       <= '0;
      offset_q     <= '0;
      addr_q       <= '0;
      ring_left_q  <= '0;
      words_left_q <= '0;
      beats_q      <= '0;
      wrap_q       <= 1'b0;
      last_q       <= 1'b0;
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
          state_q     <= BurstLength;
          addr_q      <= base_q + AXI_ADDR_W'(offset_q);
          ring_left_q <= 29'((size_q - offset_q) >> 3);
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
              addr_q      <= addr_q + AXI_ADDR_W'({beats_q, 3'b000});
              ring_left_q <= ring_left_q - 29'(beats_q);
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
