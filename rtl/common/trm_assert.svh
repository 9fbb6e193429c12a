// Assertion macros

`ifndef TRM_ASSERT_SVH
`define TRM_ASSERT_SVH

`ifndef SYNTHESIS

// The reset is used asynchronously by the flops and synchronously by the
// assertion's disable, which Verilator reports on every assertion otherwise.

// Check a property on an explicit clock and active-low reset
`define TRM_ASSERT_CLK(name, prop, clk, rst_n) \
  /* verilator lint_off SYNCASYNCNET */ \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed", `"name`"); \
  /* verilator lint_on SYNCASYNCNET */

// Check a property on clk_i and rst_ni
`define TRM_ASSERT(name, prop) \
  `TRM_ASSERT_CLK(name, prop, clk_i, rst_ni)

// Constrain an input
`define TRM_ASSUME(name, prop) \
  /* verilator lint_off SYNCASYNCNET */ \
  name: assume property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("assumption %s failed", `"name`"); \
  /* verilator lint_on SYNCASYNCNET */

// Count a reachable case
`define TRM_COVER(name, prop) \
  /* verilator lint_off SYNCASYNCNET */ \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop)); \
  /* verilator lint_on SYNCASYNCNET */

// Check a signal holds no X or Z out of reset
`define TRM_ASSERT_KNOWN(name, sig) \
  `TRM_ASSERT(name, !$isunknown(sig))

// Check a valid is held until ready with its data stable
`define TRM_ASSERT_STABLE_VALID(name, valid, ready, data) \
  `TRM_ASSERT(name, ((valid) && !(ready)) |=> ((valid) && $stable(data)))

`else

`define TRM_ASSERT_CLK(name, prop, clk, rst_n)
`define TRM_ASSERT(name, prop)
`define TRM_ASSUME(name, prop)
`define TRM_COVER(name, prop)
`define TRM_ASSERT_KNOWN(name, sig)
`define TRM_ASSERT_STABLE_VALID(name, valid, ready, data)

`endif

`endif
