`include "csh_assert.svh"

module csh_lane_update
  import csh_pkg::*;
  import csh_corr_lane_pkg::*;
  import csh_lane_update_pkg::*;
#(
    parameter int unsigned LaneIndex = 0,
    // stage in which the pass reports whether it took the integration-control record
    parameter int unsigned TakeStage = 9,
    parameter int unsigned MinPeriod = MIN_CODE_PERIOD
) (
    input logic clk_i,
    input logic rst_ni,

    // update port
    input logic    upd_valid_i,
    input update_t upd_i,

    // head of the pass
    input slot_t  head_slot_i,
    input index_t head_index_i,

    // stages 1 and 2 of the pass
    input gen_t              reseed_gen_i,
    input logic [CHIP_W-1:0] len_m1_i,
    input logic [ NCO_W-1:0] code_freq_i,
    input logic              slewing_i,
    input logic              running_early_i,
    input logic              running_i,

    // stage 3 of the pass
    output upd_outcome_t outcome_o,

    // stage TakeStage of the pass
    input logic intctl_take_i,

    // write-back of the pass
    input logic  wb_valid_i,
    input slot_t wb_slot_i,
    input gen_t  wb_reseed_gen_i
);

  slot_t                                      upd_slot;
  logic       [UPD_SLEW_KINDS-1:0]            slew_write;
  logic       [UPD_SLEW_KINDS-1:0][SLOTS-1:0] slot_write;
  logic       [         SLOTS-1:0]            slot_here;
  logic       [         SLOTS-1:0]            slot_base;
  logic       [         SLOTS-1:0]            slot_ahead;
  gen_t       [         SLOTS-1:0]            reseed;
  logic       [         SLOTS-1:0]            moved;
  gen_t                                       moved_gen;
  logic       [UPD_SLEW_KINDS-1:0][SLOTS-1:0] slew_pending;
  slot_t                                      s1_slot;
  logic       [UPD_SLEW_KINDS-1:0]            s1_current;
  slot_t                                      s2_slot;
  logic       [UPD_SLEW_KINDS-1:0]            s2_pending;
  logic       [UPD_SLEW_KINDS-1:0]            take;
  slew_wait_t [UPD_SLEW_KINDS-1:0]            s2_slew;
  upd_tag_t   [UPD_SLEW_KINDS-1:0]            rest_writes;
  slew_wait_t [UPD_SLEW_KINDS-1:0]            rd_slew;
  logic       [UPD_SLEW_KINDS-1:0][SLOTS-1:0] wb_drop;
  logic       [UPD_SLEW_KINDS-1:0][SLOTS-1:0] wb_empty;

  // record files, pending bits and the pass decisions
  csh_lane_update_pass #(
      .LaneIndex(LaneIndex),
      .TakeStage(TakeStage),
      .MinPeriod(MinPeriod)
  ) u_pass (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .upd_valid_i    (upd_valid_i),
      .upd_i          (upd_i),
      .head_slot_i    (head_slot_i),
      .head_index_i   (head_index_i),
      .reseed_gen_i   (reseed_gen_i),
      .len_m1_i       (len_m1_i),
      .code_freq_i    (code_freq_i),
      .slewing_i      (slewing_i),
      .running_early_i(running_early_i),
      .running_i      (running_i),
      .outcome_o      (outcome_o),
      .intctl_take_i  (intctl_take_i),
      .wb_valid_i     (wb_valid_i),
      .wb_slot_i      (wb_slot_i),
      .wb_reseed_gen_i(wb_reseed_gen_i),
      .upd_slot_o     (upd_slot),
      .slew_write_o   (slew_write),
      .slot_write_o   (slot_write),
      .slot_here_o    (slot_here),
      .slot_base_o    (slot_base),
      .slot_ahead_o   (slot_ahead),
      .reseed_o       (reseed),
      .moved_o        (moved),
      .moved_gen_o    (moved_gen),
      .slew_pending_o (slew_pending),
      .s1_slot_o      (s1_slot),
      .s1_current_o   (s1_current),
      .s2_slot_o      (s2_slot),
      .s2_pending_o   (s2_pending),
      .take_o         (take),
      .s2_slew_o      (s2_slew),
      .rest_writes_o  (rest_writes),
      .rd_slew_i      (rd_slew),
      .wb_drop_i      (wb_drop),
      .wb_empty_i     (wb_empty)
  );

  // waiting slew sums, code and carrier
  for (genvar k = 0; k < UPD_SLEW_KINDS; k++) begin : g_slew
    csh_lane_update_slew u_slew (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .write_i      (slew_write[k]),
        .upd_slot_i   (upd_slot),
        .host_i       (upd_i.host),
        .gen_i        (upd_i.gen),
        .apply_index_i(upd_i.apply_index),
        .value_i      (k == UPD_SLEW_CODE ? upd_i.code_slew : upd_i.carr_slew),
        .slot_write_i (slot_write[k]),
        .slot_here_i  (slot_here),
        .slot_base_i  (slot_base),
        .slot_ahead_i (slot_ahead),
        .reseed_i     (reseed),
        .moved_i      (moved),
        .moved_gen_i  (moved_gen),
        .pending_i    (slew_pending[k]),
        .head_slot_i  (head_slot_i),
        .s1_slot_i    (s1_slot),
        .s1_current_i (s1_current[k]),
        .s2_slot_i    (s2_slot),
        .s2_pending_i (s2_pending[k]),
        .take_i       (take[k]),
        .rd_slew_o    (rd_slew[k]),
        .wb_drop_o    (wb_drop[k]),
        .wb_empty_o   (wb_empty[k]),
        .s2_slew_i    (s2_slew[k]),
        .rest_writes_i(rest_writes[k])
    );
  end

endmodule
