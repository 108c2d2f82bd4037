// ============================================================================
// gsw_rr_arb_props.sv : round-robin grant and progress properties
// ============================================================================

`include "gsw_fv.svh"

module gsw_rr_arb_props #(
  parameter int unsigned N        = 8,
  parameter int unsigned WEIGHT_W = 0,
  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic [N-1:0]     req_i,
  input logic             advance_i,
  input logic [N-1:0]     gnt_o,
  input logic [IDX_W-1:0] gnt_idx_o,
  input logic             gnt_valid_o
);

  // A round is a cycle in which a grant is taken. A requester that holds its
  // request loses at most MAX_LOSSES rounds in a row: one per other input,
  // or with weights up to 2**WEIGHT_W rounds per other input.
  localparam int unsigned MAX_LOSSES = (N - 1) * (1 << WEIGHT_W);
  localparam int unsigned WAIT_W     = $clog2(MAX_LOSSES + 2);

  logic round;

  assign round = advance_i && gnt_valid_o;

  // --------------------------------------------------------------------------
  // Grant
  // --------------------------------------------------------------------------
  `GSW_FV_ASSERT(grant_onehot, (gnt_o & (gnt_o - 1'b1)) == '0)
  `GSW_FV_ASSERT(grant_requested, (gnt_o & ~req_i) == '0)
  `GSW_FV_ASSERT(grant_when_requested, gnt_valid_o == (|req_i))
  `GSW_FV_ASSERT(grant_index, !gnt_valid_o || gnt_o[gnt_idx_o])

  // --------------------------------------------------------------------------
  // Progress
  // --------------------------------------------------------------------------
  for (genvar index = 0; index < N; index++) begin : g_wait
    logic [WAIT_W-1:0] lost_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lost_q <= '0;
      end else if (!req_i[index] || (round && gnt_o[index])) begin
        lost_q <= '0;
      end else if (round) begin
        lost_q <= lost_q + 1'b1;
      end
    end

    `GSW_FV_ASSERT(grant_within_bound, lost_q <= WAIT_W'(MAX_LOSSES))
    `GSW_FV_ASSERT(last_round_wins, !(req_i[index] && round && (lost_q == WAIT_W'(MAX_LOSSES)))
                                    || gnt_o[index])
  end

endmodule
