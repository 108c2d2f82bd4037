// ============================================================================
// gsw_fv_wrr_arb.sv : proof harness of the weighted round-robin arbiter
// ============================================================================

`include "gsw_fv.svh"
`include "gsw_fv_arb_ports.svh"

module gsw_fv_wrr_arb #(
  parameter int unsigned N        = 3,
  parameter int unsigned WEIGHT_W = 2,
  localparam int unsigned IDX_W = $clog2(N)
) (
  input logic                       clk_i,
  input logic                       rst_ni,
  input logic [N-1:0]               req_i,
  input logic [N-1:0][WEIGHT_W-1:0] weight_i,
  input logic                       advance_i
);

  logic [N-1:0]     gnt;
  logic [IDX_W-1:0] gnt_idx;
  logic             gnt_valid;

  // Reset first
  `GSW_FV_RESET_FIRST()

  gsw_wrr_arb #(
    .N       (N),
    .WEIGHT_W(WEIGHT_W)
  ) u_dut (
    `GSW_FV_ARB_PORTS,
    .weight_i   (weight_i)
  );

  gsw_rr_arb_props #(
    .N       (N),
    .WEIGHT_W(WEIGHT_W)
  ) u_props (
    `GSW_FV_ARB_PORTS
  );

endmodule
