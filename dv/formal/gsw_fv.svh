// ============================================================================
// gsw_fv.svh : property macros shared by proofs and simulation
// ============================================================================

`ifndef GSW_FV_SVH
`define GSW_FV_SVH

`include "gsw_assert.svh"

// A property is written once, as an expression. The prover checks it as an
// immediate assertion in every cycle outside reset, because a clocked
// property reaches it through sampled values one cycle off, and simulation
// checks it as a concurrent assertion. A rule of the unit's interface is
// assumed by the prover and asserted in simulation.
`ifdef FORMAL

`define GSW_FV_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  always_comb begin \
    if (rst_n) begin \
      name: assert (prop); \
    end \
  end

`define GSW_FV_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  always_comb begin \
    if (rst_n) begin \
      name: assume (prop); \
    end \
  end

// A harness holds reset in the first cycle of every trace
`define GSW_FV_RESET_FIRST(clk = clk_i, rst_n = rst_ni) \
  logic init_q = 1'b1; \
  always_ff @(posedge clk) begin \
    init_q <= 1'b0; \
  end \
  always_comb begin \
    if (init_q) begin \
      assume (!(rst_n)); \
    end \
  end

`else

`define GSW_FV_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  `GSW_ASSERT(name, prop, clk, rst_n)

`define GSW_FV_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  `GSW_ASSERT(name, prop, clk, rst_n)

`endif

`endif
