// ============================================================================
// pbd_assert.svh : assertion macros used by every module
// ============================================================================

`ifndef PBD_ASSERT_SVH
`define PBD_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent assertion on clk_i, disabled in reset
`define PBD_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Signal holds no X or Z while enabled
`define PBD_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"name`");

// Valid and payload hold until the handshake completes
`define PBD_ASSERT_HANDSHAKE(name, valid, ready, data) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) \
    (valid && !ready) |=> (valid && $stable(data))) \
    else $error("%m: handshake %s dropped or changed", `"name`");

// Cover point on clk_i
`define PBD_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`else

`define PBD_ASSERT(name, prop)
`define PBD_ASSERT_KNOWN(name, sig)
`define PBD_ASSERT_HANDSHAKE(name, valid, ready, data)
`define PBD_COVER(name, prop)

`endif

`endif
