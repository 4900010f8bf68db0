`include "csh_assert.svh"

module csh_lane_code_ram
  import csh_pkg::*;
  import csh_corr_lane_pkg::*;
#(
    parameter int unsigned LaneIndex = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // slot that owns the RAM in this cycle, and which slots are idle
    input slot_t             cycle_slot_i,
    input logic  [SLOTS-1:0] slot_idle_i,

    // generator read, data in the next cycle
    input  logic        rd_en_i,
    input  slot_t       rd_slot_i,
    input  code_word_t  rd_word_i,
    output code_chips_t rd_data_o,

    // register window of the lane's channels
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o
);

  localparam int unsigned Depth = SLOTS * CODE_WORDS;
  localparam int unsigned SlotCodes = 1 << SLOT_W;
  localparam int unsigned ChanLo = LaneIndex * SLOTS;
  localparam int unsigned ChanLsb = $clog2(CODE_RAM_PAGE_BYTES);
  localparam int unsigned WordLsb = 2;

  // request decode, a channel below the lane wraps to an offset far above the slots
  chan_t req_chan;
  logic  req_hit;
  chan_t req_offset;

  assign req_chan = reg_req_i.addr[ChanLsb+:CHAN_W];
  assign req_offset = req_chan - chan_t'(ChanLo);
  assign req_hit = req_offset < chan_t'(SLOTS);

  // one request at a time, held until its slot owns the RAM
  logic                        pend_q;
  logic                        pend_write_q;
  slot_t                       pend_slot_q;
  code_word_t                  pend_word_q;
  code_chips_t                 pend_data_q;
  logic                        pend_full_q;
  logic                        done_q;
  logic                        err_q;
  logic                        read_q;
  logic                        capture;
  logic                        access;
  logic                        allowed;

  // slots 14 and 15 do not exist and never count as idle
  logic        [SlotCodes-1:0] idle_padded;

  assign idle_padded = SlotCodes'(slot_idle_i);

  assign capture = reg_req_i.valid && req_hit && !pend_q && !done_q;
  assign access = pend_q && cycle_slot_i == pend_slot_q;
  assign allowed = idle_padded[pend_slot_q] && (!pend_write_q || pend_full_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= 1'b0;
      done_q <= 1'b0;
      err_q  <= 1'b0;
      read_q <= 1'b0;
    end else begin
      if (capture) begin
        pend_q <= 1'b1;
      end else if (access) begin
        pend_q <= 1'b0;
      end
      done_q <= access;
      err_q  <= access && !allowed;
      read_q <= access && allowed && !pend_write_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture) begin
      pend_write_q <= reg_req_i.write;
      pend_slot_q  <= req_offset[SLOT_W-1:0];
      pend_word_q  <= reg_req_i.addr[WordLsb+:CODE_WORD_W];
      pend_data_q  <= reg_req_i.wdata;
      pend_full_q  <= reg_req_i.wstrb == '1;
    end
  end

  // one port, shared by slot cycle
  logic                              ram_en;
  logic                              ram_we;
  logic        [CODE_RAM_ADDR_W-1:0] ram_addr;
  code_chips_t                       ram_rdata;

  // a refused access leaves the port to the read of its own cycle
  logic                              host_port;

  assign host_port = access && allowed;
  assign ram_en = rd_en_i || host_port;
  assign ram_we = host_port && pend_write_q;
  assign ram_addr = host_port ? {pend_slot_q, pend_word_q} : {rd_slot_i, rd_word_i};

  csh_ram_sp #(
      .Depth(Depth),
      .Width(CODE_WORD_CHIPS)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(pend_data_q),
      .rdata_o(ram_rdata)
  );

  assign rd_data_o = ram_rdata;

  assign reg_rsp_o = '{ready: done_q, err: err_q, rdata: read_q ? ram_rdata : '0};

  `CSH_ASSERT_STATIC(PageHoldsCode, CODE_RAM_PAGE_BYTES * 8 == CODE_MEM_CHIPS)
  `CSH_ASSERT_STATIC(WordIsRegister, CODE_WORD_CHIPS == REG_DATA_W)
  `CSH_ASSERT_STATIC(AddressFitsRam, Depth <= (1 << CODE_RAM_ADDR_W))
  `CSH_ASSERT_STATIC(LaneBelowWrap, ChanLo + 2 * SLOTS <= (1 << CHAN_W))

  `CSH_ASSERT_KNOWN(ReadEnableKnown, rd_en_i, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(ReadyKnown, reg_rsp_o.ready, clk_i, rst_ni)
  `CSH_ASSERT(CycleSlotInLane, 32'(cycle_slot_i) < SLOTS, clk_i, rst_ni)

  // a slot reads only in its own cycle and only while it is not idle, so a host access never
  // meets a read
  `CSH_ASSERT(ReadInOwnCycle, rd_en_i |-> rd_slot_i == cycle_slot_i, clk_i, rst_ni)
  `CSH_ASSERT(ReadOnlyActive, rd_en_i |-> !idle_padded[rd_slot_i], clk_i, rst_ni)
  `CSH_ASSERT_NEVER(HostMeetsRead, rd_en_i && host_port, clk_i, rst_ni)

  // the register bus holds a request until its answer, and every answer is one cycle long
  `CSH_ASSERT(AnswerOnce, done_q |=> !done_q, clk_i, rst_ni)
  `CSH_ASSERT(AnswerHeld, pend_q |-> reg_req_i.valid, clk_i, rst_ni)
  `CSH_ASSERT(ErrorOnlyOnAnswer, err_q |-> done_q, clk_i, rst_ni)

`ifdef CSH_SVA_ON
  // a held request meets its slot cycle within one round
  logic [SLOT_W:0] sva_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_wait_q <= '0;
    end else if (pend_q && !access) begin
      sva_wait_q <= sva_wait_q + 1'b1;
    end else begin
      sva_wait_q <= '0;
    end
  end

  `CSH_ASSERT(AccessWithinRound, 32'(sva_wait_q) < SLOTS, clk_i, rst_ni)
`endif

  `CSH_COVER(CoverWrite, access && allowed && pend_write_q, clk_i, rst_ni)
  `CSH_COVER(CoverRead, access && allowed && !pend_write_q, clk_i, rst_ni)
  `CSH_COVER(CoverRefused, access && !idle_padded[pend_slot_q], clk_i, rst_ni)

endmodule
