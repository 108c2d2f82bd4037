// ============================================================================
// gsw_fifo_props.sv : FIFO order, loss and duplication properties
// ============================================================================

`include "gsw_fv.svh"

module gsw_fifo_props #(
  parameter int unsigned DEPTH = 4,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             flush_i,
  input logic             push_i,
  input logic [WIDTH-1:0] data_i,
  input logic             full_o,
  input logic             pop_i,
  input logic [WIDTH-1:0] data_o,
  input logic             empty_o,
  input logic [CNT_W-1:0] count_o
);

  logic push;
  logic pop;

  assign push = push_i && !full_o && !flush_i;
  assign pop  = pop_i && !empty_o && !flush_i;

  // --------------------------------------------------------------------------
  // Choice of the tracked entry
  // --------------------------------------------------------------------------
  logic pick;

`ifdef FORMAL
  // Left undriven, so the prover chooses it freely
  logic pick_any;

  assign pick = pick_any;
`else
  logic pick_q;

  always_ff @(posedge clk_i) begin
    pick_q <= ($urandom & 32'h3) == '0;
  end

  assign pick = pick_q;
`endif

  // --------------------------------------------------------------------------
  // Shadow count and tracked entry
  // --------------------------------------------------------------------------
  logic [CNT_W-1:0] held_q;
  logic             tracking_q;
  logic [CNT_W-1:0] ahead_q;
  logic [WIDTH-1:0] value_q;
  logic             start;
  logic             leave;

  assign start = push && pick && !tracking_q;
  assign leave = tracking_q && pop && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q     <= '0;
      tracking_q <= 1'b0;
      ahead_q    <= '0;
      value_q    <= '0;
    end else if (flush_i) begin
      held_q     <= '0;
      tracking_q <= 1'b0;
      ahead_q    <= '0;
    end else begin
      held_q <= held_q + CNT_W'(push) - CNT_W'(pop);
      if (start) begin
        tracking_q <= 1'b1;
        ahead_q    <= held_q - CNT_W'(pop);
        value_q    <= data_i;
      end else if (leave) begin
        tracking_q <= 1'b0;
      end else if (tracking_q && pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  `GSW_FV_ASSERT(count_matches, count_o == held_q)
  `GSW_FV_ASSERT(count_in_range, held_q <= CNT_W'(DEPTH))
  `GSW_FV_ASSERT(empty_flag, empty_o == (held_q == '0))
  `GSW_FV_ASSERT(full_flag, full_o == (held_q == CNT_W'(DEPTH)))
  `GSW_FV_ASSERT(tracked_present, !tracking_q || (ahead_q < held_q))
  // Compared with === because an entry may carry unknown bits that the
  // reader ignores, and they must come out as they went in
  `GSW_FV_ASSERT(tracked_in_order, !leave || (data_o === value_q))

endmodule
