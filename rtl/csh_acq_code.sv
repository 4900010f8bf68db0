`include "csh_assert.svh"

module csh_acq_code
  import csh_acq_pkg::*;
  import csh_acq_core_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       wr_valid_i,
    input  logic [ACQ_CODE_ADDR_W-1:0] wr_addr_i,
    input  logic [               31:0] wr_data_i,
    input  logic                       hold_i,
    input  logic                       boc_i,
    input  logic                       rd_en_i,
    input  logic [    ACQ_CHUNK_W-1:0] rd_chunk_i,
    output logic [      ACQ_CHUNK-1:0] replica_o
);

  localparam int unsigned LastWord = ACQ_CODE_WORDS - 1;

  logic write;
  logic [ACQ_CODE_ADDR_W-1:0] read_word;
  logic [ACQ_CHUNK_W-1:0] chip_word;
  logic [ACQ_CODE_ADDR_W-1:0] addr;
  logic [31:0] rdata;
  logic [1:0] part_q;
  logic boc_q;
  logic [15:0] chips;

  // writes during a search are dropped, so a search never sees a half-written code
  assign write = wr_valid_i && !hold_i && 32'(wr_addr_i) < ACQ_CODE_WORDS;

  // 16 chips a chunk at two samples per chip, 8 at four
  assign chip_word = boc_i ? rd_chunk_i >> 2 : rd_chunk_i >> 1;
  assign read_word = 32'(chip_word) > LastWord ? ACQ_CODE_ADDR_W'(LastWord) :
      ACQ_CODE_ADDR_W'(chip_word);
  assign addr = write ? wr_addr_i : read_word;

  csh_ram_sp #(
      .Depth(ACQ_CODE_WORDS),
      .Width(32)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (write || rd_en_i),
      .we_i   (write),
      .addr_i (addr),
      .wdata_i(wr_data_i),
      .rdata_o(rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q <= '0;
      boc_q  <= 1'b0;
    end else if (rd_en_i) begin
      part_q <= rd_chunk_i[1:0];
      boc_q  <= boc_i;
    end
  end

  // expansion, a set bit is a chip of -1
  assign chips = boc_q ? {8'h00, rdata[8*part_q+:8]} : rdata[16*part_q[0]+:16];

  always_comb begin
    for (int k = 0; k < ACQ_CHUNK; k++) begin
      if (boc_q) begin
        replica_o[k] = chips[k>>2] ^ ((k >> 1) % 2 == 1);
      end else begin
        replica_o[k] = chips[k>>1];
      end
    end
  end

  `CSH_ASSERT_NEVER(ReadDuringWrite, rd_en_i && write, clk_i, rst_ni)

endmodule
