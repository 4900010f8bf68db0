`include "csh_assert.svh"

module csh_update_arb_fv
  import csh_pkg::*;
#(
    parameter int unsigned NumLanes = 6,
    localparam int unsigned NumSources = 4,
    localparam int unsigned NumChannels = NumLanes * SLOTS
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic    [NumSources-1:0] src_valid_i,
    input update_t [NumSources-1:0] src_i,
    input logic    [NumSources-1:0] src_ready_o,
    input logic    [  NumLanes-1:0] lane_valid_o,
    input update_t                  lane_upd_o
);

  // a waiting source sees at most three grants to the others
  localparam int unsigned WaitMax = NumSources - 1;
  localparam int unsigned WaitW = 3;

  typedef logic [NumLanes-1:0] lane_mask_t;

  // reference routing, written apart from the design's comparisons
  function automatic lane_mask_t lane_of(chan_t chan);
    lane_mask_t mask;
    mask = '0;
    if (32'(chan) < NumChannels) begin
      mask[32'(chan)/SLOTS] = 1'b1;
    end
    return mask;
  endfunction

  function automatic logic at_most_one(logic [NumSources-1:0] bits);
    return (bits & (bits - 1'b1)) == '0;
  endfunction

  logic    [NumSources-1:0] taken;
  logic                     taken_any;
  update_t                  taken_rec;

  assign taken = src_valid_i & src_ready_o;
  assign taken_any = |taken;

  always_comb begin
    taken_rec = '0;
    for (int unsigned s = 0; s < NumSources; s++) begin
      if (taken[s]) begin
        taken_rec = src_i[s];
      end
    end
  end

  // the record taken in the last cycle, and each source's wait
  logic                                last_taken_q;
  update_t                             last_rec_q;
  logic    [NumSources-1:0]            last_waiting_q;
  update_t [NumSources-1:0]            last_src_q;
  logic    [NumSources-1:0][WaitW-1:0] wait_q;

  // the arbiter opens on the first edge after reset
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_taken_q <= 1'b0;
      last_waiting_q <= '0;
      wait_q <= '0;
    end else begin
      last_taken_q   <= taken_any;
      last_waiting_q <= src_valid_i & ~src_ready_o;
      for (int unsigned s = 0; s < NumSources; s++) begin
        if (open_q && src_valid_i[s] && !src_ready_o[s]) begin
          wait_q[s] <= wait_q[s] + 1'b1;
        end else begin
          wait_q[s] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    last_rec_q <= taken_rec;
    last_src_q <= src_i;
  end

  lane_mask_t expected_lanes;

  assign expected_lanes = last_taken_q ? lane_of(last_rec_q.chan) : '0;

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // input protocol: reset first, channels in range, sources hold until taken
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  for (genvar s = 0; s < NumSources; s++) begin : g_formal_source
    always_comb begin
      if (src_valid_i[s]) begin
        protocol_channel_in_range : assume (32'(src_i[s].chan) < NumChannels);
      end
      if (rst_ni && last_waiting_q[s]) begin
        protocol_source_held : assume (src_valid_i[s] && src_i[s] == last_src_q[s]);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      delivery_once : assert (lane_valid_o == expected_lanes);
      if (last_taken_q) begin
        delivery_unchanged : assert (lane_upd_o == last_rec_q);
      end
      delivery_one_taken : assert (at_most_one(src_ready_o));
      delivery_taken_offered : assert ((src_ready_o & ~src_valid_i) == '0);
      progress_work_conserving : assert (!open_q || !(|src_valid_i) || (|src_ready_o));
    end else begin
      reset_nothing_taken : assert (src_ready_o == '0);
    end
  end

  for (genvar s = 0; s < NumSources; s++) begin : g_formal_bound
    always_comb begin
      if (rst_ni) begin
        progress_served_in_bound : assert (32'(wait_q[s]) <= WaitMax);
      end
    end
  end

  // traffic the assumptions allow: deliveries after reset, to the last lane, and the longest wait
  always_comb begin
    if (rst_ni) begin
      reach_delivery : cover (|lane_valid_o);
      reach_last_lane : cover (lane_valid_o[NumLanes-1]);
      reach_longest_wait : cover (32'(wait_q[0]) == WaitMax);
    end
  end
`endif

  // simulation forms
  `CSH_ASSERT(ArbDeliveredOnce, lane_valid_o == expected_lanes, clk_i, rst_ni)
  `CSH_ASSERT(ArbDeliveredUnchanged, last_taken_q |-> lane_upd_o == last_rec_q, clk_i, rst_ni)
  `CSH_ASSERT(ArbOneTaken, at_most_one(src_ready_o), clk_i, rst_ni)
  `CSH_ASSERT(ArbTakenOffered, (src_ready_o & ~src_valid_i) == '0, clk_i, rst_ni)
  `CSH_ASSERT(ArbWorkConserving, open_q && |src_valid_i |-> |src_ready_o, clk_i, rst_ni)
  for (genvar s = 0; s < NumSources; s++) begin : g_bound
    `CSH_ASSERT(ArbServedInBound,
                open_q && src_valid_i[s] && !src_ready_o[s] |-> ##[1:WaitMax] src_ready_o[s], clk_i,
                rst_ni)
    `CSH_ASSERT(ArbSourceHeld,
                src_valid_i[s] && !src_ready_o[s] |=> src_valid_i[s] && $stable(src_i[s]), clk_i,
                rst_ni)
  end
`ifdef CSH_SVA_ON
  ArbNothingTakenInReset :
  assert property (@(posedge clk_i) !rst_ni |-> src_ready_o == '0)
  else $error("%m: ArbNothingTakenInReset");
`endif

endmodule

bind csh_update_arb csh_update_arb_fv #(.NumLanes(NumLanes)) u_fv (.*);
