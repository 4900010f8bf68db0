`include "csh_assert.svh"

module csh_code_gen_lfsr_cfg
  import csh_pkg::*;
  import csh_code_gen_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        wr_valid_i,
    input  codegen_wr_t wr_i,
    input  logic        req_valid_i,
    input  slot_t       req_slot_i,
    input  logic        req_bank_i,
    output lfsr_cfg_t   cfg_a_o,
    output lfsr_cfg_t   cfg_b_o
);

  logic      [CODE_CFG_ADDR_W-1:0] waddr;
  logic      [CODE_CFG_ADDR_W-1:0] raddr;
  lfsr_cfg_t                       a_rdata;
  lfsr_cfg_t                       b_rdata;

  assign waddr = {wr_i.slot, wr_i.bank};
  assign raddr = {req_slot_i, req_bank_i};

  csh_regfile #(
      .Depth    (CODE_CFG_DEPTH),
      .Width    ($bits(lfsr_cfg_t)),
      .ReadPorts(1)
  ) u_cfg_lfsr_a (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_valid_i),
      .waddr_i(waddr),
      .wdata_i(wr_i.cfg.lfsr[0]),
      .raddr_i(raddr),
      .rdata_o(a_rdata)
  );

  csh_regfile #(
      .Depth    (CODE_CFG_DEPTH),
      .Width    ($bits(lfsr_cfg_t)),
      .ReadPorts(1)
  ) u_cfg_lfsr_b (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_valid_i),
      .waddr_i(waddr),
      .wdata_i(wr_i.cfg.lfsr[1]),
      .raddr_i(raddr),
      .rdata_o(b_rdata)
  );

  // read data registered with the request
  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      cfg_a_o <= a_rdata;
      cfg_b_o <= b_rdata;
    end
  end

endmodule
