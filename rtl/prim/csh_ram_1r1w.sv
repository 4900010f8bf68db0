`include "csh_assert.svh"

module csh_ram_1r1w #(
    parameter  int unsigned Depth = 128,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = Depth > 1 ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned FlopBits = 4096;
  localparam int unsigned Kinds = 3;

  // macro shapes, and footprints in square micrometres including a 2 um placement halo
  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      0: return 64;
      1: return 64;
      default: return 46;
    endcase
  endfunction

  function automatic int unsigned macro_footprint(int unsigned kind);
    case (kind)
      0: return 465;
      1: return 396;
      default: return 210;
    endcase
  endfunction

  function automatic int unsigned tile_count(int unsigned kind);
    return ((Depth + macro_depth(kind) - 1) / macro_depth(kind)) *
        ((Width + macro_width(kind) - 1) / macro_width(kind));
  endfunction

  // smallest total footprint wins, fewer tiles breaks a tie
  function automatic int unsigned choose_kind();
    int unsigned best;
    best = 0;
    for (int unsigned k = 1; k < Kinds; k++) begin
      if (tile_count(
              k
          ) * macro_footprint(
              k
          ) < tile_count(
              best
          ) * macro_footprint(
              best
          ) || (tile_count(
              k
          ) * macro_footprint(
              k
          ) == tile_count(
              best
          ) * macro_footprint(
              best
          ) && tile_count(
              k
          ) < tile_count(
              best
          ))) begin
        best = k;
      end
    end
    return best;
  endfunction

  if (Depth * Width <= FlopBits) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] mem_read[2**AddrW];
    logic [Width-1:0] rdata_q;

    // addresses past the depth read zero, so no read passes the end of the array
    for (genvar a = 0; a < 2 ** AddrW; a++) begin : g_read
      if (a < Depth) begin : g_word
        assign mem_read[a] = mem_q[a];
      end else begin : g_pad
        assign mem_read[a] = '0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_read[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_macros
    localparam int unsigned Kind = choose_kind();
    localparam int unsigned MacroDepth = macro_depth(Kind);
    localparam int unsigned MacroWidth = macro_width(Kind);
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned PadWidth = Cols * MacroWidth;
    localparam int unsigned WideAddrW = AddrW > MacroAddrW ? AddrW : MacroAddrW;

    logic [WideAddrW-1:0] waddr_wide;
    logic [WideAddrW-1:0] raddr_wide;
    logic [RowW-1:0] wrow;
    logic [RowW-1:0] rrow;
    logic [RowW-1:0] rrow_q;
    logic [PadWidth-1:0] wdata_pad;
    logic [Rows-1:0][PadWidth-1:0] row_rdata;
    logic [PadWidth-1:0] rdata_pad;

    assign waddr_wide = WideAddrW'(waddr_i);
    assign raddr_wide = WideAddrW'(raddr_i);
    assign wdata_pad  = PadWidth'(wdata_i);

    if (Rows > 1) begin : g_rows
      assign wrow = waddr_wide[MacroAddrW+:RowW];
      assign rrow = raddr_wide[MacroAddrW+:RowW];
    end else begin : g_one_row
      assign wrow = '0;
      assign rrow = '0;
    end

    // row of the last read selects the read data
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rrow_q <= rrow;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        csh_ram_1r1w_macro #(
            .Kind (Kind),
            .AddrW(MacroAddrW),
            .Width(MacroWidth)
        ) u_macro (
            .clk_i  (clk_i),
            .we_i   (we_i && wrow == RowW'(r)),
            .waddr_i(waddr_wide[MacroAddrW-1:0]),
            .wdata_i(wdata_pad[c*MacroWidth+:MacroWidth]),
            .re_i   (re_i && rrow == RowW'(r)),
            .raddr_i(raddr_wide[MacroAddrW-1:0]),
            .rdata_o(row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    always_comb begin
      rdata_pad = '0;
      for (int unsigned r = 0; r < Rows; r++) begin
        if (rrow_q == RowW'(r)) begin
          rdata_pad = row_rdata[r];
        end
      end
    end
    assign rdata_o   = rdata_pad[Width-1:0];

    if (PadWidth > Width) begin : g_pad
      logic [PadWidth-Width-1:0] unused_rdata;
      assign unused_rdata = rdata_pad[PadWidth-1:Width];
    end
  end

  // the reset only qualifies the assertions, the storage has none
  logic unused_rst_n;
  assign unused_rst_n = rst_ni;

  `CSH_ASSERT_STATIC(DepthNonZero, Depth >= 2)
  `CSH_ASSERT(WriteInRange, we_i |-> 32'(waddr_i) < Depth, clk_i, rst_ni)
  `CSH_ASSERT(ReadInRange, re_i |-> 32'(raddr_i) < Depth, clk_i, rst_ni)

endmodule
