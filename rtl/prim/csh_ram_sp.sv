`include "csh_assert.svh"

module csh_ram_sp #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = Depth > 1 ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned FlopBits = 4096;
  localparam int unsigned Kinds = 9;

  // macro shapes, and footprints in square micrometres including a 2 um placement halo
  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      0: return 256;
      1: return 2048;
      2: return 256;
      3: return 64;
      4: return 128;
      5: return 256;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      0: return 256;
      1: return 39;
      2: return 32;
      3: return 256;
      4: return 64;
      5: return 34;
      6: return 21;
      7: return 25;
      default: return 28;
    endcase
  endfunction

  function automatic int unsigned macro_footprint(int unsigned kind);
    case (kind)
      0: return 3278;
      1: return 4151;
      2: return 569;
      3: return 1892;
      4: return 530;
      5: return 595;
      6: return 145;
      7: return 171;
      default: return 186;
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
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end
        rdata_q <= mem_read[addr_i];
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

    logic [WideAddrW-1:0] addr_wide;
    logic [MacroAddrW-1:0] macro_addr;
    logic [RowW-1:0] row;
    logic [RowW-1:0] row_q;
    logic [PadWidth-1:0] wdata_pad;
    logic [Rows-1:0][PadWidth-1:0] row_rdata;
    logic [PadWidth-1:0] rdata_pad;

    assign addr_wide  = WideAddrW'(addr_i);
    assign macro_addr = addr_wide[MacroAddrW-1:0];
    assign wdata_pad  = PadWidth'(wdata_i);

    if (Rows > 1) begin : g_rows
      assign row = addr_wide[MacroAddrW+:RowW];
    end else begin : g_one_row
      assign row = '0;
    end

    // row of the last access selects the read data
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        row_q <= row;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        csh_ram_sp_macro #(
            .Kind (Kind),
            .AddrW(MacroAddrW),
            .Width(MacroWidth)
        ) u_macro (
            .clk_i  (clk_i),
            .ce_i   (en_i && row == RowW'(r)),
            .we_i   (we_i),
            .addr_i (macro_addr),
            .wdata_i(wdata_pad[c*MacroWidth+:MacroWidth]),
            .rdata_o(row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    always_comb begin
      rdata_pad = '0;
      for (int unsigned r = 0; r < Rows; r++) begin
        if (row_q == RowW'(r)) begin
          rdata_pad = row_rdata[r];
        end
      end
    end
    assign rdata_o   = rdata_pad[Width-1:0];

    if (PadWidth > Width) begin : g_pad
      logic [PadWidth-Width-1:0] unused_rdata;
      assign unused_rdata = rdata_pad[PadWidth-1:Width];
    end

    `CSH_ASSERT(RowInRange, en_i |-> 32'(row) < Rows, clk_i, rst_ni)
  end

  // the reset only qualifies the assertions, the storage has none
  logic unused_rst_n;
  assign unused_rst_n = rst_ni;

  `CSH_ASSERT_STATIC(DepthNonZero, Depth >= 2)
  `CSH_ASSERT(AddrInRange, en_i |-> 32'(addr_i) < Depth, clk_i, rst_ni)

endmodule
