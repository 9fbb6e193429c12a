// Assertion macros

`ifndef TRM_ASSERT_SVH
`define TRM_ASSERT_SVH

`ifndef SYNTHESIS

// Report a failed check. A testbench that defines TRM_STOP_ON_ASSERT ends the
// run at the first one, so a broken invariant cannot run on to a time-out.
`ifdef TRM_STOP_ON_ASSERT
`define TRM_ASSERT_FAIL(name) $fatal(1, "assertion %s failed", `"name`")
`else
`define TRM_ASSERT_FAIL(name) $error("assertion %s failed", `"name`")
`endif

// Check an invariant of one expression on clk_i and rst_ni, in the simulator
// and in the formal proofs. The proofs read no implication, sequence or
// $stable, so write the property as a single expression.
`define TRM_PROVE(name, expr) \
  `TRM_PROVE_CLK(name, expr, clk_i, rst_ni)

`define TRM_PROVE_CLK(name, expr, clk, rst_n) \
  /* verilator lint_off SYNCASYNCNET */ \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (expr)) \
    else `TRM_ASSERT_FAIL(name); \
  /* verilator lint_on SYNCASYNCNET */

// Count a reachable state of one expression, in the simulator and in the
// cover runs of the proofs
`define TRM_PROVE_COVER(name, expr) \
  /* verilator lint_off SYNCASYNCNET */ \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (expr)); \
  /* verilator lint_on SYNCASYNCNET */

`ifndef TRM_FORMAL

// The reset is used asynchronously by the flops and synchronously by the
// assertion's disable, which Verilator reports on every assertion otherwise.

// Check a property on an explicit clock and active-low reset
`define TRM_ASSERT_CLK(name, prop, clk, rst_n) \
  /* verilator lint_off SYNCASYNCNET */ \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else `TRM_ASSERT_FAIL(name); \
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

// Leave the sequence checks out of the proofs, which cannot read them
`define TRM_ASSERT_CLK(name, prop, clk, rst_n)
`define TRM_ASSERT(name, prop)
`define TRM_ASSUME(name, prop)
`define TRM_COVER(name, prop)
`define TRM_ASSERT_KNOWN(name, sig)
`define TRM_ASSERT_STABLE_VALID(name, valid, ready, data)

`endif

`else

`define TRM_PROVE(name, expr)
`define TRM_PROVE_CLK(name, expr, clk, rst_n)
`define TRM_PROVE_COVER(name, expr)
`define TRM_ASSERT_CLK(name, prop, clk, rst_n)
`define TRM_ASSERT(name, prop)
`define TRM_ASSUME(name, prop)
`define TRM_COVER(name, prop)
`define TRM_ASSERT_KNOWN(name, sig)
`define TRM_ASSERT_STABLE_VALID(name, valid, ready, data)

`endif

`endif
