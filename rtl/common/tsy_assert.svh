// =============================================================================
// tsy_assert.svh : concurrent assertion macros
// =============================================================================

`ifndef TSY_ASSERT_SVH
`define TSY_ASSERT_SVH

`ifndef SYNTHESIS

// Property checked on every rising edge while out of reset
`define TSY_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge (clk)) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Property checked only when enable holds
`define TSY_ASSERT_IF(name, enable, prop, clk, rst_n) \
  name: assert property (@(posedge (clk)) disable iff (!(rst_n)) ((enable) |-> (prop))) \
    else $error("%m: assertion %s failed", `"name`");

// Signal known while out of reset
`define TSY_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name: assert property (@(posedge (clk)) disable iff (!(rst_n)) (!$isunknown(sig))) \
    else $error("%m: %s is unknown", `"sig`");

// Coverage point
`define TSY_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge (clk)) disable iff (!(rst_n)) (prop));

`else

`define TSY_ASSERT(name, prop, clk, rst_n)
`define TSY_ASSERT_IF(name, enable, prop, clk, rst_n)
`define TSY_ASSERT_KNOWN(name, sig, clk, rst_n)
`define TSY_COVER(name, prop, clk, rst_n)

`endif

`endif
