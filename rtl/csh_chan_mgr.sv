`include "csh_assert.svh"

module csh_chan_mgr
  import csh_pkg::*;
#(
    parameter int unsigned NumLanes = 6,
    localparam int unsigned NumChannels = NumLanes * SLOTS
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  round_t                                    round_i,
    input  reg_req_t                                  reg_req_i,
    output reg_rsp_t                                  reg_rsp_o,
    output logic            [NumLanes-1:0]            commit_valid_o,
    output commit_req_t                               commit_o,
    input  logic            [NumLanes-1:0]            commit_ready_i,
    input  slot_status_t    [NumLanes-1:0][SLOTS-1:0] slot_status_i,
    input  lane_event_t     [NumLanes-1:0]            lane_event_i,
    output logic                                      upd_valid_o,
    output update_t                                   upd_o,
    input  logic                                      upd_ready_i,
    output logic                                      irq_commit_error_o,
    output logic                                      irq_loop_late_o,
    output logic                                      irq_dump_overflow_o,
    input  logic                                      handoff_valid_i,
    input  handoff_req_t                              handoff_i,
    output logic                                      handoff_ready_o,
    output handoff_status_e                           handoff_status_o
);

  localparam int unsigned ChanIdxW = $clog2(NumChannels);
  localparam int unsigned RowW = $bits(chan_cfg_t);
  localparam int unsigned RowWords = (RowW + 31) / 32;
  localparam int unsigned PadW = RowWords * 32;
  localparam int unsigned WordW = 6;
  localparam int unsigned LaneW = NumLanes > 1 ? $clog2(NumLanes) : 1;
  localparam int unsigned IndexSplit = 24;

  // windows and offsets
  localparam logic [7:0] ChanPage = WIN_CHAN[19:12];
  localparam logic [4:0] ShadowPage = WIN_SHADOW[19:15];
  localparam logic [11:0] OffCommit = 12'h000;
  localparam logic [11:0] OffChannels = 12'h004;
  localparam logic [11:0] OffLateStart = 12'h010;
  localparam logic [11:0] OffDumpOverflow = 12'h014;
  localparam logic [11:0] OffDiscarded = 12'h018;
  localparam logic [11:0] OffLateUpdate = 12'h01C;
  localparam logic [11:0] OffRefused = 12'h020;
  localparam int unsigned Counters = 5;
  localparam logic [1:0] StatusPage = 2'b01;
  localparam logic [1:0] SlewPage = 2'b10;
  localparam int unsigned CommitCmdBit = 8;

  typedef logic [LaneW-1:0] lane_t;

  typedef enum logic [2:0] {
    StIdle   = 3'd0,
    StFetch  = 3'd1,
    StApply  = 3'd2,
    StCommit = 3'd3,
    StIndex  = 3'd4,
    StSlew   = 3'd5
  } state_e;

  typedef enum logic [1:0] {
    OpShadowRead  = 2'd0,
    OpShadowWrite = 2'd1,
    OpCommit      = 2'd2,
    OpHandoff     = 2'd3
  } op_e;

  // lane and slot of a channel by constant comparisons
  function automatic lane_t lane_of(chan_t chan);
    lane_t lane;
    lane = '0;
    for (int unsigned l = 1; l < NumLanes; l++) begin
      if (chan >= chan_t'(l * SLOTS)) begin
        lane = lane_t'(l);
      end
    end
    return lane;
  endfunction

  function automatic slot_t slot_of(chan_t chan);
    slot_t slot;
    slot = slot_t'(chan);
    for (int unsigned l = 1; l < NumLanes; l++) begin
      if (chan >= chan_t'(l * SLOTS)) begin
        slot = slot_t'(chan - chan_t'(l * SLOTS));
      end
    end
    return slot;
  endfunction

  function automatic logic [31:0] strobed(logic [31:0] data, logic [3:0] strobe);
    logic [31:0] value;
    for (int b = 0; b < 4; b++) begin
      value[8*b+:8] = strobe[b] ? data[8*b+:8] : 8'h00;
    end
    return value;
  endfunction

  // request decode
  logic              req_new;
  logic              is_write;
  logic              in_chan_page;
  logic              in_shadow_page;
  logic  [     11:0] off;
  chan_t             shadow_chan;
  logic  [WordW-1:0] shadow_word;
  chan_t             reg_chan;
  logic              aligned;
  logic              shadow_chan_ok;
  logic              reg_chan_ok;
  logic  [     31:0] wdata_strobed;
  chan_t             commit_chan;
  logic              commit_chan_ok;

  assign req_new        = reg_req_i.valid & ~reg_rsp_o.ready;
  assign is_write       = reg_req_i.write;
  assign in_chan_page   = reg_req_i.addr[19:12] == ChanPage;
  assign in_shadow_page = reg_req_i.addr[19:15] == ShadowPage;
  assign off            = reg_req_i.addr[11:0];
  assign shadow_chan    = reg_req_i.addr[14:8];
  assign shadow_word    = reg_req_i.addr[7:2];
  assign aligned        = reg_req_i.addr[1:0] == 2'b00;
  assign shadow_chan_ok = 32'(shadow_chan) < NumChannels;
  assign wdata_strobed  = strobed(reg_req_i.wdata, reg_req_i.wstrb);
  assign commit_chan    = wdata_strobed[CHAN_W-1:0];
  assign commit_chan_ok = 32'(commit_chan) < NumChannels;

  // status and slew registers are indexed by channel inside their page
  always_comb begin
    reg_chan = '0;
    if (off[11:10] == StatusPage) begin
      reg_chan = off[CHAN_W+1:2];
    end else if (off[11:10] == SlewPage) begin
      reg_chan = off[CHAN_W+2:3];
    end
  end

  assign reg_chan_ok = 32'(reg_chan) < NumChannels;

  logic            [   Counters-1:0][   31:0] count_q;
  logic            [   Counters-1:0][LaneW:0] event_sum;
  logic            [   Counters-1:0][LaneW:0] event_sum_q;
  logic                                       irq_commit_error_q;
  logic                                       irq_loop_late_q;
  logic                                       irq_dump_overflow_q;

  // state
  state_e                                     state_d;
  state_e                                     state_q;
  logic                                       idle_q;
  logic                                       fetch_q;
  logic                                       index_q;
  logic                                       slew_start;
  op_e                                        op_q;
  chan_t                                      chan_q;
  lane_t                                      lane_q;
  slot_t                                      slot_q;
  logic            [      WordW-1:0]          word_q;
  logic            [           31:0]          wdata_q;
  logic            [            3:0]          wstrb_q;
  commit_cmd_e                                cmd_q;
  chan_cfg_t                                  row_q;
  logic            [NumChannels-1:0]          row_written_q;
  logic                                       respond;
  logic                                       respond_err;
  logic            [           31:0]          respond_data;
  logic                                       rsp_ready_q;
  logic                                       rsp_err_q;
  logic            [           31:0]          rsp_rdata_q;

  // shadow ram, one row per channel
  logic                                       ram_en;
  logic                                       ram_we;
  logic                                       ram_we_q;
  logic                                       fetch_start;
  chan_t                                      ram_addr;
  chan_cfg_t                                  ram_wdata;
  chan_cfg_t                                  ram_rdata;
  logic            [       PadW-1:0]          row_pad;
  logic            [       PadW-1:0]          merged_pad;
  logic            [           31:0]          row_word;
  logic            [  2**CHAN_W-1:0]          row_written_pad;
  logic                                       commit_taken;
  logic                                       row_illegal;

  // acquisition handoff
  logic                                       handoff_take;
  handoff_req_t                               handoff_q;
  chan_cfg_t                                  fetched_row;
  slot_status_t                               handoff_slot;
  logic                                       handoff_free;
  logic                                       handoff_ok;
  logic                                       handoff_answer;
  handoff_status_e                            handoff_status;

  csh_ram_sp #(
      .Depth(NumChannels),
      .Width(RowW)
  ) u_shadow (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ChanIdxW'(ram_addr)),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign row_pad = PadW'(row_q);

  // Periods under 255 samples are refused, or one-period loop and lock records are replaced by
  // the next dump's before they apply. The test chips * 2^32 + rate < 256 * rate needs no adder,
  // and it is registered with the row.
  localparam int unsigned MinPeriodLog2 = 8;
  localparam int unsigned ScaledW = CHIP_W + 1 + NCO_W;

  logic [CHIP_W:0] code_chips;
  logic            period_short;
  logic            period_short_q;

  assign code_chips = {1'b0, fetched_row.code.len_m1} + 1'b1;
  assign period_short = {code_chips, fetched_row.code_freq} <
      ScaledW'({fetched_row.code_freq, MinPeriodLog2'(0)});

  // Without load_freq the lane keeps its running code word, which loop updates can take to any
  // value, so a code under 255 chips is refused whatever the row's code_freq.
  localparam int unsigned MinKeptChips = 255;

  logic kept_word_short;
  logic kept_word_short_q;

  assign kept_word_short = !fetched_row.load_freq &&
      fetched_row.code.len_m1 < CHIP_W'(MinKeptChips - 1);

  // a start chip past the code, a code rate of half a chip per sample or more, a short period,
  // or a short code that keeps its word
  assign row_illegal = cmd_q == CmdCommit &&
      (row_q.start_chip > row_q.code.len_m1 || row_q.code_freq[NCO_W-1] || period_short_q ||
       kept_word_short_q);
  assign row_written_pad = (2 ** CHAN_W)'(row_written_q);

  // word of the row, and the row with one word merged under its strobes
  always_comb begin
    row_word = '0;
    for (int unsigned w = 0; w < RowWords; w++) begin
      if (word_q == WordW'(w)) begin
        row_word = row_pad[32*w+:32];
      end
    end
  end

  always_comb begin
    merged_pad = row_pad;
    for (int unsigned w = 0; w < RowWords; w++) begin
      for (int b = 0; b < 4; b++) begin
        if (word_q == WordW'(w) && wstrb_q[b]) begin
          merged_pad[32*w+8*b+:8] = wdata_q[8*b+:8];
        end
      end
    end
  end

  assign ram_wdata = merged_pad[RowW-1:0];

  // the half word above the row is reserved
  logic unused_pad;
  assign unused_pad = ^merged_pad[PadW-1:RowW];

  // slew records
  logic                                  slew_carrier_q;
  gen_t                                  slew_gen_q;
  logic         [          IndexSplit:0] index_low_q;
  logic         [INDEX_W-IndexSplit-1:0] index_high_q;
  update_t                               upd_q;
  logic                                  upd_valid_q;
  slot_status_t                          status_sel;

  always_comb begin
    status_sel = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned k = 0; k < SLOTS; k++) begin
        if (reg_chan == chan_t'(l * SLOTS + k)) begin
          status_sel = slot_status_i[l][k];
        end
      end
    end
  end

  // sequencer
  always_comb begin
    fetch_start  = 1'b0;
    ram_addr     = chan_q;
    respond      = 1'b0;
    respond_err  = 1'b0;
    respond_data = '0;

    unique case (state_q)
      StIdle: begin
        ram_addr = in_shadow_page ? shadow_chan : commit_chan;
        if (req_new) begin
          if (!aligned) begin
            respond     = 1'b1;
            respond_err = 1'b1;
          end else if (in_shadow_page) begin
            if (!shadow_chan_ok) begin
              respond     = 1'b1;
              respond_err = 1'b1;
            end else if (32'(shadow_word) >= RowWords) begin
              // reserved words read as zero and refuse writes
              respond     = 1'b1;
              respond_err = is_write;
            end else begin
              fetch_start = 1'b1;
            end
          end else if (in_chan_page) begin
            if (off == OffCommit) begin
              if (!is_write || !commit_chan_ok) begin
                respond     = 1'b1;
                respond_err = 1'b1;
              end else begin
                fetch_start = 1'b1;
              end
            end else if (off[11:10] == SlewPage && reg_chan_ok) begin
              // slews are write-only, a write is answered once the update is taken
              respond     = !is_write;
              respond_err = !is_write;
            end else begin
              respond     = 1'b1;
              respond_err = is_write;
              unique case (off)
                OffChannels:     respond_data = 32'(NumChannels);
                OffLateStart:    respond_data = count_q[0];
                OffDumpOverflow: respond_data = count_q[1];
                OffDiscarded:    respond_data = count_q[2];
                OffLateUpdate:   respond_data = count_q[3];
                OffRefused:      respond_data = count_q[4];
                default: begin
                  if (off[11:10] == StatusPage && !off[9] && reg_chan_ok) begin
                    respond_data = {
                      15'h0, status_sel.commit_pending, status_sel.gen, 6'h0, status_sel.state
                    };
                  end else begin
                    respond_err = 1'b1;
                  end
                end
              endcase
            end
          end else begin
            respond     = 1'b1;
            respond_err = 1'b1;
          end
        end else if (handoff_valid_i) begin
          fetch_start = 1'b1;
          ram_addr    = handoff_i.chan;
        end
      end

      StApply: begin
        if (op_q == OpShadowRead || op_q == OpShadowWrite) begin
          respond      = 1'b1;
          respond_data = op_q == OpShadowRead ? row_word : '0;
        end else if (op_q == OpCommit && row_illegal) begin
          respond     = 1'b1;
          respond_err = 1'b1;
        end
      end

      StCommit: respond = commit_taken && op_q == OpCommit;

      StSlew: respond = upd_ready_i;

      default: ;
    endcase
  end

  assign slew_start = req_new && aligned && in_chan_page && !in_shadow_page && is_write &&
      off[11:10] == SlewPage && reg_chan_ok;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: begin
        if (fetch_start) begin
          state_d = StFetch;
        end else if (slew_start) begin
          state_d = StIndex;
        end
      end
      StFetch: state_d = StApply;
      StApply: begin
        state_d = (op_q == OpCommit && !row_illegal) || (op_q == OpHandoff && handoff_ok) ?
            StCommit : StIdle;
      end
      StCommit: begin
        if (commit_taken) begin
          state_d = StIdle;
        end
      end
      StIndex: state_d = StSlew;
      StSlew: begin
        if (upd_ready_i) begin
          state_d = StIdle;
        end
      end
      default: state_d = StIdle;
    endcase
  end

  // the decodes of the next state are registered, because each one enables a wide group of flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      idle_q  <= 1'b1;
      fetch_q <= 1'b0;
      index_q <= 1'b0;
    end else begin
      state_q <= state_d;
      idle_q  <= state_d == StIdle;
      fetch_q <= state_d == StFetch;
      index_q <= state_d == StIndex;
    end
  end

  // The write of the row back in StApply is decoded in StFetch. The write enable reaches every
  // macro of the row, so it starts at a flop of its own and the next state never waits for it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_we_q <= 1'b0;
    end else begin
      ram_we_q <= state_q == StFetch && op_q == OpShadowWrite;
    end
  end

  assign ram_we = ram_we_q;
  assign ram_en = fetch_start | ram_we_q;

  // request fields are taken in every idle cycle and used only once the state moves on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q           <= OpShadowRead;
      chan_q         <= '0;
      lane_q         <= '0;
      slot_q         <= '0;
      word_q         <= '0;
      wdata_q        <= '0;
      wstrb_q        <= '0;
      cmd_q          <= CmdCommit;
      slew_carrier_q <= 1'b0;
      slew_gen_q     <= '0;
      index_low_q    <= '0;
      index_high_q   <= '0;
    end else if (idle_q) begin
      // Only the fields a handoff shares with a commit follow handoff_take. The host fields are
      // taken anyway, because an enable from the request valid would reach every one of them.
      if (handoff_take) begin
        chan_q <= handoff_i.chan;
        lane_q <= lane_of(handoff_i.chan);
        slot_q <= slot_of(handoff_i.chan);
        cmd_q  <= CmdCommit;
        op_q   <= OpHandoff;
      end else begin
        chan_q <= in_shadow_page ? shadow_chan : in_chan_page && off[11:10] == SlewPage ?
            reg_chan : commit_chan;
        lane_q <= lane_of(commit_chan);
        slot_q <= slot_of(commit_chan);
        cmd_q <= commit_cmd_e'(wdata_strobed[CommitCmdBit]);
        op_q <= in_shadow_page ? (is_write ? OpShadowWrite : OpShadowRead) : OpCommit;
      end
      word_q <= shadow_word;
      wdata_q <= reg_req_i.wdata;
      wstrb_q <= reg_req_i.wstrb;
      slew_carrier_q <= off[2];
      slew_gen_q <= status_sel.gen;
      index_low_q <= {1'b0, round_i.index[IndexSplit-1:0]} + (IndexSplit + 1)'(2);
      index_high_q <= round_i.index[INDEX_W-1:IndexSplit];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q             <= '0;
      period_short_q    <= 1'b0;
      kept_word_short_q <= 1'b0;
    end else if (fetch_q) begin
      row_q             <= fetched_row;
      period_short_q    <= period_short;
      kept_word_short_q <= kept_word_short;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_written_q <= '0;
    end else if (state_q == StApply && op_q == OpShadowWrite) begin
      row_written_q[ChanIdxW'(chan_q)] <= 1'b1;
    end
  end

  // slew record
  logic [31:0] slew_value;

  assign slew_value = strobed(wdata_q, wstrb_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_q       <= '0;
      upd_valid_q <= 1'b0;
    end else begin
      if (index_q) begin
        upd_valid_q <= 1'b1;
        upd_q <= '0;
        upd_q.chan <= chan_q;
        upd_q.gen <= slew_gen_q;
        upd_q.host <= 1'b1;
        upd_q.apply_index <= {
          index_high_q + (INDEX_W - IndexSplit)'(index_low_q[IndexSplit]),
          index_low_q[IndexSplit-1:0]
        };
        upd_q.code_slew_vld <= !slew_carrier_q;
        upd_q.code_slew <= slew_carrier_q ? '0 : slew_value;
        upd_q.carr_slew_vld <= slew_carrier_q;
        upd_q.carr_slew <= slew_carrier_q ? slew_value : '0;
      end
      if (state_q == StSlew && upd_ready_i) begin
        upd_valid_q <= 1'b0;
      end
    end
  end

  // commit and update ports
  assign commit_taken = |(commit_valid_o & commit_ready_i);

  always_comb begin
    commit_valid_o = '0;
    if (state_q == StCommit) begin
      commit_valid_o[lane_q] = 1'b1;
    end
  end

  assign commit_o.slot = slot_q;
  assign commit_o.cmd  = cmd_q;
  assign commit_o.cfg  = row_q;
  assign upd_valid_o   = upd_valid_q;
  assign upd_o         = upd_q;

  // acquisition handoff
  // A handoff is served like a COMMIT of the channel's shadow row with the start fields, the
  // frequency words and load_freq taken from the request and disable_ch cleared. The shadow row
  // itself is not written. It is taken only in an idle cycle without a new host request, and it
  // is sent to the lane only when the channel is idle with no commit pending.

  assign handoff_take  = state_q == StIdle && !req_new && handoff_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handoff_q <= '0;
    end else if (idle_q && handoff_valid_i) begin
      // the request is held until answered, so it is taken again while a host access goes first
      handoff_q <= handoff_i;
    end
  end

  always_comb begin
    fetched_row = row_written_pad[chan_q] ? ram_rdata : '0;
    if (op_q == OpHandoff) begin
      fetched_row.start_index = handoff_q.start_index;
      fetched_row.start_chip  = handoff_q.start_chip;
      fetched_row.start_frac  = handoff_q.start_frac;
      fetched_row.carr_freq   = handoff_q.carr_freq;
      fetched_row.code_freq   = handoff_q.code_freq;
      fetched_row.load_freq   = 1'b1;
      fetched_row.disable_ch  = 1'b0;
    end
  end

  // lane and slot codes past the build select nothing
  always_comb begin
    handoff_slot = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned k = 0; k < SLOTS; k++) begin
        if (lane_q == lane_t'(l) && slot_q == slot_t'(k)) begin
          handoff_slot = slot_status_i[l][k];
        end
      end
    end
  end

  assign handoff_free = handoff_slot.state == ChIdle && !handoff_slot.commit_pending;
  assign handoff_ok   = handoff_free && !row_illegal;

  always_comb begin
    handoff_answer = 1'b0;
    handoff_status = HandoffStarted;
    if (op_q == OpHandoff) begin
      if (state_q == StApply && !handoff_ok) begin
        handoff_answer = 1'b1;
        handoff_status = handoff_free ? HandoffRefused : HandoffBusy;
      end else if (state_q == StCommit && commit_taken) begin
        handoff_answer = 1'b1;
      end
    end
  end

  assign handoff_ready_o  = handoff_answer;
  assign handoff_status_o = handoff_status;

  // the channel travels in chan_q, and only state and pending are checked
  logic unused_handoff;
  assign unused_handoff = ^{handoff_q.chan, handoff_slot.gen};

  // register response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_ready_q <= 1'b0;
      rsp_err_q   <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      rsp_ready_q <= respond;
      rsp_err_q   <= respond & respond_err;
      rsp_rdata_q <= respond && !respond_err && !is_write ? respond_data : '0;
    end
  end

  assign reg_rsp_o.ready = rsp_ready_q;
  assign reg_rsp_o.err   = rsp_err_q;
  assign reg_rsp_o.rdata = rsp_rdata_q;

  // lane event counters and interrupts

  always_comb begin
    event_sum = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      event_sum[0] += (LaneW + 1)'(lane_event_i[l].late_start);
      event_sum[1] += (LaneW + 1)'(lane_event_i[l].dump_overflow);
      event_sum[2] += (LaneW + 1)'(lane_event_i[l].discarded);
      event_sum[3] += (LaneW + 1)'(lane_event_i[l].late_update);
      event_sum[4] += (LaneW + 1)'(lane_event_i[l].refused);
    end
  end

  // the counters add the registered sums, a cycle after the events, in two halves with the
  // upper half's next two values kept ready, so no carry runs through all 32 bits in one cycle
  localparam int unsigned CountHalfW = 16;

  logic [Counters-1:0][CountHalfW-1:0] count_high_inc_q;
  logic [Counters-1:0][CountHalfW-1:0] count_high_inc2_q;
  logic [Counters-1:0][  CountHalfW:0] count_low;

  for (genvar k = 0; k < Counters; k++) begin : g_count
    assign count_low[k] = {1'b0, count_q[k][CountHalfW-1:0]} + CountHalfW'(event_sum_q[k]);

    `CSH_ASSERT(CountHighIncrement,
                count_high_inc_q[k] == count_q[k][31:CountHalfW] + CountHalfW'(1), clk_i, rst_ni)
    // at most NumLanes events a cycle, so two carries are always more than a cycle apart
    `CSH_ASSERT(CountCarriesApart, count_low[k][CountHalfW] |=> !count_low[k][CountHalfW], clk_i,
                rst_ni)
    `CSH_ASSERT(
        CountHighStepReady,
        count_low[k][CountHalfW] |-> count_high_inc2_q[k] == count_high_inc_q[k] + CountHalfW'(1),
        clk_i, rst_ni)
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_sum_q         <= '0;
      count_q             <= '0;
      count_high_inc_q    <= '{default: CountHalfW'(1)};
      count_high_inc2_q   <= '{default: CountHalfW'(2)};
      irq_commit_error_q  <= 1'b0;
      irq_loop_late_q     <= 1'b0;
      irq_dump_overflow_q <= 1'b0;
    end else begin
      event_sum_q <= event_sum;
      for (int k = 0; k < Counters; k++) begin
        count_q[k] <= {
          count_low[k][CountHalfW] ? count_high_inc_q[k] : count_q[k][31:CountHalfW],
          count_low[k][CountHalfW-1:0]
        };
        // the step is formed from flops a cycle ahead, so the carry only selects
        count_high_inc2_q[k] <= count_high_inc_q[k] + 1'b1;
        if (count_low[k][CountHalfW]) begin
          count_high_inc_q[k] <= count_high_inc2_q[k];
        end
      end
      irq_commit_error_q  <= event_sum[0] != '0;
      irq_dump_overflow_q <= event_sum[1] != '0;
      irq_loop_late_q     <= event_sum[3] != '0;
    end
  end

  assign irq_commit_error_o  = irq_commit_error_q;
  assign irq_loop_late_o     = irq_loop_late_q;
  assign irq_dump_overflow_o = irq_dump_overflow_q;

  // only the index of the round is used
  logic unused_round;
  assign unused_round = ^{round_i.slot, round_i.start, round_i.meas_epoch};

`ifdef CSH_SVA_ON
  // the specification bounds a commit write at 40 cycles, the lane's wait included
  localparam int unsigned CommitBound = 40;
  logic commit_start;
  assign commit_start = state_q == StIdle && req_new && fetch_start && !in_shadow_page;
  `CSH_ASSERT(CommitAnsweredInBound, commit_start |-> ##[1:CommitBound] reg_rsp_o.ready, clk_i,
              rst_ni)

  // a commit that keeps the running code word carries a code of 255 chips or more
  logic offer_kept_word_short;
  assign offer_kept_word_short = |commit_valid_o && commit_o.cmd == CmdCommit &&
      !commit_o.cfg.load_freq && commit_o.cfg.code.len_m1 < CHIP_W'(MinKeptChips - 1);
  `CSH_ASSERT_NEVER(CommitKeptWordShortCode, offer_kept_word_short, clk_i, rst_ni)
`endif

  `CSH_ASSERT_STATIC(LanesInRange, NumLanes >= 1 && NumLanes <= MAX_LANES)
  `CSH_ASSERT_STATIC(RowFitsWords, RowWords == 19)
  `CSH_ASSERT(CommitOneHot, $onehot0(commit_valid_o), clk_i, rst_ni)
  `CSH_ASSERT(CommitHeld, |commit_valid_o && ~|(commit_valid_o & commit_ready_i) |=> $stable
                          (commit_valid_o) && $stable(commit_o), clk_i, rst_ni)
  `CSH_ASSERT(UpdateHeld, upd_valid_o && !upd_ready_i |=> upd_valid_o && $stable(upd_o), clk_i,
              rst_ni)
  `CSH_ASSERT(RequestHeldWhileBusy, state_q != StIdle && op_q != OpHandoff |-> reg_req_i.valid,
              clk_i, rst_ni)
  `CSH_ASSERT(RspOnlyOnRequest, reg_rsp_o.ready |-> reg_req_i.valid, clk_i, rst_ni)
  `CSH_ASSERT(RspPulse, reg_rsp_o.ready |=> !reg_rsp_o.ready, clk_i, rst_ni)
  `CSH_ASSERT(RamWriteAhead, ram_we_q == (state_q == StApply && op_q == OpShadowWrite), clk_i,
              rst_ni)
  `CSH_ASSERT(RamAddrInRange, ram_en |-> 32'(ram_addr) < NumChannels, clk_i, rst_ni)
  `CSH_ASSERT(HandoffChanInRange, handoff_valid_i |-> 32'(handoff_i.chan) < NumChannels, clk_i,
              rst_ni)
  `CSH_ASSERT(HandoffHeld, handoff_valid_i && !handoff_ready_o |=> handoff_valid_i && $stable
                           (handoff_i), clk_i, rst_ni)
  `CSH_ASSERT(HandoffReadyWithValid, handoff_ready_o |-> handoff_valid_i, clk_i, rst_ni)
  `CSH_ASSERT_NEVER(HandoffAnswersHost,
                    op_q == OpHandoff && state_q != StIdle && reg_rsp_o.ready && !reg_req_i.valid,
                    clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(HandoffReadyKnown, handoff_ready_o, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(CommitValidKnown, commit_valid_o, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(UpdValidKnown, upd_valid_o, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(RspKnown, reg_rsp_o.ready, clk_i, rst_ni)

endmodule
