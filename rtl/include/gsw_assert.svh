// ============================================================================
// gsw_assert.svh : assertion and cover macros
// ============================================================================

`ifndef GSW_ASSERT_SVH
`define GSW_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent assertion, off while reset is asserted
`define GSW_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

// Signal has no X or Z outside reset
`define GSW_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s", `"name`");

// Cover point
`define GSW_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define GSW_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define GSW_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define GSW_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`endif

`endif
