// Assertion macros shared by every module.
`ifndef AMU_ASSERT_SVH
`define AMU_ASSERT_SVH

// Checks are off in synthesis and in the formal harness, which has its own
// immediate assertions.
`ifndef SYNTHESIS
`define AMU_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
  else $error("assertion %s failed", `"name`");

`define AMU_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (!$isunknown(sig))) \
  else $error("assertion %s failed", `"name`");

`define AMU_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));
`else
`define AMU_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define AMU_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define AMU_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`endif

`endif
