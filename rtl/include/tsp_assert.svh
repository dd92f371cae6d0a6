// ============================================================================
// tsp_assert.svh : concurrent assertion macros
// ============================================================================

`ifndef TSP_ASSERT_SVH
`define TSP_ASSERT_SVH

// Assertions are left out of synthesis, which defines SYNTHESIS.
`ifndef SYNTHESIS

`define TSP_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define TSP_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assume property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assumption %s failed", `"name`");

`define TSP_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// payload holds while valid waits for ready
`define TSP_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name``_stable: assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else $error("%m: handshake %s dropped or changed while stalled", `"name`");

`define TSP_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"name`");

`define TSP_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) $onehot0(sig)) \
    else $error("%m: %s has more than one bit set", `"name`");

`else

`define TSP_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define TSP_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define TSP_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define TSP_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define TSP_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define TSP_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni)

`endif

`endif
