`include "csh_assert.svh"

module csh_acq_snapshot
  import csh_acq_pkg::*;
  import csh_acq_core_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                cap_start_i,
    input  logic                                cap_valid_i,
    input  acq_sample_t                         cap_sample_i,
    input  logic                                narrow_i,
    input  logic                                hold_i,
    output logic        [        ACQ_CAP_W-1:0] cap_count_o,
    input  logic                                rd_en_i,
    input  logic        [  ACQ_SNAP_ADDR_W-1:0] rd_word_i,
    output logic        [2*ACQ_SNAP_WORD_W-1:0] rd_data_o
);

  localparam int unsigned BankWords = ACQ_SNAP_WORDS / 2;
  localparam int unsigned BankAddrW = ACQ_SNAP_ADDR_W - 1;
  localparam int unsigned WideSlotW = $clog2(ACQ_WIDE_PER_WORD);
  localparam int unsigned NarrowSlotW = $clog2(ACQ_NARROW_PER_WORD);

  logic [ACQ_CAP_W-1:0] count_q;
  logic [ACQ_SNAP_WORD_W-1:0] word_q;
  logic [ACQ_SNAP_WORD_W-1:0] word_d;
  logic [ACQ_CAP_W-1:0] capacity;
  logic write;
  logic [ACQ_SNAP_ADDR_W-1:0] write_word;
  logic [NarrowSlotW-1:0] slot;
  logic [BankAddrW-1:0] bank_addr[2];
  logic [ACQ_SNAP_WORD_W-1:0] bank_rdata[2];
  logic bank_en[2];
  logic bank_we[2];
  logic odd_q;

  // capture write, one sample a cycle at most
  assign capacity = narrow_i ? ACQ_CAP_W'(ACQ_NARROW_CAPACITY) : ACQ_CAP_W'(ACQ_WIDE_CAPACITY);
  assign write = cap_valid_i && !cap_start_i && !hold_i && count_q < capacity;
  assign write_word = narrow_i ? count_q[NarrowSlotW+:ACQ_SNAP_ADDR_W] :
      count_q[WideSlotW+:ACQ_SNAP_ADDR_W];
  assign slot = narrow_i ? count_q[NarrowSlotW-1:0] : NarrowSlotW'(count_q[WideSlotW-1:0]);

  // the staged word carries the earlier samples of the word, so no read is needed
  always_comb begin
    word_d = word_q;
    if (narrow_i) begin
      word_d[2*slot+:2] = {cap_sample_i.i[ACQ_SAMP_W-1], cap_sample_i.q[ACQ_SAMP_W-1]};
    end else begin
      word_d[2*ACQ_SAMP_W*slot[WideSlotW-1:0]+:2*ACQ_SAMP_W] = {cap_sample_i.i, cap_sample_i.q};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (cap_start_i && !hold_i) begin
      count_q <= '0;
    end else if (write) begin
      count_q <= count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      word_q <= word_d;
    end
  end

  assign cap_count_o = count_q;

  // word w and w + 1 are read together from the two banks
  always_comb begin
    if (write) begin
      bank_addr[0] = write_word[ACQ_SNAP_ADDR_W-1:1];
      bank_addr[1] = write_word[ACQ_SNAP_ADDR_W-1:1];
      bank_en[0]   = !write_word[0];
      bank_en[1]   = write_word[0];
      bank_we[0]   = 1'b1;
      bank_we[1]   = 1'b1;
    end else begin
      bank_addr[1] = rd_word_i[ACQ_SNAP_ADDR_W-1:1];
      bank_addr[0] = rd_word_i[ACQ_SNAP_ADDR_W-1:1] + BankAddrW'(rd_word_i[0]);
      bank_en[0]   = rd_en_i;
      bank_en[1]   = rd_en_i;
      bank_we[0]   = 1'b0;
      bank_we[1]   = 1'b0;
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    csh_ram_sp #(
        .Depth(BankWords),
        .Width(ACQ_SNAP_WORD_W)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (bank_en[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(word_d),
        .rdata_o(bank_rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      odd_q <= 1'b0;
    end else if (rd_en_i) begin
      odd_q <= rd_word_i[0];
    end
  end

  assign rd_data_o = odd_q ? {bank_rdata[0], bank_rdata[1]} : {bank_rdata[1], bank_rdata[0]};

  `CSH_ASSERT_NEVER(ReadDuringCapture, rd_en_i && write, clk_i, rst_ni)

endmodule
