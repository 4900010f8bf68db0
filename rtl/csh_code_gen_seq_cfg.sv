`include "csh_assert.svh"

module csh_code_gen_seq_cfg
  import csh_pkg::*;
  import csh_code_gen_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         wr_valid_i,
    input  codegen_wr_t                  wr_i,
    input  logic                         req_valid_i,
    input  slot_t                        req_slot_i,
    input  logic                         req_bank_i,
    output seq_cfg_t                     cfg_seq_o,
    output logic        [     SEC_W-1:0] cfg_sec_o,
    output tap_cfg_t    [CODE_BANKS-1:0] cfg_tap_o
);

  logic     [CODE_CFG_ADDR_W-1:0]                      waddr;
  logic     [CODE_CFG_ADDR_W-1:0]                      raddr;
  logic     [     CODE_BANKS-1:0][CODE_CFG_ADDR_W-1:0] tap_raddr;
  seq_cfg_t                                            wr_seq;
  tap_cfg_t                                            wr_tap;
  seq_cfg_t                                            seq_rdata;
  logic     [          SEC_W-1:0]                      sec_rdata;
  tap_cfg_t [     CODE_BANKS-1:0]                      tap_rdata;

  assign waddr = {wr_i.slot, wr_i.bank};

  // The code fields are read for the request's bank, which the lane forms from flops early in
  // the cycle. The tap offsets follow the bank of chip n, known only from the window, so both
  // banks of them are read.
  assign raddr = {req_slot_i, req_bank_i};
  assign tap_raddr[0] = {req_slot_i, 1'b0};
  assign tap_raddr[1] = {req_slot_i, 1'b1};

  assign wr_seq.src = wr_i.cfg.src;
  assign wr_seq.len_m1 = wr_i.cfg.len_m1;
  assign wr_seq.seg_en = wr_i.cfg.seg_en;
  assign wr_seq.seg_chip = wr_i.cfg.seg_chip;
  assign wr_seq.sec_en = wr_i.cfg.sec_en;
  assign wr_seq.sec_len_m1 = wr_i.cfg.sec_len_m1;
  assign wr_tap.boc = wr_i.cfg.boc;
  assign wr_tap.tap_off = wr_i.cfg.tap_off;

  csh_regfile #(
      .Depth    (CODE_CFG_DEPTH),
      .Width    ($bits(seq_cfg_t)),
      .ReadPorts(1)
  ) u_cfg_seq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_valid_i),
      .waddr_i(waddr),
      .wdata_i(wr_seq),
      .raddr_i(raddr),
      .rdata_o(seq_rdata)
  );

  csh_regfile #(
      .Depth    (CODE_CFG_DEPTH),
      .Width    (SEC_W),
      .ReadPorts(1)
  ) u_cfg_sec (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_valid_i),
      .waddr_i(waddr),
      .wdata_i(wr_i.cfg.sec_code),
      .raddr_i(raddr),
      .rdata_o(sec_rdata)
  );

  csh_regfile #(
      .Depth    (CODE_CFG_DEPTH),
      .Width    ($bits(tap_cfg_t)),
      .ReadPorts(CODE_BANKS)
  ) u_cfg_tap (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_valid_i),
      .waddr_i(waddr),
      .wdata_i(wr_tap),
      .raddr_i(tap_raddr),
      .rdata_o(tap_rdata)
  );

  // read data registered with the request
  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      cfg_seq_o <= seq_rdata;
      cfg_sec_o <= sec_rdata;
      cfg_tap_o <= tap_rdata;
    end
  end

endmodule
