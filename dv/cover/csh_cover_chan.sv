module csh_cover_chan
  import csh_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            handoff_done_i,
    input handoff_status_e handoff_status_i,
    input logic            commit_refused_i
);

  // hits of each cover point
  int unsigned handoff_started_seen_hits = 0;
  int unsigned handoff_busy_seen_hits = 0;
  int unsigned handoff_refused_seen_hits = 0;
  int unsigned commit_refused_hits = 0;

  HandoffStartedSeen :
  cover property (@(posedge clk_i) disable iff (!rst_ni) handoff_done_i && handoff_status_i == HandoffStarted)
      handoff_started_seen_hits++;

  HandoffBusySeen :
  cover property (@(posedge clk_i) disable iff (!rst_ni) handoff_done_i && handoff_status_i == HandoffBusy)
      handoff_busy_seen_hits++;

  HandoffRefusedSeen :
  cover property (@(posedge clk_i) disable iff (!rst_ni) handoff_done_i && handoff_status_i == HandoffRefused)
      handoff_refused_seen_hits++;

  CommitRefused : cover property (@(posedge clk_i) disable iff (!rst_ni) commit_refused_i) commit_refused_hits++;

  final begin
    $display("cover: csh_cover_chan.HandoffStartedSeen %0d %m", handoff_started_seen_hits);
    $display("cover: csh_cover_chan.HandoffBusySeen %0d %m", handoff_busy_seen_hits);
    $display("cover: csh_cover_chan.HandoffRefusedSeen %0d %m", handoff_refused_seen_hits);
    $display("cover: csh_cover_chan.CommitRefused %0d %m", commit_refused_hits);
  end

endmodule

bind csh_chan_mgr csh_cover_chan u_cover_chan (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .handoff_done_i  (handoff_valid_i && handoff_ready_o),
    .handoff_status_i(handoff_status_o),
    .commit_refused_i(state_q == StApply && op_q == OpCommit && row_illegal)
);
