`include "csh_assert.svh"

module csh_ram_1r1w_macro #(
    parameter int unsigned Kind  = 0,
    parameter int unsigned AddrW = 7,
    parameter int unsigned Width = 64
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  // every bit is written, so the mask is tied high
  logic [Width-1:0] wmask;

  assign wmask = '1;

  case (Kind)
    0: begin : g_128x64
      fakeregfile_128x64 u_ram (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (wmask),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o)
      );
    end
    1: begin : g_64x64
      fakeregfile_64x64 u_ram (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (wmask),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o)
      );
    end
    default:
    begin : g_32x46
      fakeregfile_32x46 u_ram (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (wmask),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o)
      );
    end
  endcase

  `CSH_ASSERT_STATIC(KindKnown, Kind <= 2)
  `CSH_ASSERT(WriteAddrKnown, we_i |-> !$isunknown(waddr_i), clk_i, 1'b1)

endmodule
