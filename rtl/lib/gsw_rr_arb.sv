// ============================================================================
// gsw_rr_arb.sv : round-robin arbiter
// ============================================================================

`include "gsw_assert.svh"

module gsw_rr_arb #(
  parameter int unsigned N = 8,
  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic [N-1:0]     req_i,
  input  logic             advance_i,
  output logic [N-1:0]     gnt_o,
  output logic [IDX_W-1:0] gnt_idx_o,
  output logic             gnt_valid_o
);

  // Mask of requesters after the last winner
  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] pick_from;

  assign masked_req  = req_i & mask_q;
  assign pick_from   = (|masked_req) ? masked_req : req_i;
  assign gnt_valid_o = |req_i;

  always_comb begin
    gnt_o     = '0;
    gnt_idx_o = '0;
    for (int index = N - 1; index >= 0; index--) begin
      if (pick_from[index]) begin
        gnt_o     = '0;
        gnt_o[index] = 1'b1;
        gnt_idx_o = IDX_W'(index);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && gnt_valid_o) begin
      for (int index = 0; index < N; index++) begin
        mask_q[index] <= index > int'(gnt_idx_o);
      end
    end
  end

  `GSW_ASSERT(grant_onehot, $onehot0(gnt_o))
  `GSW_ASSERT(grant_requested, (gnt_o & ~req_i) == '0)

endmodule
