module csh_cover_chan
  import csh_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            handoff_done_i,
    input handoff_status_e handoff_status_i,
    input logic            commit_refused_i
);

  HandoffStartedSeen :
  cover property (@(posedge clk_i) disable iff (!rst_ni) handoff_done_i && handoff_status_i == HandoffStarted);

  HandoffBusySeen :
  cover property (@(posedge clk_i) disable iff (!rst_ni) handoff_done_i && handoff_status_i == HandoffBusy);

  HandoffRefusedSeen :
  cover property (@(posedge clk_i) disable iff (!rst_ni) handoff_done_i && handoff_status_i == HandoffRefused);

  CommitRefused : cover property (@(posedge clk_i) disable iff (!rst_ni) commit_refused_i);

endmodule

bind csh_chan_mgr csh_cover_chan u_cover_chan (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .handoff_done_i  (handoff_valid_i && handoff_ready_o),
    .handoff_status_i(handoff_status_o),
    .commit_refused_i(state_q == StApply && op_q == OpCommit && row_illegal)
);
