`include "csh_assert.svh"

module csh_update_arb
  import csh_pkg::*;
#(
    parameter int unsigned NumLanes = 6,
    localparam int unsigned NumSources = 4,
    localparam int unsigned NumChannels = NumLanes * SLOTS
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic    [NumSources-1:0] src_valid_i,
    input  update_t [NumSources-1:0] src_i,
    output logic    [NumSources-1:0] src_ready_o,
    output logic    [  NumLanes-1:0] lane_valid_o,
    output update_t                  lane_upd_o
);

  localparam int unsigned SourceW = $clog2(NumSources);

  typedef logic [SourceW-1:0] source_t;
  typedef logic [NumLanes-1:0] lane_mask_t;

  // lane of a channel by constant comparisons
  function automatic lane_mask_t lane_mask_of(chan_t chan);
    lane_mask_t mask;
    mask = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (chan >= chan_t'(l * SLOTS) && chan < chan_t'((l + 1) * SLOTS)) begin
        mask[l] = 1'b1;
      end
    end
    return mask;
  endfunction

  source_t                  last_q;
  logic                     any_valid;
  source_t                  grant;
  logic    [NumSources-1:0] grant_onehot;
  logic    [  NumLanes-1:0] lane_valid_q;
  update_t                  upd_q;

  // nothing is taken while the core is in reset
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // round-robin pick, starting after the last grant
  always_comb begin
    any_valid = 1'b0;
    grant     = last_q;
    for (int unsigned k = 1; k <= NumSources; k++) begin
      source_t candidate;
      candidate = source_t'(last_q + source_t'(k));
      if (open_q && !any_valid && src_valid_i[candidate]) begin
        any_valid = 1'b1;
        grant     = candidate;
      end
    end
  end

  always_comb begin
    grant_onehot = '0;
    if (any_valid) begin
      grant_onehot[grant] = 1'b1;
    end
  end

  assign src_ready_o = grant_onehot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q       <= source_t'(NumSources - 1);
      lane_valid_q <= '0;
    end else begin
      lane_valid_q <= any_valid ? lane_mask_of(src_i[grant].chan) : '0;
      if (any_valid) begin
        last_q <= grant;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_q <= '0;
    end else if (any_valid) begin
      upd_q <= src_i[grant];
    end
  end

  assign lane_valid_o = lane_valid_q;
  assign lane_upd_o   = upd_q;

  `CSH_ASSERT_STATIC(FourSources, NumSources == 4)
  `CSH_ASSERT(LaneOneHot, $onehot0(lane_valid_o), clk_i, rst_ni)
  `CSH_ASSERT(ReadyOneHot, $onehot0(src_ready_o), clk_i, rst_ni)
  `CSH_ASSERT(ReadyOnlyWhenValid, (src_ready_o & ~src_valid_i) == '0, clk_i, rst_ni)
  `CSH_ASSERT(NoValidLeftWaiting, open_q && |src_valid_i |-> |src_ready_o, clk_i, rst_ni)
  `CSH_ASSERT(ChannelInRange,
              |(src_valid_i & src_ready_o) |-> 32'(src_i[grant].chan) < NumChannels, clk_i, rst_ni)
  `CSH_ASSERT(AcceptedIsDelivered, |(src_valid_i & src_ready_o) |=> |lane_valid_o, clk_i, rst_ni)
  `CSH_ASSERT(DeliveredWasAccepted, |lane_valid_o |-> $past(|(src_valid_i & src_ready_o)), clk_i,
              rst_ni)
  `CSH_ASSERT_KNOWN(LaneValidKnown, lane_valid_o, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(ReadyKnown, src_ready_o, clk_i, rst_ni)

  for (genvar s = 0; s < NumSources; s++) begin : g_src_check
    `CSH_ASSERT(SourceHeld,
                src_valid_i[s] && !src_ready_o[s] |=> src_valid_i[s] && $stable(src_i[s]), clk_i,
                rst_ni)
  end

endmodule
