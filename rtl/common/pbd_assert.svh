// ============================================================================
// pbd_assert.svh : assertion macros used by every module
// ============================================================================

`ifndef PBD_ASSERT_SVH
`define PBD_ASSERT_SVH

`ifndef SYNTHESIS

// The disable condition of a concurrent assertion is seen by the Verilator
// lint as a synchronous use of rst_ni and flagged as SYNCASYNCNET against the
// asynchronous reset flops. Assertions are not synthesized, so each macro
// waives that rule.

// Concurrent assertion on clk_i, disabled in reset
`define PBD_ASSERT(name, prop) \
  /* verilator lint_off SYNCASYNCNET */ \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: assertion %s failed", `"name`"); \
  /* verilator lint_on SYNCASYNCNET */

// Signal holds no X or Z while enabled
`define PBD_ASSERT_KNOWN(name, sig) \
  /* verilator lint_off SYNCASYNCNET */ \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"name`"); \
  /* verilator lint_on SYNCASYNCNET */

// Valid and payload hold until the handshake completes
`define PBD_ASSERT_HANDSHAKE(name, valid, ready, data) \
  /* verilator lint_off SYNCASYNCNET */ \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) \
    (valid && !ready) |=> (valid && $stable(data))) \
    else $error("%m: handshake %s dropped or changed", `"name`"); \
  /* verilator lint_on SYNCASYNCNET */

// Cover point on clk_i
`define PBD_COVER(name, prop) \
  /* verilator lint_off SYNCASYNCNET */ \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop)); \
  /* verilator lint_on SYNCASYNCNET */

`else

`define PBD_ASSERT(name, prop)
`define PBD_ASSERT_KNOWN(name, sig)
`define PBD_ASSERT_HANDSHAKE(name, valid, ready, data)
`define PBD_COVER(name, prop)

`endif

`endif
