`include "csh_assert.svh"

module csh_rec_fifo #(
    parameter  int unsigned Depth  = 32,
    parameter  int unsigned Width  = 64,
    localparam int unsigned AddrW  = $clog2(Depth),
    localparam int unsigned LevelW = $clog2(Depth + 3) + 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  logic [ Width-1:0] in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic [ Width-1:0] out_data_o,
    output logic [LevelW-1:0] level_o
);

  localparam int unsigned SkidDepth = 2;

  logic [AddrW-1:0] write_ptr_q;
  logic [AddrW-1:0] read_ptr_q;
  logic [AddrW:0] ram_count_d;
  logic [AddrW:0] ram_count_q;
  logic read_pending_q;
  logic [1:0] skid_count_d;
  logic [1:0] skid_count_q;
  logic [Width-1:0] skid_d[SkidDepth];
  logic [Width-1:0] skid_q[SkidDepth];
  logic [Width-1:0] ram_rdata;
  logic push;
  logic pop;
  logic read;

  assign in_ready_o = ram_count_q < (AddrW + 1)'(Depth);
  assign push = in_valid_i && in_ready_o;
  assign out_valid_o = skid_count_q != '0;
  assign out_data_o = skid_q[0];
  assign pop = out_valid_o && out_ready_i;

  // a read lands one cycle later, so it is issued only when the skid has room then
  assign read = ram_count_q != '0 &&
      ({1'b0, skid_count_q} + {2'b00, read_pending_q} - {2'b00, pop}) <= 3'd1;

  csh_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (push),
      .waddr_i(write_ptr_q),
      .wdata_i(in_data_i),
      .re_i   (read),
      .raddr_i(read_ptr_q),
      .rdata_o(ram_rdata)
  );

  always_comb begin
    ram_count_d = ram_count_q;
    if (push) begin
      ram_count_d = ram_count_d + 1'b1;
    end
    if (read) begin
      ram_count_d = ram_count_d - 1'b1;
    end
  end

  // skid queue, head in entry 0
  always_comb begin
    skid_d[0] = skid_q[0];
    skid_d[1] = skid_q[1];
    skid_count_d = skid_count_q;
    if (pop) begin
      skid_d[0] = skid_q[1];
      skid_count_d = skid_count_d - 1'b1;
    end
    if (read_pending_q) begin
      if (skid_count_d == 2'd0) begin
        skid_d[0] = ram_rdata;
      end else begin
        skid_d[1] = ram_rdata;
      end
      skid_count_d = skid_count_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      ram_count_q <= '0;
      read_pending_q <= 1'b0;
      skid_count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      ram_count_q <= ram_count_d;
      read_pending_q <= read;
      skid_count_q <= skid_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    skid_q[0] <= skid_d[0];
    skid_q[1] <= skid_d[1];
  end

  assign level_o = LevelW'(ram_count_q) + LevelW'(skid_count_q) + LevelW'(read_pending_q);

  `CSH_ASSERT_STATIC(DepthPowerOfTwo, Depth >= 2 && (Depth & (Depth - 1)) == 0)
  `CSH_ASSERT(RamCountInRange, ram_count_q <= (AddrW + 1)'(Depth), clk_i, rst_ni)
  `CSH_ASSERT(SkidCountInRange, skid_count_q <= 2'd2, clk_i, rst_ni)
  `CSH_ASSERT(SkidNeverOverfills, !(skid_count_q == 2'd2 && read_pending_q && !pop), clk_i, rst_ni)
  `CSH_ASSERT(OutputHeldUntilTaken, out_valid_o && !out_ready_i |=> out_valid_o && $stable
                                    (out_data_o), clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(OutputDataKnown, out_valid_o ? out_data_o : '0, clk_i, rst_ni)

endmodule
