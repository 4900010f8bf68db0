`include "csh_assert.svh"

module csh_lane_meas
  import csh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        wr_en_i,
    input slot_t       wr_slot_i,
    input meas_entry_t wr_entry_i,

    input  logic        rd_en_i,
    input  slot_t       rd_slot_i,
    output meas_entry_t rd_data_o
);

  // two files keep each array within flops
  localparam int unsigned LowW = 128;
  localparam int unsigned HighW = $bits(meas_entry_t) - LowW;

  logic [ LowW-1:0] rd_low;
  logic [HighW-1:0] rd_high;

  csh_regfile #(
      .Depth        (SLOTS),
      .Width        (LowW),
      .ResetContents(1'b1)
  ) u_low (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_en_i),
      .waddr_i(wr_slot_i),
      .wdata_i(wr_entry_i[LowW-1:0]),
      .raddr_i(rd_slot_i),
      .rdata_o(rd_low)
  );

  csh_regfile #(
      .Depth        (SLOTS),
      .Width        (HighW),
      .ResetContents(1'b1)
  ) u_high (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_en_i),
      .waddr_i(wr_slot_i),
      .wdata_i(wr_entry_i[$bits(meas_entry_t)-1:LowW]),
      .raddr_i(rd_slot_i),
      .rdata_o(rd_high)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_data_o <= '0;
    end else if (rd_en_i) begin
      rd_data_o <= {rd_high, rd_low};
    end
  end

  `CSH_ASSERT(ReadSlotInLane, rd_en_i |-> 32'(rd_slot_i) < SLOTS, clk_i, rst_ni)
  `CSH_ASSERT(WriteSlotInLane, wr_en_i |-> 32'(wr_slot_i) < SLOTS, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(ReadDataKnown, rd_data_o, clk_i, rst_ni)

endmodule
