// ============================================================================
// gsw_test_call.svh : call of one test from a dispatch case
// ============================================================================

`ifndef GSW_TEST_CALL_SVH
`define GSW_TEST_CALL_SVH

// Under Verilator a forked test becomes a coroutine of its own, which keeps
// the generated code small. The simulator calls each test in place, so that
// the random streams of every test stay as they were.
`ifdef VERILATOR
  `define GSW_TEST(call) fork call; join
`else
  `define GSW_TEST(call) call;
`endif

`endif
