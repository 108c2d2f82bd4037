// ============================================================================
// gsw_counter_bank.sv : wrapping event counters
// ============================================================================

`include "gsw_assert.svh"

module gsw_counter_bank
  import gsw_ctrl_pkg::*;
#(
  parameter int unsigned N = 8
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    clear_i,
  input  counter_inc_t [N-1:0]    inc_i,
  output counter_t     [N-1:0]    count_o
);

  // Increments are registered first because they arrive from other slices.
  counter_inc_t [N-1:0] inc_q;
  counter_t     [N-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q   <= '0;
      count_q <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        inc_q[i]   <= clear_i ? '0 : inc_i[i];
        count_q[i] <= clear_i ? '0 : count_q[i] + COUNTER_W'(inc_q[i]);
      end
    end
  end

  assign count_o = count_q;

  `GSW_ASSERT_KNOWN(clear_known, clear_i)
  `GSW_ASSERT_KNOWN(inc_known, inc_i)

endmodule
