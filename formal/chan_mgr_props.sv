`include "csh_assert.svh"

module csh_chan_mgr_fv
  import csh_pkg::*;
#(
    parameter int unsigned NumLanes = 6,
    localparam int unsigned NumChannels = NumLanes * SLOTS
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input reg_req_t                     reg_req_i,
    input reg_rsp_t                     reg_rsp_o,
    input logic          [NumLanes-1:0] commit_valid_o,
    input commit_req_t                  commit_o,
    input logic          [NumLanes-1:0] commit_ready_i,
    input logic                         handoff_valid_i,
    input handoff_req_t                 handoff_i,
    input logic                         handoff_ready_o,
    input handoff_status_e              handoff_status_o,
    input logic                         ram_en,
    input logic                         ram_we,
    input chan_t                        ram_addr,
    input chan_cfg_t                    ram_wdata,
    input chan_cfg_t                    ram_rdata
);

  // a proof tracks one free channel, a simulation every channel
`ifdef FORMAL
  localparam int unsigned Tracked = 1;
`else
  localparam int unsigned Tracked = NumChannels;
`endif

  localparam int unsigned RowW = $bits(chan_cfg_t);
  localparam int unsigned RowWords = (RowW + 31) / 32;
  localparam int unsigned PadW = RowWords * 32;
  localparam logic [7:0] ChanPage = WIN_CHAN[19:12];
  localparam logic [4:0] ShadowPage = WIN_SHADOW[19:15];
  localparam int unsigned CommitCmdBit = 8;

  typedef logic [PadW-1:0] row_pad_t;

  function automatic logic [31:0] strobed(logic [31:0] data, logic [3:0] strobe);
    logic [31:0] value;
    for (int b = 0; b < 4; b++) begin
      value[8*b+:8] = strobe[b] ? data[8*b+:8] : 8'h00;
    end
    return value;
  endfunction

  // the row with one host word merged under its strobes
  function automatic row_pad_t merged(row_pad_t row, int unsigned word, logic [31:0] data,
                                      logic [3:0] strobe);
    row_pad_t value;
    value = row;
    for (int b = 0; b < 4; b++) begin
      if (strobe[b]) begin
        value[32*word+8*b+:8] = data[8*b+:8];
      end
    end
    return value;
  endfunction

  // a handoff commits the shadow row with its start and frequency fields
  function automatic chan_cfg_t handed_off(chan_cfg_t row, handoff_req_t handoff);
    chan_cfg_t value;
    value             = row;
    value.start_index = handoff.start_index;
    value.start_chip  = handoff.start_chip;
    value.start_frac  = handoff.start_frac;
    value.carr_freq   = handoff.carr_freq;
    value.code_freq   = handoff.code_freq;
    value.load_freq   = 1'b1;
    value.disable_ch  = 1'b0;
    return value;
  endfunction

  // host requests as the register map decodes them
  logic        req_shadow;
  logic        req_commit;
  chan_t       req_chan;
  int unsigned req_word;
  logic [31:0] commit_word;
  chan_t       commit_chan;
  logic        answered_ok;

  assign req_shadow = reg_req_i.valid && reg_req_i.addr[19:15] == ShadowPage &&
      reg_req_i.addr[1:0] == 2'b00;
  assign req_chan = reg_req_i.addr[14:8];
  assign req_word = 32'(reg_req_i.addr[7:2]);
  assign req_commit = reg_req_i.valid && reg_req_i.write &&
      reg_req_i.addr[19:12] == ChanPage && reg_req_i.addr[11:0] == 12'h000;
  assign commit_word = strobed(reg_req_i.wdata, reg_req_i.wstrb);
  assign commit_chan = commit_word[CHAN_W-1:0];
  assign answered_ok = reg_rsp_o.ready && !reg_rsp_o.err;

  // commits taken, and whose they are: a handoff's is answered in the cycle the lane takes it
  logic taken;
  logic taken_handoff;
  logic taken_host;
  chan_t taken_chan;
  commit_cmd_e taken_cmd;

  assign taken = |(commit_valid_o & commit_ready_i);
  assign taken_handoff = taken && handoff_ready_o && handoff_status_o == HandoffStarted;
  assign taken_host = taken && !taken_handoff;
  assign taken_chan = taken_handoff ? handoff_i.chan : commit_chan;
  assign taken_cmd = taken_handoff ? CmdCommit : commit_cmd_e'(commit_word[CommitCmdBit]);

  // a host commit taken and not yet answered
  logic host_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_taken_q <= 1'b0;
    end else if (reg_rsp_o.ready) begin
      host_taken_q <= 1'b0;
    end else if (taken_host) begin
      host_taken_q <= 1'b1;
    end
  end

  // the host's view of each tracked shadow row: zero after reset, and a write counts once answered
  chan_t     [Tracked-1:0] tracked;
  chan_cfg_t [Tracked-1:0] shadow_q;
  logic                    tracked_take;
  chan_cfg_t               taken_shadow;
  logic                    whole;

`ifdef FORMAL
  chan_t free_chan_q;

  always_ff @(posedge clk_i) begin
    free_chan_q <= free_chan_q;
  end

  assign tracked[0]   = free_chan_q;
  assign tracked_take = taken_chan == free_chan_q;
  assign taken_shadow = shadow_q[0];
`else
  for (genvar t = 0; t < Tracked; t++) begin : g_tracked
    assign tracked[t] = chan_t'(t);
  end

  assign tracked_take = 32'(taken_chan) < NumChannels;
  assign taken_shadow = tracked_take ? shadow_q[taken_chan] : '0;
`endif

  for (genvar t = 0; t < Tracked; t++) begin : g_shadow
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shadow_q[t] <= '0;
      end else if (answered_ok && req_shadow && reg_req_i.write && req_chan == tracked[t] &&
                   req_word < RowWords) begin
        shadow_q[t] <= merged(PadW'(shadow_q[t]), req_word, reg_req_i.wdata,
                              reg_req_i.wstrb) [RowW-1:0];
      end
    end
  end

  // a commit of the channel carries every field of its shadow row, or of the row a handoff makes
  assign whole = !(taken && tracked_take) ||
      commit_o.cfg == (taken_handoff ? handed_off(taken_shadow, handoff_i) : taken_shadow);

  // the slot and command of the request in flight
  logic whole_request;

  assign whole_request = !taken || (commit_o.slot == slot_t'(32'(taken_chan) % SLOTS) &&
                                    commit_o.cmd == taken_cmd &&
                                    commit_valid_o[32'(taken_chan) / SLOTS]);

  // an offered commit stays as it is until taken
  logic                offered_q;
  logic [NumLanes-1:0] offered_valid_q;
  commit_req_t         offered_rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q <= 1'b0;
    end else begin
      offered_q <= |commit_valid_o && !taken;
    end
  end

  always_ff @(posedge clk_i) begin
    offered_valid_q <= commit_valid_o;
    offered_rec_q   <= commit_o;
  end

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // The shadow RAM is cut. It is taken to return, in the cycle after a read of the tracked
  // channel, the row last written there since reset; other reads return any value.
  logic      ram_known_q;
  chan_cfg_t ram_row_q;
  logic      ram_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_known_q <= 1'b0;
      ram_read_q  <= 1'b0;
    end else begin
      ram_read_q <= ram_en && !ram_we && ram_addr == tracked[0];
      if (ram_en && ram_we && ram_addr == tracked[0]) begin
        ram_known_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_en && ram_we && ram_addr == tracked[0]) begin
      ram_row_q <= ram_wdata;
    end
  end

  // requests held until answered
  logic         req_waiting_q;
  reg_req_t     req_last_q;
  logic         handoff_waiting_q;
  handoff_req_t handoff_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_waiting_q     <= 1'b0;
      handoff_waiting_q <= 1'b0;
    end else begin
      req_waiting_q     <= reg_req_i.valid && !reg_rsp_o.ready;
      handoff_waiting_q <= handoff_valid_i && !handoff_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    req_last_q     <= reg_req_i;
    handoff_last_q <= handoff_i;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    protocol_free_chan : assume (32'(free_chan_q) < NumChannels);
    if (rst_ni && req_waiting_q) begin
      protocol_request_held : assume (reg_req_i == req_last_q);
    end
    if (rst_ni && handoff_waiting_q) begin
      protocol_handoff_held : assume (handoff_valid_i && handoff_i == handoff_last_q);
    end
    if (handoff_valid_i) begin
      protocol_handoff_chan : assume (32'(handoff_i.chan) < NumChannels);
    end
    if (rst_ni && ram_read_q && ram_known_q) begin
      protocol_ram_row : assume (ram_rdata == ram_row_q);
    end
  end

  // design state that the induction needs, with the design's codes of its states and operations
  localparam logic [2:0] StateFetch = 3'd1;
  localparam logic [2:0] StateApply = 3'd2;
  localparam logic [2:0] StateCommit = 3'd3;
  localparam logic [2:0] StateIndex = 3'd4;
  localparam logic [2:0] StateSlew = 3'd5;
  localparam logic [1:0] OpShadowWrite = 2'd1;
  localparam logic [1:0] OpCommit = 2'd2;
  localparam logic [1:0] OpHandoff = 2'd3;
  localparam logic [CHIP_W-1:0] KeptChipsM1 = CHIP_W'(254);

  logic      written;
  chan_cfg_t row;
  logic      row_of_tracked;
  logic      busy;
  logic      write_answered;
  chan_cfg_t written_row;

  assign written = csh_chan_mgr.row_written_q[tracked[0]];
  function automatic logic routed(chan_t chan);
    return csh_chan_mgr.chan_q == chan && csh_chan_mgr.slot_q == slot_t'(32'(chan) % SLOTS) &&
        32'(csh_chan_mgr.lane_q) == 32'(chan) / SLOTS;
  endfunction

  assign row = csh_chan_mgr.row_q;
  assign busy = csh_chan_mgr.state_q == StateFetch ||
      csh_chan_mgr.state_q == StateApply || csh_chan_mgr.state_q == StateCommit;
  assign row_of_tracked = csh_chan_mgr.chan_q == tracked[0];
  assign write_answered = answered_ok && req_shadow && reg_req_i.write && req_chan == tracked[0] &&
      req_word < RowWords;
  assign written_row = merged(PadW'(shadow_q[0]), req_word, reg_req_i.wdata,
                              reg_req_i.wstrb) [RowW-1:0];

  always_comb begin
    if (rst_ni) begin
      whole_row : assert (whole);
      whole_slot_cmd : assert (whole_request);
      whole_held : assert (!offered_q || (commit_valid_o == offered_valid_q &&
                                          commit_o == offered_rec_q));
      // CommitKeptWordShortCode in the design is the simulation form
      whole_kept_word : assert (!(|commit_valid_o && commit_o.cmd == CmdCommit) ||
                                commit_o.cfg.load_freq || commit_o.cfg.code.len_m1 >= KeptChipsM1);
      once_host_request : assert (!taken_host || (req_commit && !host_taken_q));
      once_answer : assert (!(reg_rsp_o.ready && req_commit) ||
                            reg_rsp_o.err == !(host_taken_q || taken_host));
      inv_written : assert (written == ram_known_q);
      inv_ram_row : assert (!ram_known_q || ram_row_q == (write_answered ? written_row : shadow_q[0]));
      inv_shadow_request : assert (!(busy && csh_chan_mgr.op_q == OpShadowWrite) ||
                                   (req_shadow && reg_req_i.write && !reg_rsp_o.ready &&
                                    csh_chan_mgr.chan_q == req_chan &&
                                    32'(csh_chan_mgr.word_q) == req_word &&
                                    csh_chan_mgr.wdata_q == reg_req_i.wdata &&
                                    csh_chan_mgr.wstrb_q == reg_req_i.wstrb));
      inv_request : assert (!(busy && csh_chan_mgr.op_q == OpCommit) ||
                            (req_commit && !reg_rsp_o.ready && routed(commit_chan) &&
                             csh_chan_mgr.cmd_q == commit_cmd_e'(commit_word[CommitCmdBit])));
      inv_handoff : assert (!(busy && csh_chan_mgr.op_q == OpHandoff) ||
                            (handoff_valid_i && handoff_i == csh_chan_mgr.handoff_q &&
                             routed(handoff_i.chan) && csh_chan_mgr.cmd_q == CmdCommit));
      inv_host_taken : assert (!host_taken_q || reg_rsp_o.ready);
      inv_kept_word : assert (!(csh_chan_mgr.state_q == StateApply ||
                                csh_chan_mgr.state_q == StateCommit) ||
                              csh_chan_mgr.kept_word_short_q ==
                                  (!row.load_freq && row.code.len_m1 < KeptChipsM1));
      inv_commit_op : assert (csh_chan_mgr.state_q != StateCommit ||
                              csh_chan_mgr.op_q == OpCommit || csh_chan_mgr.op_q == OpHandoff);
      inv_slew_request : assert (!(csh_chan_mgr.state_q == StateIndex ||
                                   csh_chan_mgr.state_q == StateSlew) ||
                                 (reg_req_i.valid && reg_req_i.write && !req_shadow && !req_commit &&
                                  !reg_rsp_o.ready));
      inv_unwritten : assert (ram_known_q || shadow_q[0] == '0);
      inv_fetch : assert (csh_chan_mgr.state_q != StateFetch ||
                          ram_read_q == (csh_chan_mgr.chan_q == tracked[0]));
      inv_row : assert (!(row_of_tracked && (csh_chan_mgr.state_q == StateApply ||
                                            csh_chan_mgr.state_q == StateCommit)) ||
                        row == (csh_chan_mgr.op_q == OpHandoff ?
                                handed_off(shadow_q[0], csh_chan_mgr.handoff_q) : shadow_q[0]));
    end else begin
      reset_nothing_offered : assert (commit_valid_o == '0);
    end
  end

  // traffic the assumptions allow
  always_comb begin
    if (rst_ni) begin
      reach_host_commit : cover (taken_host && taken_chan == tracked[0] && shadow_q[0] != '0);
      reach_handoff : cover (taken_handoff && taken_chan == tracked[0] && shadow_q[0] != '0);
      reach_refused : cover (reg_rsp_o.ready && reg_rsp_o.err && req_commit &&
                             commit_chan == tracked[0]);
    end
  end
`endif

  // simulation forms
  `CSH_ASSERT(CommitWholeRow, whole, clk_i, rst_ni)
  `CSH_ASSERT(CommitWholeRequest, whole_request, clk_i, rst_ni)
  `CSH_ASSERT(CommitOfferHeld,
              offered_q |-> commit_valid_o == offered_valid_q && commit_o == offered_rec_q, clk_i,
              rst_ni)
  `CSH_ASSERT(CommitTakenOnce, taken_host |-> req_commit && !host_taken_q, clk_i, rst_ni)
  `CSH_ASSERT(CommitAnsweredAsTaken,
              reg_rsp_o.ready && req_commit |-> reg_rsp_o.err == !(host_taken_q || taken_host),
              clk_i, rst_ni)
`ifdef CSH_SVA_ON
  CommitNothingOfferedInReset :
  assert property (@(posedge clk_i) !rst_ni |-> commit_valid_o == '0)
  else $error("%m: CommitNothingOfferedInReset");
`endif

endmodule

bind csh_chan_mgr csh_chan_mgr_fv #(.NumLanes(NumLanes)) u_fv (.*);
