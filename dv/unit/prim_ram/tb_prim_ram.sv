// single-port wrapper against a reference array; a write cycle reads the old word
module tb_prim_ram_sp #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter string       Name  = "sp"
) (
    input logic clk
);
  localparam int unsigned AddrW = $clog2(Depth);

  logic             en = 1'b0;
  logic             we = 1'b0;
  logic [AddrW-1:0] addr = '0;
  logic [Width-1:0] wdata = '0;
  logic [Width-1:0] rdata;

  csh_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk),
      .rst_ni (1'b1),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  logic        [Width-1:0] ref_mem               [Depth];
  bit                      ref_written           [Depth];
  logic        [Width-1:0] expected;
  bit                      expected_known = 1'b0;
  int unsigned             errors = 0;
  int unsigned             reads_checked = 0;
  int unsigned             writes = 0;

  always @(posedge clk) begin
    if (expected_known && rdata !== expected) begin
      errors++;
      $error("%s: read 0x%0h, expected 0x%0h", Name, rdata, expected);
    end
    if (expected_known) reads_checked++;
    if (en) begin
      expected_known = ref_written[addr];
      expected = ref_mem[addr];
      if (we) begin
        ref_mem[addr] = wdata;
        ref_written[addr] = 1'b1;
        writes++;
      end
    end
    // an idle cycle holds the last read word, so the check stays armed
    en    <= $urandom_range(3, 0) != 0;
    we    <= $urandom_range(2, 0) == 0;
    addr  <= AddrW'($urandom_range(Depth - 1, 0));
    wdata <= {(Width + 31) / 32{$urandom}};
  end
endmodule

// one-read one-write wrapper; a read of the word being written gives the old word
module tb_prim_ram_rw #(
    parameter int unsigned Depth = 32,
    parameter int unsigned Width = 64,
    parameter string       Name  = "1r1w"
) (
    input logic clk
);
  localparam int unsigned AddrW = $clog2(Depth);

  logic             we = 1'b0;
  logic [AddrW-1:0] waddr = '0;
  logic [Width-1:0] wdata = '0;
  logic             re = 1'b0;
  logic [AddrW-1:0] raddr = '0;
  logic [Width-1:0] rdata;

  csh_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk),
      .rst_ni (1'b1),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  logic        [Width-1:0] ref_mem               [Depth];
  bit                      ref_written           [Depth];
  logic        [Width-1:0] expected;
  bit                      expected_known = 1'b0;
  int unsigned             errors = 0;
  int unsigned             reads_checked = 0;
  int unsigned             writes = 0;
  int unsigned             collisions = 0;
  logic        [AddrW-1:0] next_waddr;

  always @(posedge clk) begin
    if (expected_known && rdata !== expected) begin
      errors++;
      $error("%s: read 0x%0h, expected 0x%0h", Name, rdata, expected);
    end
    if (expected_known) reads_checked++;
    if (re) begin
      expected_known = ref_written[raddr];
      expected = ref_mem[raddr];
      if (we && waddr == raddr) collisions++;
    end
    if (we) begin
      ref_mem[waddr] = wdata;
      ref_written[waddr] = 1'b1;
      writes++;
    end
    next_waddr = AddrW'($urandom_range(Depth - 1, 0));
    we    <= $urandom_range(1, 0) == 0;
    re    <= $urandom_range(3, 0) != 0;
    waddr <= next_waddr;
    wdata <= {(Width + 31) / 32{$urandom}};
    // one read in four goes to the address being written
    raddr <= ($urandom_range(3, 0) == 0) ? next_waddr : AddrW'($urandom_range(Depth - 1, 0));
  end
endmodule

module tb_prim_ram;

  localparam int unsigned Cycles = 40_000;
  localparam int unsigned WatchdogCycles = Cycles + 1_000;

  logic clk = 1'b0;
  always #0.873ns clk = ~clk;

  int unsigned errors = 0;
  int unsigned cycles = 0;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  // flops below 4,096 bits, macros above
  tb_prim_ram_sp #(
      .Depth(64),
      .Width(32),
      .Name ("sp 64x32 flops")
  ) u_sp_small (
      .clk(clk)
  );
  tb_prim_ram_sp #(
      .Depth(512),
      .Width(72),
      .Name ("sp 512x72 macros")
  ) u_sp_large (
      .clk(clk)
  );
  tb_prim_ram_sp #(
      .Depth(4096),
      .Width(256),
      .Name ("sp 4096x256 macros")
  ) u_sp_wide (
      .clk(clk)
  );
  tb_prim_ram_rw #(
      .Depth(32),
      .Width(64),
      .Name ("1r1w 32x64 flops")
  ) u_rw_small (
      .clk(clk)
  );
  tb_prim_ram_rw #(
      .Depth(200),
      .Width(100),
      .Name ("1r1w 200x100 macros")
  ) u_rw_large (
      .clk(clk)
  );

  initial begin
    repeat (Cycles) @(posedge clk);
    errors = u_sp_small.errors + u_sp_large.errors + u_sp_wide.errors + u_rw_small.errors +
        u_rw_large.errors;
    // the large instances must have taken the macro branch
    $display("sp 512x72: %0d x %0d tiles of kind %0d", u_sp_large.u_ram.g_macros.Rows,
             u_sp_large.u_ram.g_macros.Cols, u_sp_large.u_ram.g_macros.Kind);
    $display("sp 4096x256: %0d x %0d tiles of kind %0d", u_sp_wide.u_ram.g_macros.Rows,
             u_sp_wide.u_ram.g_macros.Cols, u_sp_wide.u_ram.g_macros.Kind);
    $display("1r1w 200x100: %0d x %0d tiles of kind %0d", u_rw_large.u_ram.g_macros.Rows,
             u_rw_large.u_ram.g_macros.Cols, u_rw_large.u_ram.g_macros.Kind);
    $display("sp 64x32: %0d writes, %0d reads checked", u_sp_small.writes,
             u_sp_small.reads_checked);
    $display("sp 512x72: %0d writes, %0d reads checked", u_sp_large.writes,
             u_sp_large.reads_checked);
    $display("sp 4096x256: %0d writes, %0d reads checked", u_sp_wide.writes,
             u_sp_wide.reads_checked);
    $display("1r1w 32x64: %0d writes, %0d reads checked, %0d same-address", u_rw_small.writes,
             u_rw_small.reads_checked, u_rw_small.collisions);
    $display("1r1w 200x100: %0d writes, %0d reads checked, %0d same-address", u_rw_large.writes,
             u_rw_large.reads_checked, u_rw_large.collisions);
    if (u_sp_small.reads_checked < 10_000 || u_sp_large.reads_checked < 5_000 ||
        u_sp_wide.reads_checked < 1_000 || u_rw_small.reads_checked < 10_000 ||
        u_rw_large.reads_checked < 5_000 || u_rw_small.collisions < 100 ||
        u_rw_large.collisions < 20) begin
      errors++;
      $error("too few reads or same-address cycles were checked");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
