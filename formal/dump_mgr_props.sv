`include "csh_assert.svh"

module csh_dump_mgr_fv
  import csh_pkg::*;
#(
    parameter  int unsigned NumLanes = 6,
    localparam int unsigned LaneW    = NumLanes > 1 ? $clog2(NumLanes) : 1
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic  [NumLanes-1:0] lane_dump_valid_i,
    input dump_t [NumLanes-1:0] lane_dump_i,
    input logic  [NumLanes-1:0] lane_dump_ready_o,
    input logic                 dump_valid_o,
    input dump_t                dump_o,
    input logic                 dump_ready_i,
    // round-robin pointer inside the manager
    input logic  [   LaneW-1:0] pointer_q
);

  // an eligible waiting lane sees at most one dump of each other lane taken first
  localparam int unsigned PassMax = NumLanes - 1;
  localparam int unsigned PassW = 4;

  function automatic logic at_most_one(logic [NumLanes-1:0] bits);
    return (bits & (bits - 1'b1)) == '0;
  endfunction

  logic                 taken;
  dump_t                taken_dump;
  logic  [NumLanes-1:0] eligible;
  logic                 forwarded;
  logic                 room;

  assign taken = |(lane_dump_valid_i & lane_dump_ready_o);
  assign forwarded = dump_valid_o && dump_ready_i;
  assign room = !dump_valid_o || dump_ready_i;

  always_comb begin
    taken_dump = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (lane_dump_ready_o[l]) begin
        taken_dump = lane_dump_i[l];
      end
    end
  end

  // dumps taken and not yet forwarded, the one held, each lane's wait
  logic                            open_q;
  logic                            held_q;
  dump_t                           held_dump_q;
  logic  [NumLanes-1:0]            last_waiting_q;
  dump_t [NumLanes-1:0]            last_dump_q;
  logic  [NumLanes-1:0][PassW-1:0] passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      held_q <= 1'b0;
      last_waiting_q <= '0;
      passed_q <= '0;
    end else begin
      open_q <= 1'b1;
      held_q <= (held_q && !forwarded) || taken;
      last_waiting_q <= lane_dump_valid_i & ~lane_dump_ready_o;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (!eligible[l] || lane_dump_ready_o[l]) begin
          passed_q[l] <= '0;
        end else if (taken && passed_q[l] != '1) begin
          passed_q[l] <= passed_q[l] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (taken) begin
      held_dump_q <= taken_dump;
    end
    last_dump_q <= lane_dump_i;
  end

  // Channels forwarded and taken in the last cycles. A lane is eligible unless its dump's
  // channel is in the output register or was forwarded in one of the last four cycles, and
  // two dumps of one channel are forwarded and taken at least six cycles apart.
  localparam int unsigned Spacing = 6;
  localparam int unsigned BlockCycles = 4;

  logic  [Spacing-2:0] fwd_valid_q;
  chan_t [Spacing-2:0] fwd_chan_q;
  logic  [Spacing-2:0] take_valid_q;
  chan_t [Spacing-2:0] take_chan_q;
  logic                forward_spaced;
  logic                take_spaced;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_valid_q  <= '0;
      take_valid_q <= '0;
    end else begin
      fwd_valid_q  <= {fwd_valid_q[Spacing-3:0], forwarded};
      take_valid_q <= {take_valid_q[Spacing-3:0], taken};
    end
  end

  always_ff @(posedge clk_i) begin
    fwd_chan_q  <= {fwd_chan_q[Spacing-3:0], dump_o.chan};
    take_chan_q <= {take_chan_q[Spacing-3:0], taken_dump.chan};
  end

  always_comb begin
    forward_spaced = 1'b1;
    take_spaced = 1'b1;
    for (int unsigned h = 0; h < Spacing - 1; h++) begin
      forward_spaced &= !(forwarded && fwd_valid_q[h] && fwd_chan_q[h] == dump_o.chan);
      take_spaced &= !(taken && take_valid_q[h] && take_chan_q[h] == taken_dump.chan);
    end
    for (int unsigned l = 0; l < NumLanes; l++) begin
      eligible[l] = lane_dump_valid_i[l] && !(dump_valid_o && dump_o.chan == lane_dump_i[l].chan);
      for (int unsigned h = 0; h < BlockCycles; h++) begin
        eligible[l] &= !(fwd_valid_q[h] && fwd_chan_q[h] == lane_dump_i[l].chan);
      end
    end
  end

  // a dump is taken into an output register that is not free
  logic overrun;

  assign overrun = taken && held_q && !forwarded;

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // input protocol: reset first, a lane holds its dump until it is taken
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_formal_lane
    always_comb begin
      if (rst_ni && last_waiting_q[l]) begin
        protocol_lane_held : assume (lane_dump_valid_i[l] && lane_dump_i[l] == last_dump_q[l]);
      end
      if (rst_ni) begin
        progress_lane_bound : assert (32'(passed_q[l]) <= PassMax);
      end
      // lanes between the pointer and a waiting lane are the only ones still ahead of it
      if (rst_ni && passed_q[l] != '0) begin
        inv_lane_ahead :
        assert (32'(passed_q[l]) + ((l + NumLanes - 32'(pointer_q)) % NumLanes) <= PassMax);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      forward_once : assert (dump_valid_o == held_q && !overrun);
      if (dump_valid_o) begin
        forward_unchanged : assert (dump_o == held_dump_q);
      end
      forward_one_taken : assert (at_most_one(lane_dump_ready_o));
      forward_taken_offered : assert ((lane_dump_ready_o & ~lane_dump_valid_i) == '0);
      progress_work_conserving : assert (!(open_q && room && |eligible) || taken);
      forward_channel_spacing : assert (forward_spaced && take_spaced);
    end
    if (!rst_ni || !open_q) begin
      reset_nothing_taken : assert (lane_dump_ready_o == '0);
    end
  end

  // traffic the assumptions allow: a forwarded dump, a dump held back by its channel's spacing,
  // and a lane passed over as often as the bound allows
  always_comb begin
    if (rst_ni) begin
      reach_forward : cover (forwarded);
      reach_spacing_hold : cover (open_q && room && lane_dump_valid_i[0] && !eligible[0]);
      reach_lane_bound : cover (32'(passed_q[0]) == PassMax);
    end
  end
`endif

  // simulation forms
  `CSH_ASSERT(DumpForwardOnce, dump_valid_o == held_q && !overrun, clk_i, rst_ni)
  `CSH_ASSERT(DumpForwardUnchanged, dump_valid_o |-> dump_o == held_dump_q, clk_i, rst_ni)
  `CSH_ASSERT(DumpOneTaken, at_most_one(lane_dump_ready_o), clk_i, rst_ni)
  `CSH_ASSERT(DumpTakenOffered, (lane_dump_ready_o & ~lane_dump_valid_i) == '0, clk_i, rst_ni)
  `CSH_ASSERT(DumpWorkConserving, open_q && room && |eligible |-> taken, clk_i, rst_ni)
  `CSH_ASSERT(DumpChannelSpacing, forward_spaced && take_spaced, clk_i, rst_ni)
  `CSH_ASSERT(DumpNothingTakenAfterReset, !open_q |-> lane_dump_ready_o == '0, clk_i, rst_ni)
  for (genvar l = 0; l < NumLanes; l++) begin : g_bound
    `CSH_ASSERT(DumpLaneBound, 32'(passed_q[l]) <= PassMax, clk_i, rst_ni)
  end
`ifdef CSH_SVA_ON
  DumpNothingTakenInReset :
  assert property (@(posedge clk_i) !rst_ni |-> lane_dump_ready_o == '0)
  else $error("%m: DumpNothingTakenInReset");
`endif

endmodule

bind csh_dump_mgr csh_dump_mgr_fv #(.NumLanes(NumLanes)) u_fv (.*);
