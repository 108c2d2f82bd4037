// ============================================================================
// gsw_wrr_arb.sv : weighted round-robin arbiter
// ============================================================================

`include "gsw_assert.svh"

module gsw_wrr_arb #(
  parameter int unsigned N        = 8,
  parameter int unsigned WEIGHT_W = 4,
  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic [N-1:0]                 req_i,
  input  logic [N-1:0][WEIGHT_W-1:0]   weight_i,
  input  logic                         advance_i,
  output logic [N-1:0]                 gnt_o,
  output logic [IDX_W-1:0]             gnt_idx_o,
  output logic                         gnt_valid_o
);

  // A winner keeps the grant for weight + 1 advances while it still requests
  logic [WEIGHT_W-1:0] used_q;
  logic [IDX_W-1:0]    owner_q;
  logic                owner_valid_q;
  logic                keep_owner;
  logic [N-1:0]        rr_gnt;
  logic [IDX_W-1:0]    rr_idx;
  logic                rr_valid;
  logic                rr_advance;

  assign keep_owner = owner_valid_q && req_i[owner_q] && (used_q < weight_i[owner_q]);
  assign rr_advance = advance_i && !keep_owner;

  gsw_rr_arb #(
    .N(N)
  ) u_rr (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req_i),
    .advance_i  (rr_advance),
    .gnt_o      (rr_gnt),
    .gnt_idx_o  (rr_idx),
    .gnt_valid_o(rr_valid)
  );

  always_comb begin
    if (keep_owner) begin
      gnt_o          = '0;
      gnt_o[owner_q] = 1'b1;
      gnt_idx_o      = owner_q;
    end else begin
      gnt_o     = rr_gnt;
      gnt_idx_o = rr_idx;
    end
  end

  assign gnt_valid_o = keep_owner || rr_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q        <= '0;
      owner_q       <= '0;
      owner_valid_q <= 1'b0;
    end else if (advance_i && gnt_valid_o) begin
      if (keep_owner) begin
        used_q <= used_q + 1'b1;
      end else begin
        used_q        <= '0;
        owner_q       <= rr_idx;
        owner_valid_q <= 1'b1;
      end
    end
  end

  `GSW_ASSERT(grant_onehot, $onehot0(gnt_o))
  `GSW_ASSERT(grant_requested, (gnt_o & ~req_i) == '0)

endmodule
