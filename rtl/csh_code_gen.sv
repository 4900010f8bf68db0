`include "csh_assert.svh"

module csh_code_gen
  import csh_pkg::*;
  import csh_corr_lane_pkg::*;
  import csh_code_gen_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         wr_valid_i,
    input  codegen_wr_t  wr_i,
    input  logic         req_valid_i,
    input  codegen_req_t req_i,
    output logic         rsp_valid_o,
    output codegen_rsp_t rsp_o,

    // code RAM, read in stage 1 for the slot of stage 1, data in stage 2
    output logic        ram_rd_o,
    output slot_t       ram_slot_o,
    output code_word_t  ram_word_o,
    input  code_chips_t ram_rdata_i
);

  lfsr_cfg_t                  cfg_a;
  lfsr_cfg_t                  cfg_b;
  seq_cfg_t                   cfg_seq;
  logic      [     SEC_W-1:0] cfg_sec;
  tap_cfg_t  [CODE_BANKS-1:0] cfg_tap;

  // register banks, read at the request
  csh_code_gen_lfsr_cfg u_lfsr_cfg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_valid_i (wr_valid_i),
      .wr_i       (wr_i),
      .req_valid_i(req_valid_i),
      .req_slot_i (req_i.slot),
      .req_bank_i (req_i.bank),
      .cfg_a_o    (cfg_a),
      .cfg_b_o    (cfg_b)
  );

  // sequence, secondary code and tap banks, read at the request
  csh_code_gen_seq_cfg u_seq_cfg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_valid_i (wr_valid_i),
      .wr_i       (wr_i),
      .req_valid_i(req_valid_i),
      .req_slot_i (req_i.slot),
      .req_bank_i (req_i.bank),
      .cfg_seq_o  (cfg_seq),
      .cfg_sec_o  (cfg_sec),
      .cfg_tap_o  (cfg_tap)
  );

  // slot state, stages 1 and 2 and the response
  csh_code_gen_step u_step (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(req_valid_i),
      .req_i      (req_i),
      .rsp_valid_o(rsp_valid_o),
      .rsp_o      (rsp_o),
      .cfg_a_i    (cfg_a),
      .cfg_b_i    (cfg_b),
      .cfg_seq_i  (cfg_seq),
      .cfg_sec_i  (cfg_sec),
      .cfg_tap_i  (cfg_tap),
      .wr_valid_i (wr_valid_i),
      .wr_slot_i  (wr_i.slot),
      .ram_rd_o   (ram_rd_o),
      .ram_slot_o (ram_slot_o),
      .ram_word_o (ram_word_o),
      .ram_rdata_i(ram_rdata_i)
  );

  `CSH_ASSERT_KNOWN(ReqValidKnown, req_valid_i, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(WrValidKnown, wr_valid_i, clk_i, rst_ni)
  `CSH_ASSERT(ReqKnown, req_valid_i |-> !$isunknown(req_i), clk_i, rst_ni)
  `CSH_ASSERT(WrKnown, wr_valid_i |-> !$isunknown(wr_i), clk_i, rst_ni)
  `CSH_ASSERT(WrSlotInRange, wr_valid_i |-> 32'(wr_i.slot) < SLOTS, clk_i, rst_ni)

endmodule
