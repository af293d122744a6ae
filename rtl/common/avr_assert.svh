`ifndef AVR_ASSERT_SVH
`define AVR_ASSERT_SVH

// concurrent assertions, off in synthesis
//
// Every property is disabled at time zero. With random initial values the simulator's first
// evaluation can see a rising clock and a released reset before the testbench drives either,
// and a property would then check state that no reset has cleared.
`ifndef SYNTHESIS
`define AVR_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n) || ($time == 0)) (prop)) \
  else $error("assertion %m failed");

`define AVR_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n) || ($time == 0)) !$isunknown(sig)) \
  else $error("assertion %m failed: unknown value");

`define AVR_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assume property (@(posedge clk) disable iff (!(rst_n) || ($time == 0)) (prop)) \
  else $error("assumption %m failed");

`define AVR_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n) || ($time == 0)) (prop));
`else
`define AVR_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define AVR_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define AVR_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define AVR_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`endif

`endif
