`ifndef CSH_ASSERT_SVH
`define CSH_ASSERT_SVH

// concurrent assertions are left out of synthesis and formal builds that define CSH_NO_SVA
`ifndef SYNTHESIS
`ifndef CSH_NO_SVA
`define CSH_SVA_ON
`endif
`endif

`ifdef CSH_SVA_ON

`define CSH_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

`define CSH_ASSERT_NEVER(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !(prop)) \
    else $error("%m: %s", `"name`");

`define CSH_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s", `"name`");

`define CSH_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define CSH_ASSERT_STATIC(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "%m: %s", `"name`"); \
  end

`else

`define CSH_ASSERT(name, prop, clk, rst_n)
`define CSH_ASSERT_NEVER(name, prop, clk, rst_n)
`define CSH_ASSERT_KNOWN(name, sig, clk, rst_n)
`define CSH_COVER(name, prop, clk, rst_n)
`define CSH_ASSERT_STATIC(name, cond)

`endif

`endif
