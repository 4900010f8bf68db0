module csh_cover_lane
  import csh_pkg::*;
  import csh_corr_lane_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input round_t                   round_i,
    input logic                     commit_valid_i,
    input logic                     commit_ready_i,
    input commit_req_t              commit_i,
    input slot_status_t [SLOTS-1:0] slot_status_i,
    input lane_event_t              event_i,
    input pass_t                    wb_i,
    input pass_t                    nco_wb_i,
    input logic                     seg_at_wrap_i,
    input slot_t                    seg_slot_i
);

  // largest code word is 2^31 - 1, and a word within 2^20 of it counts as the highest rate
  localparam logic [NCO_W-1:0] FastCodeWord = 32'h7FF0_0000;

  logic   commit_take;
  logic   epoch_commit;
  slot_t  wb_slot;
  index_t wb_index;

  assign commit_take = commit_valid_i && commit_ready_i;
  assign wb_slot = wb_i.slot;
  assign wb_index = wb_i.index;
  assign epoch_commit = wb_i.valid && wb_i.running && wb_i.nco.wrap && wb_i.ctl.arm && !wb_i.ctl.dnow;

  // commit handshake round per slot, and the rounds of the last dump and epoch commit
  index_t [SLOTS-1:0] take_index_q;
  logic   [SLOTS-1:0] take_seen_q;
  index_t [SLOTS-1:0] dump_index_q;
  logic   [SLOTS-1:0] dump_seen_q;
  index_t [SLOTS-1:0] same_round_index_q;
  logic   [SLOTS-1:0] same_round_seen_q;
  logic               same_round_commit;

  assign same_round_commit = epoch_commit && take_seen_q[wb_slot] && take_index_q[wb_slot] == wb_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_index_q       <= '0;
      take_seen_q        <= '0;
      dump_index_q       <= '0;
      dump_seen_q        <= '0;
      same_round_index_q <= '0;
      same_round_seen_q  <= '0;
    end else begin
      if (commit_take && commit_i.cmd == CmdCommit) begin
        take_index_q[commit_i.slot] <= round_i.index;
        take_seen_q[commit_i.slot]  <= 1'b1;
      end
      if (wb_i.valid && wb_i.dump) begin
        dump_index_q[wb_slot] <= wb_index;
        dump_seen_q[wb_slot]  <= 1'b1;
      end
      if (same_round_commit) begin
        same_round_index_q[wb_slot] <= wb_index;
        same_round_seen_q[wb_slot]  <= 1'b1;
      end
    end
  end

  // the neighbour before passes a cycle earlier and the one after a cycle later in the same round
  logic dump_before;
  logic commit_before;
  logic commit_neighbour_dump;

  assign dump_before = wb_slot != '0 && dump_seen_q[wb_slot-1] && dump_index_q[wb_slot-1] == wb_index;
  assign commit_before = wb_slot != '0 && same_round_seen_q[wb_slot-1]
      && same_round_index_q[wb_slot-1] == wb_index;
  assign commit_neighbour_dump = (same_round_commit && dump_before)
      || (wb_i.valid && wb_i.dump && commit_before);

  // hits of each cover point
  int unsigned commit_epoch_neighbour_dump_hits = 0;
  int unsigned segment_at_wrap_fast_code_hits = 0;
  int unsigned commit_replaced_hits = 0;
  int unsigned commit_in_preroll_hits = 0;
  int unsigned disable_now_tracking_hits = 0;
  int unsigned late_start_hits = 0;
  int unsigned late_update_hits = 0;
  int unsigned record_discarded_hits = 0;

  CommitEpochNeighbourDump :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_neighbour_dump)
      commit_epoch_neighbour_dump_hits++;

  // the generator's stage 1 holds the pass that the NCO write-back stage holds
  SegmentAtWrapFastCode :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      seg_at_wrap_i && nco_wb_i.valid && nco_wb_i.slot == seg_slot_i
      && nco_wb_i.code_freq >= FastCodeWord && !nco_wb_i.code_freq[NCO_W-1])
      segment_at_wrap_fast_code_hits++;

  // commits against the slot state
  CommitReplaced :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      commit_take && commit_i.cmd == CmdCommit && slot_status_i[commit_i.slot].commit_pending)
      commit_replaced_hits++;

  CommitInPreroll :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      commit_take && commit_i.cmd == CmdCommit && slot_status_i[commit_i.slot].state == ChPreroll)
      commit_in_preroll_hits++;

  DisableNowTracking :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      commit_take && commit_i.cmd == CmdDisableNow && slot_status_i[commit_i.slot].state == ChTracking)
      disable_now_tracking_hits++;

  // lane events
  LateStart : cover property (@(posedge clk_i) disable iff (!rst_ni) event_i.late_start) late_start_hits++;

  LateUpdate : cover property (@(posedge clk_i) disable iff (!rst_ni) event_i.late_update) late_update_hits++;

  RecordDiscarded : cover property (@(posedge clk_i) disable iff (!rst_ni) event_i.discarded) record_discarded_hits++;

  final begin
    $display("cover: csh_cover_lane.CommitEpochNeighbourDump %0d %m", commit_epoch_neighbour_dump_hits);
    $display("cover: csh_cover_lane.SegmentAtWrapFastCode %0d %m", segment_at_wrap_fast_code_hits);
    $display("cover: csh_cover_lane.CommitReplaced %0d %m", commit_replaced_hits);
    $display("cover: csh_cover_lane.CommitInPreroll %0d %m", commit_in_preroll_hits);
    $display("cover: csh_cover_lane.DisableNowTracking %0d %m", disable_now_tracking_hits);
    $display("cover: csh_cover_lane.LateStart %0d %m", late_start_hits);
    $display("cover: csh_cover_lane.LateUpdate %0d %m", late_update_hits);
    $display("cover: csh_cover_lane.RecordDiscarded %0d %m", record_discarded_hits);
  end

endmodule

bind csh_corr_lane csh_cover_lane u_cover_lane (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .round_i       (round_i),
    .commit_valid_i(commit_valid_i),
    .commit_ready_i(commit_ready_o),
    .commit_i      (commit_i),
    .slot_status_i (slot_status_o),
    .event_i       (event_o),
    .wb_i          (pipe_q[csh_corr_lane_pkg::LANE_WB]),
    .nco_wb_i      (pipe_q[csh_corr_lane_pkg::NCO_WB_STAGE]),
    .seg_at_wrap_i (u_code_gen.u_step.s1_valid_q && u_code_gen.u_step.s1_req_q.advance
        && u_code_gen.u_step.cfg_seq.seg_en
        && u_code_gen.u_step.s1_ahead == u_code_gen.u_step.cfg_seq.seg_chip
        && u_code_gen.u_step.s1_ahead == u_code_gen.u_step.cfg_seq.len_m1),
    .seg_slot_i    (u_code_gen.u_step.s1_req_q.slot)
);
