// ============================================================================
// gw_assert.svh : assertion macros
// ============================================================================

`ifndef GW_ASSERT_SVH
`define GW_ASSERT_SVH

// Assertions are compiled for simulation and formal only. Synthesis defines
// SYNTHESIS, so these expand to nothing there.
`ifndef SYNTHESIS

`define GW_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define GW_ASSERT_NEVER(name, cond, clk, rst_n) \
  `GW_ASSERT(name, !(cond), clk, rst_n)

// valid stays high and payload stays stable until ready
`define GW_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n) \
  name``_hold : assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else $error("%m: handshake %s dropped or changed", `"name`");

`define GW_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"name`");

`define GW_ASSERT_ONEHOT0(name, sig, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) $onehot0(sig)) \
    else $error("%m: %s has more than one bit set", `"name`");

`define GW_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define GW_ASSERT(name, prop, clk, rst_n)
`define GW_ASSERT_NEVER(name, cond, clk, rst_n)
`define GW_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n)
`define GW_ASSERT_KNOWN(name, sig, clk, rst_n)
`define GW_ASSERT_ONEHOT0(name, sig, clk, rst_n)
`define GW_COVER(name, prop, clk, rst_n)

`endif

`endif
