// Assertion macros shared by every module.
`ifndef SVL_ASSERT_SVH
`define SVL_ASSERT_SVH

`ifndef SYNTHESIS
// Properties are off at time 0 as well, because a simulator that starts from
// random state samples them before the testbench has driven the reset.
`define SVL_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n) || $time == 0) (prop)) \
    else $error("assertion %s failed", `"name`");
`define SVL_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `SVL_ASSERT(name, !$isunknown(sig), clk, rst_n)
`define SVL_ASSERT_INIT(name, cond) \
  initial name: assert (cond) else $fatal(1, "parameter check %s failed", `"name`");
`define SVL_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define SVL_ASSERT(name, prop, clk, rst_n)
`define SVL_ASSERT_KNOWN(name, sig, clk, rst_n)
`define SVL_ASSERT_INIT(name, cond)
`define SVL_COVER(name, prop, clk, rst_n)
`endif

`endif
