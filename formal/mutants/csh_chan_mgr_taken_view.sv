module csh_chan_mgr_taken_view
  import csh_pkg::*;
#(
    parameter int unsigned NumLanes = 6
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

  commit_req_t commit;

  csh_chan_mgr #(
      .NumLanes(NumLanes)
  ) u_chan_mgr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .round_i            (round_i),
      .reg_req_i          (reg_req_i),
      .reg_rsp_o          (reg_rsp_o),
      .commit_valid_o     (commit_valid_o),
      .commit_o           (commit),
      .commit_ready_i     (commit_ready_i),
      .slot_status_i      (slot_status_i),
      .lane_event_i       (lane_event_i),
      .upd_valid_o        (upd_valid_o),
      .upd_o              (upd_o),
      .upd_ready_i        (upd_ready_i),
      .irq_commit_error_o (irq_commit_error_o),
      .irq_loop_late_o    (irq_loop_late_o),
      .irq_dump_overflow_o(irq_dump_overflow_o),
      .handoff_valid_i    (handoff_valid_i),
      .handoff_i          (handoff_i),
      .handoff_ready_o    (handoff_ready_o),
      .handoff_status_o   (handoff_status_o)
  );

  // the lanes read the commit's slot only while one of them is offered it
  always_comb begin
    commit_o = commit;
    if (commit_valid_o == '0) begin
      commit_o.slot = '0;
    end
  end

endmodule
