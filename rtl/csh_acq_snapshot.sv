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
  logic [BankAddrW-1:0] bank_addr[2];
  logic [ACQ_SNAP_WORD_W-1:0] bank_rdata[2];
  logic bank_en[2];
  logic bank_we[2];
  logic odd_q;

  // The storage width is taken with cap_start_i, so the write decode starts at registers rather
  // than at the configuration. The limit and the word address read their own copies, kept apart
  // in synthesis.
  localparam int unsigned NarrowCopies = 2;

  (* keep *) logic narrow_q[NarrowCopies];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NarrowCopies; c++) begin
        narrow_q[c] <= 1'b0;
      end
    end else if (cap_start_i && !hold_i) begin
      for (int c = 0; c < NarrowCopies; c++) begin
        narrow_q[c] <= narrow_i;
      end
    end
  end

  // capture write, one sample a cycle at most
  assign capacity = narrow_q[0] ? ACQ_CAP_W'(ACQ_NARROW_CAPACITY) : ACQ_CAP_W'(ACQ_WIDE_CAPACITY);
  assign write = cap_valid_i && !cap_start_i && !hold_i && count_q < capacity;
  assign write_word = narrow_q[1] ? count_q[NarrowSlotW+:ACQ_SNAP_ADDR_W] :
      count_q[WideSlotW+:ACQ_SNAP_ADDR_W];

  // The slot of the next sample is held one-hot for each storage width and moved on by every
  // write, so placing a sample in the staged word takes no decode of the count.
  localparam int unsigned WideBits = 2 * ACQ_SAMP_W;

  logic [ACQ_WIDE_PER_WORD-1:0] wide_hot_q;
  logic [ACQ_NARROW_PER_WORD-1:0] narrow_hot_q;
  logic [WideBits-1:0] wide_bits;
  logic [1:0] narrow_bits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wide_hot_q   <= ACQ_WIDE_PER_WORD'(1);
      narrow_hot_q <= '0;
    end else if (cap_start_i && !hold_i) begin
      wide_hot_q   <= narrow_i ? '0 : ACQ_WIDE_PER_WORD'(1);
      narrow_hot_q <= narrow_i ? ACQ_NARROW_PER_WORD'(1) : '0;
    end else if (write) begin
      wide_hot_q   <= {wide_hot_q[ACQ_WIDE_PER_WORD-2:0], wide_hot_q[ACQ_WIDE_PER_WORD-1]};
      narrow_hot_q <= {narrow_hot_q[ACQ_NARROW_PER_WORD-2:0], narrow_hot_q[ACQ_NARROW_PER_WORD-1]};
    end
  end

  // the staged word carries the earlier samples of the word, so no read is needed
  assign wide_bits   = {cap_sample_i.i, cap_sample_i.q};
  assign narrow_bits = {cap_sample_i.i[ACQ_SAMP_W-1], cap_sample_i.q[ACQ_SAMP_W-1]};

  always_comb begin
    for (int b = 0; b < ACQ_SNAP_WORD_W; b++) begin
      word_d[b] = word_q[b];
      if (wide_hot_q[b/WideBits]) begin
        word_d[b] = wide_bits[b%WideBits];
      end
      if (narrow_hot_q[b/2]) begin
        word_d[b] = narrow_bits[b%2];
      end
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
  `CSH_ASSERT(NarrowCopiesEqual, narrow_q[0] == narrow_q[1], clk_i, rst_ni)
  `CSH_ASSERT(
      HotSlots,
      wide_hot_q == (narrow_q[0] ? '0 : ACQ_WIDE_PER_WORD'(1) << count_q[WideSlotW-1:0]) && narrow_hot_q == (narrow_q[0] ? ACQ_NARROW_PER_WORD'(1) << count_q[NarrowSlotW-1:0] : '0),
      clk_i, rst_ni)

endmodule
